Fine timing
===========

Fine timing (``msh_fine_timing``) keeps the FFT window in the ISI-free region of the channel. The
channel estimator loads the time-interpolated pilot estimates into the FFT, which runs an N/2-point
inverse transform, and this unit scans the resulting channel impulse response (CIR) for its first,
strongest and last paths. From them it places the window once after an acquisition, with a move
of up to a guard length, and from then on hands the symbol window one bounded move at a time,
taken at a symbol boundary. The method is the IFFT-based
fine symbol synchronization of the reference thesis on carrier-offset synchronization for DVB-T/H
(section 2.1.3, Effect of Carrier Phase Mismatch).

CIR geometry
------------

The channel estimator writes the estimate of every third carrier, pilot-grid index
``p = 0 .. (K-1)/3``, into the first addresses of an N/2-point inverse transform, and the rest of
the input is zero. A path at delay ``d`` samples gives the grid estimate ``e^{-j 2 pi 3p d / N}``,
so after the inverse transform it peaks at bin ``j = 3d / 2``. Bin ``j`` therefore stands for a
delay of ``2j/3`` samples, and the N/2 bins span ``N/3`` samples (682.7 in 2K, 2,730.7 in 8K)
before they alias.

Delays are relative to the window the pilots were captured with, whose position comes with the CIR
on ``fft_ft_win_pos``. A path that starts after the window start appears at a positive delay, and
one that starts before it (a late window or a pre-echo) wraps to the top of the bins. The unit
reads the top eighth of the bins as negative delays, so the signed bin ``b`` of address ``a`` is
``a`` for ``a < 7N/16`` and ``a - N/2`` above. The covered delays run from ``-N/24`` to just under
``7N/24`` samples (-85 to 597 in 2K), which holds the longest guard (N/4) with room on both sides.

The scan
--------

Each CIR is read twice, in order of signed bin from ``-N/16`` upwards, one address per clock, so a
scan takes N reads (8,192 in 8K). Every sample is turned into ``|re|^2 + |im|^2`` (32 bits) by two
registered squarers and a registered adder.

1. The first pass finds the peak (the earliest bin with the largest magnitude) and the total
   energy.
2. The threshold is ``floor(peak * THRESHOLD / 2^16)``, so ``cfg.ft_threshold`` is a fraction of
   the peak power in units of 2^-16. The reset value 0x0400 is 1/64, or 18 dB below the peak. A
   bin is significant when its magnitude is non-zero and at or above the threshold.
3. The second pass gives the first and the last significant bin and the window energy, the sum over
   the bins from the first path to ``3Ng/2`` bins (one guard length) after it, both ends included.
4. A shift-and-subtract loop of 8 clocks gives the energy fraction
   ``min(255, floor(256 * window / total))``, 255 for an empty CIR.

``ft_fft_done`` pulses when the last sample of the second pass has arrived, and the banks are free
from then on. An all-zero CIR has no significant bin, reports ``found = 0`` and never moves the
window.

Where the window goes
---------------------

Take the start of a symbol's useful part on the direct path as time 0, and paths at delays
``t_1 <= ... <= t_n``. Path ``i`` carries the guard of this symbol on ``[t_i - Ng, t_i)`` and its
useful part on ``[t_i, t_i + N)``, so a window of N samples starting at ``s`` sees only this
symbol from every path exactly when ``t_n - Ng <= s <= t_1``. In the CIR of that window, path
``i`` sits at ``t_i - s``, so the same condition reads: every significant path lies between 0 and
``Ng`` samples. The window must start no later than the first path and no earlier than the last
path less the guard.

The rule works in thirds of a sample, where bin ``b`` lies at ``2b``, so every quantity is an
integer. With ``F`` and ``L`` the first and last path, ``G = 3 Ng`` and the margin
``M = 3 min(ft_margin, 4095)``:

- ``room = G - (L - F)`` is the slack the spread leaves in the guard (negative when no window
  position is free of ISI).
- ``D = 6`` (two samples) is the drift that the window must take in either direction, through a
  sleep for example, without leaving the ISI-free range. ``H = floor(M/2) + 3`` is the half-width
  of the band, half the margin plus one sample.
- With ``room`` of at least ``2D + 8`` (20 thirds, 6.7 samples) the channel is roomy. The target
  ``T`` is ``M`` clipped to ``[D, room - D]``, and the band is
  ``[max(T - H, D), min(T + H, room - D)]``. The first path then stays at least two samples inside
  the window and the last path at least two samples inside the guard, as read.
- With ``room`` from 0 to 19 thirds the channel is tight. ``T = floor(room/2)`` puts the first path
  in the middle of the room, and the band is ``[T - 4, T + 4]``.
- With ``room`` negative, ``T = 0`` and the band is ``[0, H]``.
- With ``c`` the moves taken since the CIR's reference window (next section), the first path lies at
  ``F - 3c`` in the window now in force. The window is left alone when that is inside the band.
- Otherwise the request is ``floor((F - T + 1) / 3) - c`` samples, which puts the first path within
  one third of a sample of ``T``. It is clamped to ``[-min(Ng, move_bound), move_bound]``, the
  bound the symbol window applies, and a request of 0 is not made. The placement (below) is
  clamped to ``[-Ng, Ng]`` instead.

The band is the hysteresis. A window that was moved lands within one third of a sample of the
target, so noise must shift the measured first path by about ``H/3`` samples (5 samples for the
reset margin of 8) before the window moves again. For example, in 2K at GI 1/32 with the reset
margin, a single path measured at bin 27 (18 samples) gives ``F = 54``, ``T = 24``, a band of
``[9, 39]`` and a request of ``floor(31/3) = 10`` samples, which leaves the first path at bin 12
(8 samples).

The leakage of the zero-padded grid spreads every path over a few bins, so at the reset threshold
the first path reads about two samples early and the last about two samples late, and the true room
is about four samples more than ``room``. We keep the two drift samples on the measured values all
the same, because a weak last path leaks less. A channel whose true room is 4 to about 11 samples
is therefore tight, and the middle of its measured room gives each end about half the true room,
at least two samples. The tight band is narrower than the drift room, which we accept, because a
wider band would let noise walk the window out of a room this small. An echo at 60 of 64 samples
(2K, GI 1/32) reads as a spread just over the guard, the first path is put at the window start, and
the true paths then sit at 3 and 63 samples (test ``echo2k``).

Each error corrected once
-------------------------

A CIR describes a window that may already have moved. The unit keeps the window position in force
for its next request. At every ``win_all_boundary`` it takes ``win_all_tag.win_pos`` plus the move
acknowledged for that boundary, if any, because the tag of a boundary is the position of the window
that just ended. Between boundaries an acknowledge adds its move at once. The request is then
computed with ``c = position - fft_ft_win_pos`` (modulo 2^16), so a move already taken or pending
since the CIR's window is never asked for again.

Only one request is outstanding. It is held, unchanged, until ``win_ft_move_ack``. A decision that
starts while a request is outstanding, or during which an acknowledge or a boundary arrives (the
clock of ``scan_valid`` included), makes no request, and the next CIR decides afresh. After a reset the position is unknown until the first
boundary, and no request is made before it.

The symbol window must acknowledge a move no later than the boundary pulse of the window at whose
end it took it (the window of ``doc/units.rst`` acknowledges one clock before the pulse).

Grid fill and placement
-----------------------

Every CIR is scanned and reported, whatever ``ft_enable``. A request is made only when
``ft_enable`` was high in every clock of the decision, from the clock of ``scan_valid`` to its end.
A decision during which the enable rises therefore makes no request, and the next one is the
placement.

The channel estimator's grid starts empty after a reset or ``ce_invalidate`` and gains one
scattered-pilot class with every symbol it loads (``ce_fft_done``). A grid with one, two or three of
the four classes gives a CIR with copies of the channel every N/8 or N/4 bins, which read as
pre-echoes or as a spread beyond the guard. We count the loads since the last ``ce_invalidate``
(any source, saturating at four) and hand the count of each load on with its CIR, so a drop while
the inverse transform runs does not change it. A CIR from all four classes is complete.

After an acquisition the window starts Ng/8 before the cyclic-prefix peak, which may be off by
much more than the move bound in 8K or on a long echo. The first decision with ``ft_enable`` high on
a grid of three or four classes is therefore a placement. It uses the target and band above, and
when the first path is outside the band it asks for one move of up to a guard length either way
(``ft_win_place`` with ``ft_win_place_move``), which the symbol window takes as it is. A placement
inside the band moves nothing. Either way the window counts as placed until ``ft_enable`` falls.
Decisions before the placement and decisions on a partial grid after it make no request.

Three classes are enough because the missing class leaves copies of each path a quarter of its
amplitude against three quarters for the path, 9.5 dB below it. The placement scan raises the
threshold to 1/4 (``PLACE_THRESHOLD``, 6 dB below the peak) on such a grid, so the copies never
count as paths, nor do echoes more than 6 dB below the strongest path. The first decision on a
complete grid then corrects the last path with a bounded move if it needs one.

The grid of three classes comes from the third symbol the estimator loads after a drop, and the
first of those symbols leaves the estimator while it loads the fourth. A symbol is loaded about
1.24 symbols after its window ends, so the placement from the third load is taken at the end of
the window two after it, before the first symbol leaves. For example, after the search pair A,
A+1 the estimator loads A+2, A+3 and A+4, the decision on A+4 ends during window A+6, and the move
is taken at the end of A+6, while A+2 would leave during the drain of A+5 that follows.

When the placement finds that the window it moves was not free of ISI (the first path read
before the window start, or more than ``room`` into it), every symbol sampled with that window is
dropped with ``ft_ce_invalidate``, which the top ORs into ``ce_invalidate``. One pulse, in the
clock after the acknowledge, empties the ring and pilot store (A+2 to A+4 above). Then each CIR
whose reference window is not the one now in force (A+5 and A+6) pulses it again when its scan
starts, because its symbol has entered the ring by then, and the first CIR from the new window
ends the drops. No symbol from a window with ISI leaves marked valid. The estimator restarts cold
with A+7, so the first symbol out is A+10, the fourth in, during the drain of A+13
(``carrier_path.rst``, Start and warm wake). A placement from a window that was free of ISI drops
nothing. The estimator rotates its stored pilots and delayed data by the move as it does for any
move, so those symbols stay valid. We drop only when we must, because a drop restarts the
estimator and delays the first output by three more symbols.

A placement request that misses the end of the window two after its CIR would let A+2 leave
before the drop. That does not happen in the schedule of ``architecture.rst``, where the decision
ends about 0.8 symbol after the drain of its CIR.

After a warm wake (``track_ft_warm``) the window comes from the retained position and lead, and
there is no placement. Decisions on a partial grid make no request, so the window stays where the
wake put it until the first complete grid, and from there every decision is a bounded move. When
the warm path fails over to a cold start, ``track_ft_warm`` falls with the restart and the
acquisition that follows gets its placement. At the top level ``ft_enable`` is high while the
tracking unit is in TRACK, so a placement follows every cold start and every loss of lock.

A request that is still pending at a ``win_all_boundary`` with ``ft_enable`` low is withdrawn there.
This is the one safe point: the window takes a move only at the end of a window and acknowledges it
by the boundary pulse, so a request still pending at the pulse was not taken, and the next window
end is at least N samples away. While the symbol window is stopped there is no boundary, and a
pending request stays until it is taken or withdrawn. The symbol window takes no move in its first
window after a load or a stop, so a request left from before a lock loss, a warm-path failure or a
sleep is withdrawn at the first boundary of the new window and never moves it.

Channel profile
---------------

The power controller retains the channel as fine timing last saw it, so the warm check can judge
how much room the window has after a wake. ``ft_pwr_profile`` (``msh_ft_profile_t``) is updated by
every decision on a complete grid that found a significant bin, when the window position was known
as the decision started and did not change before the profile is written (in the fifth clock after
``scan_valid``). A decision during which a move is acknowledged, or the first boundary after a reset
arrives, leaves the profile as it was, because its ``c`` no longer describes the window in force.
``first`` is the first path in the window
now in force, ``F - 3c`` in whole samples, rounded down (towards the window start) and clipped to
0 .. 4095. A first path before the window start therefore reads 0. ``spread`` is ``L - F`` in
samples, rounded up and clipped to 4095. Both include the leakage of the first and the last path,
so a single path reads a spread of about 4 samples. ``valid`` is low from reset until the first
such decision. A decision that asks for a move reports the window before that move.

For example, the single path of ``step2k`` at bin 12 gives a first path of 8 samples and a
spread of 4 samples (bins 12 to 18).

Target window
-------------

The channel estimator refers its frequency interpolation to the window that fine timing
aims at (``carrier_path.rst``, Target window turn). Every decision that found a significant bin
gives that window as a position, ``fft_ft_win_pos + floor((F - T + 1) / 3)`` modulo 2^16, the
CIR's own window moved by the request before any bound, clamp or band applies. Positions do not
depend on the moves taken since the CIR, so the estimator can compare it with the window of any
later symbol. ``ft_ce_target_pos`` takes it from a placement decision or a decision on a complete
grid, as a move would be taken, when the CIR was loaded after the last ``ce_invalidate``, and
``ft_ce_target_valid`` rises then. A partial grid after a warm wake is never used, because its
aliases can read as paths far from the first one. ``ce_invalidate``
clears ``ft_ce_target_valid`` in the next clock, and a CIR loaded before it no longer counts,
because every window load (a restart after a lock loss, a warm wake) comes after a drop and may
start a new position scale. The bound checker asserts the clear. A load (``ce_fft_done``) in the
same clock as ``ce_invalidate`` counts before the drop, so its CIR keeps the count of the grid it
completes and may move the window, but it sets no target, and the next load is the first of a new
grid. A drop in the clock before the decision's request becomes valid (N + 31 clocks after
``fft_ft_ready``) leaves the target low.

For example, the cold start of ``t2k_sleep_agc`` reads the first path 59 samples into the window
on a grid of three classes. The target is then 51 samples later than that window, and the
estimator turns the symbol it drains with that window by ``tau`` = 51 samples, until the
placement's move makes ``tau`` about zero.

Reset
-----

The unit shares the core reset with the FFT. A reset in mid-scan drops the CIR on both sides and no
``ft_fft_done`` is sent for it. A CIR offered in the first clock after the release is taken, and it
is scanned and reported normally.

Latency
-------

Measured by ``make test-fine-timing`` (``latency:`` lines of each test's ``sim.log``):

======================================= =====================
from ``fft_ft_ready``                   clocks
======================================= =====================
``ft_fft_done``                         N + 5 (8,197 in 8K)
decision done, request valid            N + 31
======================================= =====================

Ports
-----

=========================== ===== ========================== =========================================
port                        dir   type                       meaning
=========================== ===== ========================== =========================================
clk, rst_n                  in    logic                      clock, core reset
cfg                         in    msh_cfg_t                  ``move_bound``, ``ft_threshold``, ``ft_margin``
track_all_mode              in    msh_mode_e                 mode of the CIR
track_all_guard             in    msh_guard_e                guard interval
ft_enable                   in    logic                      tracking locked, requests allowed
track_ft_warm               in    logic                      a warm wake is in force, no placement
ce_fft_done                 in    pulse                      the estimator loaded a CIR (grid fill)
ce_invalidate               in    pulse                      the estimator dropped its store, any source
fft_ft_ready                in    pulse                      a CIR is ready, taken when not scanning
fft_ft_win_pos              in    [WIN_POS_W-1:0]            its reference window position
fft_ft_exponent             in    [BFP_EXP_W-1:0]            its block exponent (reported only)
ft_fft_rd                   out   logic                      CIR read
ft_fft_addr                 out   [FFT_ADDR_W-2:0]           address 0..N/2-1
fft_ft_data                 in    msh_fft_word_t             ``FFT_CIR_LATENCY`` clocks after the read
fft_ft_valid                in    logic                      marks ``fft_ft_data``
ft_fft_done                 out   pulse                      scan finished, banks released
win_all_boundary            in    pulse                      symbol boundary
win_all_tag                 in    msh_sym_tag_t              ``win_pos`` of the window just ended
ft_win_move                 out   msh_move_t                 move in samples, positive is later
ft_win_move_valid           out   logic                      held until acknowledged or withdrawn
ft_win_place                out   logic                      the request is the placement
ft_win_place_move           out   msh_place_t                placement move, up to Ng either way
win_ft_move_ack             in    pulse                      move taken by the window
ft_ce_invalidate            out   pulse                      drop the estimator's symbols after placement
ft_ce_target_valid          out   logic                      ``ft_ce_target_pos`` holds a target window
ft_ce_target_pos            out   [WIN_POS_W-1:0]            target window position
ft_reg_first_path           out   signed [WIN_POS_W-1:0]     first path, signed CIR bin (2/3 sample)
ft_reg_status               out   msh_ft_status_t            see below
ft_pwr_profile              out   msh_ft_profile_t           channel profile, to the retention registers
ft_pwr_busy                 out   logic                      scan or decision in progress
=========================== ===== ========================== =========================================

``msh_ft_status_t`` (package ``msh_ft_pkg``) holds the result of the last scan and decision:

======================= ========================================================================
field                   meaning
======================= ========================================================================
valid                   a scan has finished since reset
found                   the last CIR had a significant bin
spread_over_guard       ``room`` was negative, no window position is free of ISI
in_band                 the first path was inside the band
request_pending         ``ft_win_move_valid``
clamped                 the last request was clamped to the bound, held until the next request
clamp_event             pulse when a clamped request is made
withdraw_event          pulse when a request is withdrawn
last_move               the last request
energy_fraction         window energy over total energy, in 1/256
peak_bin, last_bin      signed bins of the strongest and the last path
exponent                block exponent of the last CIR
======================= ========================================================================

The symbol window never clamps a request from this unit, so its own clamp event stays low and
``clamp_event`` stands for it.

Tests
-----

The testbench plays the FFT's CIR port and the symbol window. A Python model written from this page
generates the CIRs from channels (each pilot ``e^{-j 2 pi bin d / N}`` per path, noise on the
pilots, quantized to 16 bits) and runs the closed loop, the window following the model's moves.
The testbench replays the CIRs and logs every scan, status, move and target window, and the check
requires the log to equal the model's line for line, so the model's trajectory is the design's. It
also fails a run in which the target window falls other than in the clock after a drop, or changes
outside a decision. It then checks the closed-loop properties on that trajectory against the true
path delays. Registers start from random values. ``make test-fine-timing`` runs every test below.

=============== ======================================================================================
test            what it checks
=============== ======================================================================================
paths2k/4k/8k   single paths at integer and fractional delays, 2K GI 1/8, 4K GI 1/16, 8K GI 1/4
step2k          step of +10 then -8 samples at GI 1/32: exactly one move of the step's size each, no
                other move
step2k_lag2     the same with the CIR two symbols late and some acknowledges in the boundary clock
step8k          step of -10 samples in 8K, CIR two symbols late
echo2k, echo8k  echo of 0.7 at 60 of 64 samples (2K) and 0.8 at 240 of 256 (8K), GI 1/32, noise: the
                window never leaves the ISI-free region once in it
preecho2k       pre-echo of 0.5 twelve samples early: the first path is the pre-echo
noise2k         noisy pilots on a window in place: no move in 40 symbols
clamp2k         steps of plus and minus 40 with a bound of 16: moves of 16, 16 and 6 or 8
clampguard2k    step of -80 with a bound of 100 at GI 1/32: clamped to -64
reset2k         reset in the first and in the second pass, a CIR in the first clock after the release
enable2k        no request while disabled, a pending request withdrawn, a late request kept
fill2k          first window 64 samples early at GI 1/4, the CIRs from a grid that fills one class
                per symbol: no request from the aliased CIRs, the placement from the third, moves in
                one direction only, ISI-free from then on
fill8k          the same in 8K with the window 256 samples early
place2k_*,      coarse error of a quarter guard (``q``, GI 1/8) and of a whole guard (``g``, GI 1/32),
place8k_*       early and late, 2K and 8K, and a whole guard early at GI 1/4 in 8K (``g4_early``):
                exactly one placement, within 4 samples of the error, first, then bounded moves only
                and none after symbol 10; the estimator's symbols dropped when the first path lay
                outside the ISI-free range (late windows and a whole guard early at GI 1/32 and
                1/4), not otherwise; two with a drop of the store before the grid is full, and the
                8K whole-guard ones with the CIR two symbols late (two old CIRs after the move)
room2k_roomy    two paths 30 samples apart at GI 1/8: both at least 2 samples inside after placement
room2k_tight    paths 52 samples apart at GI 1/32 (true room 12 samples): both at least 2 inside
room2k_mid      paths 57 samples apart at GI 1/32 (true room 7 samples): the middle, both at least 2
                samples inside
warm2k          warm wake with a drift of 8 samples early: no placement, no request from the partial
                grids, one bounded move from the first complete grid
profile2k       a late window at GI 1/8 whose first path reads before the window start: the profile's
                first path reads 0 until the window has moved back, then the channel's
profile8k       three paths over 90 samples at GI 1/8, placed from 100 samples early: the profile
                matches the true first path within 3 samples and the spread within 6
target2k        path stepping 14 samples later at GI 1/8, two drops between a load and its scan and
                one before a load: the target window falls after each drop, a complete grid loaded
                before a drop moves the window but sets no target, and the complete grids after it set
                it again
drop*           the estimator's drop a clock at a time around the load, its own clock included
                (``drop2k_load``), through the scan (``drop2k_scan``), around the decision's end
                (``drop2k_decide``, ``drop8k_decide``), around the boundary that takes the move
                (``drop2k_boundary``) and around a placement (``drop2k_place``): the grid count, the
                move and the target window as the drop's clock decides
scan            threshold ties, empty and saturated CIRs (2K and 8K), equal peaks, the window edge,
                threshold 0, random CIRs and thresholds
race_*          the move decision alone, 2K GI 1/32, bound 16, margin 8: an enable rise two clocks
                into the decision gives no request and the next decision places
                (``race_enable_mid_decision``, against ``race_enable_before``); the first boundary
                after reset in the clock of ``scan_valid`` gives no request
                (``race_boundary_in_start_clock``); the clamp flag kept through an in-band decision
                after a clamped move (``race_clamp_last_request``); an acknowledge during a decision
                leaves the profile unchanged, and the next decision reads the moved window
                (``race_profile_ack_mid``)
=============== ======================================================================================

Two-branch build
----------------

Both branches share one window, so fine timing stays one unit with one decision and one move in
the two-branch build (``MSH_ANTENNAS=2``). It scans both lanes' CIRs together and looks at their
weighted sum, the profile ``sum_a w_a |h_a(n)|^2``, so a weak branch counts for as little in the
timing as it does in the equalizer.

The weights reach the profile through the load. Each lane's IFFT-load words are scaled by the
root ``s_a`` of its branch's weight (FFT chapter, Two-branch build), so lane ``a``'s CIR is
``s_a h_a`` and its magnitude is ``s_a^2 |h_a|^2``, and the scan needs no multiply of its own.
Both lanes are read at the same address in the same clock. For lane ``a`` with CIR exponent
``E_a``, its magnitude ``m_a = |re|^2 + |im|^2`` is formed as in The scan, and the profile bin is

``m = sum_a floor(m_a / 2^(2 (E_max - E_a)))``

over the contributing lanes, with ``E_max`` the largest exponent among them, kept in 33 bits.
The shifts are taken once per CIR with ``fft_ft_ready``. The register after the squarers takes
this sum in place of the release adder, so the scan keeps its depth. The threshold product takes
the 33rd peak bit as one more partial product. ``E_max`` is the exponent that the scan reports.

A lane contributes when its branch's weight is above zero in the tag of the symbol whose grid was
loaded. That tag is ``ce_fft_tag``, the tag of the symbol the estimator is processing, with the
weights set at that symbol's drain, and the top takes it from the first busy estimator instance.
The FFT takes the weights with ``ce_fft_done`` and hands them on as the mask
``fft_ft_branches`` with ``fft_ft_ready``, beside ``fft_ft_win_pos``. Peak, total and window
energy, threshold, first and last path, energy fraction, decisions, moves, the channel profile
and the target window then follow this chapter unchanged on ``m``. A CIR with no contributing
lane is scanned as an all-zero CIR and makes no decision. The one-branch build ignores the mask
and keeps the release 1.0 scan.

A branch's own estimator restarts when the branch is enabled or leaves, but fine timing's count
of the grid's pilot classes follows only the shared restarts of release 1.0 (reset and
``ce_invalidate``). A joining branch needs no count of its own, because its weight stays zero until
its estimate is two-sided, and by then its grid is complete.

With one contributing lane of weight one the load is not scaled, the shift is zero and ``m`` is
the release 1.0 magnitude. ``ft_fft_done`` stays at ``N + 5`` and the request at ``N + 31``
clocks after ``fft_ft_ready`` in both builds, as in the Latency table. Note that ``ft_fft_done``
is taken from the last read of the second pass as it arrives, so no stage behind the squarers
could move it.

``make test-fine-timing`` builds the testbench a second time with ``MSH_ANTENNAS=2`` and runs
eight cases in it against the model, whose ``Lanes`` class forms the profile by the rule above:

=============== ======================================================================================
case            stimulus and what it shows
=============== ======================================================================================
two2k_weights   2K GI 1/8, branch 0 one path, branch 1 an echo 12 samples earlier, weights 0.3 and 1,
                exponents 4 and 2: the early echo sets the placement (20)
two2k_weak      the same channels with weights 1 and 0.02: the echo is below the threshold and the
                placement follows branch 0 (31)
two2k_masked    branch 1 with a strong early path and the larger exponent, weight zero: it changes
                nothing (placement 31)
two8k_weights   8K GI 1/16, branch 1 with the larger exponent and a late echo, weights 0.6 and 1
paths2k,        release cases with the second lane holding random data and a random exponent that
echo2k, step8k, does not contribute: the release log exactly
scan
=============== ======================================================================================

Each case compares every scan result, move and target window with the model, as the release cases
do. The two-branch build of the unit has not been synthesized.
