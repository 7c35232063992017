Carrier sequencer and tracking
==============================

The carrier sequencer (``msh_carrier_seq``) turns each FFT result bank into the carrier stream, and
the tracking unit (``msh_sync_track``) runs the receiver state machine, the integer offset search
and the two loops. Both run on the carrier-side clock and carry the ports of ``doc/units.rst``.

Carrier sequencer
-----------------

On ``fft_seq_ready`` the sequencer takes the mode, guard, search flag, offset ``m``, pilot phase,
tag and block exponent for the whole drain. A ready that arrives while a drain is still closing is
kept and started as soon as the sequencer is idle. A search walk covers ``K + 128`` bins starting
at bin ``-(K-1)/2 - 64``. A tracked walk covers ``K`` carriers starting at bin ``-(K-1)/2 + m``. The
bank address of a bin is the bin modulo ``N``, so the walk is one ascending address counter.

Group reads run two groups ahead into two flop slots. The first two groups are read in the first
two clocks of the drain, and every later group is read when the walk enters the group before it.
Data returns ``FFT_RESULT_LATENCY`` clocks after the read, long before the walk needs it, so after
its first carrier the stream never stalls and emits exactly one carrier every two clocks.
``seq_fft_done`` pulses with the last carrier taken from the slots, once the last group needed has
been read. No group outside the walk is read.

Each carrier then goes through these steps.

1. The block exponent ``e`` is removed: the value is ``D * 2^(e - s)`` with
   ``s = floor(log2(N) / 2) + 14 - CE_W``. A right shift rounds half up (add half an LSB, shift
   arithmetically), and the result saturates to ``CE_W`` bits. Because ``e`` is never negative,
   the right shift is at most ``s`` of 8K, which is 10 at ``CE_W`` 10, 8 at 12 and 6 at 14. That
   is short of a shift of 17, past which every value would round to zero, so no build needs a
   clamp there, and the checker asserts the range. A left shift stops at ``CE_W`` bits, past which
   every nonzero value saturates, because the 5-bit exponent can exceed the 19 that the FFT gives.
2. In a tracked walk the carrier is multiplied by ``e^{-j 2 pi p / 32}``, a coefficient in Q1.14
   from a 32-entry table (1.0 is exact), with ``msh_cmul`` rounding half up and saturating to
   ``CE_W``. A search walk passes the same multiplier with ``p = 0``.
3. Flags are set in tracked walks only. ``scattered`` is ``k mod 12 == 3 ((count + pilot_phase)
   mod 4)`` with ``k mod 12`` a wrapping counter. ``continual`` and ``tps`` compare ``k`` against
   the head of a four-entry queue that prefetches the ascending map list from ``base`` for ``len``
   entries. ``first`` and ``last`` mark the ends of the walk. ``prbs`` is ``state[0]`` of a 16-bit
   Fibonacci register seeded with ``cfg.prbs_seed`` at every symbol and stepped once per carrier as
   ``state = {^(state & cfg.prbs_poly), state[15:1]}``.

The phase ``p`` is the per-symbol phase of the integer offset, ``m Ng / N`` turns per symbol, which
is a whole number of 1/32 turns for every guard. It lives in a 5-bit register that is never derived
from the count itself. At each tracked drain it steps by ``m * d * 32 Ng / N`` modulo 32, where
``d`` is the count difference to the previous drain taken modulo 272 (1 normally, 2 after a
dropped symbol). It restarts at 0 on the first tracked drain after a search walk, after a change of
``m`` and after reset. The count wrap at 272 and any later relabelling therefore never move the
phase. For example, with GI 1/32 and ``m = 21`` the phase steps by 21/32 turn from count 271 to
count 0, exactly as between any other neighbours, where a phase computed as ``m * count / 32`` would
jump by half a turn.

The tag is the FFT tag with ``frame_known``, ``sym_in_frame`` and ``frame`` filled in from
``tps_seq_frame_valid`` and the superframe position ``(count + tps_seq_frame_offset) mod 272``,
reduced by compare and subtract.

===================================== =============================================
event                                 clocks after ``fft_seq_ready``
===================================== =============================================
first ``seq_fft_rd``                  3
``seq_all_sym_start``                 3
first carrier on ``seq_all_valid``    12
``seq_fft_done``                      ``2 W + 5`` for a walk of ``W`` carriers
``seq_all_sym_end``                   ``2 W + 12``
===================================== =============================================

Tracking
--------

The receiver state follows the cold path after a reset or a start, and the warm path when
``pwr_track_warm_start`` comes in the first clock out of reset (see Warm path below). The state
machine, its watchdog and the lock-loss and warm-path decisions are in ``msh_sync_track_state``,
and the output registers (window, FFT and fine-timing enables, loop words, status) are in
``msh_sync_track_outputs``.

========== ======================================================= ===========================
state      what happens                                            leaves on
========== ======================================================= ===========================
IDLE       window stopped, search walks, loops at rest             ``cfg.run`` high, or the
                                                                   warm start
ACQUIRE    ``track_acq_start`` pulse, NCO word 0                   acquisition done
SET        window loaded Ng/8 before ``symbol_start``, NCO         first ``win_all_boundary``
           set from the fractional offset, mode and guard out to
           every unit
SEARCH     integer offset and pilot phase search on A and A+1      search success
WARM_CHECK retained state restored, window loaded for W+2, warm    check passed, or fallback
           check of W+1 requested
VERIFY     retained offset verified on the tracked walks W+2 and   ``m`` found, or fallback
           W+3
TRACK      tracked walks, carrier and sampling loops               loss of lock
========== ======================================================= ===========================

The first window starts Ng/8 samples before the acquisition's ``symbol_start``. The cyclic-prefix
peak marks the energy centre of the guard, which is later than the first path when echoes trail it,
and a window placed there takes intersymbol interference from the next symbol into the search pair
and the first equalized symbols. Fine timing then places the window from the CIR.

The FFT's enable ``track_fft_enable`` is the window's enable ORed with its value one clock
earlier. The window's last fill write reaches the FFT two clocks after the window's enable drops,
so the FFT must keep its banks one clock longer than the window runs. Fine timing's enable
``track_ft_enable`` is high from the clock after the unit enters TRACK to the clock after it
leaves, so fine timing requests moves only while the loops track.

An acquisition failure (``acq_track_fail``) restarts acquisition at once. If acquisition answers
neither done nor fail within ``2^WATCHDOG_LOG2`` clocks (parameter, default 22, about 71 symbols
in 8K), the unit pulses ``track_acq_abort`` and starts again. An answer in the clock in which the
watchdog expires is taken, in acquisition as in the warm check. The same watchdog returns SET to
ACQUIRE when no boundary comes. Both count as ``acq_fail`` events. A failed search retries on the
next pair of search walks. After ``cfg.search_retries`` retries the next failure restarts
acquisition. A search that sees ``SEARCH_SYMBOL_LIMIT`` (8) boundaries without a result counts as a
failure. Every failure is a ``search_fail`` event. In TRACK, a run of ``cfg.lock_loss_count``
consecutive measured symbols with a low pilot correlation, or a ``tps_track_sync_loss`` pulse, gives
a ``lock_loss`` event and a restart of acquisition. ``cfg.run`` low returns to IDLE from any state
and aborts a running acquisition.

The search datapath answers in one clock and the state machine takes the answer in the next. When
the eighth boundary comes in the clock in which an answer is taken, the answer decides alone: a
success goes to TRACK (or, in VERIFY, a pass) with no ``search_fail`` or ``warm_fail`` event, no
restart of the search, no extra ``track_tps_start`` and no change of the window enable, and a
failed answer counts once. When the eighth boundary comes before the answer is taken, including
in the clock in which the search answers, the stall decides alone. The search is cleared, the
answer is dropped, and the stall is handled as a failure (a ``search_fail`` and a new search, or
the warm path's fallback). Every output of the state machine (events, search start and clear, TPS
start, window enable) follows the branch that the state takes.

The run of low symbols is compared with ``cfg.lock_loss_count`` as "reached or passed", so a count
lowered during a fade takes effect at the next low symbol. The run saturates at 255. A count of 0
turns the loss by pilots off, and then only a TPS sync loss or ``cfg.run`` ends tracking. No event
and no ``track_tps_start`` pulses in the clock in which ``cfg.run`` falls.

Common phase step to the estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every measured symbol in TRACK whose continual-pilot sum is not low also goes to the channel
estimator: ``track_ce_phase_valid`` pulses one clock after the loop's measurement, and
``track_ce_phase_step`` holds the carrier loop's error ``e`` in turns (``PHASE_W`` bits, signed)
until the next pulse. This is the loop's residual, the common phase that the symbol gained over
the one before. ``track_ce_phase_slope`` holds the sampling loop's slope ``s`` of the same symbol
(below) with the same format and timing. The estimator turns the pilots it holds by both while the
loops settle (``carrier_path.rst``, Held pilots and the loops). A low symbol sends no pulse, so the
estimator keeps the last good step and slope.

Integer offset search
~~~~~~~~~~~~~~~~~~~~~

The search store keeps carriers as 8+8 bits, ``Y`` rounded half up after a right shift by
``CE_W - 8`` and saturated. It has two arrays of four single-port banks, interleaved by walk index
modulo 4. The first search walk A is written to the value array. During the next walk A+1 (count
one higher, same ``win_pos``, otherwise it becomes the new A) each carrier reads ``Y(A)``, writes
``Y(A+1)`` in the next clock and writes ``d = Y(A+1) Y*(A)``, rounded half up after a right shift
by 5 and saturated to 8+8 bits, to the product array. The power ``|Y(A+1)|^2`` is summed into
twelve accumulators by walk index modulo 12.

After A+1 the scan reads one continual-pilot entry ``c`` per clock through ``track_map_cp_addr``
and the four product words ``d(c + 64 + m)`` of four neighbouring candidates ``m`` from the four
banks. Each group of four candidates takes ``max(len, 4)`` clocks, and the groups run from
``-cfg.search_span`` upwards until ``+cfg.search_span`` is covered. The squared magnitude of each
candidate sum is inserted, in ascending ``m``, into a best and a runner-up (a candidate replaces the
best only when strictly larger). Beside each complex sum ``S`` every lane sums an estimate of the
magnitude of each product ``d = (x, y)`` into ``A``:

``|d| ~ max(u, u - floor(u / 8) + floor(v / 2))`` with ``u = max(|x|, |y|)`` and ``v = min(|x|, |y|)``

Before the floors the estimate lies within -3.0% and +0.8% of ``|d|``, and the insertion keeps the
``A`` of the best candidate. The search succeeds when the best is not zero and either test passes:

* ratio, ``|S_best|^2 * 256 > ratio^2 * |S_runner|^2`` with ``ratio = cfg.search_ratio`` in u4.4,
  that is when the best magnitude exceeds ``ratio`` times the runner-up,
* coherence, ``|S_best|^2 * 65536 > coherence^2 * A_best^2`` with ``coherence =
  cfg.search_coherence`` in u0.8, that is when ``|S_best| / A_best`` exceeds ``coherence / 256``.
  A coherence of 0 turns this test off.

Here ``|S|^2`` is the squared magnitude kept for the candidate. The ratio test alone refuses the
true offset on a frequency-selective channel whose continual pilots sit in the weak parts of the
band, because the true sum is weighted by ``|H|^2`` at the pilots while a data candidate's random
sum is weighted by the strong parts. The true candidate's products share one phase on any static
channel, so its coherence is near 1, and a sum of ``n`` products of random phase reads about
``1 / sqrt(n)``. In a static 2K rural channel whose power spans -33 dB to +7.5 dB across the band
the ratio was seen at 2.1 to 2.6 at the top level, below the reset 3.0, while the coherence read
0.97 to 1.0 in the unit model.

The products ``ratio^2 * runner^2`` and ``coherence^2 * A_best^2`` are each formed from four
registered products of a byte of the squared setting and a half of the squared sum, and two
registered sums (``A_best^2`` is registered in the first clock beside the squared settings), so
both tests take the same five clocks and the decision is registered in the clock after them.

The reset coherence 224 (0.875) was chosen from these figures, computed outside the suite with the
store's rounding and the estimate above:

============================================ ============ ============ ============
case                                         2K, 45       4K, 89       8K, 177
============================================ ============ ============ ============
noise only at the AGC level, false lock      < 1.1e-12    < 6.6e-28    < 2.3e-58
noise only 6 dB below it, false lock         < 1.0e-7     < 4.2e-18    < 7.5e-39
true offset, rural, 15 dB, coherence         0.968 min    not run      0.976 min
true offset, rural, 15 dB, 50 ppm, GI 1/4    0.948 min    not run      0.565 min
============================================ ============ ============ ============

The false-lock figures are Chernoff bounds over the 129 candidates and 12 to 32 phase directions,
taken with the moment-generating function of one product from 10^6 samples. The coherence figures
are the least over 150 (2K) and 60 (8K) channel draws, every one of which put the best at the true
offset and passed the ratio test as well. In 8K at 50 ppm the phase slope of the sampling offset
lowers the coherence, and the 177 pilots leave that case to the ratio test.

The pilot class of the found offset is ``r = (64 + m) mod 12``. Of the accumulators ``r``,
``r + 3``, ``r + 6`` and ``r + 9`` (modulo 12) the largest, first one on a tie, gives ``q = l mod
4`` of A+1, and ``track_seq_pilot_phase = (q - count(A+1)) mod 4``. On success the offset and
pilot phase are output and ``track_seq_search`` falls, so the next drain (A+2 in a real schedule)
is the first tracked walk.

The accumulators hold 12 entries and are written and read through a decode of their 4-bit index, so
an index of 12 to 15 (which the counters never reach) reads zero and writes nothing in the netlist
as in simulation.

TPS start and seed
~~~~~~~~~~~~~~~~~~

``track_tps_start`` pulses in the clock after a successful search, together with the new offset and
pilot phase, and the decoder restarts. Its seed follows from the search store, so that the decode
begins with the differential bit of A+1 and the first tracked symbol A+2 already has a previous
symbol. The seed walks the TPS list (``track_map_tps_addr``, the list's second read port) from
``tps_base`` for ``tps_len`` entries. For each carrier ``k`` it steps the pilot PRBS from
``cfg.prbs_seed`` up to ``k`` (one step per clock, as the sequencer does per carrier), reads
``Y(A+1)`` and ``d`` at walk index ``k + 64 + m`` and sends the carrier on the seed port with
``index = k``, ``bin = k - (K-1)/2 + m``, ``flags.tps``, ``flags.prbs`` and ``flags.last`` on the
last entry. Its value is ``Y(A+1) e^{+j 2 pi q / 32}`` scaled back to ``CE_W``, with
``q = (m << guard) mod 32`` the offset's phase step of one symbol, because the sequencer restarts
that phase at 0 on A+2. The sums of ``d`` over the list, turned by ``e^{-j 2 pi q / 32}``, give the
bit: 1 when the real part is negative. It goes out with the last carrier.

The seed sends at most one carrier every 7 clocks and stops without a last carrier when a tracked
walk starts, a restart comes or the list is not ascending within the band, so the decoder then
starts unseeded. In 2K it runs from 274 to 1,825 clocks after ``track_tps_start`` for 17 TPS
carriers up to carrier 1,702 (``make test-track``), far inside the time before A+2 drains.

Warm path
~~~~~~~~~

At a warm wake the core leaves reset with the retained state on ``pwr_track_retain`` and the
symbol keeper's position on ``pwr_track_keeper``, and ``pwr_track_warm_start`` pulses in its first
clock (clock ``t0``, two clocks after the power controller's wake clock ``w`` in the receiver).
We restore the state, predict where the next whole symbol W+1 lies in the resampler's new sample
count, place the window of W+2 on the keeper's grid, let the acquisition check W+1 and verify the
integer offset on W+2 and W+3. W+2 and W+3 are tracked walks, so they are equalized like any later
symbol.

The keeper followed the window itself through sleep, wherever fine timing had placed it, so the
window continues its grid with no figure measured before sleep. The first path then lies where
fine timing left it, moved by the drift of the off-time. Fine timing corrects that error by its
normal bounded moves once its first CIR after the wake is ready, and the channel estimator's
rotation covers those moves. Until then the window stays free of intersymbol interference only as
long as the drift stays inside the room that fine timing's placement left on either side. The
check on W+1 confirms the signal, the mode and the guard, makes sure the timing is still where an
ISI-free window can be, and measures the residual fractional offset. It never moves the window.

Restore
  Mode, guard, integer offset ``m`` and pilot phase are taken from the retained state and go out to
  the window, FFT and sequencer from ``t0 + 2``. The retained NCO word and rate correction become
  bases added to the carrier and sampling loops' outputs, and both are loaded at once
  (``track_cond_nco_load`` and ``track_rsmp_rate_load`` in ``t0 + 2``). The loops restart from zero
  on top of their bases, so they continue from the retained frequency and rate. This is how the
  loop state is retained: the NCO word and the rate correction are the loops' last outputs, with
  each integrator folded in, and no integrator is retained on its own. Only the proportional part
  of the last update goes along with the integrator, a fraction of the loop's noise. A cold
  restart clears the NCO base (acquisition runs with the NCO at 0). The rate base is kept, like the
  sampling loop's own correction, until ``cfg.run`` falls.

Keeper to sample count
  The keeper's boundary lies ``samples_to_boundary`` (``B``) elementary samples of ``4r`` clocks
  after ``w``, less the part of a sample its floor dropped (half a sample on average), and before
  sleep that boundary pulse came 3 clocks after the resampler presented the window's last sample.
  The resampler restarts with the core. It takes output ``k`` at ``k * step - 2`` input samples
  after the first ADC sample the core accepts (``a``) and presents it about 31 clocks after that
  point, so output ``k`` comes at about ``a + 23 + 4rk``. The core leaves reset in ``t0 = w + 3``
  and accepts its first ADC sample 1.5 clocks later on average, so the last window sample of the
  keeper's symbol is resampler sample ``b = B - lag``, with ``lag`` the rounded value of 0.5 plus
  30.5 clocks (3 + 1.5 + 26) in samples:

  ========== ======= ======
  bandwidth  clocks  lag
             per
             sample
  ========== ======= ======
  8 MHz      7       5
  7 MHz      8       4
  6 MHz      9.33    4
  5 MHz      11.2    3
  ========== ======= ======

  The 30.5 clocks are the parameter ``WAKE_LAG_HALF_CLOCKS`` (61), and
  ``lag = 1 + floor(61 * BW / 112)`` with ``BW`` in MHz. The ADC phase adds up to a quarter of a
  sample either way. Together with the rounding of the lag and the part of a sample that the
  keeper's floor dropped, the prediction can be about one sample off before any drift.

Prediction and window
  With the guard of the next symbol starting at ``b + 1``, W+1 (count ``sym_count + 1``) has its
  window start at ``S = b + 1 + Ng`` on the keeper's grid. The acquisition needs the start pulse
  before sample ``S + g1 - 1 - Ng`` (see the gate below, ``g1`` is at least -1), so when
  ``b + 1`` is below 12 (8 samples and a margin of 4) W+1 is the symbol after it: ``S`` grows by
  ``N + Ng`` and the count by one. ``track_acq_warm_start`` pulses in ``t0 + 4`` with
  ``track_acq_predicted`` (retained mode and guard, ``symbol_start = S``) and the gate on
  ``track_acq_gate_first`` and ``track_acq_gate_last``, which stay valid. In the next clock we load
  the window of W+2: ``track_win_load`` with ``track_win_start = S + N + Ng``, and in the same clock
  ``track_win_count_load`` with ``track_win_count = sym_count + 2`` (or ``+ 3`` in the late case)
  modulo 272 and ``track_win_pos`` the retained window position. The window's enable rises with
  the load. The count continues the keeper's, so the scattered-pilot phase, the TPS frame position
  and the output tags go on without a relabel.

Gate
  Fine timing retains its channel profile (``pwr_track_retain.ft_profile``): ``first`` (``F``), the
  first path's position in the window in force, and ``spread`` (``D``), the last path less the
  first, both in samples. The window is free of intersymbol interference while the first path lies
  from 0 to ``Ng - D`` samples into it. After a drift of ``d`` samples the first path lies at
  ``F + d``, and the matched sum's peak lies somewhere from ``F + d`` to ``F + D + d`` samples after
  the predicted symbol end ``S + N - 1``. A single symbol's peak wanders over that whole range on a
  dispersive channel, so the gate must hold all of it:

  * ``g1 = max(F - 3, 0) - 1``
  * ``g2 = min(F + D + 4, Ng - 32)``

  The 3 samples are the specification's 2 samples of drift and one for the prediction's own error.
  The 1 (4 = 3 + 1 on the late side) is for the peak's noise. A peak before the symbol end means a
  first path before the window start, so the early side never reaches further than that. The gate
  ends 32 samples before the end of the guard, so that the answer (at most 96 clocks, 14 samples)
  and the NCO word it gives (22 clocks after the answer, then the derotator and the resampler)
  are in force before the window of W+2 starts.

  With ``F`` and ``D`` as retained, and the peak anywhere between the first and the last path plus
  a sample of noise, these drifts are certain to fail the check:

  * early, ``d < max(-3, -F) - 2 - D``,
  * late, ``d > min(D + 5, Ng - 31 - F)``.

  The window is ISI-free for ``-F <= d <= Ng - D - F``. Every drift of up to 2 samples that keeps
  it so passes (its peak lies from ``F - 2`` to ``F + D + 2``), unless that range reaches into the
  last 32 samples of the guard. Drifts from ``max(-3, -F) - 2 - D`` to ``-F - 1`` and from
  ``Ng - D - F + 1`` to ``min(D + 5, Ng - 31 - F)`` may pass with the window in intersymbol
  interference, depending on where in the spread the peak of W+1 falls. Fine timing's first CIR
  after the wake then moves the window back, and the symbols up to that move carry the
  interference (``known_issues.rst``). A drift larger than the profile's spread plus 5 samples
  fails even where the room is larger, because the specification allows 2 samples and such a
  drift means the keeper or the retained state is wrong.

  For example, the unit tests model fine timing's reading of the urban channel (46 samples of
  spread in 2K) as ``F`` = 6 and ``D`` = 50, with the first path read 2 samples early and the last
  2 late (``fine_timing.rst``). At GI 1/32 the gate is 2 to 32, the window is ISI-free for drifts
  from -6 to 8, drifts below -55 or above 27 certainly fail, and drifts from -55 to -7 and from 9
  to 27 may pass. For the rural channel in 2K at GI 1/4, ``F`` = 6 and ``D`` = 9 give a gate of 2
  to 19. Drifts below -14 or above 14 fail, drifts from -14 to -7 may pass with the window in
  interference, and a drift of 15 to 497 samples fails though the window would be ISI-free.

  Where the spread leaves less than 2 samples of room on a side (``F < 2`` or ``Ng - D - F < 2``),
  a drift of 2 samples towards that side puts the window in intersymbol interference until fine
  timing's first CIR, and the check still passes it. With a spread beyond the guard, fine timing
  puts the first path at the window start and no window is free of interference. The gate is then
  -1 to ``Ng - 32``, and the check confirms the signal, mode and guard only.

  When the profile is not valid (fine timing made no decision on a complete grid before sleep),
  the gate is -1 to ``Ng - 32``. That is every peak of an ISI-free window except the last 32
  samples of the guard, so the check fails only a drift that certainly put the first path before
  the window start, or a peak too late to answer in time.

Check answer
  A pass (``acq_track_done``) takes the state to VERIFY in the next clock. The carrier loop restarts
  from the check's ``frac_cfo`` on top of the NCO base, and the new word is loaded 22 clocks after
  ``acq_track_done``. The window already runs, and the answer leaves at least 18 samples before the
  window of W+2 starts, so the word is in force for W+2.

Verification
  The search datapath then takes the tracked walks W+2 and W+3 (count one apart, same
  ``win_pos``) as its pair and scans the three candidates ``m - 1``, ``m`` and ``m + 1`` only. A
  tracked walk holds carrier ``k`` at walk index ``k`` when ``m`` is right, so candidate
  ``m + d`` reads the products at ``c + d`` for each continual pilot ``c``. Reads outside the walk
  (``c + d`` below 0 or at ``K`` and above) add nothing. The acceptance is the cold one, ratio or
  coherence test over the three candidates, and the pilot phase is not searched. ``m`` winning the
  test gives TRACK with no TPS restart, 64 clocks after the W+3 walk ends in 2K with 45 pilots
  (``make test-track``). The loops start measuring with
  W+4.

Fallback
  A failed or timed-out check (``acq_track_fail``, or no answer within the watchdog, which then
  aborts the check), a verification won by ``m - 1`` or ``m + 1``, a failed search, or
  ``SEARCH_SYMBOL_LIMIT`` boundaries without a result end the warm path: a
  ``warm_fail`` event (counter and interrupt), the window and tracked walks stop, acquisition starts
  from scratch (``track_acq_start`` two clocks later) and ``track_tps_start`` pulses once so the
  decoder drops the resumed word. As after a lock loss, the top ORs the event into the channel
  estimator's ``ce_invalidate`` and stops the FFT with the window. The FFT's enable falls one
  clock after the window's, because the window's last fill write reaches the FFT two clocks after
  the window's enable drops. The cold path then runs as after a start, with its own TPS start and
  seed after the search.

The clocks of a warm wake, from the unit testbench (``make test-track``) and, for ``t0``, the power
controller's warm start timing (``doc/power.rst``):

================================================ ==========================================
step                                             clock
================================================ ==========================================
power controller wake, keeper frozen             ``w``
``pwr_track_warm_start``, state WARM_CHECK       ``t0 = w + 3``, WARM_CHECK from ``t0 + 1``
NCO word and rate correction restored            ``t0 + 2``
``track_acq_warm_start`` with prediction, gate   ``t0 + 4``
window and count load for W+2, window enable     ``t0 + 5``
state VERIFY                                     ``acq_track_done + 2``
NCO word with the check's offset                 ``acq_track_done + 22``
verification result, TRACK                       W+3 walk end + 64 (2K, 45 pilots)
fallback: ``warm_fail`` and ``track_tps_start``  failing clock + 1, ``track_acq_start`` + 2
================================================ ==========================================

Carrier and sampling loops
~~~~~~~~~~~~~~~~~~~~~~~~~~

In TRACK the store reads and writes the continual pilots of every tracked walk at their carrier
index, so each one gives ``Y(l) Y*(l-1)``. A symbol is measured when the previous drain was a
tracked walk with the count one lower. Only the first tracked symbol after a search, a restart or a
dropped symbol is skipped. A window move between the two symbols does not stop the measurement.
With ``d = win_pos(l) - win_pos(l-1)`` (modulo 2^16, signed) the move turns the product of bin
``b`` by exactly ``2 pi b d / N``, so each product is rotated by ``e^{-j 2 pi b d / N}`` in an
``msh_rotator`` before it is summed. The bins of the pilots wait in a four-entry queue between the
carrier stream and the store's products. For example, a move of +16 samples in 8K turns a pilot at
bin 3,000 by 5.86 turns and one at bin -3,000 by -5.86 turns. Without the rotation the sums would
lose most of their magnitude and the slope would read as a drift of 16 samples in one symbol.

The sums over all pilots, over pilots of positive bin and over pilots of negative bin go through
``msh_cordic_vec``. The frequency error ``e`` in turns per symbol is the mean of the angles of the
two halves, ``a_low + s / 2`` with the slope ``s = a_high - a_low`` taken modulo one turn. The angle
of the whole sum is not used for it, because that angle leans towards the stronger half by the
phase slope. Until the sampling loop has pulled in, the slope is large (0.23 turn between the
halves in 8K at 50 ppm), and on a frequency-selective channel the whole angle was seen 0.1 turn
away from the residual (``t8k_cold_m20_p50_s7``), which steered the loop the wrong way. The mean
is the phase at the middle between the centres of the halves, close to bin 0.

The loop keeps the frequency in carrier spacings with 24 fraction bits. The first error after the
loop starts (SET or a warm restore) seeds the integrator with ``I = 7e/8``, and the word
``f = f_acq + I`` leaves out the proportional term. That error is measured with the initial word
in force on both of its symbols. The error is the offset times ``1 + Ng/N``, and 7/8 brings the
seed within 10% of the offset for every guard. From the second error on the loop is a PI filter:
``I += e / 2^ki``, ``f = f_acq + I + e / 2^kp`` (``cfg.carrier_kp_shift``,
``cfg.carrier_ki_shift``), where ``f_acq`` is the fractional offset of acquisition. The second
error is not averaged into the seed, because whether the seed was already in force for it depends
on the processing latency against the symbol length. Where it was, a mean ``(I + 7e/8) / 2``
takes the residual for the offset and halves the seed. In ``make test-track`` this left the 2K
restart case (offset -0.33, acquisition 0.02 out) pulling in from half its error, and the loop
ended in a two-symbol limit cycle 7 NCO words from the expected word. The seed matters because the
acquisition's fractional offset was seen 0.09 carrier spacing out at 15 dB on the rural channel.
In ``t8k_cold_m20_p50_s7`` of ``make test-top-long`` the loop settles 9.9 symbols after the run
start with the seed, and it settled at 34.9 with the PI filter alone, on an earlier build without
the seed. Meanwhile the estimator interpolates pilots whose common phase differs by four steps
(0.4 turn), and such a pair loses a third of its magnitude.

On a noise-free input the loop can hold a limit cycle. The store keeps the pilots as 8+8 bits, so
when the slope between pilots is small they all cross a rounding step together and the measured
angle jumps by a few hundred units of 2^-16 turn. At the reset gains the proportional kick of one
such step turns the next symbol's angle the other way, and the loop alternates between two words
(+-336 units, 15 NCO words apart in 2K). Noise spreads the pilots over many steps and should
break the cycle, which has not been tested, but the testbench's clean plant can enter it.

The NCO word is
``round(f * round(2^24 BW / 14) / 2^(24 + log2 N))``, the carrier spacing over the 16 MS/s ADC
rate. The word set in SET goes out at once, and each loop update waits for the next
``win_all_boundary``. A carrier offset that drifts by ``r`` spacings per symbol leaves a lag of
about ``r 2^ki`` spacings, so ``cfg.carrier_ki_shift`` sets how fast a drift can be followed. The
reset value is 4, where a drift of 0.3 spacing over 600 symbols lags by 0.008 spacing; at 10 the
same drift would lag by half a spacing.

A symbol is low when twice the CORDIC magnitude of the sum is at most the sum of ``|Y(l)|^2`` over
the pilots, that is a normalized correlation of one half or less. A symbol whose pilots all round
to zero in the 8+8-bit store (a dead input, or pilots below half a step of the store) has a sum and
a power of zero, so it is low too. A low symbol's angles mean nothing (a deep fade, or a timing
step of the channel, which turns distant pilots by many turns), so its measurement is skipped. It
counts towards loss of lock, but it steers neither loop, sends no phase step or slope to the
estimator and clears ``track_lock``.

The sampling loop takes the phase slope ``s``, the angle of the positive half minus the angle of the
negative half. With the pilots spread over the band the halves are about ``N/2`` bins apart, so the
relative sampling offset is taken as ``z = -2 s / N`` and the factor ``1 + Ng/N`` is left to the
loop gain. Each measurement is limited to plus or minus 2^-14 (61 ppm, above the 50 ppm the loop
must pull in), so a symbol whose slope is wrapped by a timing step of the channel only nudges the
loop. After ``cfg.run`` rises, the first measurement is loaded whole into the integrator, and the
second replaces it with the mean of the two. A limited measurement seeds the loop too, because the
pilot power of a frequency-selective channel moves the centres of the halves. On the rural channel
the first 2K slopes at 50 ppm read 64 to 75 ppm, and in 8K about 43 ppm. An 8K symbol drifts by
almost half a sample at 50 ppm, and the channel estimate cannot follow a drift while a PI loop pulls
in, so the seed must be both early and good. The offset is kept in 32 bits with 40 fraction bits,
and the integrator stops growing beyond 2^-11 (488 ppm), so a loop that runs away can never wrap.
After the seed a PI loop with ``cfg.sampling_kp_shift`` and ``cfg.sampling_ki_shift`` takes over.
The correction ``track_rsmp_rate_corr = round(z * (14 / BW) * 2^30)`` is loaded at the next
boundary. A positive correction lengthens the resampler step, which is right when the received
symbols drift later in the window. The correction is kept through restarts and cleared when
``cfg.run`` falls.

The sampling loop and fine timing share the work without overlap. The loop removes the drift
rate and never sees a move, because every move is rotated out of its measurement. Fine timing
removes the position error that has built up, and moves the window only for the drift the loop
has not yet removed (the residual before the seed, about 0.46 samples per 8K symbol at 50 ppm)
and for changes of the channel. A move can therefore never feed back into the rate.

The multiplies of both loops run in ``msh_sync_track_mult``, a digit-serial multiplier. It splits
the signed multiplicand and the unsigned multiplier into 10-bit digits and issues one 11x11 digit
product per clock, in order of weight. Each product is registered and then added into a 24-bit
column sum. A complete column hands its low 10 bits to the result and carries the rest, so no
stage holds more than one 11x11 multiply or one 24-bit add. Synthesis builds these adds as ripple
chains, about half a nanosecond per bit at the slow corner, so digits of 16 bits (a 38-bit column
add) missed the clock and digits of 12 bits (28 bits) met it by only 0.3 ns. A product of ``a``
and ``b`` digits is ready ``a b + 3`` clocks after its start pulse. Rounding and saturation then
take three more registered stages, and every loop filter step is split so that each stage holds
one shifter and one add. For the frequency, the sum of ``f_acq`` and the proportional term is
formed beside the integrator's step, and the next stage adds it to the integrator.

=============================== ======== =================================================
step                            clocks   from, to
=============================== ======== =================================================
rotation of a product           9        ``ROTATOR_LATENCY``
symbol end to the common angle  37       store and rotator drain (15), CORDIC (21)
symbol end to error and slope   40       two more angles, their difference and mean
error to frequency              3        carrier loop, two filter stages
NCO product (32 x 24 bits)      15       start to result, 12 digit products
NCO word rounded, saturated     3
slope to offset                 5        sampling loop, three measurement stages
rate product (32 x 18 bits)     11       start to result, 8 digit products
rate correction rounded         3
=============================== ======== =================================================

Every result then waits for the next ``win_all_boundary``, thousands of clocks away, so the
latency never delays a load.

Status carries the state, the acquisition result, ``int_offset``, ``pilot_phase``, the NCO word,
the rate correction, ``search_metric`` (bits 31 to 16 of the best squared magnitude, saturated)
and ``track_lock`` (TRACK and the last measured symbol not low). The search or verification that
leads to TRACK stands for the first measurement, so ``track_lock`` rises with TRACK, about two
symbols before the loops measure, and the first measured low symbol clears it until the next symbol
that is not low. This early lock is intended. The ratio test has just found the continual pilots of
two symbols correlated at the offset in force, and ``track_lock`` goes to the status alone (the
estimator's phase step waits for a measurement, and the power controller takes TRACK). The
sleep tests time a cold acquisition after a wake to the first ``TRACK_LOCK`` read, and with the
lock held back to the first measurement ``t2k_warm_stale_offset`` read 9.9 symbols there against
the limit of 10, and 8.1 with the lock at TRACK (quick runs outside the suite). ``acq_done`` is
also set by a passed warm check. The events are
``acq_done``, ``acq_fail``, ``search_fail``, ``lock_loss`` and ``warm_fail``, and the other status
fields and events are driven as zero by this unit. The power controller gets ``track_pwr_locked``,
high in TRACK, and ``track_pwr_rate``, the resampler step in force (``cfg.rate_nominal`` plus
``track_rsmp_rate_corr``).

Sampling loop pull-in
~~~~~~~~~~~~~~~~~~~~~

A cold start with a large clock offset reaches the channel estimator with pilots that drift. The
first sampling correction needs the tracked symbols A+2 and A+3 and takes effect at the boundary of
A+5, so A+2 to A+4 drift by up to 0.46 sample per symbol in 8K at 50 ppm (0.13 in 2K). An estimate
that holds or interpolates those pilots against later ones mixes different phase slopes, and the
symbol would leave looking valid while matching nothing that was sent. We therefore drop what the
estimator holds while the loop pulls in (``msh_sync_track_pull_in``).

The unit watches the first four ``track_rsmp_rate_load`` pulses in TRACK after an acquisition from
scratch (``acq_done``), which are the loop's two seed loads and its first two PI updates. When one
of them moves ``track_rsmp_rate_corr`` by ``2^26 / N`` or more from the rate last loaded (``2^15``
in 2K, ``2^14`` in 4K, ``2^13`` in 8K), ``track_ce_invalidate`` pulses two clocks after the load.
It pulses again in the clock after ``seq_all_sym_end`` of the next tracked drain that starts after
the load, because that drain carries the last symbol sampled at the old rate. Leaving TRACK
cancels the second pulse. Since ``track_rsmp_rate_corr`` is ``z (14 / BW) 2^30``, the limit is a
change of drift of ``BW / 56 MHz`` of a sample (1/7 at 8 MHz) over the four useful symbol lengths
between the two pilots of an interpolation, or 17.4, 8.7 and 4.4 ppm at 8 MHz.

At the first correction in the example above A+2 to A+4 are dropped and never leave, and the
estimator starts again from A+5 as after a reset. In 8K the seed was seen 13 to 35% low (read
outside the suite on an earlier build), and the first PI update moves the rate by another 8 ppm or
so, so a second drop follows two symbols later. Nothing is dropped at 0 ppm (the pull-in steps
reached 3,080 in ``t2k_g4_ra`` and 1,666 in ``t8k_cold_g32_sp0`` against limits of 32,768 and
8,192, read outside the suite on an earlier build), after a restart that keeps the correction, or
at a warm wake, whose restored rate is loaded outside TRACK and which raises no
``acq_done``. The top ORs ``track_ce_invalidate`` with the other invalidate sources into the
estimator's ``ce_invalidate``.

Results
-------

Measured by ``make test-track`` (Verilator) against the model in ``dv/unit/track/track_model.py``.

=============================================== ===============================================
quantity                                        measured
=============================================== ===============================================
8K search, end of A+1 walk to result            5,875 clocks (177 pilots, span 64)
8K search, A window start to result             A + 2.58 symbols at GI 1/32, adding two
                                                symbols of 59,136 clocks, the forward transform
                                                (14,414) and the A+1 walk (13,898) to the scan
2K search, end of A+1 walk to result            about 1,515 clocks (45 pilots, span 64)
carrier loop, 2K, 0.02 carrier start error      within 0.0005 carrier after 30 symbols
sampling loop, 2K, 50 ppm, a move of 5 at 30    0.14, 0.16 and -0.45 ppm residual after 60
                                                symbols (CE_W 12, 10 and 14)
carrier loop, 8K, acquisition 0.09 spacing      -0.0009 spacing residual at symbol 6 (CE_W 12
                                                and 10, -0.00007 at 14, bound 0.01), with the
                                                reset gains, the upper
                                                pilots 10 dB down, a 50 ppm pull-in and the
                                                loads applied one symbol late as in the
                                                receiver
both loops, 8K, moves of 16 on symbols 3 to 10  carrier within 0.0006 spacing and rate within
                                                0.80 ppm after 40 symbols, every symbol after
                                                the first measured
8K tracked drain, ready to symbol end           13,647 clocks for 6,817 carriers
pull-in, 2K, 50 ppm from scratch                2 drops, 4 invalidates
pull-in, 8K, 50 ppm from scratch, moves of 16   3 drops, 6 invalidates
pull-in, 2K, 0 ppm from scratch, and 50 ppm     none
after a restart that keeps the correction
=============================================== ===============================================

The testbench checks every ``track_ce_invalidate`` pulse, and its absence in every other clock,
against a scoreboard of the pull-in rule, and checks ``track_fft_enable``, ``track_ft_enable``,
``track_pwr_locked`` and ``track_pwr_rate`` in every clock. It also checks ``track_ce_phase_valid`` and
``track_ce_phase_step`` in every clock against the loop's measurements (217 steps sent and 22 low
symbols held back in ``test-track-sync-12``).

The cold-path script also runs the lock and stall corners. A lock-loss count of 8 lowered to 3
after four measured low symbols gives the loss at the next low symbol, a count of 0 keeps TRACK
through 12 low symbols, and a stream of zero carriers after two clean symbols with a count of 3
gives the loss at the third zero symbol. The first case checks that ``track_lock`` is high from
the search on and low after the first measured low symbol, the last that it is high after the
clean symbols, and all three that no low or zero symbol sends a phase step or a slope or steps the
carrier filter. Two
searches meet the eighth boundary. With the boundary in the clock in which the result is taken,
the state goes to TRACK with one TPS start and no ``search_fail``, and the search is idle. With
the boundary one clock earlier, the search counts one failure, waits for a new pair with no TPS
start, and the next pair goes to TRACK.

The warm path and the seed are checked by ``dv/unit/track/tb_sync_track_warm.sv`` in the same
target, with every expected value computed in the testbench from the rules above and the
acquisition's answer modelled from its warm-check contract. Its cases pass at the three carrier
widths. The seed cases' search walks are scaled with the carrier width, so the 8-bit store holds
the same values at every width. At one fixed level the store of ``CE_W`` 14 kept only 4 or 5 LSB
of a carrier, and whether the ratio test passed then depended on the random draw.

=================== ==========================================================================
case                what is checked
=================== ==========================================================================
convert_*           prediction and count over the four bandwidths, the three modes, all guards,
                    a wake just before the boundary (late case), the edge of the late case and
                    the 272 wrap; the gate from the urban and rural profiles, a long one, a first
                    path near the window start, a spread beyond the guard and no profile; restore
                    loads and their values; window start, count and position loaded in the clock
                    after the check's request with the enable; a failed check: fallback
check_timeout       no answer: abort, fallback
warm_pass, _neg     peaks 12 and 5 samples after the predicted symbol end on the urban and rural
                    profiles, residual of +0.08 and -0.1 carrier: no second window load, NCO
                    word within one LSB of the retained word plus the residual, tracked walks,
                    TRACK after W+3, no TPS start and no ``warm_fail``
warm_noprofile      the same with the profile not valid: gate -1 to ``Ng - 32``
stale_plus, _minus  retained offset one carrier off either way: ``warm_fail``, cold start, one
                    TPS start, window and tracked walks stopped
ambiguous           no pilot correlation on W+2 and W+3: the ratio test fails, fallback
reset_verify        reset in the middle of the W+2 walk: outputs at rest in reset, a stray
                    carrier in the first clock after it, a cold start without ``warm_fail``;
                    the next warm wake (after_reset) passes
verify_race         W+2 and W+3 pass in the clock of the eighth boundary: TRACK, no ``warm_fail``,
                    no TPS start, window enable never low, search idle
verify_race_early   the same with the boundary in the clock the search answers: fallback
warm_at_watchdog    the check passes in the clock in which its watchdog expires: no
                    ``warm_fail``, verification and TRACK
seed_m21, seed_m-9  cold decode at offsets 21 (GI 1/32, step 21/32 turn) and -9 (GI 1/8): the
                    TPS start before the first seed carrier, 17 carriers in list order at least
                    two clocks apart, index, bin, PRBS bit, last flag, value within 1.5 LSB, and
                    the differential bit of A+1
=================== ==========================================================================

Each case resets the unit and gives the warm start in the first clock out of reset, as the top
does. The seed's abort by an early tracked walk is not run.

Two-branch build
----------------

The branch states, the join and leave rules and the targets are those of the Interface chapter
(Two-branch build), and this section gives what the sequencer and the tracking unit do for them.
With one branch in service every sum below has one term and every result is the release 1.0
result. The tracking unit's part is built and unit-tested (Built and tested, at the end of this
section). The sequencer's part is described here but is not part of that work.

============================ ======================================== ========================================
part                         per branch                               shared
============================ ======================================== ========================================
carrier sequencer            exponent removal with the lane's own     bin walk, group reads, index shift,
                             exponent, the integer offset's phase     phase ``p``, flags, PRBS, tag, timing
                             multiply
search store                 value array ``Y_a``                      product array, scan, ratio test, the
                                                                      twelve pilot-phase accumulators
loops                        continual-pilot store (the value         window-move rotation of the summed
                             array), pilot product buffer, noise      products, the three sums, angles,
                             and pilot sums, average                  both loops, low test, lock
branch control               state, settle count, block count         weights, the join and leave decisions
============================ ======================================== ========================================

Carrier stream
~~~~~~~~~~~~~~

The sequencer of the two-branch build is built and unit-tested. It reads both lanes' result groups
at the same address in the same clock, since the lanes run in lockstep (FFT chapter, Two-branch
build), and keeps both in its two flop slots. Each branch's value goes through steps 1 and 2 of the
sequencer in a lane of its own (``msh_carrier_seq_lane``), with its own lane's exponent and the
common phase ``p``. The bin walk, the group reads, the lists, the flags, the PRBS register and the
tag are shared, so index, bin and flags are the same in every entry of ``seq_all_carrier``. The
stream keeps one carrier every two clocks and the release timing of the table above in both
builds.

========================= ===== ============================= =============================================
port                      dir   type                          meaning
========================= ===== ============================= =============================================
``fft_seq_exponent``      in    ``[A][BFP_EXP_W]``            each lane's block exponent
``fft_seq_data``          in    ``msh_fft_word_t [A][4]``     each lane's result group
``track_seq_capture``     in    ``msh_branch_mask_t``         the tracking unit's capture flags
``track_seq_weights``     in    ``msh_weight_t [A]``          weights of the next drain, u1.15
``seq_all_carrier``       out   ``msh_carrier_t [A]``         each branch's carrier, index, bin and flags
                                                              equal
``seq_all_branch_valid``  out   ``msh_branch_mask_t``         the branch's value is captured in this symbol
========================= ===== ============================= =============================================

The capture flags and the weights are taken with the other settings at ``fft_seq_ready``, and
``seq_all_branch_valid`` holds the flags from the symbol start to the next drain. A branch whose
flag is low has its value set to zero before the phase multiply, so it carries exactly zero (the
multiplier's rounding leaves zero at zero). Search walks carry both branches in the same way.

The tag's ``weight[a]`` and ``root[a]`` are the weight and its root
``floor(sqrt(32,768 w_a) + 1/2)`` that the tracking unit drives on ``track_seq_weights`` and
``track_seq_roots``, taken at ``fft_seq_ready``. The tracking unit forms both about 40 clocks after
the boundary, thousands of clocks before the drain.

In the one-branch build the capture flag and the weight port are not read. The branch always
captures, and the tag keeps the FFT tag's weight and root, which the window sets to one, so the
stream is that of release 1.0 bit for bit.

``make test-track`` runs the sequencer testbench in the two-branch build at ``CE_W`` 12
(``test-track-seq-two``) besides the three one-branch widths. The script comes from
``gen_seq_cases.py --branches 2`` and the unit model (``branch_walks`` and ``weight_root`` in
``dv/unit/track/track_model.py``). Each lane gets its own random bank and its own exponent from 0
to 20, every fourth drain has one branch's capture flag low (tracked and search walks), and the
weights are drawn from 0, one, 0.5, 0.1, one LSB and random values, one per branch and drain. The
testbench puts a different value into the FFT tag's weights and checks every branch's index, bin,
flags and value (within one LSB after a nonzero phase, as in the one-branch test), exactly zero
for a branch whose flag is low, the valid bits and the whole tag, weights and roots included.

====================================================== =============================================
result (``make test-track``, seed 1)                   value
====================================================== =============================================
two-branch drains, carriers checked in each branch     23, 52,126
carriers with one branch not captured                  12,062
carriers rotated within 1 LSB                          383
drain timing                                           the release clocks: first read 3, first
                                                       carrier 12 and symbol end ``2 W + 12``
                                                       clocks after ready (13,646 for 6,817
                                                       carriers)
====================================================== =============================================

The drain right after a reset runs with the weights at one in the two-branch test, because the
root registers start at one and a ready in the first clock after reset leaves no time for a new
root. At the two-branch top the sequencer takes its capture flags, weights and roots from the
tracking unit, and its top-level results are in the Coverage plan (Two-branch build). It has not
been synthesized.

Search and TPS seed
~~~~~~~~~~~~~~~~~~~

Walk A is written into each branch's value array. During walk A+1 each branch reads its
``Y_a(A)`` and writes ``Y_a(A+1)``, and the product array takes
``d = sum_a Y_a(A+1) Y_a*(A)`` over the branches in service, the exact products summed, then
rounded and saturated as in release 1.0. The twelve accumulators sum ``|Y_a(A+1)|^2`` over the
same branches. The scan, the ratio and coherence tests and the pilot phase are unchanged, and the
coherence is that of the summed products. The TPS seed sends each branch's ``Y_a(A+1)`` of every TPS carrier, in list order, with one seed port value per branch
beside the shared index, bin and flags, and the bit from the summed ``d``. The verification of a
warm wake uses the same sums over the branches that passed the warm check.

Loops
~~~~~

In TRACK each branch's value array holds its continual pilots at their carrier index, as the one
array does in release 1.0. The products of the branches in service are summed for each pilot,
the sum is rotated by the window move and added into the three sums, and the angles, both loops,
the phase step to the estimator and the lock follow from them unchanged. The low test compares
twice the magnitude of the whole sum with the pilot power summed over the pilots and the branches
in service, so a branch outside the measurements adds neither signal nor noise to it. A branch
that joins the measurements at boundary ``n`` adds its products from the measurement of symbol
``n`` on, and a branch that leaves adds none from that measurement on.

Noise and pilot sums
~~~~~~~~~~~~~~~~~~~~

Each capturing branch gets a noise sum and a pilot sum from every measured symbol ``l`` that is not
low and that the branch captured together with ``l - 1``. For continual pilot ``j`` of the list,
with signed bin ``b_j``, store values ``y_j`` of symbol ``l`` and ``y'_j`` of ``l - 1`` (8+8 bits)
and the product ``d_j = y_j y'_j*`` rotated by the window move as the loop rotates it:

* the phase of the pilot is ``psi_j = e + floor(2 s b_j / N)`` in turns with ``PHASE_W``
  fraction bits, from the loop's common phase step ``e`` and slope ``s`` of the same symbol, so
  ``2 s / N`` is the slope per bin that the sampling loop assumes,
* ``t_j = floor((Re(d_j) C + Im(d_j) S + 2^14) / 2^15)``, with ``C`` and ``S`` the Q15 cosine and
  sine of ``psi_j`` from ``msh_sincos``, is ``Re(d_j e^{-j 2 pi psi_j})``,
* the noise sum is ``n = max(0, sum_j (|y_j|^2 + |y'_j|^2) - 2 sum_j t_j)``, twice the summed
  noise power of the pilots,
* the pilot sum is ``p = sum_j |y_j|^2``.

The two sums are ``sum_j |y_j - y'_j e^{j 2 pi psi_j}|^2``, whose terms hold twice a pilot's noise
power, so ``n / 2`` is the noise power summed over the list. Removing the slope as well as the
common phase keeps a sampling drift before the loop settles out of it. Such a symbol is a counted
symbol of the branch. Each branch keeps its
products by list position in a buffer of ``CP_MAP_DEPTH`` words of 2 x 17 bits (one single-port
RAM per branch), written during the walk and read, one pilot a clock, once ``e`` and ``s`` are
known, about 40 clocks after the walk. The pass ends about ``len + 20`` clocks later, thousands of
clocks before the next boundary.

Averages, qualification and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each branch sums ``n`` and ``p`` over blocks of ``2^NOISE_AVG`` counted symbols in two 34-bit
accumulators. When a block is full its sums become the branch's average (``N_a``, ``P_a``),
``AVERAGED`` is set and the next block starts empty. A branch's block starts with its first
counted symbol after an enable, a start or a wake. A change of ``NOISE_AVG`` restarts every block
and keeps the averages already complete. The status shows ``N_a / 2^(NOISE_AVG + 1)`` and
``P_a / 2^NOISE_AVG``, rounded down.

A branch is qualified when ``512 P_a > SNR_FLOOR N_a``, that is when its pilot power is above
``SNR_FLOOR / 256`` times its noise power. A noise-only branch reads a ratio near 1, and the
reset floor of 4.0 (about 4.8 dB of pilot SNR) leaves room for the spread of an average of eight
symbols. A branch with ``N_a = P_a = 0`` fails, and one with ``N_a = 0`` and ``P_a > 0`` passes.

At every boundary the unit decides the branch states for the next drain and then forms the
weights from the averages complete by then. Among the qualified branches in service
``N_min`` is the least ``N_a``. Each of them gets ``w_a = 32,768`` when ``N_a = N_min``, and
otherwise ``w_a = floor(32,768 N_min / N_a + 1/2)``, found by a restoring division of 17 quotient
bits, one bit a clock. Every other branch gets 0. With no qualified branch in service the weights
of the previous drain stay, and before the first full averages after a start the start's weights
stay (one for each acquisition participant, or the retained weights after a warm wake). The
weights are ready about 40 clocks after the boundary, far ahead of the drain, and go to the
sequencer with the drain's other settings.

Because a symbol's weights are formed at the boundary that starts its drain, a measurement of
symbol ``l`` first counts in the weights of symbol ``l + 1``.

Built and tested
~~~~~~~~~~~~~~~~

The tracking unit builds the two-branch parts in their own modules. ``msh_sync_track_store`` keeps a
value array per branch and sums the exact products and powers of the branches in service (the
mask is taken at each walk's start), and ``msh_sync_track_seed`` sends a seed carrier per branch.
``msh_sync_track_noise`` forms one branch's noise and pilot sums, ``msh_sync_track_weight`` the
weight and root of one branch, and ``msh_sync_track_branch`` the states, settle counts, block
averages, qualification, joins, leaves with the pending disable, and the starts.
``msh_sync_track_diversity`` puts them together. In the one-branch build it holds only constants
(branch 0 in service, weight and root one, no drop), so that build has no flop or RAM more than
release 1.0, and the loop takes the summed products at their release width.

A few details go beyond the text above. The index, bin and flags of a carrier are read from
entry 0 of ``seq_all_carrier``, so the sequencer must drive them in every entry. Each word of the
product buffer also holds the pilot's bin (2 x 17 + 15 bits), because the buffer is read back
without the pilot list. A noise pass that a new walk starts before it ends gives no measurement
(the pass ends about ``len + 60`` clocks after the walk, far inside a symbol). The roots go out on
``track_seq_roots`` beside ``track_seq_weights``, and the branch part of the retention on
``track_pwr_branch`` (applied mask, states and weights, taken by the power controller at sleep).
The applied mask after a wake comes from the register file, so the unit does not restore it. A
failed warm check pulses ``track_ce_drop`` for the branches of the last attempt. The gain and
level fields of ``msh_status_t.branch`` are left at zero for the front end to fill.

These runs of ``make test-track`` cover the two-branch build (both built with ``MSH_ANTENNAS`` 2
at the default carrier width):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what is checked
   * - ``test-track-sync-two``
     - The whole release cold-path script of ``tb_sync_track`` with branch 1 silent, which must
       give the release results (searches, loops, lock, events), then three cold starts against
       the model's sum over the branches in service: branch 0 noise only, branch 1 10 dB below
       branch 0, and branch 1 left out of the search (it did not pass acquisition) while it
       carries a strong signal at another offset. The branch states and weights are checked at
       each attempt start and after acquisition (both capturing with weight 0, then the
       participants in service with weight one), and after three tracked symbols branch 0 is
       averaged and qualified and the silent branch 1 is averaged and not qualified.
   * - ``test-track-branch``
     - ``msh_sync_track_weight`` on 1,611 pairs (every ``N_min <= N_a < 48``, equal noise at zero
       and at the top of the range, zero ``N_min``, quotients at and beside each rounding step,
       and 400 random 34-bit pairs), weight and root exact against the model. Five symbols of
       ``msh_sync_track_noise`` (2K, 4K and 8K pilot counts, -3 to 30 dB) against the model's
       sums in floating point, the pilot sum exact and the noise sum within a bound from the
       rotator's and the sine/cosine's rounding. 69 boundaries of ``msh_sync_track_branch``
       against the model's branch rules: cold starts with both branches and with one, joins by
       qualification, a noise-only branch leaving the measurements under the floor, a swap 11 to
       10, an enable with its settle time, a swap 11 to 01 with the disable pending until the other
       branch carries valid terms in three symbols, and held weights with no qualified branch.

What is not run: the warm wake of the two-branch build (the retained states and weights, the
qualified mask of the warm check) is built but has no test, ``tb_sync_track_warm`` runs in the
one-branch build only, the per-branch TPS seed values are not checked, the noise test runs
without a window move, and branch joins and leaves are checked on the branch module alone, not
through the whole unit with the sequencer and the estimators.

Known limits
~~~~~~~~~~~~

Doppler turns the pilots between two symbols and raises the noise sum in proportion to the
branch's own pilot power, so on a moving channel a strong branch reads noisier than it is. The
model has the same rule, so the comparison with it is not affected. The slope per bin
``2 s / N`` is the sampling loop's own approximation, and the halves' power centres lie closer
together than ``N/2`` bins, so a part of the slope stays in the noise sum while the sampling loop
pulls in (about a sixth of the slope across the band). The weights of those first symbols are
therefore a little pessimistic for every branch alike.
