Front end
=========

The front end takes the tuner's ADC stream at 16 MS/s, cleans it up and derotates it in the input
conditioning (``msh_input_cond``), and resamples it to the elementary rate of the channel in the
resampler (``msh_resampler``). Both units run on the front-end clock and never stall. Their ports
are those of ``doc/units.rst``.

Input conditioning
------------------

A sample is accepted when ``adc_valid`` is high and no sample was accepted in the clock before, so
samples two clocks apart are both taken. A sample that follows an accepted one in the next clock is
dropped and ``cond_reg_adc_drop`` pulses in the clock after it. Every accepted sample passes these
steps and leaves on ``cond_rsmp_sample`` exactly 10 clocks after its ``adc_valid``.

1. The sample is left-aligned to Q1.15, whatever ``ADC_W`` is, so ADC full scale is 14-bit full
   scale at the output.
2. DC removal (``cfg.dc_enable``) subtracts a leaky-integrator estimate per rail,
   ``dc += (x - dc) / 2^k``. The estimate is held as an integrator of the output in units of
   2^-16 LSB, and its value over 2^16, rounded half up to the internal LSB, is the estimate
   subtracted. Each output enters the integrator multiplied by 2^(16 - k). After a reset, and
   while the removal is disabled, ``k`` is 10. It steps up by one every 4,096 accepted samples and
   holds at 16 from sample 24,576 (1.5 ms) on. The short start takes a tuner's DC out quickly, by
   a factor of about e^-7.9 over the six start stages. The final time constant of 65,536 samples
   (4.1 ms) puts the highpass corner near 39 Hz, 1.4% of the 2.79 kHz carrier spacing of a 5 MHz
   2K channel, so once the start residue has decayed the carriers next to DC keep their MER. The
   later start stages last less than their own time constant, so the estimate leaves them holding
   some of the signal's own content near DC, and this residue decays only with the final time
   constant (see the weaknesses in ``known_issues.rst``). In ``b_wide_2k_g32_tu`` the six carriers
   next to the ADC's DC differ from a run with the removal disabled by 6 to 12 dB below the mean
   carrier power in the first compared symbols. Disabled, nothing is subtracted and the estimate
   is cleared by the samples.
3. Blind I/Q correction (``cfg.iq_enable``) keeps I and corrects Q as ``Qout = g * (Q - eps * I)``.
   Two loop integrators with a step of 2^-12 take ``I * Qout`` into ``eps`` and ``I^2 - Qout^2``
   into ``g``, so the corrected pair settles at ``E[I Qout] = 0`` and ``E[I^2] = E[Qout^2]``.
   ``eps`` is clamped to plus or minus 1/2 and ``g`` to 1/2 up to 2. Disabled, the multipliers take
   ``eps = 0`` and ``g = 1`` and the path is exact. The gain multiply splits ``g`` at bit 8 into two
   partial products, which are summed with the rounding in the next clock. The step is small because
   the loops' jitter lands on every carrier as noise. A step of 2^-8 cost about 0.55 dB of MER at 25
   dB SNR in the 2K rural runs at 5 and 8 MHz (``t2k_bw5_ra`` against ``t2k_bw5_ra_nocond``). The
   price is a slow loop. Its time constant is ``1 / (2^-12 P)`` samples for the phase and half that
   for the gain, where ``P`` is ``E[I^2]`` over full scale squared. That is about 210,000 samples
   (13 ms) in the test below, at a rail RMS of about -17 dBFS, and about 820,000 samples (51 ms) at
   the AGC's usual -20 dBFS target.
4. The NCO derotates by ``e^{-j 2 pi phi}``. The 24-bit phase word of a sample is taken when it is
   accepted, and the accumulator then steps by ``cfg.nco_offset + word``, where ``word`` is the
   last ``track_cond_nco_freq`` taken by ``track_cond_nco_load``. A load in clock ``t`` is used from
   the first sample accepted after ``t``, and it changes only the step, so the phase never jumps.
   Sine and cosine (``msh_sincos``, top 16 phase bits) run alongside steps 2 and 3, and the complex
   multiply (``msh_cmul``) rounds and saturates to 14 bits. The multiply splits the rotation at
   bit 8 into two partial products and sums the upper half in a clock of its own, which is one of
   the 10 clocks.

A reset clears the phase, the frequency word, both estimates and the pipeline, so the first sample
after the release is accepted and starts from phase 0.

====================== ============================ ==========================================
point                  format                       note
====================== ============================ ==========================================
internal samples       signed 16 bits, Q1.15        saturated after DC removal and gain
``eps``, ``g``         Q.16 multiplier operands     integrators kept in Q.30
sine, cosine           signed 16 bits, 32,767 = 1   from the top 16 bits of the phase word
output                 signed 14 bits               rounded half up, saturated
====================== ============================ ==========================================

Retained loop state
-------------------

From scratch, the DC removal needs 1.5 ms for its start stages and the I/Q loops 13 to 51 ms to
settle, against the 8 symbols (about 2 ms in 2K) that a warm wake is given, and the short start
stages notch the carriers next to DC while they run. Because the core is held in reset while the receiver sleeps, we keep both loops' state in the
power controller's retention registers with the tuner gain and load it back at the wake, so the
loops carry on where they stood. The input conditioning shows its state on ``cond_loop_state``
(``msh_cond_retain_t``) in every clock:

============ ================================ ===================================================
field        format                           content
============ ================================ ===================================================
``dc_i``,    signed ``COND_DC_W`` (24) bits,  DC estimate per rail, bits 32 to 9 of the
``dc_q``     2^-7 of the Q1.15 LSB            integrator
``dc_stage`` ``COND_DC_STAGE_W`` (3) bits     start stage of the DC removal, 0 to 6, time
                                              constant 2^(10 + stage)
``iq_gain``  signed ``COND_IQ_W`` (19) bits,  the gain ``g`` the multiplier uses, 32,768 to
             Q.16                             131,071
``iq_phase`` signed ``COND_IQ_W`` bits, Q.16  the phase term ``eps`` the multiplier uses,
                                              -32,768 to 32,768
============ ================================ ===================================================

The DC estimate never leaves the input range, so bit 33 of its integrator only repeats the sign,
and the bits below bit 9 are below 2^-7 of an LSB. The I/Q fields are the multiplier operands,
so the integrators' bits below 2^-16 are not kept. An error of 2^-16 in ``g`` or ``eps`` leaves an
image more than 90 dB down.

``cond_loop_restore`` in clock ``r`` loads ``cond_loop_restore_value`` into each loop that is
enabled in that clock (``cfg.dc_enable``, ``cfg.iq_enable``), and a disabled loop ignores it. The
DC integrators take the retained estimates shifted up by 9 bits, the DC estimate that the sample
accepted in clock ``r`` subtracts is the retained estimate rounded half up to the Q1.15 LSB, and
the stage takes the retained stage with its count of 4,096 samples started again (a stage above
6 is taken as 6). The I/Q integrators and the multiplier operands both take the retained gain and
phase, clamped to the loops' range. A restore wins over a loop update in the same clock, and the sample accepted in
clock ``r`` is the first to use the restored state. Samples accepted before ``r`` that are still
in the pipeline can update the I/Q integrators after the restore. The receiver restores in the
core's first clock out of reset, when the pipeline is empty. Sampled once more after the restore,
``cond_loop_state`` returns the restored word, clamped as above.

A restored loop therefore continues from its retained state, and a final stage stays final, so
the start stages are not run again after a wake. We retain the stage rather than jump to the last
one because a locked entry can come before the start stages have ended, and an estimate taken
then has not settled yet. The estimates belong to the tuner and the ADC, as the gain does, so the
power controller restores them after every locked entry, also when the wake is cold
(``power.rst``, Warm start). A tuner whose DC or imbalance changed while it was off is followed
by the loops at their restored speed.

Restarting from scratch after every wake cost 0.8 to 0.9 dB of MER in the symbols after the wake
in the top-level tests ``t2k_wake_late`` and ``t2k_warm_m01_p2``, on the build before the state was
retained. Copies of both tests with the DC removal disabled, run outside the suite, met the 0.5 dB
margin, while copies with only the I/Q correction disabled lost as
much as before, so the loss came from the DC removal's start stages, which span the first five
symbols after the wake. The model's channel has no DC or imbalance, so the I/Q loop stayed at its
identity start and cost nothing there. With the state restored, the MER after the wake is
23.13 dB against the model's 23.33 dB in ``t2k_wake_late`` (22.56 dB before) and 23.48 dB against
23.56 dB in ``t2k_warm_m01_p2`` (22.88 dB before), measured with ``make test-top-long``.

=========================== ===== ================== =================================================
port                        dir   type               meaning
=========================== ===== ================== =================================================
cond_loop_state             out   msh_cond_retain_t  DC and I/Q loop state, for retention
cond_loop_restore           in    pulse              load the restore value into the enabled loops
cond_loop_restore_value     in    msh_cond_retain_t  state to load
=========================== ===== ================== =================================================

AGC loop
--------

The loop sets the tuner gain word so that the mean power of the ADC samples meets
``cfg.agc_target``. It measures the accepted samples as they arrive, before DC removal, so a DC
offset counts as power and clipping is seen on the raw codes. It is designed for this tuner law,
where the analog signal is multiplied by ``10^((g - 512) / 320)`` for word ``g`` (1/16 dB a word,
0 dB at 512) and the ADC maps plus and minus 1.0 to plus and minus ``2^(ADC_W-1) - 1``, rounding
and clipping. Any monotonic law converges. Its slope scales the loop gain, and the tests also run
laws 0.7 and 1.6 times as steep.

After every change of the word the loop lets 32 accepted samples pass for the tuner to settle (the
holdoff), then sums ``I^2 + Q^2`` over the next 256 accepted samples (the block) with two registered
multipliers, and counts the clipped samples, those with ``|I|`` or ``|Q|`` at least
``2^(ADC_W-1) - 1``. The block gives one step, computed without a divider in the log domain:

1. ``L(v) = 256 e + f + floor(11 f (256 - f) / 2^13)`` for ``v`` greater than zero, where ``e`` is
   the position of the leading one and ``f`` the eight bits below it (zeros where there are none).
   This is ``256 log2(v)`` within 4.3 (0.05 dB). ``L(0)`` is 0.
2. The error is ``D = L(agc_target) - L(sum) + 256 (2 ADC_W - 10)``, in 1/256 of an octave of
   power. Positive means the signal is too weak.
3. The full step is ``s = floor(|D| 12,330 / 2^16)`` words (16 words per dB), and the word moves by
   ``floor(s / 2^agc_shift)`` in the direction of ``D``.
4. When 4 or more samples of the block clipped, the word instead goes down by ``s`` or by 96 words
   (6 dB), whichever is larger, and ``agc_shift`` is not applied. Clipping lowers the measured
   power, so this step never overshoots for the design law.
5. The word is clamped to 0 to 1,023.

``cfg.agc_target`` is the target of ``E[I^2 + Q^2] / FS^2`` in units of 2^-16, with
``FS = 2^(ADC_W-1)``, so it means the same level for every ``ADC_W``. A target of ``T`` dBFS is
``round(65,536 * 10^(T/10))``. The default build wants about -20 dBFS, which is 655 (0x028F) and
leaves 23 dB between the RMS of each rail and full scale. ``agc_shift`` 1 halves each error and
settles a 30 dB step within a 2K symbol. A larger shift is slower and quieter. Shift 0 takes the
whole error at once and leaves no margin for a law steeper than the design law.

If the last sample of a block is accepted in clock ``t``, the new word shows on
``cond_tuner_gain`` in clock ``t + 9``, samples accepted in clocks ``t + 1`` to ``t + 8`` are not
used, and the holdoff counts the samples accepted from clock ``t + 9`` on. ``agc_target`` is read
in clock ``t + 3`` and ``agc_shift`` in clock ``t + 8``. The word therefore changes at most once
per 288 accepted samples (72 us at 16 MS/s). Because the step is truncated towards zero, a steady
signal stops the word once the error is below ``2^agc_shift`` words. With ``agc_shift`` 1 or more
and a law at most twice as steep as the design law, a step takes at most the whole error, so a
steady signal settles without a limit cycle. On a noise-like signal the power of a 256-sample
block varies by about 0.27 dB (one standard deviation), so the word wanders by a few words around
the target.

With ``cfg.agc_enable`` low the word follows ``cfg.agc_manual_gain`` one clock later and the loop
counts nothing. In the first clock with ``agc_enable`` high the holdoff starts, and the loop steps
from the word it finds, so a switch from manual to automatic starts from the manual word.

``cond_gain_restore`` in clock ``r`` loads ``cond_gain_restore_value`` into the word, which shows
in clock ``r + 1``. It drops a step still in the pipeline and starts a holdoff with the samples
accepted after ``r``. In manual mode a restore is ignored. The power controller uses it to reload
the retained word after a wake.

A reset drives the word to 0 and ``cond_tuner_gain_valid`` low, and the top does not follow the
word meanwhile. In the first clock after the release the word is loaded, with
``cond_gain_restore_value`` if ``cond_gain_restore`` is high in that clock and ``agc_enable`` is
set, otherwise with ``agc_manual_gain``. The word and ``cond_tuner_gain_valid`` show in the
second clock, and a sample accepted in the first clock already counts towards the holdoff.

======================= ===== ============ =================================================
port                    dir   type         meaning
======================= ===== ============ =================================================
cond_tuner_gain         out   [GAIN_W-1:0] gain word, unsigned, larger is more gain
cond_tuner_gain_valid   out   logic        the word is loaded, low from reset to its second clock
cond_gain_restore       in    pulse        load the restore value (retention)
cond_gain_restore_value in    [GAIN_W-1:0] word to load
======================= ===== ============ =================================================

Resampler
---------

The prefilter is the symmetric 31-tap FIR of ``map_rsmp_coef`` (tap 0 the centre, Q1.15) at the
ADC rate. Because two accepted samples can be two clocks apart, each sample is filtered in two
clocks as two rails, real then imaginary. Each rail's 15 symmetric pairs are pre-added, each of the
16 sums has its own multiplier and coefficient, and a two-level adder tree gives the rail with two
extra fraction bits (16 bits). With samples at least four clocks apart, eight multipliers would do,
but the two-clock input rule would then need a FIFO that can overflow.

The Farrow interpolator keeps the last four filtered samples ``x[-1]`` to ``x[2]`` per rail and
evaluates ``((c3 mu + c2) mu + c1) mu + x[0]`` by Horner's rule, where each ``c_p`` is a fixed
weighted sum of the four samples. Each of the 12 constant products is taken as two partial
products on the weight split at bit 8, registered with the window, and the halves are added in the
next clock, because a whole constant product in one clock left no margin at 64 MHz. The rails
share three Horner multipliers. Each Horner step takes three clocks: the coefficient is split at bit 12 into two
partial products with ``mu``, these are summed with the rounding, and the sum is added to the next
coefficient. The weights are not Lagrange's. At the edge of an 8 MHz channel (0.238 of the ADC
rate) a cubic Lagrange interpolator loses up to 0.9 dB depending on ``mu``, and the pattern of
``mu`` spreads that error onto other carriers. Behind a channel that slopes by 15 dB across the
band this cost 0.9 to 1.6 dB of equalized MER in the top-level tests. The weights below are the
least-squares fit to an ideal delay over the 8 MHz occupied band and every ``mu``, exact at
``mu = 0``, made by ``dv/unit/frontend/farrow_design.py``. Their largest error in that band is
-29.7 dB and their RMS error -42.5 dB, against -20.3 and -32.3 dB for Lagrange, and narrower
channels see less.

========== ================ ================ ================
sample     weight in c1     weight in c2     weight in c3
========== ================ ================ ================
``x[-1]``  -7592            11083            -3475
``x[0]``   -5736            -20953           10294
``x[1]``   16655            10194            -10482
``x[2]``   -4003            310              3711
========== ================ ================ ================

The weights are in Q2.14.
The rate accumulator holds, in input samples with 30 fraction bits, how far the next output lies
after the centre sample of the newest window. Each new window moves the centre on by one sample.
When the distance is below one, the output is taken at ``mu`` equal to the distance (its top 16
bits), and the step ``cfg.rate_nominal + track_rsmp_rate_corr`` is added. The step is above one, so
no input gives two outputs, and a drifting ``mu`` that crosses a whole sample simply moves the
output to the neighbouring window, with no sample skipped or doubled. Output ``k`` after a reset
therefore sits at prefilter time ``k * step - 2``, the prefilter having started from zeros.

The decision for an input sample is made 6 clocks after its ``cond_rsmp_valid``. A rate
correction taken by ``track_rsmp_rate_load`` in clock ``t`` is added at every decision after
``t``. An output leaves 19 clocks after the ``cond_rsmp_valid`` of the sample that completes its
window, and ``rsmp_out_count`` numbers the outputs from 0 after a reset, wrapping at 2^24.

Prefilter coefficients
----------------------

The register file holds the coefficients, and firmware must load the set of the channel's
bandwidth while ``CTRL.RUN`` is 0. A hardware reset restores the 8 MHz set, which matches the
reset bandwidth and nominal rate, and a soft reset keeps the loaded set. The set matters because
everything the ADC delivers above the stop edge folds onto the occupied band when the resampler
decimates to the elementary rate. The 8 MHz set passes up to about 4.6 MHz and stops from 5.3 MHz,
so in a 5 MHz channel most of the noise between 3.3 and 5.3 MHz folds into the band. The
top-level test ``t2k_bw5_ra`` ran that way before its testbench loaded the set and lost 2.7 dB of
MER against the model (25.15 against 27.84 dB). With the set loaded it gives 27.63 against
27.76 dB (``make test-top``), and 27.72 dB with the DC removal and I/Q correction off
(``t2k_bw5_ra_nocond`` in ``make test-top-long``). With the earlier DC time constant of 2^13 and I/Q step of 2^-8 it gave
26.68 dB, because the DC notch took carriers 851 and 852 down to 6.1 and 12.4 dB and the I/Q
loops' jitter cost most of the rest.

The sets below are designed by ``dv/unit/frontend/prefilter_design.py`` (SciPy ``firwin`` with a
Kaiser window, the cutoff at half the elementary rate and the window's attenuation set by the
transition band a 31-tap filter allows). The pass edge is the occupied half-band (6,817 of 8,192
bins) and the stop edge the frequency that folds onto the pass edge. For every bandwidth the
elementary rate plus the pass edge lies above 8 MHz, so all of the band above the stop edge folds
onto the occupied band and nothing else does. The figure that counts for the MER is therefore the
aliased noise rejection, the in-band power of white ADC noise over the power that folds onto the
band. At 40.5 dB for 5 MHz, folded noise raises the in-band noise by less than 0.001 dB. The
passband ripple is static and the channel estimator takes it out with the channel. The table is
the script's output (``prefilter_design.py --table``).

========== ========= ========= ======= ========= ======== =======================================
bandwidth  pass edge stop edge ripple  rejection aliased  coefficients 0 (centre) to 15
                                                 noise
========== ========= ========= ======= ========= ======== =======================================
8 MHz      3.80 MHz  5.34 MHz  0.06 dB 48.0 dB   61.2 dB  18711 10074 -2184 -2510 1769 724 -1224
                                                          0 701 -233 -308 220 84 -124 0 40
7 MHz      3.33 MHz  4.67 MHz  0.11 dB 42.3 dB   56.4 dB  16399 10363 0 -3254 0 1728 0 -1020 0
                                                          605 0 -342 0 172 0 -69
6 MHz      2.85 MHz  4.00 MHz  0.19 dB 39.1 dB   48.5 dB  14034 10101 2207 -2572 -1848 776 1354 0
                                                          -844 -297 420 325 -137 -229 0 111
5 MHz      2.38 MHz  3.34 MHz  0.34 dB 34.4 dB   40.5 dB  11688 9343 3999 -742 -2359 -1157 637
                                                          1181 416 -487 -620 -115 323 294 0 -173
========== ========= ========= ======= ========= ======== =======================================

Verification
------------

``make test-frontend`` builds each testbench with Verilator (assertions on, registers from random
values) for ``ADC_W`` 12 and 8, plays stimulus made by ``dv/unit/frontend/frontend_tests.py`` and
compares every output with the reference model in ``frontend_model.py``, which is written from the
contracts above in floating point. Output clocks, drop clocks and output counts must match exactly.
The bound checkers in ``rtl/input_cond/chk`` and ``rtl/resampler/chk`` check the drop rule, the
fixed latencies, the pairing of rails, the output count and the output spacing, and that a
restore of an in-range word shows on ``cond_loop_state`` in the next clock, and that the DC
estimate registered by a restore is the retained estimate rounded half up to the LSB.

``cond12_restore`` plays a tuner with a DC offset and an imbalance of -0.8 dB and -2.5 degrees.
The testbench takes ``cond_loop_state`` as the retention registers would, once in the third DC
stage and once with every loop settled, resets the unit for 20 clocks and restores the word in
the first clock after the reset, with a sample in that clock. The check converts each retained
word by the table above and compares it with the model's loop state at the same point, then
restores the model with it and compares the outputs after each restore. Run without the
restores, the same check fails on the outputs after the first one.

=================================== ============ ========== =====================================
bound                               limit        measured   test (``make test-frontend``)
=================================== ============ ========== =====================================
NCO output against the model        1.5 LSB      1.11 LSB   cond12_nco, cond8_nco (1.08)
NCO phase step error, loads incl.   2e-3 rad     3.5e-4 rad cond12_nco, cond8_nco
NCO mean frequency error            0.5 Hz       0.02 Hz    cond12_nco, cond8_nco
DC removal against the model        60 dB        72.6 dB    cond12_dc, cond8_dc (71.9 dB)
residual DC at the end of the run   1 LSB        0.21 LSB   cond12_dc (input offset 1,110 LSB)
DC step, against the integer rules  exact        exact      cond12_dc_step, cond8_dc_step
image rejection, 1 dB and 3 degrees 40 dB        49.5 dB    cond12_iq (24.1 dB in the first window)
samples until image rejection holds              294,912    cond12_iq (8,192-sample windows)
retained DC against the model       0.05 LSB     0.002 LSB  cond12_restore (stages 2 and 6)
retained I/Q correction, model      2e-3         7.1e-5     cond12_restore
outputs after a restore, model      60 dB        71.9 dB    cond12_restore (73.3 dB, settled)
image rejection after a restore     40 dB        41.7 dB    cond12_restore (first window)
output with drops, against input    1 LSB        0 LSB      cond12_drop, cond8_drop (994 drops)
mid-stream resets, against model    1.5 LSB      1.09 LSB   cond12_reset, cond8_reset
resampler against the model         60 dB        70.0 dB    rsmp_bw8, rsmp_bw7, rsmp_bw6, rsmp_bw5
folded noise rejection, 8 MHz       30 dB        62.7 dB    rsmp_alias8 (model 62.9 dB)
folded noise rejection, 7 MHz       30 dB        56.2 dB    rsmp_alias7 (model 56.3 dB)
folded noise rejection, 6 MHz       30 dB        49.6 dB    rsmp_alias6 (model 49.7 dB)
folded noise rejection, 5 MHz       30 dB        41.4 dB    rsmp_alias5 (model 41.4 dB)
folded noise against the model      0.5 dB       0.2 dB     every rsmp_alias test
alias tests against the model       60 dB        68.3 dB    rsmp_alias8 to rsmp_alias5
resampler largest error             3 LSB        0.88 LSB   every rsmp test
plus and minus 50 ppm, 7 MHz        60 dB        70.5 dB    rsmp_ppm_up, rsmp_ppm_down
error within 20 outputs of a wrap   3 LSB        0.78 LSB   rsmp_ppm_up (2 wraps), _down (3 wraps)
rate loads, input two clocks apart  60 dB        70.5 dB    rsmp_load (12 loads up to 1,000 ppm)
mid-stream resets                   60 dB        70.5 dB    rsmp_reset
=================================== ============ ========== =====================================

The DC step tests apply a constant from reset, with no noise, through the six start stages and
six final time constants, and compare every output with an integer form of the rules above: the
integrator takes each output times 2^(16 - k), the estimate is the integrator over 2^16 rounded
half up, and at phase 0 the multiply by 32,767 rounds half up to 14 bits. A bias of a single LSB
in the estimate's rounding shifts the decay and shows in the first samples (index 9), and rounding
ties down instead of up shows at index 273. A rounding constant one above a half, an error of
2^-16 LSB, was tried on a copy and passes, because the integrator never lands just below a tie in
this run. The DC test measures the residual as the output's mean over its last two time
constants, after the start stages and six time constants.

The limits are the unit specification's. The input is a six-tone signal across the occupied band at
a peak near -7 dBFS for the resampler, and a constant, tones with noise, or random samples for the
input conditioning. The alias tests add complex white noise of 2,000 LSB RMS over every frequency
above the stop edge to two tones. The model's outputs for the tones alone are subtracted from the
design's outputs and from the model's own, and the in-band power that is left is the folded noise.
The rejection compares it with the in-band power that white noise of the same density would have
had. It measures the prefilter and the Farrow interpolator together, so it lies within 1.7 dB of
the table's aliased noise. The 30 dB limit keeps folded ADC noise 30 dB below the in-band noise,
where it costs less than 0.005 dB of MER. The reset tests release every reset into a clock with a sample, which is
accepted. Not tested yet: the clamps of the I/Q loop.

The AGC tests (``cond12_agc_*``, and ``rise``, ``fall``, ``manual`` and ``reset`` also as
``cond8_agc_*``) close the loop in the testbench. The stimulus holds analog samples and the tuner
table, and the testbench turns each sample into ADC codes with the word the top held 4 clocks
earlier, by the law above in integer arithmetic. ``frontend_model.agc_loop`` runs the same tuner
and the loop as this section describes it, clock by clock, and every logged change of
``cond_tuner_gain`` must equal the model's in clock and value. Its ADC codes then feed the
conditioning model, which saturates as the table of formats says, and the outputs are compared as
in the other tests. The signal is complex white Gaussian noise, or a tone for ``agc_steady``, at
the levels given below against full scale at word 512. The ideal word is where the law meets the
target of -20 dBFS (655), and the settling time runs from a level step until the word stays within
1 dB of it. The steady-state figures are taken over the last 4,000 samples of each level, with
``agc_shift`` 1 unless noted.

================================== ================= ============== ================================
bound                              limit             measured       test (``make test-frontend``)
================================== ================= ============== ================================
gain word changes against model    exact             exact          every conditioning test
settling, 30 dB step, design law   3,696 samples     1,630 samples  agc_fall (-20 dB after +10 dB)
settling, the other 30 dB steps    3,696 samples     1,449, 1,339   agc_rise, agc_fall, also cond8
settling, laws 0.7 and 1.6 times   3,696 samples     1,919, 869     agc_shallow, agc_steep
steady-state word against ideal    8 words (0.5 dB)  2.5 words      agc_rise, _fall, _steep, _shallow
word movement on a settled tone    1 word            0 words        agc_steady (-26 dB)
word spread on noise, peak to peak not specified     5 to 9 words   same tests
first step of a clipped block      96 words          352 words      agc_clip (+10 dB, shift 4)
clipped samples after that step    4                 0              agc_clip
4 clipped samples, 3 clipped       -96, above -96    -96, 0 words   agc_clip (pulses in a block)
4 clipped samples at word 95       word 0            0              agc_clip (the sum is -1)
word at the ends of its range      0 and 1,023       held           agc_limits (+20 dB, -70 dB)
first step after manual to auto    288 samples       290 samples    agc_manual (two switches)
word after a restore               value, next clock 7 restores     agc_restore
word after a reset                 manual, 2nd clock 3 resets       agc_reset (one in a block's wait)
================================== ================= ============== ================================

The settling limit is one 2K symbol at 8 MHz and guard 1/32 in ADC samples, the shortest symbol in
which the loop must settle. The restore test covers the first clock after reset, a block in
progress, the clock of an update, a clock between a block's end and its update, and two restores
in manual mode, one of them in the first clock after a reset. The reset test releases every reset
into a clock with a sample. The clamp of the word is tested with steps far past either end and
with a sum of exactly -1. On noise the word's standard deviation was 2.3 words, a figure computed
outside the suite on the loop's first build.

Two-branch build
----------------

With ``MSH_ANTENNAS`` set to 2 both units carry two branches. Both branches' samples come on the
one ``adc_valid`` (Interface chapter, Two-branch build), so one acceptance decision covers both,
and a dropped pair gives one ``cond_reg_adc_drop`` pulse.

============================== ============================================ =====================================
part                           per branch                                   shared
============================== ============================================ =====================================
input conditioning             left alignment, DC removal, I/Q correction,  acceptance of the sample pair, NCO
                               AGC loop, gain word and level, derotation    phase accumulator and frequency
                               multiply                                     word, sine and cosine
resampler                      prefilter delay line and datapath, Farrow    rate accumulator, decision, ``mu``,
                               window and datapath                          output count and valid, coefficients
retention                      gain word, DC and I/Q loop state             none
============================== ============================================ =====================================

The per-branch parts are written once and repeated by a ``generate`` loop over ``ANTENNAS``. In
the input conditioning they sit in ``msh_input_cond_branch``, and in the resampler the prefilter
and the Farrow interpolator each take a lane per branch. The NCO steps once per accepted pair and
both derotation multiplies use its sine and cosine, so both branches are turned by the same
phase. The resampler makes one decision per input sample and hands the same ``mu`` to both Farrow
datapaths, so both branches are sampled at the same instants, and ``rsmp_out_valid`` and
``rsmp_out_count`` go out once with one sample per branch. Every latency of this chapter holds for
both branches and in both builds (10 clocks through the input conditioning, 19 through the
resampler).

Each branch's AGC loop runs the rules of the AGC loop section on its own samples and drives its
own gain word, with the one ``AGC_TARGET``, ``AGC_SHIFT`` and manual gain. ``cond_reg_level``
shows ``L(sum) - 256 (2 ADC_W - 10)`` of the branch's last block, loaded in the clock the word
would change, so a loop at its target reads ``L(AGC_TARGET)``. It holds while the loop counts
nothing and is 0 after a reset. ``cond_tuner_gain_valid`` stays one bit and is high once any
branch's word is loaded. A branch that has never been enabled since the reset keeps the word 0.

Ports
~~~~~

Every port not listed is the release port. With one branch each array has one entry of the
release width, so the one-branch top connects as before.

=========================== ===== ========================================== ==================================================
port                        dir   type                                       meaning
=========================== ===== ========================================== ==================================================
adc_i, adc_q                in    ``[ANTENNAS-1:0][ADC_W-1:0]``, signed      each branch's ADC sample
pwr_branch_front_enable     in    ``msh_branch_mask_t``                      the branch is on (both units)
cond_gain_restore_value     in    ``[ANTENNAS-1:0][GAIN_W-1:0]``             each branch's retained word
cond_loop_restore_value     in    ``msh_cond_retain_t [ANTENNAS-1:0]``       each branch's retained loop state
cond_loop_state             out   ``msh_cond_retain_t [ANTENNAS-1:0]``       each branch's loop state
cond_tuner_gain             out   ``[ANTENNAS-1:0][GAIN_W-1:0]``             each branch's gain word
cond_reg_level              out   ``[ANTENNAS-1:0][BRANCH_LEVEL_W-1:0]``     each branch's level, for ``BRANCHa_LEVEL``
cond_rsmp_sample            out   ``msh_sample_t [ANTENNAS-1:0]``            each branch's conditioned sample
rsmp_out_sample             out   ``msh_sample_t [ANTENNAS-1:0]``            each branch's resampled sample
=========================== ===== ========================================== ==================================================

``cond_gain_restore`` and ``cond_loop_restore`` stay single pulses, and each branch loads its own
entry. ``pwr_branch_front_enable`` and ``cond_reg_level`` are also ports of the one-branch build,
where the top ties the enable high and leaves the level for the branch status.

A branch that is off
~~~~~~~~~~~~~~~~~~~~

While a branch's bit of ``pwr_branch_front_enable`` is low, the branch takes no sample and no
restore. Its loops, its gain word and its level hold, as the status registers show them after a
leave, and ``cond_rsmp_sample`` carries zeros for it at every ``cond_rsmp_valid``. In the
resampler its delay line and window hold and ``rsmp_out_sample`` carries zeros for it. A branch
whose bit is high in the first clock after the reset is started by the reset itself.

The first clock in which the bit is high again starts the branch as a reset would. The DC removal
starts its stages from an empty estimate, the I/Q correction from identity, and the AGC loads
``AGC_MANUAL_GAIN`` in the next clock and starts a holdoff in which the sample of that first
clock already counts. The level reads 0. A restore in that clock loads the retained word and state
instead, as after a reset. In the resampler the start empties the branch's delay line, keeping
the sample of that clock so that the branch stays in step with the other one, and the Farrow
window is emptied 5 clocks later, when the first prefilter output from the new line arrives. So
from the start on, the branch gives exactly what it would give had its input been zero before
the start. Outputs of windows still in the pipeline at the start, which leave in the next 19
clocks, are not defined. The settle time (``DIVERSITY.SETTLE``) covers this start.

Branch clocks
~~~~~~~~~~~~~

In the two-branch build each branch's per-branch logic runs on its own gated clock
``clk_branch_front[a]``, which the top makes with one ``msh_clock_gate`` per branch (Power
controller chapter, Two-branch build). Both units take the branch clocks on ``clk_branch`` and
report ``cond_pwr_branch_busy`` and ``rsmp_pwr_branch_busy``, which stay high for 31 clocks after
the branch's enable falls. That is longer than the AGC's measurement pipeline, the derotator
multiply and the resampler's window enable and Farrow pipeline, so whatever the branch took
before it left finishes with its clock running. The one-branch build runs every branch part on the
unit's clock and does not read ``clk_branch``.

=============================== ================================================ ===============================================
unit                            on the branch clock                              on ``clk_front``
=============================== ================================================ ===============================================
input conditioning              ``msh_input_cond_branch`` (DC, I/Q, AGC), the    acceptance, start detection, drain count, NCO,
                                derotator's multiplier                           sine and cosine, derotator valid and masks
resampler                       prefilter delay line and datapath, Farrow window start detection, drain count, rail sequence,
                                and datapath                                     rate accumulator, ``mu``, count, valids, masks
=============================== ================================================ ===============================================

A gated branch holds its last values, but the ports must show zeros for it. The shared side
therefore carries a mask per branch beside the valid pipeline. The derotator registers each
branch's input valid when the sine and cosine are ready and shifts it with the product valid, and
the Farrow interpolator loads the branch's window enable with each output. The output is the
branch's product or sample ANDed with its mask, with the latency of the release, so it equals what
the flop-enable design gave. A gated derotator lane already holds zero products, because the
multiplier runs on zeros during the drain, so ``cond2_enable`` passes with or without its mask. A
gated Farrow lane holds its last sample, and without the mask ``rsmp2_enable`` fails on the
checker's ``a_off_lane_zero``. The output valids no longer come from branch 0's multiplier, so a
gated branch 0 does not stop branch 1's outputs. The start on the rising enable is unchanged,
because the gate passes the first clock edge in which the enable is high.

Verification
~~~~~~~~~~~~

``make test-frontend`` also builds both testbenches with ``MSH_ANTENNAS`` 2 and ``ADC_W`` 12 and
runs the seven cases below, made by ``dv/unit/frontend/frontend_two_tests.py``
(``make test-frontend-two`` runs them alone). The testbenches give every branch its own tuner with
the release law, driven by the branch's word, and make each branch's clock with ``msh_clock_gate``
from the branch's enable and the unit's busy flag, as the top does, so a branch that is off has
its clock stopped. In ``cond2_dual``, ``cond2_enable``, ``rsmp2_dual``
and ``rsmp2_enable`` each branch's log is checked against the unit model run on that branch's
input alone, exactly for output clocks, drops, gain words and levels, with the release limits for
the output values. Each of these also plays branch 0's part of its stimulus through the
one-branch build, and branch 0's outputs, drops, gain words, loop states and levels must equal
that log line for line. In ``cond2_dual`` the two settled words are 194 and 190 words apart in
the two halves of the run, against 192 for 12 dB. The ``alone`` cases play a one-branch test
(``cond12_restore``, ``cond12_agc_reset``, ``rsmp_load``) on branch 1 with branch 0 off and fed
other samples, and branch 1's log must equal the one-branch build's log of that test line for
line, while branch 0 shows zeros and never moves its word or level. ``alone_restore`` takes branch
1's loop state and restores it after two resets, so branch 1's retention is covered there.

======================================= ============= ==================== ======================================
bound                                   limit         measured             test (``make test-frontend``)
======================================= ============= ==================== ======================================
branch 0 against the one-branch build   line for line equal, 24,204 lines  cond2_dual, also the other three
both branches against the model         1.5 LSB       0.98, 1.15 LSB       cond2_dual (noise 12 dB apart)
gain words and levels against the model exact         exact                cond2_dual (63 and 51 changes)
settling of each loop                   3,696 samples 289 to 1,440         cond2_dual (two levels, a restore)
steady-state word against ideal         8 words       up to 2.6 words      cond2_dual
settled level against the target's      85 (1 dB)     2,411, 2,354         cond2_dual (the target reads 2,392)
branch started by its enable, model     1.5 LSB       0.94, 0.87 LSB       cond2_enable (model reset there)
words and levels after a start          exact         exact                cond2_enable (one start with a sample)
outputs of a branch that is off         zero          8,000 outputs        cond2_enable (word and level held)
resampler, both branches, model         60 dB         76.6, 64.6 dB        rsmp2_dual (12 dB apart, 50 ppm)
resampler branch after its start        60 dB         64.1 dB              rsmp2_enable
resampler outputs while off             zero          1,000 outputs        rsmp2_enable
branch 1 alone, one-branch build        line for line equal, 304,918 lines cond2_alone_restore
branch 1 alone, one-branch build        line for line equal, 20,116 lines  cond2_alone_agc_reset
branch 1 alone, one-branch build        line for line equal, 11,428 lines  rsmp2_alone_load
======================================= ============= ==================== ======================================

The bound checkers repeat per branch: the AGC, restore and start rules sit in
``msh_input_cond_branch_chk``, and the shared checker adds that every branch's sample meets its
sine and cosine and that an enabled branch takes every accepted pair. The resampler's checker
adds that a branch whose window is off sends zeros. The one-branch build was
also compared once, outside the make targets, with the release RTL on the stimulus of its 39
tests, and every log was equal. The top-level tests ``t2k_g4_ra``, ``t2k_ppm_plus50``,
``t2k_adc_drop``, ``t2k_sleep_agc``, ``t2k_bw5_ra`` and ``t2k_hw_reset`` pass in the one-branch
build with the top's checkers.

Not built or not tested
~~~~~~~~~~~~~~~~~~~~~~~

* The top-level wiring of the second branch is not in this unit. In the two-branch build the top
  connects branch 1's ADC ports and tuner word, fills the branch status fields from the tuner
  words and ``cond_reg_level``, and drives ``pwr_branch_front_enable`` from the power controller.
  The one-branch top ties the enable high.
* No case restores both branches' loop state at once. Branch 1's is restored in
  ``cond2_alone_restore``, and each branch's gain word in ``cond2_dual``.
* The two-branch build is run with ``ADC_W`` 12 only. Its top-level runs are in the Coverage plan
  (Two-branch build).
