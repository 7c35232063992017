Acquisition and symbol window
=============================

The acquisition unit (``msh_acquisition``) finds the mode, the guard interval, the symbol timing
and the fractional carrier offset from the cyclic prefix of the elementary-rate stream. The symbol
window (``msh_window``) then cuts that stream into FFT windows at the timing it is given and fills
the FFT. Both take the resampler's samples with their sample count, and every position below is a
value of that count. Ports are as listed in ``units.rst``; this page adds what they mean in detail.

Acquisition
-----------

Every sample is rounded to 8 bits per rail (resampler value divided by 32, limited to plus or
minus 127) and kept in a delay of MAX_FFT samples. For a lag N the receiver correlates
``c(n) = sum r(m) r*(m-N)`` over a window ending at sample n, and keeps the energy
``E(n) = sum |r(m)|^2 + |r(m-N)|^2`` over the same window. The normalized correlation is
``rho = 2|c|/E``, which is 1 for a perfect copy and SNR/(SNR+1) on a noisy one. Thresholds and
the quality figure are ``rho`` in units of 1/65536.

A cold attempt (``track_acq_start``) goes through three steps.

1. Mode. One correlator per mode of the build runs at lag N over N/32 samples (64, 128 and 256),
   and each has its own pair tracker (``msh_acq_pair``). Every upward crossing of
   ``acq_mode_threshold`` opens an excursion. The excursion is strong once ``rho`` reaches the
   strong level ``(3 thr + 1)/4`` (5/8 for the reset threshold of 1/2), and weak when it falls back
   below the threshold first. An excursion that rises within N/32 samples of the end of the last one
   belongs to the same prefix (noise on a long prefix, or an echo that splits it), so its crossing
   joins that edge, whose first position stands for the prefix, and it is tested from that position.
   When the edge is weak and the joining excursion turns strong, the excursion takes the edge over
   instead. The edge moves to the excursion's own first crossing and becomes strong, its guards are
   found afresh from its spacing to the older edge, and the excursion is tested from there against
   the older edge, as a new edge is. On a channel with deep notches a weak stray excursion can rise
   some 55 samples ahead of a prefix's own strong one, and an edge held at the stray crossing would
   put the spacings to and from it in the next guard's window (N + Ng + N/32 reads as the next guard
   up). The tracker keeps two edges. A crossing pairs with an older edge when their spacing is one
   symbol of the mode with one of the four guards, within N/64 (from N + Ng - N/64 up to, not
   including, N + Ng + N/64), and the mode is taken when

   * both crossings are strong, or
   * the older edge was itself paired at that guard's spacing with an edge before it, so three
     crossings one symbol apart stand in for strength. This lets a weak prefix through, such as
     one that a strong echo splits.

   Each edge therefore keeps every guard at whose spacing it followed an earlier edge, not only
   one. For example, with weak crossings in 2K at samples 100, 560, 2660 and 5220, the crossing at
   2660 follows 100 at the GI 1/4 spacing (2560) and 560 at the GI 1/32 spacing (2100), so it keeps
   both guards and the crossing at 5220 completes the chain at GI 1/4.

   An edge N + 17N/64 samples or more back is too old to pair, because that is where the GI 1/4
   window ends. A new edge displaces such an edge first, then a weak one, then the older one, and an
   edge left too old is dropped. Once the stream is that far past an edge, outside an excursion
   still to be evaluated, the edge is marked as aged. It then pairs only with an excursion that
   joins the newest edge and is tested from that edge's position, so a spacing that wraps the 24-bit
   sample count cannot make an old edge young. An excursion already in progress when the attempt
   starts has no crossing. The pair is registered before the sequencer takes it, one clock after its
   entry. A flush (a start or a restart) in that clock drops it, and so does an abort in the clock
   of the entry, which ends the mode step before the pair can be taken. The guard that the pair's
   spacing names goes on to the guard step. With ``mode_auto`` low the programmed mode is used and
   this step is skipped (one branch).

   The strength and the two edges are there for channels with deep notches. Such a channel
   correlates neighbouring samples, so a sum of 64 products of unrelated samples varies far more
   than on a flat channel. In a NumPy model of the static rural channel of the Rural channels
   section (outside the tests), the 2K correlator crosses 1/2 away from any prefix once or twice a
   symbol at 40 dB, and those excursions peaked at 0.69, while every prefix reached 0.76 or more
   in every mode down to 15 dB with 50 ppm. The two edges keep a stray crossing between two
   prefixes from displacing the first one, and the strength keeps two stray crossings of the 2K
   correlator from pairing on a 4K or 8K stream.
2. Guard. The products at the chosen lag go into a ring of N/4 entries, and four moving sums of
   N/32, N/16, N/8 and N/4 products are read from it. Once the ring is full, each sum's best ``rho``
   over a span of 5N/4 samples is found (by cross-multiplication, so nothing is divided per sample),
   and the four peaks are then divided out one bit per clock. A sum no longer than the guard reaches
   the full ``rho`` at its peak. A sum at least twice the guard holds all the correlated energy of a
   symbol, whatever the echoes, so its peak is Ng/L of the full one (0.5 for 2Ng, 0.25 for 4Ng).
   Guard j (sum j matched to it) is taken when sum j reaches 11/16 of the best peak and sum j+1
   still reaches 3/8. GI 1/16 so taken gives way to GI 1/8 when the N/4 peak reaches 11/16 of the
   N/8 peak (the spread test of the pairs below), and GI 1/4 is taken when GI 1/8 was taken and the
   N/4 sum reaches 9/16 on its own and 9/16 of the best peak. The second test is what copes with
   echoes. An echo of nearly the main path's power at 90% of the guard pulls the matched sum down to
   about 0.6 and leaves the sum twice as long at 0.5, which the share test alone reads as the next
   guard up, but the sum four times as long stays at 0.25. For GI 1/8 the level test also passes
   when the N/4 sum reaches 7/16 of the best peak. A sampling offset slips the prefix against its
   copy one FFT length later (0.41 sample at 50 ppm in 8K), and on a channel with its power near the
   band edges that takes a third off every peak, so a clean GI 1/8 channel at 15 dB can leave the
   N/4 sum at 0.33 to 0.37 while it stays at half the best peak. The strong echo at GI 1/16 leaves
   that sum near 0.39 of the best, because the N/32 sum keeps the best up. At GI 1/16 the only
   shorter sum is pulled down by the echo as well, so that level test stays absolute. When any of
   these tests lands within 1/16 of its limit (in level, or in share of the best peak), a second
   span follows and each sum's two peaks are averaged before the guard is chosen again. Most clean
   channels need one span only. The crossing pairs vote as well, because the spacing of two
   crossings does not depend on the noise of the sums. On a channel with deep notches that noise
   lifts the longer sums, and the share tests alone read GI 1/32 as GI 1/16, and GI 1/8 as GI 1/4,
   in a few percent of spans (an N/16 share of 0.65 to 0.78 and an N/8 level of 0.38 to 0.41 for a
   GI 1/32 stream on the static rural channel, where a flat channel gives about 0.56 and 0.30).
   During the guard step the matched N/32 sum of the chosen mode runs a second pair tracker, loaded
   with the crossing that took the mode as an edge already paired at its guard's spacing. Each
   further prefix gives it a spacing, and the latest one counts. It takes the N/32 entry of every
   sample, also of those in flight when a span or the gate starts a new peak search. A pair at GI
   1/32 or 1/16 (guard g) counts only while the peak of sum g+2 stays under 11/16 of the peak of sum
   g+1, and is otherwise treated as absent, in the vote and in every rule below. With every path
   inside a guard of length Lg the sums of 2Lg and 4Lg hold the same correlated energy, so the
   longer one peaks at about half the other (0.5 on a single path). A ratio near 1 means correlated
   energy beyond 2Lg, so g is too short. An echo of nearly the main path's power at 80 to 95% of a
   longer guard keeps the main path's plateau of the N/32 sum near the strong level, its strong
   crossings wander by up to the echo delay, and both pairs can read a shorter guard's spacing at a
   ratio of about 0.8 to 0.9. GI 1/8 and 1/4 pairs always count. On the static rural channel at GI
   1/32 the ratio lies near the limit in some spans, so a right pair can be refused there and the
   share tests decide. The guard is the one that two of the three read (share tests, mode pair,
   latest span pair). When the two pairs agree, no second span is taken for a close test. Without a
   majority the first span is followed by a second, as for a close test, and after it the latest
   pair decides if the best peak reaches 7/8 and the share tests decide otherwise. A strong echo
   never leaves the best peak that high, and it is the channel that splits a prefix into excursions
   which pair at another guard's spacing. With the mode programmed and one branch there is no mode
   pair, so only a span pair can vote.

   The chosen guard's level must also reach ``acq_guard_threshold``, or the spans are discarded
   and the attempt starts again from the mode step (from the fill when ``mode_auto`` is low). The level is the larger of the matched sum's
   peak and twice the peak of the sum twice as long (GI 1/4 has its matched peak alone), with the
   averaged peaks after a second span. An echo of nearly the main path's power d samples late
   leaves the matched peak near ``(2 Ng - d) / (2 Ng)``, 0.52 to 0.55 at 80 to 95% of the guard,
   but the sum twice as long holds all the correlated energy of the prefix, so twice its peak is
   the full correlation. With ``guard_auto`` low the programmed guard is used, the pairs do not
   vote, one span is enough, and the programmed guard's level must reach the threshold in the
   same way.
3. Timing and offset. The matched sum peaks on the last sample of a symbol, and the angle of ``c``
   there is 2 pi times the offset in carrier spacings (positive when the received signal is above
   its nominal frequency). An echo spreads that peak into a top as wide as the echo delay, from
   the end of the first path's symbol to the end of the last one's, so the span's peak can lie
   anywhere on it. One symbol later a gate from ``Ng + N/64`` samples before the expected peak to
   ``N/64`` after it follows both the matched sum and the sharpened sum
   ``c_G(n) - c_G(n - Ng) / 2``, the matched sum less half the one before it. When only the early
   reach of the gate has already passed, the gate starts at the next sample rather than a symbol
   later. After the first path ends, the subtracted half starts to collect the first path's
   prefix, so the sharpened sum falls at least twice as fast as the matched one, and its peak
   stays at the end of the first path while that path is the stronger one. The matched estimate
   is the mean of the gate's and the last span's matched peaks. When the sharpened peak lies within
   Ng/16 samples of it, the channel has no spread worth the name and the matched estimate is kept,
   because it is the less noisy of the two. Otherwise the sharpened peak is taken. ``frac_cfo``
   weighs the matched sum's angles at the second span, the first span and the gate 2:1:1, or the
   span and the gate equally when there was one span. The result's ``symbol_start`` is the peak
   plus 1 plus Ng, moved on by whole symbols until it lies more than four samples ahead of the
   newest sample in the clock of ``acq_track_done``, so it is the first FFT-window sample of a
   symbol that has not started. The test is made before the quality divide and again as the
   result is delivered, because up to six samples arrive during the divide.
   ``frac_cfo`` is the angle in turns scaled by 2^16. At GI 1/4 there is no longer sum, and the
   gate follows the matched sum alone.

   The gate passes when the matched sum reaches ``acq_guard_threshold`` anywhere in it. A gate
   that fails sends the attempt back to the fill with its mode kept, because a strong echo near
   the guard length leaves the matched peak close to the threshold. A second failed gate in a row
   with ``mode_auto`` set sends it back to the mode step instead, because a mode taken from stray
   crossings passes the guard level on twice a longer sum's peak but seldom passes a gate.

The coarse timing error ``e`` is ``symbol_start`` less the first path's window start (the first
sample after the guard on the first path), and ``d`` is the delay of the last path that carries
a share of the power comparable with the first. The bound the window side can rely on is
``-3 <= e <= d + 3`` samples, which every test checks, so a single dominant path gives ``e``
within 3 samples. With a strong echo the sharpened gate keeps ``e`` well short of
``d`` (table below), but a later path that is stronger than the first one pulls ``e`` towards
itself, up to ``d``. The tracking unit loads the window Ng/8 samples before ``symbol_start``, so
the first path appears at ``Ng/8 - e`` in the fine timing's impulse response, which reads delays
from ``-N/24`` samples. Every channel with ``d <= N/24 + Ng/8 - 6`` therefore leaves fine timing
able to see the first path and move the window into the ISI-free region
(``d - Ng <= start - first path <= 0``). That covers every echo at GI 1/32 and echoes up to 95,
111 and 143 samples in 2K at GI 1/16, 1/8 and 1/4 (about twice and four times that in 4K and 8K).
For longer echoes the echo cases check ``e <= N/24 + Ng/8 - 3`` as well, and meet it with spreads
of up to 230 samples.

A warm check (``track_acq_warm_start``) is described in its own section below.

``acq_timeout`` counts periods of 5N/4 samples, with N the largest mode of the build during the
mode step and the chosen mode after it. When it reaches the programmed count without a result,
``acq_track_fail`` pulses and the unit goes idle. A value of 0 never times out. The result is final
from the clock in which the last gate passes its test, and a period that ends in the few clocks
left to deliver it (about 40, most of them the quality divide) does not fail the attempt, so
``acq_track_done`` still follows.
``track_acq_abort`` returns the unit to idle at once. A start while busy begins a new attempt, and
a start drops any sample that arrives in the same clock.

Programmable values and fixed choices:

========================= ============ =====================================================
value                     used as      note
========================= ============ =====================================================
``acq_mode_threshold``    u0.16        0x8000 (0.5) is used in the tests
``acq_guard_threshold``   u0.16        0x8000 (0.5) is used in the tests
``acq_timeout``           periods      see above
sample rounding           8 bits       resampler value / 32, limited to +-127
strong level              (3 thr+1)/4  of the mode or guard threshold in force
crossing join             N/32         from the end of the last excursion
edge takeover             strong join  moves a weak newest edge to its own crossing
crossing spacing          N + Ng       within N/64, for each of the four guards
edge reach                N + 17N/64   an edge this far back or further cannot pair
guard choice              11/16        of the best of the four normalized peaks
guard level               1x, 2x       larger of the matched peak and twice the next sum's
cold gate                 -Ng-N/64     to +N/64 around the expected symbol end
guard tests               11/16, 3/8   share of the best peak, level of the next sum
pair vote                 7/8          best peak from which the latest pair breaks a tie
pair spread               11/16        peak of sum g+2 to sum g+1 under which a pair at g votes
GI 1/8 level, relative    7/16         of the best peak, either level test passes
close test                1/16         margin that calls for a second span
GI 1/4 test               9/16, 9/16   level, share of the best peak
agreement                 Ng/16        gate and span peaks averaged within it
warm gate                 given        by the tracking unit, plus one edge sample each side
========================= ============ =====================================================

Lower thresholds (0x6000 and 0x4000, in the default set's ``regdefault`` cases) also acquire, but
noise crosses 0.375 on the 64-sample 2K correlator more often, and a floor of 0.25 is within reach
of noise on the shortest sums. Both thresholds at 0x8000, their reset value, are the recommended
setting.

Warm check
~~~~~~~~~~

After a warm wake the tracking unit knows the mode and the guard, and the symbol keeper tells it
where the window of the next symbol lies. It places the window there itself. The warm check then
confirms, with one correlation over that symbol (W+1), that a signal of the retained mode and guard
is present and that its timing still allows a window free of intersymbol interference, and it
measures the residual fractional offset before the window of W+2 starts. The check never moves
the window. We follow only the matched sum of the known guard. Let ``S`` be
``track_acq_predicted.symbol_start``, ``N`` the FFT size, ``Ng`` the guard length of the predicted
mode and guard, and ``g1`` and ``g2`` the signed offsets ``track_acq_gate_first`` and
``track_acq_gate_last``.

``S`` is the first sample of the FFT window of W+1 on the window grid in force before sleep, not
the first path. A path that lies ``t`` samples into that window ends its symbol at ``S + N - 1 + t``,
where its share of the matched sum peaks, so the sum's peak lies between the symbol ends of the
first and the last path (at the power-weighted median of the paths when all of them are shorter
than the guard). The gate is given as offsets from ``S + N - 1``, and ``tracking.rst`` says how the
tracking unit derives it from fine timing's channel profile.

1. The gate covers ``S + N - 1 + g1 - 1`` to ``S + N - 1 + g2 + 1``, one sample wider on each side
   than the offsets. The matched sum at a position needs every sample back to ``N + Ng - 1``
   samples before it, so the check runs only when the first sample the unit takes after the start
   is no later than ``S + g1 - 1 - Ng``, and the gate's first position is more than 2 samples
   ahead of the latest sample when the unit has its first sample. Otherwise the check fails at
   once. It does not move on to a later symbol, because the window of W+2 has already been placed,
   and the checker asserts that a warm check never steps on to a later symbol.
2. The check passes when the largest normalized correlation in the gate reaches
   ``acq_guard_threshold`` and its position ``p`` lies from ``S + N - 1 + g1`` to
   ``S + N - 1 + g2``. A peak on one of the two edge samples fails, because the true maximum may
   lie outside the gate. A peak below the threshold (no signal, or a wrong mode or guard) fails.
3. On a pass ``acq_track_done`` pulses with the mode and guard of the prediction,
   ``symbol_start = p + 1 + Ng`` (the window start of W+2 that the peak alone would give, kept for
   the status), ``frac_cfo`` and ``quality`` as in a cold result. On a failure ``acq_track_fail``
   pulses instead. Either pulse comes no more than 96 clocks after the sample ``S + N + g2`` (one
   after the gate's last) arrives, that is within 14 samples at the fastest sample rate.

``frac_cfo`` is the fractional carrier offset of the stream that enters the unit, in carrier
spacings scaled by 2^16 (plus or minus one half), measured from the angle of the matched sum at
its gate peak. Because the NCO runs with its retained word, this is the residual drift, which the
tracking unit adds to the NCO word exactly as it does with a cold result. The check does not limit
it. An offset that has drifted by more than half a carrier aliases, and the integer verification
on W+2 and W+3 catches it.

=============================== ========================================================
warm check contract             value
=============================== ========================================================
``track_acq_predicted``         mode, guard, ``symbol_start`` of W+1 (window grid)
``track_acq_gate_first, _last`` gate offsets ``g1``, ``g2`` from ``S + N - 1``, signed
start no later than             before sample ``S + g1 - 1 - Ng`` arrives, else fail
pass                            peak at least ``acq_guard_threshold``, from ``g1`` to ``g2``
done or fail                    at most 96 clocks after sample ``S + N + g2``
result ``symbol_start``         ``p + 1 + Ng``
result ``frac_cfo``             residual fractional offset, carrier spacings x 2^16
=============================== ========================================================

Schedule and memories
~~~~~~~~~~~~~~~~~~~~~

The resampler can deliver two samples four clocks apart, so samples enter a four-entry queue and
start through the schedule at most once every 6 clocks, which is faster than the fastest average
rate (one per 7 clocks). A start empties the queue and drops the samples in flight, and the spacing
keeps counting through it, so a sample issued just before a restart and the first one after it are
also 6 clocks apart (a start can follow a failed attempt by two clocks). Every RAM access of a sample falls in a fixed slot after its start
(s0), and each RAM's slots span at most 6 clocks, so no RAM is accessed twice in a clock. The
checker asserts the spacing, the slots and that the queue never overflows.

======================== =============== ================== ================== =================
RAM                      depth x width   8K build           accesses / sample  slots
======================== =============== ================== ================== =================
sample delay             MAX_FFT x 16    2 x (4096 x 16)    one read per mode, s1..s3 reads,
                                                            one write          s4 write
2K-lag product delay     64 x 48         flops              1 read, 1 write    s1, s6
4K-lag product delay     128 x 48        256 x 48 macro     1 read, 1 write    s2, s7
8K-lag product delay     256 x 48        256 x 48 macro     1 read, 1 write    s3, s8
guard product ring       MAX_FFT/4 x 48  2048 x 64 macro    4 reads, 1 write   s3..s6, s8
======================== =============== ================== ================== =================

A product-delay word holds the product (16 + 16 bits) and the energy (16 bits). In the 2K build
the sample delay is 2048 x 16 and the ring 512 x 48.

Every RAM output goes straight into a register. The four sums leave as one lane entry per clock
(s9 to s12), run through the vectoring CORDIC (19 clocks) and the registered multipliers of the
threshold test and the peak comparison (4 clocks). The result pulses about 78 clocks after the
sample at the end of the last gate arrives, most of it the 38-clock division of the quality figure.

Modules
~~~~~~~

The unit has eleven modules. Each checker is bound into its module, and those of the branch and
the pair tracker into every instance.

=============================== ==================== =============================================
checker                         bound into           checks
=============================== ==================== =============================================
``chk/msh_acquisition_chk.sv``  ``msh_acquisition``  results, entries, sequence, guard vote
``chk/msh_acq_corr_chk.sv``     ``msh_acq_corr``     sample spacing, queue
``chk/msh_acq_branch_chk.sv``   ``msh_acq_branch``   RAM slots
``chk/msh_acq_mode_chk.sv``     ``msh_acq_mode``     one hit a clock, registered hit
``chk/msh_acq_pair_chk.sv``     ``msh_acq_pair``     excursion rule, pair condition, edge age
=============================== ==================== =============================================

======================  ===========================================================================
module                  contents
======================  ===========================================================================
``msh_acquisition``     attempt sequence, participants, gates, result
``msh_acq_corr``        input queue, sample slots, sums of the member branches, lane schedule
``msh_acq_branch``      one branch's sample delay, mode correlators, guard product ring and sums
``msh_acq_pairs``       pair entries, mode stage, span tracker, the two saved pairs
``msh_acq_mode``        crossing pairs of the mode step, per branch and mode, registered hit
``msh_acq_pair``        one crossing-pair tracker
``msh_acq_warm``        warm gate, late test and branch qualification
``msh_acq_estimate``    timing and offset estimates of a cold gate
``msh_acq_peak``        magnitude and angle of each lane entry, threshold test, peak tracking
``msh_acq_ratio``       one-bit-per-clock division of a peak by its energy
``msh_acq_guard``       guard choice from the four span peaks, and the call for a second span
======================  ===========================================================================

Symbol window
-------------

``track_win_load`` (while ``track_win_enable`` is high) arms the unit with ``track_win_start``
and drops any window in progress. The window starts with the sample whose count equals the armed
start. A start that has already passed is moved on by whole symbols. The N window samples are
written to the fill port with addresses 0 to N-1, sign-extended to 16 bits, and one clock after the
last write ``win_all_boundary`` pulses with the tag of that symbol. The next window starts
Ng samples after the last sample of this one (N + Ng after its start). N and Ng come from
``track_win_mode`` and ``track_win_guard`` when a window starts; a mode above the build is
taken as the largest mode of the build.

The tag's ``count`` starts at 0 after reset and advances by one, modulo 272, with every completed
window. ``win_pos`` is the sum of all moves taken, modulo 2^16. The frame fields are zero.

A move request is taken when the last sample of a window is processed while
``ft_win_move_valid`` is high. ``win_ft_move_ack`` and ``win_reg_move`` pulse with the last fill
write, and the next window starts at its nominal position plus the move. The move is limited to
plus or minus ``move_bound``, and never earlier than Ng samples, which would place the next start
before the next sample. A limited move pulses ``win_reg_clamp`` and is taken at the limit. A request
with ``ft_win_place`` high is fine timing's placement: the move is ``ft_win_place_move`` (up to a
guard length either way, see ``fine_timing.rst``) and is taken as it is. The tag of the boundary
that takes a move still carries the old ``win_pos``.

``track_win_enable`` low stops the unit in that clock. A window in progress is dropped without a
boundary, and a new load is needed. A pending request stays pending.

======================== ===============================================================
event                    clock, counted from the clock in which the sample is valid
======================== ===============================================================
fill write               +2
move acknowledge, events +2, with the last fill write
boundary and tag         +3 for the last sample of a window
======================== ===============================================================

Results
-------

``make test-acq`` runs the default set: the acquisition in the 8K build (every guard in 2K and
4K, 8K at GI 1/32, overrides, echoes near the guard length, warm checks, timeout, eleven rural
cases, and the streams of two of them with the mode programmed) and in the 2K build, the window
case in both builds, the two-branch set (section Two-branch build), the rural set (section
Rural channels) and the strong-echo set (section Strong-echo set). In ``quality_tick_2k`` (both builds) the testbench loads
the period counter with its last count once the attempt reaches the quality divide and lowers
``acq_timeout`` to one period, so a timeout tick falls there, and the result must still be
delivered with no failure. ``make test-acq-sweep`` runs every mode and guard with
three channels each in the 8K build, and ``make test-acq-limits`` runs an echo of 0.9 times the
main path at half and at 90% of the guard in 2K at GI 1/32 and 1/8 and in 4K at GI 1/16. The
signal is random 16-QAM OFDM with a two-path channel (second path at 4 samples, amplitude 0.5), a
three-path one, a single path, a strong echo or, for the warm cases, the urban profile of the
channel model at 8 MHz (12 paths over 46 samples, fixed amplitudes and random phases), a carrier
offset drawn from -0.45 to 0.45 carrier (plus or minus 0.1 for the warm drift cases), and white
noise at 15 dB SNR over the sampled band.
The resampler timing is that of an 8 MHz channel at 50 ppm or of a 5 MHz channel. One 8K GI 1/8 case
(``ppm_8k_1_8``) is also sampled by a clock 50 ppm slow, by band-limited interpolation, on a channel
of two paths one sample apart, the second at -0.7 times the first, which puts the power at the band
edges. Its N/4 sum peaked at 0.32 to 0.37 (read outside the suite on an earlier build), and without
the relative GI 1/8 level test the unit reads it as GI 1/16. Its timing limit is widened by 6
samples, the drift of the stream against the nominal symbol grid over its 13 symbols. Expected
values come from the stream model in ``dv/unit/acq/acq_model.py``.

==================================================== ============================== ==============
figure                                               limit in the tests             measured
==================================================== ============================== ==============
symbols from the first sample to the result          10                             9.53 at most,
                                                                                    4.98 without a
                                                                                    strong echo
coarse timing error, channels without a strong echo  3 + longest echo, samples      2 at most
fractional offset error, same channels               0.02 carrier                   0.0072 at most
coarse timing error, strong echo (13 cases)          -3 to min(d + 3, N/24 +        -5 to 15
                                                     Ng/8 - 3) samples
fractional offset error, strong echo                 0.02 carrier, or 3 sigma of    0.0220 at most
                                                     the case (0.026 to 0.038)
warm check, urban channel, drift +-2, offset +-0.1   pass, peak in the gate, offset peak 8 to 18
(2K GI 1/32 and 8K GI 1/8, 8 cases)                  within 0.02 carrier            after the end,
                                                                                    0.0082 carrier
warm check, one path, drift +1 (2K), -2 (4K), and    pass, peak in the gate         peak 6 to 9
-2 with no profile (2K GI 1/32)
warm check, urban channel, drift -58 and +30 (2K),   fail                           fail
-58 and +60 (8K), one path -15 (2K), +40 (4K) and
-14 with no profile (2K), noise only, guard 1/4
predicted for 1/32, 4K predicted for 2K
warm start on the last sample that covers the gate,  pass, and fail                 as expected
and one sample later (2K GI 1/16)
warm answer after the sample one after the gate      96 clocks                      81 (pass), 41
                                                                                    (fail)
timeout after 3 (8K build) or 4 (2K) periods         within one sample              exact
==================================================== ============================== ==============

The figures are the worst of the summary lines of ``test-acq``, ``test-acq-sweep`` and
``test-acq-limits`` (72 results without a strong echo, 13 with one), without the rural cases
(section Rural channels), all run on the current RTL. Four of the cases have one path only,
and their mean timing error must stay within 0.5 samples and their mean offset error within
0.005 carrier, so that a constant offset of one sample cannot hide in the tolerance. The measured
means are 0.00 samples and -0.0004 carrier.

The strong-echo cases, with the timing error ``e`` and the delay ``d`` of the echo:

============================ ===== ======== ========================================
case                         d     ``e``    target
============================ ===== ======== ========================================
2K GI 1/32, 50% (limits)     32    0        ``test-acq-limits``
2K GI 1/32, 90% (limits)     57    0        ``test-acq-limits``
2K GI 1/8, 50% (limits)      128   10       ``test-acq-limits``
2K GI 1/8, 90% (limits)      230   13       ``test-acq-limits``
4K GI 1/16, 50% (limits)     128   4        ``test-acq-limits``
4K GI 1/16, 90% (limits)     230   15       ``test-acq-limits``
2K GI 1/32, 50%              32    1        ``test-acq`` (8K build)
2K GI 1/32, 90%              57    -1, 3    ``test-acq`` (8K and 2K builds)
2K GI 1/8, 90%               230   0        ``test-acq`` (8K build)
2K GI 1/8, 50%               128   -5       ``test-acq`` (2K build), fails
4K GI 1/16, 90%              230   0        ``test-acq`` (8K build)
8K GI 1/32, 90%              230   8        ``test-acq`` (8K build)
============================ ===== ======== ========================================

Every strong-echo case gives the right mode and guard, within 9.53 symbols in ``test-acq`` and
8.36 in ``test-acq-limits``. The 2K GI 1/8 echo at half the guard in the 2K build
(``echo_2k_1_8_50``) starts 5 samples early, beyond its limit of 3, at 7.25 symbols, and fails.
The slowest is the echo at 90% of the guard in 4K at GI 1/16 (``test-acq``): the echo splits each prefix into weak excursions whose first crossings wander by
up to about 100 samples, so the mode waits for three crossings one symbol apart and is taken 7.4
symbols after the first sample. The offset of such a
channel scatters more, because less of the prefix is correlated, so each echo case allows three
standard deviations of a three-symbol mean, measured by the generator on the case's own stream,
and never less than 0.02 carrier. That came to 0.026 carrier for 2K GI 1/32 at half the guard and
0.037 and 0.038 at 90% (two streams). Every case measured within its limit, 0.0220 carrier at
most (2K GI 1/32 at 90%).

The echo at 90% of the guard in 4K at GI 1/16 (limits) is the case nearest the relative GI 1/8
level test. Its N/4 sum reaches 0.38 of the best peak, within 1/16 of the 7/16 limit, but both
crossing pairs read GI 1/16. GI 1/16 is taken 6.69 symbols after the first sample, with a start
15 samples late (fine timing moves the window from there).

The bound checker in ``rtl/acquisition/chk`` states the relative close rule: a first span whose GI
1/8 sum reaches 11/16 of the best peak, whose N/4 sum lies within 1/16 of 7/16 of the best peak and
whose N/4 level is not clear of the absolute limit (below 7/16 of a full sum) is followed by a
second span, unless the two crossing pairs agree on a guard, which then decides at once. The 8K
GI 1/8 case at -50 ppm of ``test-acq`` (``ppm_8k_1_8``) and the 4K GI 1/16 echo case
(``echo_4k_1_16_90``) meet those conditions on their first span, but their pairs agree. The same
echo stream with the mode programmed (``echo_fixed_4k_1_16_90``) has no mode pair, so its first
span must be followed by a second, and a copy whose close window is made empty fails the
assertion there. ``ppm_8k_1_8_fixed`` (the 50 ppm channel with the mode programmed, another seed)
meets the conditions on its first span too and takes the second one.

The window case plays 649,576 samples with loads, late starts, moves of both signs at and beyond
the bound, an enable drop, a reset with a sample and a load in the first clock after it, and a
symbol-count wrap, and checks every fill write, boundary, tag and move against the model in
``dv/unit/acq/window_model.py``.

Rural channels
~~~~~~~~~~~~~~

``make test-acq-rural-all`` runs cold attempts on rural channels whose path delays are not whole
samples. At the elementary rate of an 8 MHz channel 0.1 us is 0.914 sample, so the stream model
delays the whole stream by each path in the frequency domain, and it sends one symbol ahead of the
stream so that every path has arrived by the first sample. The static channel is that of the
top-level rural search tests, with paths every 0.1 us from 0 to 0.5 us and gains -0.374-0.163j,
0.752+0.034j, -0.419+0.169j, 0.041-0.213j, 0.030+0.083j and 0.092-0.011j. Its response runs from
-33 to +7.5 dB across the band, with the power near the upper edge. The random channels are static
draws of the rural profile of the channel model with Rayleigh gains, scaled to unit power. Every
seed gives a new stream, start point and sample count, and the offsets of 20.3 carriers and 50 ppm
take both signs in turn.

=================================== =========== ================== ========== ========
channel, mode and guard             SNR         offset, carriers   clock      seeds
=================================== =========== ================== ========== ========
static, 2K GI 1/32                  15 dB       +-20.3             +-50 ppm   32
static, 2K GI 1/32                  40 dB       within +-3         nominal    128
static, every other mode and guard  15 dB       +-20.3             +-50 ppm   4 each
static, every other mode and guard  40 dB       within +-3         nominal    4 each
rural draws, every mode and guard   15 dB       +-20.3             +-50 ppm   2 each
rural draws, every mode and guard   25, 40 dB   within +-3         nominal    2 each
=================================== =========== ================== ========== ========

That makes 320 cases in the 8K build, and the 208 in 2K run in the 2K build as well. A case
passes with the transmitted mode and guard within 10 symbols, a start within 3 plus the spread (5
samples) either side, the limit of the cold cases without a strong echo, and an offset within 0.02 carrier of the fraction that the unit
sees, which is the transmitted offset in the receiver's carrier spacing (20.3 / (1 + 50e-6)
carriers at +50 ppm). A stream runs for 16 symbols, so a late result still shows its time.

A sampling offset widens two limits. The symbols drift against the nominal grid, by up to 2
samples in 2K and 8 in 8K at GI 1/4 over the 14 symbols that a result can name, and the timing
limit grows by that on the side the drift goes to. The prefix also slips against its copy by N
times the offset, which turns the correlation's angle by the slip times the channel's mean
frequency. The static channel's power-weighted mean frequency is 0.22 cycle per sample, so at 50
ppm every symbol's angle moves by 0.022 carrier in 2K and by 0.089 carrier in 8K. The offset limit
is therefore the mean angle error of the case's own stream plus three standard deviations of a
three-symbol mean, and never less than 0.02 carrier. The testbench compares offsets modulo one
carrier.

The target runs ``ACQ_JOBS`` (3) cases at a time and prints the count of cases and passes per build
and condition, and every failure with its stimulus and its expected and seen mode, guard, time and
errors. A case of ``dv/unit/acq/known_fail.list`` that fails exactly its listed check is counted as
a known failure and does not fail the target. ``make test`` (and so CI) runs a share of the set as
a suite of its own, ``test-acq-rural``, beside ``test-acq``: the first stream of every condition,
every fourth of the first 32 seeds of the 2K GI 1/32 static channel at each SNR, and seed 84 at
40 dB, 75 cases in the 8K build and 35 in the 2K build. The whole set is run for a release. The default set of ``test-acq`` holds eleven of its
cases, on which the acquisition's mutant rows run: 2K GI 1/32 on the static channel at 15 dB
(seeds 00, 04 and 08) and at 40 dB (00, 20 and 22), 2K GI 1/8 at 40 dB (1), 4K GI 1/32 and 8K GI
1/4 at 40 dB, 8K GI 1/32 at 15 dB, and 8K GI 1/8 on a rural draw at 15 dB. The 2K ones run in
both builds.

The 2K GI 1/32 static channel at 40 dB has seeds 00 to 127, the first 32 from seed 20100 and the
rest from seed 22032. Every case gives the transmitted mode and guard with its offset within its
limit, 5.82 symbols after the first sample at most, but for one, ``rural_static40_8k_1_4_2`` (8K
GI 1/4, 40 dB) at 7.96 symbols. Seven 2K GI 1/32 cases on the static channel
(``rural_static15_2k_1_32_08`` and ``rural_static40_2k_1_32_20``, ``_30``, ``_31``, ``_34``,
``_35`` and ``_36``, in both builds) start 9 to 16 samples early, beyond the 8 samples of their
limit, and are listed known failures (``known_issues.rst``). The latest start is 7 samples late.

Strong-echo set
~~~~~~~~~~~~~~~

``make test-acq-echo-all`` runs cold attempts on two paths, the second 0.8 to 1.0 times the first
in amplitude at a random phase and 80 to 95% of the guard later. The delay is not a whole number of
samples, so the stream model delays the echo in the frequency domain as in the rural set. Each seed
also draws the SNR from 15 to 25 dB, an offset within 3 carriers and a receiver clock within 20
ppm. GI 1/4 is left out, because without a longer sum such an echo is a known limit there.

===== ======================== ========== ============= =============
mode  guards                   seeds      8K build      2K build
===== ======================== ========== ============= =============
2K    1/32, 1/16, 1/8          48 each    132 of 144    132 of 144
4K    1/32, 1/16, 1/8          16 each    47 of 48
8K    1/32, 1/16, 1/8          16 each    45 of 48
===== ======================== ========== ============= =============

The last two columns give the cases that pass on the current RTL. A case passes with the
transmitted mode and guard within 10 symbols of the first sample, a start from 3 samples early to
``min(d + 3, N/24 + Ng/8 - 3)`` late with ``d`` the echo delay rounded up, and an offset within
0.02 carrier or three standard deviations of a three-symbol mean measured on the case's own stream,
as for the echo cases of ``test-acq``. The clock's drift widens the timing limit on its side as in
the rural set, by at most 3 samples. A stream runs for 16 symbols, so a late result still shows
its time. The target runs ``ACQ_JOBS`` cases at a time and prints its summary as the rural set
does. ``make test-acq-echo`` runs 24 of the cases in ``make test``, 12 of them 2K in both builds:
the first streams of each mode and guard and streams that each showed a wrong guard, a late result
or no result on an earlier build.

On the current RTL these cases fail, each a listed known failure (``known_issues.rst``). Every
other case passes, the slowest at 9.33 symbols (4K GI 1/8, seed 07).

==================== ======================================================= ==================
check                cases                                                   builds
==================== ======================================================= ==================
guard                2K GI 1/16 read as GI 1/8 (seed 24)                     8K and 2K
acquisition budget   2K GI 1/16 at 10.33 to 15.42 symbols (11, 13, 32, 35),   8K and 2K
                     2K GI 1/8 at 11.32 (37), 8K GI 1/16 at 11.13 (11),
                     8K GI 1/8 at 12.15 (03)
coarse timing        2K GI 1/32 4 to 7 samples early (01, 25, 31), 2K GI 1/8  8K and 2K
                     7 early (16), 8K GI 1/32 4 early (06)
fractional offset    2K GI 1/32 (38) and 1/16 (37), 4K GI 1/32 (06), 0.0010  8K and 2K
                     to 0.0049 carrier beyond their limits
==================== ======================================================= ==================

Known limits
~~~~~~~~~~~~

The guard test assumes an SNR well above 5 dB, because the sum twice as long as the guard must
reach 3/8 (or, for GI 1/8, 7/16 of the best peak). A sampling offset takes a further share off
every peak in 8K, up to a third at 50 ppm, and at GI 1/16 only the absolute level applies. At
GI 1/4 there is no longer sum, so an echo of nearly the main path's power near the guard length
can read as GI 1/8, and its guard level is the matched peak alone. A path later than the first
and stronger than it pulls the timing towards itself. A warm check whose predicted guard is
shorter than the true one can pass, and so can a warm check whose window has drifted past its
room by less than the channel's spread (``tracking.rst``).

An echo of nearly the main path's power late in the guard keeps the mode correlator's N/32 sum weak
at GI 1/32 and 1/16, so the mode step needs three crossings one symbol apart. Its crossings also
scatter between the first path's prefix and the part where both paths overlap, and the strong ones
among them take the edges over, so a pair can read a shorter guard's spacing. When the share tests
read the same shorter guard, the vote would confirm it. The spread test refuses such pairs, and it
steps a GI 1/16 of the share tests up to GI 1/8. A GI 1/32 of the share tests is not stepped up,
because on the static rural channel the N/8 peak of a GI 1/32 stream can reach 11/16 of the N/16
peak. In the strong-echo set (above) one stream still reads a wrong guard and 7
of 240 give their result after 10 symbols, mostly because the mode step waits for crossings that
land within N/64 of one symbol of each other, and in three of them also because the cold gate's
matched peak failed the threshold once. An echo at half the guard does the same to the edges.
In 2K at GI 1/8 the first path's prefix alone holds the N/32 sum just above the threshold, and the
strong crossings where both paths overlap are often 30 to 90 samples off one symbol from each other,
against a pair window of 32 either side. They take over the steadier weak edges and pair late. Of
128 such streams (0.9 of the main path, 15 dB, run outside the tests), 10 gave their result after
more than 8 symbols and one none in the 16 symbols of its stream. Two strong stray crossings of the
2K correlator a 2K symbol apart, or three weak ones, can still take 2K on a 4K or 8K stream on a
channel with deep notches. Such a mode can pass the guard level on twice a longer sum's peak, but it
seldom passes a gate, so the attempt returns to the mode step after its second failed gate.
``known_issues.rst`` lists these.

Two-branch build
----------------

With ``MSH_ANTENNAS`` at 2 the unit takes one sample per branch (``rsmp_out_sample`` is an array
indexed by branch, with the one ``rsmp_out_valid`` and count) and the branches named in
``track_acq_branches``. Both branches see one timing and one carrier offset, so the result is one
result, but a branch with no signal must not spoil it. Acquisition runs before any weight exists,
so each branch qualifies itself by its own correlation. With one branch in the attempt or the
check, the two-branch build gives the one-branch build's result in the same clock.

================================ ============================================ ===============================
part                             per branch (``msh_acq_branch``)              shared
================================ ============================================ ===============================
samples                          8-bit rounding, sample delay (MAX_FFT x 16)  queue, schedule, slots
mode step                        the mode correlators, their product delays   the choice of the mode
                                 and sums, the crossing pairs
guard step                       its products in its own guard ring and its   the participants' sum of the
                                 four moving sums                             four, guard choice, timing,
                                                                              offset
warm check                       its own matched sum and qualification        the pass test and the result
================================ ============================================ ===============================

Cold attempt
  The attempt takes the branches of ``track_acq_branches`` at the start. Each branch's mode
  correlators run the crossing rule of the mode step on that branch's samples, and a mode is
  taken when any branch completes its pair for it. With one branch in the attempt the guard step
  then starts at once, as in release 1.0. With two, it starts N/16 samples later, and the branches
  that take part (the participants) are those whose own correlator of that mode has completed its
  pair by then, so a second branch whose prefix reads a little later on its own channel still
  takes part, and a branch with noise only does not. With ``mode_auto`` low and one branch the
  mode step is skipped as in release 1.0. With two branches only the correlators of the
  programmed mode may take the mode, and they find the participants by the same rule.

  Each branch keeps its products and energies in its own guard ring and its own four moving sums.
  The lane carries the sum of the participants' sums, halved when there are two, so it keeps the
  width of one branch and the normalized correlation is unchanged. Every sum, peak, angle and
  quality of steps 2 and 3 is therefore that of the participants together, and the rules of those
  steps are unchanged. The participants stay fixed until the attempt goes back to the mode step.
  A guard step that fails with ``mode_auto`` low starts again with the same participants.
  ``acq_track_result.branches`` is the participant mask, which cannot be empty, because a mode is
  taken only from a branch's own pair. With no branch in ``track_acq_branches`` no mode is ever
  taken, and the attempt fails at its timeout as one without a signal does in release 1.0.

Warm check
  ``track_acq_branches`` names the branches to check, those in service at the gate. With one of
  them the check is that of release 1.0 on that branch. With two, the lane carries their summed
  matched sum in its release slot and each branch's own matched sum in two added slots (s13 and
  s14), and the peak tracker follows all three over the gate. A branch is qualified when its own
  normalized correlation reaches ``acq_guard_threshold`` in the gate (edge samples included). The
  pass test, the peak position ``p``, ``frac_cfo`` and ``quality`` are then those of release 1.0
  taken on the sum when both branches qualify, or on the qualified branch's own sum when one
  does. The result carries the qualified mask. With no qualified branch the check fails, and the
  tracking unit falls back to a cold start, which picks its branches afresh. A branch that died
  during the off-time therefore neither halves the normalized peak nor sends the wake cold. The
  own sums trail the shared one by up to five clocks, so a check of two branches decides five
  clocks after the release one, still within the 96-clock bound.

Every per-branch RAM has its own wrapper and takes its accesses in the release slots, so no RAM
gets a second access in a clock. In the 8K build each branch has the sample delay of two
4096 x 16 macros, 4K-lag and 8K-lag product delays of a 256 x 48 macro each and a guard ring of
a 2048 x 64 macro. The lane takes two more slots (s9 to s14): the mode step sends each branch's
sums in turn (branch 0 in its release slots), and slots from s13 on read a third copy of the
sample's state, because the next sample's s7 copy has replaced the first by then. The peak
tracker's four entries hold the summed sum and at most two own sums, so the build takes one or
two branches, not more.

The symbol window is shared. It writes each branch's window sample to that branch's FFT lane at
the same address in the same clock, and its counter, placement, moves and tags are those of
release 1.0 (Symbol window, above).

``make test-acq`` builds the 8K testbench with ``MSH_ANTENNAS=2`` as well and runs the cases
below on it (generator set ``two``). The participants and the qualified mask that each case
expects come from the stream model (``mode_participants`` and ``warm_qualified`` in
``dv/unit/acq/acq_model.py``). A branch takes part when its own N/32-sample mode correlation
peaks at least 15% above the threshold in every symbol, and stays out when it stays 15% below it
over the whole stream. The generator refuses a case with a branch in between. The result must
meet the one-branch bounds (timing ``-3 - d`` to ``3 + d`` with ``d`` the participants' longest
echo, offset within 0.02 carrier, at most 10 symbols), and a warm pass must name a peak inside
its gate.

========================= =================================================== ======== ===================================
case                      branches                                            expected measured (mask, timing error,
                                                                                       offset error in carriers,
                                                                                       symbols or clocks)
========================= =================================================== ======== ===================================
``two_both_2k``           two-path and urban channels, 15 dB each, GI 1/8     both     both, ``e`` 5 (d 46), 0.0005, 5.01
``two_both_4k``           three-path and two-path, 15 dB each, GI 1/32        both     both, ``e`` 0, 0.0000, 4.69
``two_dead_2k``           noise only on branch 0, two-path on branch 1,       branch 1 branch 1, ``e`` 2, 0.0021, 4.10
                          GI 1/16
``two_weak_2k``           branch 1 25 dB weaker (-10 dB SNR), GI 1/4          branch 0 branch 0, ``e`` 0, 0.0008, 4.33
``two_override_4k``       two-path and three-path, mode and guard             both     both, ``e`` 0, 0.0014, 4.84
                          programmed (4K, GI 1/8)
``two_noise_8k``          noise only on both, timeout 3                       fail     fail after 3 periods, exact
``two_warm_both_2k``      warm check, one path and two paths, GI 1/8          both     both, peak 11 (gate 2..17), 0.0006, 84 clocks
``two_warm_dead_2k``      warm check, branch 1 noise only                     branch 0 branch 0, peak 9 (gate 2..14), 0.0024, 84 clocks
========================= =================================================== ======== ===================================

Five cases of the one-branch default set also run on the two-branch build with one branch
enabled (``cold_2k_1_8``, ``warm_pass_2k`` and ``override_4k`` on branch 0, ``cold_2k_1_16``
and ``warm_drift_8k_pp`` on branch 1), with noise on the other branch. Their result lines,
including the warm answer's clock count, must equal those of the one-branch build field by field
(``dv/unit/acq/acq_same.py``), and they do. The one-branch build's result and warm lines of
``make test-acq`` were also compared, outside the suite, with a run of the release RTL, and are
the same line by line in both the 8K and the 2K build.

With the mode programmed, two branches still run the mode step to find their participants, so
``two_override_4k`` takes 4.84 symbols where the one-branch ``override_4k`` takes 3.22.

Not built or not run: the two-branch 2K-maximum build, ``test-acq-sweep`` and ``test-acq-limits``
on the two-branch build, and an abort, reset or echo case with two branches at unit level. The
two-branch top feeds branch 1's samples and the tracking unit's ``track_acq_branches`` to the unit,
and its results are in the Coverage plan (Two-branch build).
