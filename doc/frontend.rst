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
steps and leaves on ``cond_rsmp_sample`` exactly 9 clocks after its ``adc_valid``.

1. The sample is left-aligned to Q1.15, whatever ``ADC_W`` is, so ADC full scale is 14-bit full
   scale at the output.
2. DC removal (``cfg.dc_enable``) subtracts a leaky-integrator estimate per rail,
   ``dc += (x - dc) / 2^13``. The time constant is 8,192 samples (512 us), a highpass corner of
   about 310 Hz. Disabled, nothing is subtracted and the estimate is cleared by the samples.
3. Blind I/Q correction (``cfg.iq_enable``) keeps I and corrects Q as
   ``Qout = g * (Q - eps * I)``. Two loop integrators with a step of 2^-8 take ``I * Qout`` into
   ``eps`` and ``I^2 - Qout^2`` into ``g``, so the corrected pair settles at ``E[I Qout] = 0`` and
   ``E[I^2] = E[Qout^2]``. ``eps`` is clamped to plus or minus 1/2 and ``g`` to 1/2 up to 2.
   Disabled, the multipliers take ``eps = 0`` and ``g = 1`` and the path is exact. The settling time
   scales with the inverse of the signal power, which the test below fixes at a rail RMS of about
   -17 dBFS.
4. The NCO derotates by ``e^{-j 2 pi phi}``. The 24-bit phase word of a sample is taken when it is
   accepted, and the accumulator then steps by ``cfg.nco_offset + word``, where ``word`` is the
   last ``track_cond_nco_freq`` taken by ``track_cond_nco_load``. A load in clock ``t`` is used from
   the first sample accepted after ``t``, and it changes only the step, so the phase never jumps.
   Sine and cosine (``msh_sincos``, top 16 phase bits) run alongside steps 2 and 3, and the complex
   multiply (``msh_cmul``) rounds and saturates to 14 bits.

A reset clears the phase, the frequency word, both estimates and the pipeline, so the first sample
after the release is accepted and starts from phase 0. ``cond_tuner_gain`` follows
``cfg.agc_manual_gain`` one clock later. The AGC loop and its power measurement are not built yet.

====================== ============================ ==========================================
point                  format                       note
====================== ============================ ==========================================
internal samples       signed 16 bits, Q1.15        saturated after DC removal and gain
``eps``, ``g``         Q.16 multiplier operands     integrators kept in Q.30
sine, cosine           signed 16 bits, 32,767 = 1   from the top 16 bits of the phase word
output                 signed 14 bits               rounded half up, saturated
====================== ============================ ==========================================

Resampler
---------

The prefilter is the symmetric 31-tap FIR of ``map_rsmp_coef`` (tap 0 the centre, Q1.15) at the
ADC rate. Because two accepted samples can be two clocks apart, each sample is filtered in two
clocks as two rails, real then imaginary. Each rail's 15 symmetric pairs are pre-added, each of the
16 sums has its own multiplier and coefficient, and a two-level adder tree gives the rail with two
extra fraction bits (16 bits). With samples at least four clocks apart, eight multipliers would do,
but the two-clock input rule would then need a FIFO that can overflow.

The Farrow interpolator keeps the last four filtered samples per rail and evaluates the cubic
Lagrange polynomial through them by Horner's rule, ``((c3 mu + c2) mu + c1) mu + x0``, with the
divisions by 6 done as a multiplication by 21,845 / 2^17. The rails share three Horner multipliers.
The rate accumulator holds, in input samples with 30 fraction bits, how far the next output lies
after the centre sample of the newest window. Each new window moves the centre on by one sample.
When the distance is below one, the output is taken at ``mu`` equal to the distance (its top 16
bits), and the step ``cfg.rate_nominal + track_rsmp_rate_corr`` is added. The step is above one, so
no input gives two outputs, and a drifting ``mu`` that crosses a whole sample simply moves the
output to the neighbouring window, with no sample skipped or doubled. Output ``k`` after a reset
therefore sits at prefilter time ``k * step - 2``, the prefilter having started from zeros.

The decision for an input sample is made 6 clocks after its ``cond_rsmp_valid``. A rate
correction taken by ``track_rsmp_rate_load`` in clock ``t`` is added at every decision after
``t``. An output leaves 16 clocks after the ``cond_rsmp_valid`` of the sample that completes its
window, and ``rsmp_out_count`` numbers the outputs from 0 after a reset, wrapping at 2^24.

Prefilter coefficients
----------------------

The register file holds the coefficients. The sets below are designed by
``dv/unit/frontend/prefilter_design.py`` (SciPy ``firwin`` with a Kaiser window, the cutoff at half
the elementary rate and the window's attenuation set by the transition band a 31-tap filter
allows), and the tests load them. The pass edge is the occupied half-band (6,817 of 8,192 bins) and
the stop edge the frequency that aliases onto it. The table is the script's output.

========== ========= ========= ======= ========= ==============================================
bandwidth  pass edge stop edge ripple  rejection coefficients 0 (centre) to 15
========== ========= ========= ======= ========= ==============================================
8 MHz      3.80 MHz  5.34 MHz  0.06 dB 48.0 dB   18711 10074 -2184 -2510 1769 724 -1224 0 701
                                                 -233 -308 220 84 -124 0 40
7 MHz      3.33 MHz  4.67 MHz  0.11 dB 42.3 dB   16399 10363 0 -3254 0 1728 0 -1020 0 605 0
                                                 -342 0 172 0 -69
6 MHz      2.85 MHz  4.00 MHz  0.19 dB 39.1 dB   14034 10101 2207 -2572 -1848 776 1354 0 -844
                                                 -297 420 325 -137 -229 0 111
5 MHz      2.38 MHz  3.34 MHz  0.34 dB 34.4 dB   11688 9343 3999 -742 -2359 -1157 637 1181 416
                                                 -487 -620 -115 323 294 0 -173
========== ========= ========= ======= ========= ==============================================

Verification
------------

``make test-frontend`` builds each testbench with Verilator (assertions on, registers from random
values) for ``ADC_W`` 12 and 8, plays stimulus made by ``dv/unit/frontend/frontend_tests.py`` and
compares every output with the reference model in ``frontend_model.py``, which is written from the
contracts above in floating point. Output clocks, drop clocks and output counts must match exactly.
The bound checkers in ``rtl/input_cond/chk`` and ``rtl/resampler/chk`` check the drop rule, the
fixed latencies, the pairing of rails, the output count and the output spacing.

=================================== ============ ========== =====================================
bound                               limit        measured   test (``make test-frontend``)
=================================== ============ ========== =====================================
NCO output against the model        1.5 LSB      1.11 LSB   cond12_nco, cond8_nco (1.08)
NCO phase step error, loads incl.   2e-3 rad     3.5e-4 rad cond12_nco, cond8_nco
NCO mean frequency error            0.5 Hz       0.02 Hz    cond12_nco, cond8_nco
DC removal against the model        60 dB        72.4 dB    cond12_dc, cond8_dc
residual DC after 12 time constants 1 LSB        0.13 LSB   cond12_dc (input offset 1,140 LSB)
image rejection, 1 dB and 3 degrees 40 dB        54.3 dB    cond12_iq (28.2 dB in the first window)
samples until image rejection holds              24,576     cond12_iq (8,192-sample windows)
output with drops, against input    1 LSB        0 LSB      cond12_drop, cond8_drop (994 drops)
mid-stream resets, against model    1.5 LSB      1.10 LSB   cond12_reset, cond8_reset
resampler against the model         60 dB        70.0 dB    rsmp_bw8, rsmp_bw7, rsmp_bw6, rsmp_bw5
resampler largest error             3 LSB        0.88 LSB   every rsmp test
plus and minus 50 ppm, 7 MHz        60 dB        70.3 dB    rsmp_ppm_up, rsmp_ppm_down
error within 20 outputs of a wrap   3 LSB        0.76 LSB   rsmp_ppm_up (2 wraps), _down (3 wraps)
rate loads, input two clocks apart  60 dB        70.3 dB    rsmp_load (12 loads up to 1,000 ppm)
mid-stream resets                   60 dB        70.3 dB    rsmp_reset
=================================== ============ ========== =====================================

The limits are the unit specification's. The input is a six-tone signal across the occupied band at
a peak near -7 dBFS for the resampler, and a constant, tones with noise, or random samples for the
input conditioning. The reset tests release every reset into a clock with a sample, which is
accepted. Not tested yet: saturation at full scale and the clamps of the I/Q loop.
