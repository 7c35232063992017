Coverage plan
=============

Coverage is measured with Verilator on the same testbenches that ``make test`` runs. With
``COVERAGE=1`` every suite is built again with ``--coverage-line --coverage-user``, and each
simulation run writes its own counts when it reaches ``$finish``. ``make coverage-report`` merges
the files and reports three kinds of point:

* line points, one per block of statements,
* branch points, one per arm of an ``if``, ``case`` or conditional operator,
* cover points, one per ``cover property`` in a bound checker.

Points are merged by source position, so a point counts as hit when any run of any testbench or
build reached it. Line and branch points are counted only in the design RTL (``rtl/``, the
checkers under ``chk/`` and the simulation models apart), and each unit (a folder of ``rtl/``)
must reach 90% of its lines and 90% of its branches. Every cover point must be hit. CI checks
this against its own runs, the unit suites and the quick top-level list of ``make test``, so every
point of this plan names a unit case or a quick run that reaches it. Lines that no
simulation can reach are listed in ``dv/coverage/exclusions.txt`` with their reason. A cover point
that no test can reach is listed under Weaknesses in ``known_issues.rst`` with its reason instead,
so that the report still shows it as missed.

The top-level harness builds with the same counters when ``run_top.py`` gets ``--coverage DIR``,
so the points of the top-level tests can be merged with those of the unit suites.

Writing cover points
--------------------

Cover points sit in the bound checkers, next to the assertions of the same unit, in a block of
their own at the end of the checker. Each point is one ``cover property`` with a label that starts
with ``c_`` and names the bin (``c_decide_to_span``, ``c_event_lock_loss``). A state is covered
by its own flag, a transition by ``A ##1 B``. We write one property per bin, even where a
``generate`` loop over the states would be shorter, because Verilator counts every copy of a
property in a loop as one point on its source line. Covergroups are not used. Their bins are a
separate kind of point that the report leaves out, ``get_coverage()`` returns 0 and ``binsof`` is
ignored. A checker that needs a state of its unit gets it through the ``bind`` as a comparison
with the unit's own state name (``state_q == ST_SPAN``), so no state encoding is repeated in the
checker.

Acquisition
-----------

The points are in ``msh_acquisition_chk``: all 12 states of the sequencer, its 22 transitions, a
cold and a warm result, a warm failure, the timeout, an abort of a running attempt and a second
guard span, a guard that passes its threshold on twice the longer sum's peak only
(``c_pass_longer_sum``), and a timeout tick during the quality division of a final result
(``c_timeout_quality``). ``make test-acq`` reaches every point, the last in ``quality_tick_2k``. The top-level tests reach every state and the
paths of a cold start and of a warm check, but not the timeout, the abort or a start with the mode
fixed. The transitions back to the mode step, back to the fill after a
failed guard step and from the measurement back to the fill need a signal that fails after its
mode was found. The case ``lost_2k`` sends 3.1 symbols of a 2K signal and then noise, which gives
the first and the last of them, and ``noise_fixed_2k`` sends noise with the mode fixed, which gives
the second. Both must end in the timeout with no result. The transition from the measurement
back to the mode step, after a second failed gate in a row, is reached only by
``rural_static40_8k_1_4_2``, whose 2K tracker takes 2K from stray crossings on an 8K stream.

Four more points count the guard votes in the clock that registers them: both crossing pairs
agree (``c_vote_pairs_agree``), the share tests have one pair with them
(``c_vote_share_one_pair``), no two agree after the second span while the best peak stays below
7/8, so the share tests decide (``c_vote_split_low_peak``), and a pair refused by the spread test
(``c_vote_pair_refused``). A split vote after the second span with a best peak of 7/8 or more,
which the latest pair decides, has no point, because no unit case reaches it. In probe runs of
the ``test-acq`` cases (outside a coverage run) the split vote with a low peak came in
``rural_fixed_2k_1_32`` and ``rural_static40_8k_1_4_2``, and refused pairs in ``echo_2k_1_8_90``,
``rural_fixed_2k_1_32`` and ``rural_static15_8k_1_32_0``.

``msh_acq_pair_chk`` is bound into every crossing-pair tracker. It counts a pair of two strong
crossings (``c_strong_pair``), a weak crossing that pairs as the third at one spacing
(``c_third_crossing``), the evaluation of an excursion that joins the newest edge and is tested
from it (``c_joined``), a strong joining excursion that takes a weak edge over (``c_takeover``)
and pairs from its own crossing (``c_takeover_pair``), a newer weak edge displaced ahead of an
older strong one (``c_weak_displaced``), an older edge too old to pair displaced
(``c_stale_displaced``), an edge chained at two guards (``c_two_chain_guards``) and an edge marked
aged (``c_aged_edge``). ``make test-acq``, whose
first part is the tracker's own cases (``make test-acq-pair``), reaches all nine.

``msh_acq_mode_chk`` is bound into the mode stage. Its point ``c_hit_dropped`` counts a mode pair
that is registered in a clock where the stage no longer runs, which is the pair an abort drops
when it comes in the clock of the pairing. Only ``abort_hit_2k`` reaches it. Its testbench watches
the mode stage's hits and raises ``track_acq_abort`` in the clock in which the first tracker pairs.
The unit must then stay idle with no pair taken and no result, and a start 50 samples later must
acquire within its own budget.

Symbol window and fine timing
-----------------------------

``msh_window_chk`` counts the moves the window takes, later and earlier, the placements fine
timing asks for after acquisition, later and earlier, and a move clamped at the upper and at the
lower bound. ``msh_fine_timing_chk`` counts the requests fine timing issues, later and earlier,
the requests it clamps to the bound in either direction, a request withdrawn at a boundary and a
placement that finds the window already in its band.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - points
     - reached by
   * - window ``c_move_later``, ``c_move_earlier``, ``c_clamp_later``, ``c_clamp_earlier``
     - ``test-acq`` (window cases)
   * - window ``c_place_later``, ``c_place_earlier``
     - top-level cold starts, the earlier placement in ``t2k_echo90_g32`` (the window unit
       testbench makes no placement)
   * - fine timing points
     - ``test-fine-timing``

Tracking
--------

``msh_sync_track_chk`` counts the seven receiver states of the cold and warm paths and their
transitions: from idle to acquisition or to the warm check, acquisition to set and a failed
attempt that starts again, set to search and its watchdog back to acquisition, search to tracking,
a search that fails and retries, a stalled search and a search that runs out of retries, the warm
check to verification or back to acquisition, verification to tracking or back to acquisition,
tracking to acquisition on a lost lock, and the stop to idle from tracking, from acquisition and
from the other states. A lost lock is counted once for each cause (the loop's lock detector and the
TPS sync loss), and the three tracking events (lock loss, search failure, warm failure) have a
point each. ``make test-track`` reaches every point. Its last case drops the run bit while
acquiring and again while the window is set, for the two stops to idle that no other case makes.

TPS decoder
-----------

``msh_tps_chk`` counts the four decoder states and their transitions, a lock, a syndrome, a field
change, a sync loss, a restart while locked and while assembling, and a warm wake locked and
unlocked, and the three outcomes of a false sync word (``c_refuse`` at detection,
``c_provisional_drop`` and ``c_provisional_confirmed``). ``make test-tps`` reaches every point,
the last three in the false sync cases. A symbol dropped while the word is assembled
(``dropped_assembling``) returns the decoder to its search, and ``restart_assembling`` restarts it
in the same state.

Power controller
----------------

``msh_power_ctrl_chk`` counts the nine sequencer states and their 14 transitions, including the
drain time-out (``c_drain_to_flush``) and the cancels before the window stops, each wake source
(timer, request, a wake pending from the entry), each cancel source, and the warm and cold start
after a wake. ``make test-power-ctrl`` reaches every point. The case ``lock_lost`` loses the lock
after the first boundary of a locked entry, which ends the count (``c_count_to_empty``).

FFT
---

``msh_fft_chk`` counts every transform size with its block exponent in three ranges: 0, between 0
and the transform's log2 size, and at least the log2 size, which is the growth of a full-scale
tone. The sizes are the 2K, 4K and 8K forward transforms and the 1K, 2K and 4K inverse transforms
of fine timing. ``make test-fft`` reaches all 18 bins. The two ends come from the last two cases
of each size in the accuracy set: a window and a load small enough to need no shift, and a
full-scale constant on every bin of the load, whose inverse is a single impulse. The overrun
event (``c_overrun``) exists only in the build that counts overruns instead of asserting that none
happens, and its ``overrun`` run reaches it.

Equalizer output
----------------

``msh_equalizer_chk`` counts a stalled output beat, a full FIFO, each kind of truncation (a symbol
closed by the next start or end marker, a symbol cut with a truncated ``tlast`` beat, and beats
dropped with no room for a marker), a truncated beat taken by the sink and a write refused
outside a cut (``c_refused_outside_cut``). ``make test-chan-est`` reaches them in its
``backpressure`` case, in ``cut`` for the symbols closed by a marker, and in ``soft_release`` and
``random`` for the refused write.

Register file
-------------

``msh_regfile_chk`` counts each APB error response (a read and a write of an unmapped address, a
write to a status register, a refused setting and a refused map write), a map access that waits
while its consumer holds the memory's port, an access held two clocks, and the interrupt rising and
falling. ``make test-regfile`` reaches every point.

Top level
---------

``msh_ofdm_rx_cover_chk`` counts every mode crossed with every guard while the receiver tracks,
15 events of ``msh_event_t`` (each of them an interrupt source) and a rise of ``irq``. The FFT
overrun is left out at this level, because a legal configuration never overruns and the FFT
checker asserts that. It is counted in the FFT unit instead. Only the top-level tests reach these
points.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - points
     - reached by
   * - every mode at every guard
     - 2K in ``t2k_cold_g32_sp0``, ``t2k_cold_g16_sp1``, ``t2k_cold_g8_sp2``,
       ``t2k_cold_g4_sp3`` and other 2K runs, 4K in ``t4k_cold_g32_sp0``,
       ``t4k_cold_g16_sp1``, ``t4k_cold_g8_sp2``, ``t4k_cold_g4_sp3``, 8K in
       ``t8k_g32_ra_short``, ``t8k_cold_g16_sp1``, ``t8k_cold_g8_sp2``, ``t8k_cold_g4_sp3``
   * - ``ACQ_DONE``, ``WINDOW_MOVE``, a rise of ``irq``
     - every cold start
   * - ``TPS_LOCK``
     - ``t2k_cold_m20_m50_s3``, ``t2k_tps_syndrome``, ``t2k_tps_change``
   * - ``WAKE``, ``SLEEP_DISCARD``
     - ``t2k_sleep``, ``t2k_wake_late_timer`` and the other sleep and warm-wake runs
   * - ``SEARCH_FAIL``
     - ``t2k_search_fail`` (an offset of 90.3 carriers, beyond the search range)
   * - ``DRAIN_TIMEOUT``
     - ``t2k_sleep_stall``
   * - ``WARM_FAIL``
     - ``t2k_warm_stale_offset``
   * - ``FIFO_TRUNCATE``, ``ADC_DROP``, ``MOVE_CLAMP``
     - ``t2k_backpressure``, ``t2k_adc_drop``, ``t2k_window_move_clamp``
       (``t2k_lock_loss`` reaches the first and the last as well)
   * - ``ACQ_FAIL``
     - ``t2k_acq_fail_noise``
   * - ``LOCK_LOSS``
     - ``t2k_lock_loss``
   * - ``TPS_SYNDROME``
     - ``t2k_tps_syndrome``
   * - ``TPS_CHANGE``
     - ``t2k_tps_change``

Four tests aim at one event each and read every event counter and ``IRQ_STATUS`` at the end of
the run. Each lists the counts the specification gives for its stimulus in ``expect_events``, and
the run fails on any other count or on a status bit that was never set.

* ``t2k_acq_fail_noise`` sends noise alone with ``ACQ_TIMEOUT`` at 2. Every attempt times out after
  two periods of 5N/4 samples, N the build's largest mode, so a run of 4.75 periods counts exactly
  four ``ACQ_FAIL`` events (three are accepted when the front end's latency delays the first
  attempt) and no ``ACQ_DONE``.
* ``t2k_lock_loss`` locks and then turns the transmitter off for 16 symbols, twice
  ``LOCK_LOSS_COUNT``. It expects one ``LOCK_LOSS``, two ``ACQ_DONE`` and no ``ACQ_FAIL``, because
  the signal returns long before the timeout. The symbols output from the blank span until six
  symbols after it are not judged, and the symbols of the second acquisition form a stream of their
  own, since the search finds the pilot phase again. They are compared with the reference, whose
  estimator restarts after the blank span.
* ``t2k_tps_syndrome`` inverts the last parity bit (s67) of frame 1, after TPS lock. It expects one
  ``TPS_SYNDROME`` and no ``TPS_CHANGE``, and every TPS word read must still be a transmitted one.
* ``t2k_tps_change`` changes the high-priority code rate (s30 to s32) from 2/3 to 3/4 from frame 2
  on. It expects one ``TPS_CHANGE`` and no ``TPS_SYNDROME``, and the words read after the change
  must be the new ones.

``t2k_window_move_clamp`` delays every path by 40 samples in the middle of the run, more than the
reset move bound of 16 samples, so a request is clamped to the bound and the window follows the
step in more than one move.

Integer search on static rural channels
---------------------------------------

The profile ``PATHS`` is a static channel of explicit paths. A test lists them in ``paths_us`` or
``paths_samples``, one ``[delay, real, imaginary]`` per path with the delay in microseconds or in
elementary samples, and the gains are used as given, with no normalization. ``phases_only`` on the
``RA`` or ``TU`` profile keeps every path at the profile's mean amplitude and draws only its phase
from the seed, so each seed gives another static channel with the same delay profile.

A test with ``search_symbols`` also gets the search check. The search has locked at the first
``STATUS`` poll that shows ``SEARCH_DONE`` with ``RX_STATE`` at TRACK, and this poll must come at
most ``search_symbols`` symbols after the first poll in SEARCH that follows ``ACQ_DONE``, since the
requirements count the two symbols of the search itself (Tracking chapter, Integer offset search).
The time from ``ACQ_DONE`` is reported as well, and is about half a symbol longer. The first
``INT_OFFSET`` read from the lock on must equal the channel's offset rounded to the nearest
integer, and no ``IRQ_STATUS`` read up to the first one after the lock may show ``SEARCH_FAIL``.
The polls are 4,096 clocks apart, so each end of the interval can be read up to 0.28 symbol late in
2K at GI 1/32.

Every run below is 2K at GI 1/32 in an 8 MHz channel, and the harness leaves ``SEARCH`` at its
reset value. The ``t2k_search_rural_static`` runs take the rural profile's delays of 0, 0.1, 0.2,
0.3, 0.4 and 0.5 us with the gains -0.374-0.163j, 0.752+0.034j, -0.419+0.169j, 0.041-0.213j,
0.030+0.083j and 0.092-0.011j. Against its mean power this channel runs from -33.1 dB at carrier
561 to +7.5 dB at carrier 1704, which a model self-check confirms with a tone through the channel
at both carriers.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - case
     - bound
     - runs
   * - the channel above, +2.094 carriers, no sampling offset, 40 dB and 30 dB
     - acquisition within 10 symbols, search lock within 2 symbols of the search's start with
       ``INT_OFFSET`` 2,
       one ``ACQ_DONE`` and no ``SEARCH_FAIL``, ``ACQ_FAIL`` or ``LOCK_LOSS`` over the run, MER
       within 0.5 dB of the model
     - ``t2k_search_rural_static_40db`` (quick), ``t2k_search_rural_static_30db`` (long)
   * - the same at 30 dB over 130 symbols
     - the same, and TPS lock at most 84 symbols after acquisition with one ``TPS_LOCK``
     - ``t2k_search_rural_static_tps_30db`` (long)
   * - six rural channels with phases drawn from seeds 181 to 186, each at 30 dB with +2.094
       carriers and at 15 dB with 20.3 carriers (both signs) and 50 ppm (both signs)
     - acquisition within 10 symbols, search lock within 2 symbols of the search's start with the
       rounded offset,
       MER within 0.5 dB of the model
     - ``t2k_search_rural_phases_s1_30db`` to ``s6_30db`` and ``t2k_search_rural_phases_s1_15db``
       to ``s6_15db`` (long)

Every run below passes (``make test`` and ``make test-top-long``). The search time is counted from
the first poll in SEARCH, and the time from ``ACQ_DONE`` is given beside it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - runs
     - search lock after SEARCH, after ``ACQ_DONE``
     - what was read
   * - ``t2k_search_rural_static_40db``, ``t2k_search_rural_static_30db``
     - 1.66 and 2.49 symbols
     - acquisition at 4.3 symbols, the first search locks at ``INT_OFFSET`` 2, MER 18.03 and 8.79 dB
       against the model's 18.04 and 8.72 dB
   * - ``t2k_search_rural_static_tps_30db``
     - 1.39 and 2.49 symbols
     - acquisition at 7.4 symbols, the first search locks at ``INT_OFFSET`` 2, TPS lock 76.5 symbols
       after acquisition
   * - the 12 ``t2k_search_rural_phases`` runs
     - 1.39 to 1.66 and 2.49 to 2.77 symbols
     - acquisition at 4.3 to 5.4 symbols, the first search locks at the rounded offset (2, 20 or
       -20), the channels' deepest carrier 8 to 30 dB below their mean

Cold starts on the static rural channel
---------------------------------------

These runs start the receiver cold on the channel of the ``t2k_search_rural_static`` runs, 2K at
GI 1/32 in an 8 MHz channel, with every register at its reset value (``MODE_AUTO`` and
``GUARD_AUTO`` set, both ``ACQ`` thresholds at 0.5) and the maps loaded. Each run takes its data
(64-QAM or QPSK), its place in the superframe and its start within a symbol from its seed. The
samples run from the first clock, and the first one the receiver takes is the first after the
``CTRL.RUN`` write, so the acquisition time is counted from that write.

A test with ``acq_result_check`` reads ``STATUS`` every 64 clocks from the ``RUN`` write until it
shows ``ACQ_DONE``, and reads ``ACQ_RESULT`` after every ``STATUS`` read that shows it. The first
``ACQ_RESULT`` read after ``ACQ_DONE`` must give the transmitted mode and guard, decoded as in the
Registers chapter (Status), and the first ``STATUS`` read with ``ACQ_DONE`` must come at most 10
symbols after the ``RUN`` write (Interface specification, Bounds for verification). That read
comes at most 64 clocks and the transfers of one regular poll after ``ACQ_DONE``, under 0.01
symbol. The run reports the last read without ``ACQ_DONE`` and the first with it, and any later
``ACQ_RESULT`` that differs, which shows a second acquisition with another result. The search
check, the event counts and the TPS lock check are those of the runs above.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - case
     - bound
     - runs
   * - the requirements' cold-start conditions: 15 dB, +20.3 or -20.3 carriers, +50 or -50 ppm,
       130 symbols
     - ``ACQ_RESULT`` 2K at GI 1/32, ``ACQ_DONE`` within 10 symbols, search lock within 2 symbols
       of the search's start with ``INT_OFFSET`` 20 or -20, TPS lock at most 84 symbols after
       acquisition, one ``ACQ_DONE`` and one ``TPS_LOCK`` with no ``SEARCH_FAIL``, ``ACQ_FAIL`` or
       ``LOCK_LOSS``, MER within the build's bound of the model and every symbol checked by its
       hard decisions
     - ``t2k_acq_rural_cold_p20_p50`` (quick), ``t2k_acq_rural_cold_*_s0`` to ``_s7`` (long),
       ``b_acq_rural_cold_*_s0`` to ``_s2`` (builds)
   * - the same with ``ACQ_DONE`` in the guard of s1, at GI 1/8 and GI 1/32
     - the same, and ``ACQ_DONE`` in the guard of s1 as the stream is built for
     - ``t2k_acq_rural_cold_g8_m20_p50_at_s1`` (quick), ``t2k_acq_rural_cold_m20_m50_at_s1``
       (long), ``b_acq_rural_cold_p20_p50_r2000`` (builds)
   * - 40 dB, an offset within 3 carriers, no sampling offset, 30 symbols
     - the same without the TPS lock and the symbol check
     - ``t2k_acq_rural_40db`` (quick), ``t2k_acq_rural_40db_s0`` to ``_s7`` (long),
       ``b_acq_rural_40db_s0`` to ``_s2`` (builds)

The seeds, start points, data, signs and offsets were drawn once from a fixed generator before any
of these runs, and the long runs cover each sign pair of the offsets twice. The offsets at 40 dB
lie at least 0.1 carrier from a half, so the expected ``INT_OFFSET`` is the nearest integer
whatever the acquisition's small fractional error. The builds list runs in the 2K and the 4K build
of ``make test-top-builds``.

Six more runs were not drawn but chosen because they failed. A sweep of 112 runs of these two
cases, made outside the suite on an earlier acquisition unit (commit 4c8f795), found the failures
below, and each run keeps one of them as a regression run. Each is the quick run of its case with
the sweep's seed, offset, start and data, and has the checks of that case. The runs named ``b_``
failed in the 2K build, the others in the default build. Every one of them fails in the same way
when the earlier acquisition unit is put back under the present harness.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - run
     - list
     - failure on the earlier acquisition unit
   * - ``t2k_acq_rural_40db_r1518``
     - long
     - ``ACQ_RESULT`` read GI 1/16, ``SEARCH_FAIL`` at every pair and a second ``ACQ_DONE``
   * - ``t2k_acq_rural_40db_r1520``
     - long
     - ``ACQ_DONE`` read 10.77 symbols after the ``RUN`` write
   * - ``b_acq_rural_40db_r2512``, ``b_acq_rural_40db_r2524``, ``b_acq_rural_40db_r2531``
     - builds
     - ``ACQ_RESULT`` read GI 1/16, then ``SEARCH_FAIL``
   * - ``b_acq_rural_cold_p20_p50_r2000``
     - builds
     - TPS lock 84.5 symbols after acquisition (67.6 on the current design)

The same sweep saw the window move twice in opposite directions one symbol apart after two cold
starts at 40 dB (+17 then -6 samples, and +11 then -6). The harness already fails such a run:
on a static channel with no sampling offset, once fine timing's first placement (its first moves,
all in one direction) is done, no move may go back within 8 symbols of a move the other way
(``window stability`` in ``dv/model/check_tracking.py``). Those two runs are not in the lists,
because the sweep kept only their seeds and not their offsets, starts and data.

On the present design (``make test-top-long`` and ``make test-top-builds``, these runs alone)
every regression run reads 2K at GI 1/32 with one ``ACQ_DONE`` at most 4.9 symbols after the
``RUN`` write and no ``SEARCH_FAIL``. ``b_acq_rural_cold_p20_p50_r2000``, whose acquisition
completes in the guard of s1, locks TPS 67.6 symbol periods after it in the 2K build, on the
whole first frame (TPS chapter, Fast decode).
``t2k_acq_rural_40db_r1518`` fails its MER check, as listed in the known issues.

Quick and long lists
--------------------

``make test`` runs the quick top-level list and ``make test-top-long`` the long one. We chose the
quick list so that every mode at every guard, every event and error path and every reset case is
reached by one run at least, and each stated target is measured once. Every run passes through
every unit. The long list holds the rest: the sweeps of the cold-start and warm-wake targets, the
accuracy cases with a window move in 8K, runs of 100 symbols and more, and second runs of paths
that the quick list already takes. No run is dropped, and a run keeps its known-issue key in
either list. A run's ``known_check`` names the checks its known issue covers (the text before the
colon of each failure line), and a run that fails any other check fails the list. ``make
coverage`` runs both.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - quick runs
   * - 2K at every guard, the first symbol at each scattered-pilot phase
     - ``t2k_cold_g32_sp0``, ``t2k_cold_g16_sp1``, ``t2k_cold_g8_sp2``, ``t2k_cold_g4_sp3``
   * - 4K at every guard
     - ``t4k_cold_g32_sp0``, ``t4k_cold_g16_sp1``, ``t4k_cold_g8_sp2``, ``t4k_cold_g4_sp3``
   * - 8K at every guard, the FFT duty at GI 1/32
     - ``t8k_cold_g16_sp1``, ``t8k_cold_g8_sp2``, ``t8k_cold_g4_sp3``, ``t8k_g32_ra_short``
   * - MER on the rural and the urban profile
     - ``t2k_g4_ra``, ``t2k_g32_tu``
   * - an inverse-transform load below the highest address loaded so far, the one branch of the
       FFT controller that no other quick run takes
     - ``t2k_g32_ra``
   * - accuracy with a window move
     - ``acc_2k_g4_tu_move``
   * - cold-start target and TPS lock
     - ``t2k_cold_m20_m50_s3``
   * - integer search at both ends of its range
     - ``t2k_off_plus64``, ``t2k_off_minus64``
   * - sampling offset of +50 and -50 ppm, drift across a whole sample
     - ``t2k_ppm_plus50``, ``t2k_ppm_minus50``, ``t2k_drift_whole_sample``
   * - 5 MHz channel with its prefilter loaded
     - ``t2k_bw5_ra``
   * - window move, clamped move, move with three symbols in flight
     - ``t2k_window_move``, ``t2k_window_move_clamp``, ``t2k_move_in_flight``
   * - echo at 90% of the guard and an earlier placement
     - ``t2k_echo90_g32``
   * - ADC drop, output backpressure
     - ``t2k_adc_drop``, ``t2k_backpressure``
   * - hardware reset, soft reset, soft reset with the output stalled
     - ``t2k_hw_reset``, ``t2k_soft_reset``, ``t2k_soft_reset_stalled``
   * - the closing beat of a soft reset's cut and of a stop's cut counted, with ``irq``
     - ``t2k_cut_count_soft``, ``t2k_cut_count_stop_stall``
   * - acquisition failure, lock loss, TPS syndrome, TPS change
     - ``t2k_acq_fail_noise``, ``t2k_lock_loss``, ``t2k_tps_syndrome``, ``t2k_tps_change``
   * - sleep with the off-time power check and drain time-out
     - ``t2k_sleep``, ``t2k_sleep_stall``
   * - integer search failure and restart of acquisition
     - ``t2k_search_fail``
   * - integer search time on a static rural channel with a deep null
     - ``t2k_search_rural_static_40db``
   * - cold start on that channel with ``ACQ_RESULT`` read, at the cold-start conditions and at
       40 dB
     - ``t2k_acq_rural_cold_p20_p50``, ``t2k_acq_rural_40db``
   * - cold start whose acquisition completes in the guard of s1, TPS lock on the first frame
     - ``t2k_acq_rural_cold_g8_m20_p50_at_s1``
   * - gain loop through the tuner model, kept over a sleep
     - ``t2k_sleep_agc``
   * - warm wake target, warm failure
     - ``t2k_warm_p01_m2``, ``t2k_warm_stale_offset``
   * - wake cancelled by the host, late wake from the timer
     - ``t2k_wake_cancel``, ``t2k_wake_late_timer``
   * - sleep requested while the sampling loop pulls in, at 50 and 30 ppm
     - ``t2k_sleep_pull_in_p50``, ``t2k_sleep_pull_in_p30``
   * - ``CTRL`` written while asleep, cleared again or still stopped at the wake
     - ``t2k_ctrl_asleep``, ``t2k_ctrl_asleep_stop``

The second runs in the long list are ``t2k_g4_tu`` (the urban profile at GI 1/4),
``t2k_off_plus63_5`` and ``t2k_off_minus63_5``, ``t2k_echo60_g32``, ``t2k_bw5_ra_nocond``,
``t2k_tps_after_sync`` (180 symbols), ``t2k_drift_ramp_short`` (155 symbols), the warm wakes
``t2k_warm_p01_p2``, ``t2k_warm_m01_m2``, ``t2k_warm_tu32_pm2``, ``t2k_warm_m01_p2`` and
``t8k_warm_p01_p2``, the five-burst schedule ``t2k_bursts_dvbh``, ``t2k_wake_late``,
``t2k_wake_cancel_timer`` and ``t2k_sleep_before_lock``, the cut with ``tready`` low
``t2k_cut_count_soft_stall``, the pull-in sleeps ``t2k_sleep_pull_in_p50_d05``,
``t2k_sleep_pull_in_p50_d35`` and ``t2k_sleep_pull_in_p30_d30``, ``t2k_ctrl_asleep_soft_held``,
and the two-branch runs ``div_2k_cut_count_soft`` and ``div_2k_sleep_pull_in_p50``. The builds
list (``make test-top-builds``, in the 2K and 4K builds) has ``b_cut_count_soft_stall``,
``b_sleep_pull_in_p50`` and the ten ``b_acq_rural`` runs.

Cut of the stream
~~~~~~~~~~~~~~~~~

A soft reset and a stop (``CTRL`` = 0) cut the stream as the interface chapter gives it (Output
stream), and the closing beat of the cut is counted like every other. The cut runs are 2K at GI
1/32 on a flat channel at 28 dB with ``tready`` high. From ``cut_at_symbols`` on, the harness
enables only ``IRQ_ENABLE`` bit 6, clears ``IRQ_STATUS`` and ``COUNTER_6``, and reads
``IRQ_STATUS`` once. It then waits for a beat presented at least 100 carriers from either end of
its symbol and writes ``CTRL`` = ``RUN | SOFT_RESET`` (``cut`` soft) or ``CTRL`` = 0 (``cut``
stop), with ``tready`` held low for ``cut_stall`` clocks from just before the write. After
``cut_len`` clocks (3,000) it writes ``CTRL`` = ``RUN`` and the run needs acquisition within 10
symbols of that write and eight symbols after it.

================================== ============================================================
check                              rule
================================== ============================================================
beats after the write              the presented carrier, at most one more within 3 clocks of
                                   the write, then exactly one closing beat with ``truncated``
                                   and ``tlast``
after the closing beat             ``tvalid`` low until the ``CTRL`` = ``RUN`` write
``irq``                            ``IRQ_STATUS`` is read back to back from the write until
                                   bit 6 has read set twice, or until 64 clocks after the
                                   closing beat. In the clock after each read ``irq`` must equal
                                   bit 6 of that read, because ``irq`` is registered from the
                                   status and only bit 6 is enabled. Bit 6 must read set.
``COUNTER_6``                      read after the ``irq`` reads, it must equal the closing beats
                                   (1)
================================== ============================================================

=========================== ====== ====================== =====================================
test                        cut    ``tready`` low         list
=========================== ====== ====================== =====================================
t2k_cut_count_soft          soft   never                  ``make test-top``
t2k_cut_count_stop_stall    stop   5 clocks               ``make test-top``
t2k_cut_count_soft_stall    soft   260 clocks             ``make test-top-long``
div_2k_cut_count_soft       soft   never                  ``make test-top-long``, two-branch
                                                          build, both branches enabled
b_cut_count_soft_stall      soft   260 clocks             ``make test-top-builds``
=========================== ====== ====================== =====================================

The flat channel leaves the CSI without a shape to compare, so these runs check its range only
(``csi_shape_check`` 0).

CI runs ``make test COVERAGE=1`` and then ``make coverage-report``, which adds the other builds'
points. In the ``.ci/run`` of commit 8e1b419 that the README times, the suites and the quick list
gave every unit at least 94.1% of its lines (``sync_track``) and 95.7% of its branches
(``chan_est``), 98.1% and 98.3% overall, and hit all 196 cover points. On commit b6fe8f2, whose
RTL is the release RTL, the same report gave 93.7% of the lines of ``carrier_seq`` and 96.0% of
the branches of ``chan_est`` as the lowest, and its per-run data showed each unit's cover points
hit by its own suite (the window's placements by the quick runs of their row) and each top-level
point by the quick runs that its row names. The other builds' points changed no figure there, and
the same report without them (``COVERAGE_DESIGN_BUILDS=``) gave the same figures.

The whole run of ``make coverage`` on the release RTL (commit 797ea46), with the suites, both
top-level lists and the other builds' points, gave the same lowest units, 98.2% and 98.5%
overall, and hit all 196 cover points. It took 2,827 s on four jobs while the synthesis and
netlist runs shared the machine, and it has not been run on later RTL. Its higher overall figures come from a few line and branch points
that only the long list reaches, and no unit needs them for its 90%.

Two-branch build
----------------

The two-branch tests run on a second harness build, made from ``rtl/msh_ofdm_rx_two.f`` with
``MSH_ANTENNAS=2`` on the harness compile, which streams branch 1 on ``adc1_i`` and ``adc1_q``
from its own tuner word ``tuner1_gain`` exactly as branch 0 is streamed. A test names its build
with ``"build": "two"``, and ``run_top.py`` makes each build only when a test of the list needs
it. The reference is the model's combiner over the branches that the test enables, and the MER
rule is the release one. Every two-branch run reads ``BRANCHa_STATUS``, ``BRANCHa_LEVEL``,
``BRANCHa_NOISE`` and ``BRANCHa_PILOT`` at each poll, checks the ``GAIN`` field of each enabled
branch against its tuner word, and checks each tuner enable against ``BRANCH_ENABLE`` once
symbols flow.

An equality test runs twice on the same stimulus. The two-branch build gets the enabled branch's
stream on that branch's ports and the other branch's own stream beside it, and the one-branch
build gets the enabled stream on ``adc_i`` and ``adc_q``. Both harnesses make the same APB
transfers (the one-branch build writes ``BRANCH_ENABLE`` = 1, which changes nothing there), and
the two ``beats.bin`` files and status logs must be equal record for record, clock stamps
included.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - case
     - bound
     - runs
   * - accuracy, both profiles, 2K and 8K, GI 1/4 and 1/32, a window move mid-run
     - MER within 0.5 dB of the model's combiner at 25 dB
     - ``div_acc_*_move`` (eight, long)
   * - combining gain (urban, 25 dB on both)
     - the model's combined MER and the design's at least 2 dB above the model's better branch
       alone
     - ``div_2k_combining_gain`` (long)
   * - one branch enabled (mask 1 or 2), 2K and 8K, with a ``tready`` pattern that truncates
     - output and status equal to the one-branch build's, clock for clock
     - ``div_2k_equal_b1_stall`` (quick), ``div_2k_equal_b0``, ``div_2k_equal_b1``,
       ``div_2k_equal_b0_stall``, ``div_8k_equal_b0``, ``div_8k_equal_b1``,
       ``div_8k_equal_b0_stall``, ``div_8k_equal_b1_stall`` (long)
   * - cold start, rural, 15 dB on each branch, 20.3 carriers, 50 ppm
     - acquisition within 10 symbols, TPS lock within 84 symbols after it
     - ``div_2k_cold_s0`` to ``s2``, ``div_8k_cold_s0`` and ``s1`` (long)
   * - branch 1 noise only at the AGC's level, and branch 1 10 dB below branch 0
     - the cold-start target at 15 dB, MER within 0.5 dB of the model at 25 dB
     - ``div_2k_dead_mer`` (quick), ``div_2k_dead_cold``, ``div_2k_weak_cold``,
       ``div_2k_weak_mer`` (long)
   * - branch 1 stuck at one ADC code, and at about 1 LSB of noise, branch 0 at 25 dB
     - MER within 0.5 dB, and no symbol with more carriers at CSI 0 than the model's power puts
       below one CSI step plus 1% of the carriers
     - ``div_2k_stuck_code`` (quick), ``div_2k_lsb_noise`` (long)
   * - cold start at 50 ppm with branch 1 10 dB weaker
     - the first three values of ``w1 / w0`` from ``BRANCHa_STATUS.WEIGHT`` within 0.5 dB of the
       model's
     - ``div_2k_weights_cold`` (long)
   * - branch 1 12 dB lower at the ADC, AGC on
     - each tuner word within 12 words of the word that meets ``AGC_TARGET`` for its own stream,
       and over the last third of the run no further from its last value than the model's AGC
       loop moves at the same reads
     - ``div_2k_levels_agc`` (long)
   * - soft reset and lock loss in mid-traffic
     - the release checks of ``t2k_soft_reset`` and ``t2k_lock_loss``
     - ``div_2k_soft_reset``, ``div_2k_lock_loss`` (long)
   * - echo at 90% of the guard at GI 1/32
     - the window stays in the ISI-free region once locked
     - ``div_2k_echo90_g32`` (long)
   * - branch registers after reset
     - reset values, and ``pslverr`` on ``BRANCH_ENABLE`` of 0, ``DIVERSITY.SETTLE`` of 0 and a
       write to a branch status register (in the one-branch build, on ``BRANCH_ENABLE`` of 2 and
       any access to ``DIVERSITY``)
     - ``div_2k_stuck_code`` (quick), ``t2k_branch_registers`` (one-branch build, long)

The 0.5 dB tolerance on ``w1 / w0`` is the specification's. The 12-word bound on the settled
word is the test's own. The expected word is computed from the stream's mean power, the tuner
law and the ADC scale, never from the design.

The reference of a two-branch run is formed twice. Before the run it counts the first tracked
walk from the stream's second window, and after the run ``run_top.py`` forms it again from two
clocks of the run itself (``stimulus.rereference``), before any check reads it. The
specification makes the first measured symbol A+3, where A is the first window after
acquisition completes, and it does not fix when a cold acquisition completes (that depends on
the threshold crossings of the signal), so the model takes that clock from the run: the last
``STATUS`` poll before ``ACQUIRED`` shows. The polls are 4,096 clocks apart, so a window that
starts between that poll and the real completion would be taken one symbol early. In AGC tests
each branch is quantized at the word sequence of the Front end chapter's loop
(``dv/model/agc.py``), run on the stream as the harness feeds it, and aligned on the first word
change the harness logs, which fixes where the first block ends. Only these clocks come from the
run. Every expected value (weights, combined carriers, tuner words and their wander) comes from
the model. The noise and pilot sums are formed from the 8+8-bit search store values, rounded
half up and saturated at the store's scale of the Tracking chapter (ADC code to 14-bit full
scale, the unscaled transform, the sequencer's and the store's shifts; the resampler's gain is
taken as one).
The model's self-checks run every check of this table on the model's own output and show that each
one fails a planted fault (``dv/model/check_branches.py``).

Every run of this table was made on the two-branch design, commit 4988236 for the long list, and
every one passes but ``div_2k_weights_cold``, whose first ``w1 / w0`` reads 0.1532 against the
model's 0.1259 (0.85 dB apart, the next two within 0.15 dB), listed in the known issues. The
figures are in ``README.rst`` (Two-branch build). The three quick runs add one harness build of
the two-branch design and the one-branch twins of the equality run to ``make test``.
