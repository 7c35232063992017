Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan and who worked concrete cases through it by hand. A second review later added four
cases. Each finding of these two changed the plan, and the last column names the test or run that
covers it now. A third review read the control RTL of nine units against the specification before
the release (not every datapath file, and not the FFT, front end or channel estimator), and its
findings changed the RTL and the specification. The two-antenna diversity added after release
1.0 had a review of its own before any design work, and its findings changed the plan and the
specification. That build is now built. Its top-level results are in the Coverage plan
(Two-branch build), and its unit results in the units' chapters.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Scattered pilots sit at k = 3(l mod 4) + 12p, but nothing tied the symbol count to the
       transmitted frame, so a cold start could flag data carriers as pilots. After sleep the
       phase was lost again.
     - serious
     - Twelve accumulators of carrier power by bin modulo 12 give l mod 4 once the integer
       offset is known. The symbol count runs modulo 272 and is never relabelled, so it survives
       sleep in the wake timer.
     - ``test-track``: pilot phase found for all four phases; ``test-top``: cold starts at each of
       the four phases with pilot flags checked beat by beat. Warm wake: ``test-power-ctrl``
       (keeper count and boundary after 13 to 290 symbols off, across the 272 wrap),
       ``t2k_warm_p01_m2`` in ``test-top``, and ``t2k_warm_p01_p2``, ``t2k_warm_m01_m2``,
       ``t2k_warm_m01_p2``, ``t8k_warm_p01_p2`` and ``t2k_bursts_dvbh`` in ``test-top-long``
       (off-times of 9.4 to 25.1 symbols, pilot flags and tags checked, count continued across
       the sleep).
   * - R2
     - One pilot-store slot holds pilots of four different symbols. Rotating a whole slot by one
       window difference after a move rotates half of them wrongly, by up to 2.6 rad in 8K.
     - serious
     - Each stored value is rotated by its own source symbol's window difference, from the
       window positions of the last eight symbols.
     - ``test-chan-est``: moves of both signs, three in a row with the ring full; stored against
       current pilot phase within 0.013 rad for every grid class. A per-slot rotation planted in
       a copy of an earlier build failed by up to 3.14 rad, in a run outside the suite.
   * - R3
     - Fine timing acted twice on every error, because the CIR of the next symbol still saw the
       old window. The window cycled and left a 16-sample ISI-free region with an echo at 240 of
       256 samples.
     - serious
     - The CIR carries its reference window position, and a request subtracts every move taken
       or pending since then.
     - ``test-fine-timing``: a timing step gives exactly one move of its size; an echo at 60 of
       64 (2K) and 240 of 256 (8K) samples at GI 1/32 stays ISI-free. ``t2k_move_in_flight``
       in ``test-top`` and ``t2k_echo60_g32`` in ``test-top-long`` (the window never leaves the
       ISI-free region once inside it).
   * - R4
     - At sleep entry the delay ring held three symbols whose interpolation needed pilots that
       would never come, so the carrier group either never went idle or was gated with data in
       it. A stalled downstream also hung the entry.
     - serious
     - Reception goes on three symbols after the request, then the ring and pilot store are
       invalidated and counted, the output drains with a time limit, and a wake before the end
       of entry cancels it.
     - ``test-power-ctrl`` and ``formal-power-ctrl`` (no group gated while its idle flag is low);
       ``test-top``: ``t2k_sleep`` (every symbol before the request delivered or closed) and
       ``t2k_sleep_stall`` (drain time limit with tready low).
   * - R5
     - The warm check measures the fractional offset only within half a carrier, so a tuner
       drift of 0.8 carrier reads as -0.2 and the warm path runs one bin off.
     - serious
     - The search datapath verifies the retained offset with candidates m-1, m and m+1 on two
       symbols, and anything but m falls back to a cold start. The warm check itself only
       confirms signal, mode, guard and a timing inside the gate of the retained channel
       profile, and the window comes from the keeper whatever the check measures.
     - ``t2k_warm_stale_offset`` in ``test-top`` (a whole carrier of drift during sleep: one
       ``WARM_FAIL``, acquisition from scratch, no beat of the failed warm path sent);
       ``stale_plus`` and ``stale_minus`` in ``test-track``.
   * - R6
     - A full output FIFO dropped the beat with tlast, so two symbols ran together downstream. A
       soft reset dropped tvalid while tready was low.
     - serious
     - One FIFO entry is reserved for a closing beat with tlast and the truncated flag. The
       output stage finishes its beat and closes the symbol before holding tvalid low.
     - ``test-chan-est``: backpressure with truncation and framing checks, and a soft reset
       with tvalid high and tready low. ``test-top``: ``t2k_backpressure``,
       ``t2k_soft_reset`` and ``t2k_soft_reset_stalled``, with AXI4-Stream checks on every beat.
       ``formal-equalizer``: the reserved entry and the closing before the hold, proven.
   * - R7
     - The fast TPS decode mixed bits of two frames for starts at s23 to s67, and the worst start
       needed 84 symbols of data, so lock fell at 84.4 to 84.5 symbols.
     - serious
     - One-frame assembly with the parity recomputed, the boundary bit discarded, and the decode
       starting from the search store at A+1.
     - ``test-tps``: all 68 start positions bit-exact, latest lock 81.98 symbols with the seed
       (83.64 without it); start one symbol after the sync word. ``test-top-long``:
       ``t2k_tps_after_sync`` (acquisition in the symbol after the sync word, lock 69.3 symbols
       after acquisition, with the tracking unit's seed from the search store) and the
       cold-start sweep over six or seven seeds per mode. With A at s1 the first bit is s2 and the
       first sync word is incomplete, so the decoder also locks on the whole first frame (row E6),
       67.6 symbol periods after acquisition complete in ``b_acq_rural_cold_p20_p50_r2000``.
   * - R8
     - Guard detection from peak spacing misread GI 1/4 in 8K in a quarter of cases, because the
       flat top of a short-window correlator is 1,793 positions wide.
     - serious
     - Four moving sums matched to N/32, N/16, N/8 and N/4 from one product delay; the best
       normalized peak decides.
     - ``test-acq``: every cold case within 10 symbols, at most 9.53 (the 4K GI 1/16 echo at
       90% of the guard, Known issues). ``test-acq-sweep``: every mode and guard
       detected (not run on the release RTL). ``test-top`` and ``test-top-long``: cold starts at
       every mode and guard, acquisition in 4.2 to 5.8 symbols in the ``test-top-long`` run of
       the release RTL.
   * - R9
     - The equalizer tagged each symbol with the tags of the symbol three later.
     - minor
     - Each delay-ring slot keeps its symbol's tags.
     - ``test-chan-est`` checks the tags of every output symbol, and the top-level harness checks
       the tags of every beat in every ``test-top`` run.
   * - R10
     - A decimate-by-2 prefilter left the cubic interpolator almost no oversampling in 5 to 7
       MHz channels.
     - serious
     - The prefilter runs at the ADC rate without decimation.
     - ``test-frontend``: all four bandwidths within 70 dB of the float model, and the noise
       folded onto the band per bandwidth (``rsmp_alias8`` to ``rsmp_alias5``). Top level:
       ``t2k_bw5_ra`` (``test-top``), ``t2k_bw6_ra`` and ``t2k_bw7_ra`` (``test-top-long``), 2K
       rural at 25 dB with the bandwidth's prefilter set loaded, each within 0.5 dB of the model.
   * - R11
     - The integer search skipped symbol A and finished 3.6 symbols after it.
     - minor
     - The search uses A and A+1.
     - ``test-track``: the 8K search ends at A + 2.58 symbols (computed from the measured scan).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Copying s40 to s47 from the previous frame reports the wrong cell_id byte in every frame,
       and the recomputed parity hides it. The field-change event then fires every frame.
     - serious
     - s40 to s47 are taken whole from one frame, and the word gets that frame's number and sync
       word. Field changes in these bits are compared only with the last frame of the same
       parity.
     - ``test-tps``: cell_id 0x12A5 gives 0x12 in frame 1 and 0xA5 in frame 2, with no change
       events.
   * - S2
     - A phase correction 2 pi m Ng l / N taken from the symbol count jumps by half a turn when
       the count wraps at 272 (GI 1/32, m = 21).
     - serious
     - The correction is accumulated modulo one turn at every symbol in its own register, and
       the pilot class comes from the count, which is continuous modulo 8.
     - ``test-track``: m = 21 at GI 1/32 across the wrap, including a dropped count.
   * - S3
     - On a sleep drain timeout, dropping the FIFO withdrew a waiting beat or left its symbol
       open.
     - serious
     - On timeout the presented beat is kept, the entries behind it are dropped, and a truncated
       closing beat is added if the symbol is open; the group is gated only after both are
       accepted.
     - ``test-power-ctrl``, the equalizer's ``flush`` case in ``test-chan-est``, and
       ``t2k_sleep_stall`` in ``test-top``.
   * - S4
     - A wake that cancels sleep entry after the window has stopped leaves the window counter
       behind while status shows lock.
     - serious
     - Cancellation is allowed only until the window stops; after that the entry finishes and
       the warm path starts at once, with symbol phase and count kept running and the window
       placed on the keeper's grid.
     - ``test-power-ctrl`` (``wake_after_stop``, and late wakes in ``random``); the late case
       and its edge (``convert_late``, ``convert_edge``) in ``test-track``;
       ``t2k_wake_late_timer`` and ``t2k_wake_late`` (wake time or wake request just after the
       window stops: the entry finishes, warm wake with the count kept running), and
       ``t2k_wake_cancel`` and ``t2k_wake_cancel_timer`` (wake before the stop cancels), the
       first of each pair in ``test-top`` and the second in ``test-top-long``.

Review of the RTL
-----------------

The reviewers read the RTL and the unit's chapter, worked each case cycle by cycle and showed most
of them in a unit simulation. Faults of wording, style and single figures were fixed in place and
are not listed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run that covers it
   * - C1
     - A flush in the clock after a symbol's last carrier went in: the closing beat leaves, then
       the symbol's tail with a second ``tlast``. The output stage dropped writes outside its run
       state without telling the framer.
     - serious
     - The output stage reports a cut and every refused write, and the framer drops the rest of
       the open symbol up to the next start, counted once.
     - ``flush_tail`` and ``random`` in ``test-chan-est``; ``a_cut_rest_dropped`` in
       ``formal-equalizer``.
   * - C2
     - A soft reset that ends while the presented beat waits for ``tready``: the next symbol
       leaves from its middle with ``tlast`` and no truncated flag.
     - serious
     - As C1.
     - ``soft_release`` in ``test-chan-est``; the checker's framing assertions.
   * - C3
     - ``eq_pwr_busy`` high while the output stage holds, so a sleep request while the receiver is
       stopped never finishes its drain.
     - serious
     - ``eq_pwr_busy`` means FIFO, queue or open symbol, not the hold.
     - ``busy_hold`` in ``test-chan-est``.
   * - C4
     - A TPS setting whose bits form a sync word elsewhere in the frame (0.36% of random
       settings): a false lock that the false word renews every fourth frame, so it never
       ends.
     - serious
     - A lock is checked on the frame before it when that frame is held, and is otherwise
       provisional until the first codeword of its framing (TPS decoder, False sync words).
     - ``false_sync``, ``false_sync_held`` and ``false_sweep_*`` in ``test-tps``.
   * - C5
     - A TPS restart inside a tracked symbol left an old product in the first sum.
     - minor
     - The restart clears the rotator's valids.
     - ``restart_inside`` in ``test-tps``; ``a_restart_flushes``.
   * - C6
     - TPS lock outlived a tracking lock loss.
     - minor
     - A lost lock restarts the decoder.
     - ``lock_loss`` in ``test-tps``.
   * - C7
     - ``LOCK_LOSS_COUNT`` lowered below the run of low symbols already counted: no lock loss
       ever, so a lost signal hangs in TRACK without TPS lock.
     - serious
     - The loss fires when the run reaches or passes the count.
     - count case of ``test-track``.
   * - C8
     - A carrier stream of zeros read as locked (the low test ``2|S| < P`` is false at 0).
     - serious
     - A symbol is low when ``2|S| <= P``.
     - zero case of ``test-track``.
   * - C9
     - A search or verification result taken in the clock of the eighth boundary: TRACK with a
       failure event, a TPS start and the window stopped.
     - serious
     - One branch is taken and every output follows it (Tracking, Search).
     - race cases of ``test-track``, ``verify_race`` and ``verify_race_early``.
   * - C10
     - A warm check that passes in the clock in which its watchdog expires falls back to a cold
       start.
     - minor
     - The answer is taken, as in acquisition.
     - ``warm_at_watchdog`` in ``test-track``.
   * - C11
     - An acquisition timeout tick while a final result is being formed reports a failure.
     - minor
     - A final result wins over the timeout.
     - ``quality_tick_2k`` in ``test-acq``; ``a_final_no_fail``.
   * - C12
     - Fine timing's enable rising during a decision, or the first boundary in the clock of
       ``scan_valid``, gave a move from a stale reference.
     - minor
     - Either makes the decision stale.
     - ``race_*`` cases in ``test-fine-timing``.
   * - C13
     - A per-mode carrier count above 27/32 of that mode's FFT size (or 0) was accepted.
     - minor
     - The write is refused with ``PSLVERR``.
     - ``carriers`` in ``test-regfile``.

Review of the two-antenna diversity
-----------------------------------

One reviewer who had no part in the plan read the requirements and the whole plan and worked cases
through its diversity section by hand. Each finding changed the plan, and the Interface chapter's
Two-branch build and the units' sections hold the fixes. Rows D9 and D10 were found by reasoning
while this specification was written, and were fixed in it. Rows D11 and D12 come from a later
reading of the whole two-branch specification, worked by hand. The last column names the tests
that exist for each case, top-level runs of ``dv/top/top_tests.json`` (build ``two``) and unit
targets, and says plainly where the case is not yet written. Top-level results are in the Coverage
plan (Two-branch build), and unit results in each unit's chapter.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run that covers it
   * - D1
     - Branch 1 enabled at a boundary in 8K at GI 1/32 with a settle of 4 symbols: its first
       two-sided delayed symbol is estimated from pilots taken while its AGC still moved, and
       with no noise average it becomes the weight reference, so branch 0's weight is near zero
       and the symbol leaves valid from branch 1's unsettled data. Disabled and enabled again one
       symbol later, its stale pilot store reads as two-sided at once and a delayed symbol is
       combined with carriers three symbols older.
     - serious
     - On enable the branch's pilot store, data-delay slots and noise average are emptied and
       nothing is stored until the settle time ends. Its term is valid only in symbols captured
       after that, with a two-sided estimate from pilots captured after it and a weight from a
       full noise average, and its weight is zero until then.
     - The top-level join in 2K and 8K and the disable and enable one symbol later are not yet
       written. At unit level the join rules and an enable with its settle time run in
       ``test-track-branch``, and the drop of an instance's ring and pilot store in
       ``branch_drop`` of ``test-chan-est``, written, results in their chapters.
   * - D2
     - Mask 10: branch 0's logic sat in the release groups with the NCO, the resampler timing,
       the window and the carrier side, so gating branch 0 stopped the window, no boundary came
       again, no later write could take effect and the status stayed locked.
     - serious
     - Each branch, branch 0 included, has its own front-end, FFT-lane and estimator groups.
       Shared logic sits in groups that only sleep turns off.
     - The top-level run with mask 10 mid-run is not yet written. ``branches`` of
       ``test-power-ctrl`` disables branch 0 alone and checks that the shared groups stay on and
       the window gives its boundaries, written, results in the Power controller chapter.
   * - D3
     - A swap from 01 to 10, or from 11 to 10 while branch 1 still settles: at the boundary no
       branch is in service, the combiner's denominator is zero, the symbols in flight are
       garbage or lost and the loops get no products for the settle time, which can lose the
       lock.
     - serious
     - A branch in service leaves only at a boundary where another branch is in service and its
       term is valid in the three symbols held in the data delay. Until then its disable is
       pending and shown in the status.
     - The top-level swaps are not yet written. The swaps 11 to 10 and 11 to 01 with the disable
       pending run against the model's branch rules in ``test-track-branch``, and the
       ``DISABLE_PENDING`` field in the branch test of ``test-regfile``, written, results in the
       Tracking and Registers chapters.
   * - D4
     - Tuner 1 unpowered or its ADC stuck: its noise of zero (or of about one LSB) becomes the
       least noise, branch 0's weight rounds to zero, and every carrier is 0/0 with a CSI of 0
       while the lock holds, so garbage leaves marked valid.
     - serious
     - Each branch's pilot power over its noise power is compared with a programmed floor. A
       branch below it gets weight zero and is never the reference, which also fails a noise and
       a pilot power of zero. With no branch qualified the previous weights are kept.
     - ``div_2k_stuck_code`` (quick) and ``div_2k_lsb_noise`` (long), written, results in the
       Coverage plan.
   * - D5
     - ``BRANCH_ENABLE`` written during sleep took effect at once: 11 clocked branch 1's groups
       through the off-time, and 10 kept tuner 0 off at the wake, so the warm check correlated a
       silent branch and the wake went cold, past 8 symbols.
     - serious
     - A mask written between the sleep request and the wake waits in the staging copy and is
       applied at the first boundary after the warm check, under the join and leave rules.
     - The top-level sleep with a mask write is not yet written. The staging of the mask (applied
       only at a boundary or an attempt start) is checked by the branch test of
       ``test-regfile``, and the branch groups and tuners through sleep by ``branch_sleep`` of
       ``test-power-ctrl``, written, results in their chapters.
   * - D6
     - The noise estimate removed only the common phase, so at 50 ppm before the sampling loop
       settles (0.42 samples a symbol in 8K at GI 1/32) it read about 0.37 of the signal power
       as noise.
     - minor
     - The measured phase slope is removed as well. Doppler still raises the estimate, equally in
       the design and the model.
     - ``div_2k_weights_cold`` (long), written, results in the Coverage plan.
   * - D7
     - The warm check summed every branch in service at the sleep entry, so a branch that died
       during the off-time halved the normalized peak and sent the wake cold.
     - minor
     - Each branch is qualified by its own peak in the warm check's gate, and only the qualified
       branches are summed.
     - The top-level warm wake is not yet written, and the tracking unit's two-branch warm path
       has no unit test. The warm check's per-branch qualification runs in
       ``two_warm_dead_2k`` and ``two_warm_both_2k`` of ``test-acq``, written, results in the
       Acquisition chapter.
   * - D8
     - The combiner's extra stages delayed every beat by a clock in the two-branch build, so under
       the same ``tready`` pattern truncations and the drain time-out fell on other beats than in
       the one-branch build.
     - minor
     - The combiner, and fine timing's weighting, have the same depth in both builds (no stage
       added in either, rows D11 and D12).
     - ``div_2k_equal_b1_stall`` (quick), ``div_2k_equal_b0_stall``, ``div_8k_equal_b0_stall``
       and ``div_8k_equal_b1_stall`` (long) for backpressure that truncates, written, results in
       the Coverage plan. The sleep whose drain times out is not yet written.
   * - D9
     - Branch 1 noise only at the AGC's level and in the measurements: its noise doubles the pilot
       power of the low test while it adds nothing to the correlation, so twice the sum's
       magnitude meets the power and every symbol reads low. The lock is lost after
       ``LOCK_LOSS_COUNT`` symbols and every restart with branch 1 enabled loses it again.
     - serious
     - A branch is in the measurements only while its last full average is qualified, or, before
       its first average, when it took part in acquisition. A branch without a signal takes no
       part in acquisition.
     - ``div_2k_dead_cold`` (long, 130 symbols) and ``div_2k_dead_mer`` (quick), written,
       results in the Coverage plan. The mid-run join of a dead branch and a
       run of 200 symbols are not yet written. At unit level ``test-track-sync-two`` and
       ``test-track-branch`` check a noise-only branch against the model.
   * - D10
     - The same dead branch at a cold start had weight one before the first estimate, so the
       outputs before the first full average were combined with channel estimates made from
       noise, at about 0 dB of MER, and left valid.
     - serious
     - Before the first average only the branches that took part in acquisition have weight
       one, and the others have weight zero.
     - ``div_2k_dead_cold`` (long), written, results in the Coverage plan.
   * - D11
     - The fix of D8 gave both builds two weight stages after the equalizer's products. In the
       one-branch build the latency from ``ce_eq_valid`` to ``m_axis_tvalid`` is then 20 clocks
       against the 18 of the release Latencies table, and under one stimulus and ``tready``
       pattern every beat leaves two clocks later than in release 1.0, so the default build
       no longer keeps the release figures.
     - serious
     - The weight is applied in the estimator's estimate turn, which gives ``G_a = w_a H_a`` beside
       ``H_a``, and the equalizer's existing stages form ``Y_a G_a*`` and ``G_a H_a*`` and add
       both branches. No stage is added in either build, and the one-branch build is the release
       datapath.
     - Every ``tb_equalizer`` case of ``test-chan-est`` in both builds (18-clock latency) and
       ``combine``, and ``branch_weight`` (0.707) and ``branch_unit_weight`` (one) for ``G_a``,
       written, results in the Carrier path chapter. Both builds against each other at the top
       level in the ``div_*_equal_*`` runs, results in the Coverage plan. ``G_a`` at weights of
       0.5 and 1/32,768 is not yet written.
   * - D12
     - Fine timing's two weighting stages put the request at ``N + 33`` clocks after
       ``fft_ft_ready`` in both builds, against ``N + 31`` in the release Latency table. The
       section also put ``ft_fft_done`` at ``N + 7``, but the scan takes ``ft_fft_done`` from the
       last read as it arrives, so stages behind the squarers leave it at ``N + 5`` and a test of
       the stated figure fails.
     - minor
     - Each lane's IFFT-load words are scaled by the root of its weight at the FFT's load port, so
       the CIR carries the weight and the scan adds the aligned squares in its existing adder
       stage. Both builds keep ``N + 5`` and ``N + 31``.
     - ``latency:`` lines of ``make test-fine-timing`` in both builds, and its two-branch cases
       ``two2k_weights``, ``two2k_weak``, ``two2k_masked`` and ``two8k_weights`` against the
       model's integer rule, written, results in the Fine timing chapter.

Review of the acquisition's crossing pairs
------------------------------------------

The mode step's pair trackers and the guard vote (Acquisition chapter) were read twice by
reviewers who had not written them, working cases cycle by cycle through ``msh_acq_pair``,
``msh_acq_mode``, ``msh_acq_guard`` and their place in ``msh_acquisition``. Each fixed row but P6
and P9 has a case that failed before its fix. The pair tracker's own testbench (``test-acq-pair``,
part of ``test-acq``) checks it against a reference model written from the chapter on 127 directed,
wrap and random cases, and checkers bound into every tracker and the mode stage
(``rtl/acquisition/chk/msh_acq_pair_chk.sv``, ``msh_acq_mode_chk.sv``) state their invariants.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - P1
     - A flush or seed in the clock of a strong crossing one GI 1/4 spacing after a strong edge
       still raised the pair, so a restart could take a mode from the attempt before it.
     - serious
     - The flush or seed takes the place of its clock's entry, which opens no excursion and
       completes no pair.
     - ``pair_flush_same_clock`` (``test-acq-pair``).
   * - P2
     - An edge exactly N + 17N/64 back can no longer pair but counted as young, and displaced a
       newer weak edge, so a third crossing at one spacing found no partner.
     - minor
     - Such an edge counts as too old to pair.
     - ``pair_too_old`` (``test-acq-pair``).
   * - P3
     - A flush let two stale guard sums out of the peak tracker's product stages, and after a
       restart the first ready mode sum inside a prefix counted as a crossing.
     - serious
     - A flush clears every product stage of the peak tracker.
     - ``lost_2k`` with the checker's ``a_mode_entry_fresh``.
   * - P4
     - Mode sums still in flight when the mode was taken reached the span tracker as the N/32 sum
       of the chosen mode, so a 4K or 8K span pair read GI 1/32 (``pairs_4k_1_16``,
       ``pairs_8k_1_16``, ``cold_4k_1_16``).
     - serious
     - Each lane entry carries its stage, and the span tracker takes guard-stage sums only.
     - ``pairs_4k_1_16``, ``pairs_8k_1_16`` and the ``awgn_2k`` cases with the per-decision pair
       check, and ``a_span_entry_fresh``.
   * - P5
     - A gate that failed inside a prefix went back to the fill with the span tracker's state from
       before the gate, and the prefix's middle counted as a crossing.
     - serious
     - The span tracker follows the N/32 sum in every state of a cold attempt after the mode step.
     - ``jump_2k_1_4`` with ``a_span_rise_from_below``.
   * - P6
     - The entry to pair test to hit to state path was the unit's long path (about 2.2 ns of
       slack in a unit synthesis at the slow corner, outside the make targets).
     - minor
     - The merged hit is registered in ``msh_acq_mode``, so the sequencer takes it one clock after
       its entry, and a flush, abort or restart in that clock drops it.
     - ``synth``, ``pnr``, ``a_hit_taken`` and ``c_hit_dropped``.
   * - P7
     - Kept edges never expired by time alone, so after 2^24 samples without a crossing an old
       edge could alias to a position near a new one.
     - minor
     - An edge the stream has passed by the reach is marked aged and pairs only with a crossing
       that joins the newest edge, which is tested from that edge's position.
     - ``pair_count_wrap_strong``, ``pair_count_wrap_join``, ``pair_random_wrap_0`` and ``_1``
       (``test-acq-pair``), ``a_edge_age``.
   * - P8
     - Weak crossings in 2K at 100, 560, 2660 and 5220: 2660 follows 100 at the GI 1/4 spacing and
       560 at the GI 1/32 spacing, but an edge kept one chain guard, the newer one, so 5220 did
       not complete the GI 1/4 chain and the mode came a symbol late.
     - minor
     - Each edge keeps a mask of every guard at whose spacing it followed an earlier edge.
     - ``pair_two_guards_1_4`` and its wrap copy (``test-acq-pair``).
   * - P9
     - A clear of the peak search (at the span, the second span and the gate) dropped the entries
       in the peak tracker's product stages, so the span tracker could lose one sample's N/32 sum
       and move a crossing by a sample or miss a one-sample excursion.
     - minor
     - The stages keep their entries for the pair trackers and mark them stale, so they update
       no peak.
     - By reasoning; no result of ``test-acq`` or the rural set changed.

Review of the acquisition's echo rules and the frame-end decode
---------------------------------------------------------------

The rows E1 to E6 are faults of the acquisition and the TPS decoder found in the unit sets and at
the top level, with the change made for each. The changed RTL (``msh_acq_pair``,
``msh_acq_guard``, the gate rule of ``msh_acquisition`` and ``msh_tps_decode``) was then read
by a reviewer who had not written it, working cases cycle by cycle, which gave rows E7 to E9.
E1 to E6 and E7 have cases that failed before their fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - On the notched rural channel a weak stray excursion rises 53 to 58 samples before a
       prefix's strong one and the joined edge kept the stray's position, so the next prefix
       paired N + Ng + about N/32 later, in the GI 1/16 window of a GI 1/32 stream.
     - serious
     - A joining excursion that turns strong takes a weak newest edge over at its own crossing.
     - ``pair_takeover_*`` (``test-acq-pair``), ``rural_static40_2k_1_32_84`` (``test-acq-rural``).
   * - E2
     - An echo of 0.8 to 1.0 at 80 to 95% of the guard leaves the matched peak near
       ``(2 Ng - d) / (2 Ng)``, so the guard level failed on noise and the attempt went back to the
       mode step, past 10 symbols.
     - serious
     - The level is the larger of the matched peak and twice the peak of the sum twice as long.
     - ``test-acq-echo``, ``test-acq-echo-all``; ``a_guard_pass``.
   * - E3
     - With E2, a 2K mode taken from stray crossings on an 8K stream passed the guard level, and
       failed gates looped back to the fill (``rural_static40_8k_1_4_2`` ended in 2K GI 1/32).
     - serious
     - A second failed cold gate in a row goes back to the mode step.
     - ``rural_static40_8k_1_4_2`` (``test-acq``), ``c_measure_to_mode``.
   * - E4
     - Under such an echo the crossings wander by up to the echo delay, and the mode and span
       pairs agreed on a guard one or two steps short while the share tests were right
       (``echo_strong_2k_1_8_17``: GI 1/16 for GI 1/8).
     - serious
     - A pair at GI 1/32 or 1/16 is refused when the sum four times its guard reaches 11/16 of
       the sum twice as long. Share tests at GI 1/16 step to GI 1/8 on the same test.
     - ``test-acq-echo-all`` (no wrong guard but ``echo_strong_2k_1_16_24``, Known issues);
       ``a_vote_no_pairs``, ``a_share_spread``.
   * - E5
     - With E1, an echo at half the guard in 2K GI 1/8 moves strong crossings by 30 to 90 samples,
       so ``echo_2k_1_8_50`` takes 7.25 symbols and starts 5 samples early.
     - minor
     - None. About 2% of such streams start more than 3 samples early before and after E1.
     - ``echo_2k_1_8_50``, a listed known failure.
   * - E6
     - Acquisition complete in the guard of s1: the first bit is s2 and TPS locked 84.43 symbol
       periods later, when the next frame's sync word was complete.
     - serious
     - While searching, 66 bits after s2 to s16 of a sync word are checked as a whole codeword
       with s1 from that sync word, and a zero syndrome locks.
     - ``frame_end_*`` (``test-tps``), ``t2k_acq_rural_cold_g8_m20_p50_at_s1`` (quick),
       ``t2k_acq_rural_cold_m20_m50_at_s1`` (long), ``b_acq_rural_cold_p20_p50_r2000``.
   * - E7
     - A provisional lock lost before its first codeword check left the provisional flag set, and
       a later frame-end lock inherited it and was dropped at its first bad codeword without a
       sync loss.
     - serious
     - A frame-end lock and a sync loss clear the flag.
     - ``provisional_then_frame_end`` (``test-tps``), ``a_frame_end_lock``.
   * - E8
     - ``a_guard_pass`` compared the vote's pass, formed with the threshold of the first decide
       clock, with a threshold written in the vote clock.
     - minor
     - The check leaves out a threshold written in that clock.
     - By reasoning.
   * - E9
     - The chapter said a failed guard step returns to the mode step also with ``mode_auto``
       low, where it returns to the fill.
     - minor
     - Chapter corrected.
     - By reading.
