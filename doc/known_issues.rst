Known issues
============

These are the failing tests, missed targets, unbuilt features and weaknesses of the current
design, each with its reason. A release has none of the first three kinds.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - warm wake within 8 symbols: ``t2k_warm_m01_m2``, ``t2k_warm_p01_m2`` and the third wake
       of ``t2k_bursts_dvbh`` (``test-top``), ``t8k_warm_m01_m2`` (``test-top-long``)
     - Every warm wake whose check passes gives its first valid beat 5.3 to 6.1 symbols after
       the wake (``test-top``). These four fall back to a cold start (13.1 to 13.9 symbols,
       count relabelled), because the warm check's single-symbol peak lies further from the
       prediction than its tolerance of 3 samples leaves after the drift: 8 samples on the
       urban channel at GI 1/32 with -2 samples of drift, 5 on the rural channel at GI 1/4,
       4 in the third burst (+2 samples). See the first weakness below.
   * - MER after a warm wake: ``t2k_wake_late``, ``t2k_warm_m01_p2`` (``test-top``)
     - Both wakes pass their checks (first beat 6.05 and 5.51 symbols after the wake), but the
       MER of the symbols after the wake is 22.56 dB against the model's 23.44 dB and
       22.88 dB against 23.69 dB, beyond the 0.5 dB margin. The loss appeared with the slower
       DC and I/Q loops of the input conditioning and the reworked tracking loops. The input
       conditioning's loops restart after every wake, because the core is held in reset while
       asleep, and the DC removal starts from its short time constant; this is the first
       suspect and has not been confirmed.
   * - cold-start target, first symbols in 8K: ``t8k_cold_target`` and five of the six seeds of
       ``t8k_cold_*`` (``test-top-long``), ``t4k_cold_p20_p50_s4``
     - Acquisition (worst 5.9 symbols) and TPS lock (worst 79.4 symbols after acquisition) meet
       their targets in every run of the sweep, and the pooled MER is within 0.5 dB of the
       model's. The first one to three equalized symbols after acquisition still fall more than
       3 dB below the model's MER for the same symbol, or have hard-decision errors nearer an
       unrelated symbol's. The drift before the sampling loop's first correction no longer
       reaches the output (the estimator is invalidated at the pull-in), but in 8K fine timing
       still moves the window in 16-sample steps up to about 14 symbols after the start, and
       the first symbols sent fall inside that walk. In 2K every seed and in 4K five of six
       pass.
   * - CI time
     - One run of ``.ci/run`` on a clean clone took 33.6 minutes on an 8-core machine (lint,
       elab, the suites side by side in 19 minutes, and the 32 mutants eight at a time), against
       the half hour CI aims at.
   * - mutant 2
     - The mutant of the macro-tiling area estimate in ``msh_ram_sp`` survives. It changes only
       which tiling is chosen for a size, and every tiling is the same single-port RAM, so no
       test can tell them apart; it is waived on that reason in ``dv/mutants/mutants.csv``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - coverage and formal in CI
     - ``make coverage`` and ``make formal`` run outside CI (``make mutants`` runs in it).
       ``make formal`` passed on this release in 7.7 minutes. Coverage counts the unit suites
       only, because the top-level harness does not write coverage counts, and its figure in
       the README is from the previous release; it was not rerun after this round's changes.
   * - equivalence and gate-level simulation
     - No routed netlist has been proven equal to its RTL. ``make eqcheck`` on the routed 2K
       netlist (about 409,000 cells, flat) ended without an answer after 45 minutes: the checker
       paired no registers and left 4,221 without a partner. That run named no reset; the job
       now starts both designs from a reset of four clocks, and that version has not yet
       finished a run. The synthesized 2K netlist passes ``make gate-reset`` (every control
       output known from the reset release on, from unknown state), and no top-level test has
       run on a netlist.
   * - power estimate
     - The off-time rule is checked in every sleeping top-level test (no enable asserted
       outside the allowed flops), but no power figure is estimated.

Weaknesses
----------

* The warm check and the reference check before sleep each take the matched sum's peak of one
  symbol. On a multipath channel the correlation has a flat top as wide as the delay spread, and
  the peak of one symbol lies anywhere on it: 1 to 3 samples apart between the two checks on the
  rural channel, 8 on the urban one at GI 1/32. The check's tolerance of 3 samples leaves 1 for
  this after the 2 samples of drift, so a wake with 2 samples of drift can fall back to a cold
  start. An estimate of the middle of the top, or one averaged over more symbols, would remove
  this.
* The reference check needs the request at least ``Ng + 16 - T`` samples before the end of the
  symbol in progress (``tracking.rst``). A later request keeps the guess ``min(ft_margin, Ng/8)``
  as the lead.
* The offset verification scans three candidates only. With the scrambled (uncorrelated) walks
  of the ``ambiguous`` case in ``make test-track`` and a different random draw of the pilots,
  the ratio test was seen to pass on ``m``, so noise alone can verify the retained offset now and
  then.

* The blind I/Q correction's loop step is 2^-12, so its time constant is about 13 ms at the unit
  test's level and about 51 ms at the AGC's target, and the loop starts again after every wake
  because its state is not retained. A strong tuner imbalance takes tens of milliseconds to
  remove after each wake. The top-level stimulus has no I/Q imbalance.
* The FFT's block exponent cannot go below zero, so a transform of a small input (largest
  component under 2^11, as for the channel estimator's pilot grid) has the looser error bound of
  ``2P + sqrt(N)`` LSB given in ``fft.rst``.
* The fine timing scan takes N + 5 clocks and decides at N + 31, against the schedule's 8,192 in
  8K.
* At the fine timing's default -18 dB threshold, leakage from the zero-padded pilot grid widens
  each path by about 2 samples, so an echo within about 4 samples of the guard reads as beyond it.
  Fine timing was tested down to about 7 dB per pilot; lower SNR may cause false early moves.
* The integer-search ratio test at 3.0 is marginal in 2K with 45 continual pilots at 20 dB on a
  two-path channel; the unit tests use 2.5.
* The sampling loop approximates the pilot halves' spacing as N/2 bins and folds 1 + Ng/N into
  its gain, so its seed reads about 13% low (43.5 ppm for 50 ppm in ``t8k_cold_target``) and
  the PI loop removes the rest over the next two symbols.
* The 31-tap prefilter's stopband rejects 48, 42, 39 and 34 dB at its worst frequency for 8, 7, 6
  and 5 MHz channels. White noise folds onto the band 62.7, 56.2, 49.6 and 41.4 dB down
  (``rsmp_alias8`` to ``rsmp_alias5``), which is ample, but a strong adjacent channel just above
  the stop edge of a 5 MHz channel would fold onto the band only 34 dB down. No test has an
  adjacent channel.
* With both consumers changing address every clock, an APB access to the 8K continual-pilot map
  waits until one of them holds its address.
* The acquisition unit queues up to four samples because the resampler can deliver two samples
  four clocks apart; the access budget of the design review assumed seven.
* Acquisition's guard test compares the sum twice as long as the candidate guard with a fixed 3/8.
  For the correct guard that sum peaks at half of SNR/(SNR+1), so below about 5 dB SNR the guard
  can be read one step short. Only 15 dB has been tested.
* At GI 1/4 there is no sum longer than the guard, and an echo of nearly the main path's power
  near the guard length leaves the N/4 sum at about 0.5, as GI 1/8 does. Such a channel can be
  read as GI 1/8, and the attempt then retries until its timeout. No test covers it.
* With an echo as strong as the main path in 2K at GI 1/32, acquisition's fractional offset
  scatters by about 0.01 carrier (one standard deviation of the three-symbol estimate), so it can
  exceed the 0.02 carrier of the other channels. The echo cases of ``test-acq`` allow three
  standard deviations, measured on their own streams (0.026 to 0.038 carrier).
* A path later than the first and stronger than it pulls acquisition's timing towards itself, up
  to its delay. Fine timing then sees the first path as a pre-echo, which it reads down to
  ``-N/24`` samples.
* A warm check whose predicted guard is shorter than the true one finds a flat correlation rather
  than a missing one, and can pass. A longer predicted guard fails, as tested.
* On some rural seeds the reference MER swings by several dB from symbol to symbol because one or
  two deeply faded carriers dominate, so the MER comparison there rests on few carriers.
* The power controller's drain waits without limit for a downstream that never accepts the kept
  beat and its closing beat, because a presented beat cannot be withdrawn.
* Verilator 5.052 counts an ``if`` or ``case`` arm that returns from a function as never taken,
  so 33 branch points in saturating functions read as missed although they run.
* The test plan defines no cover points beyond the seven in the register-file and TPS checkers.
* After a start from reset or ``ce_invalidate`` the channel estimator holds pilots up to three
  symbols away for the first three outputs. On a moving channel these estimates are poorer than
  the reference receiver's two-sided interpolation: in ``make test-chan-est`` with Doppler of up
  to 0.01 cycles per symbol per path the first output's estimate error is 6 dB (rural, 2K) and
  9 dB (urban, 8K) above the reference's, and the MER bound is only checked on a static channel.
* At 15 dB on a rural channel one or two deeply faded carriers set the MER of a symbol, for the
  model as for the design (model MER from -4.5 to 18 dB across the cold-start seeds), so the
  cold-start runs judge each symbol by its hard decisions against the model's as well as by its
  MER. The ISI-free check reads ``FINE_TIMING_STATUS`` from six symbols after ``TRACK_LOCK``,
  because a CIR describes a window a few symbols old.
