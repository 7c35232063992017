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
   * - cold-start target, first symbols (``test-top-long``, ``t2k_cold_m20_m50_s3`` in
       ``test-top``)
     - The cold-start sweep runs rural 15 dB at plus and minus 20.3 carriers and plus and minus
       50 ppm on six or seven seeds per mode. Acquisition meets its target in every run (worst
       4.5, 4.9 and 4.9 symbols in 2K, 4K and 8K). The first equalized symbol after acquisition
       is often not the transmitted symbol: in 3 of 7 2K runs, 6 of 6 4K runs and 7 of 7 8K runs
       an early symbol falls more than 3 dB below the model's MER for that symbol or has
       hard-decision errors nearer an unrelated symbol's than the model's. In 8K the first four
       to six symbols are lost while fine timing places the window in 16-sample moves. The 4K
       build (ADC 10) shows the same in ``b_4k_cold_target`` (``test-top-builds``).
   * - cold-start target, TPS lock (``t2k_cold_m20_m50_s5``, ``t4k_cold_m20_m50_s5``,
       ``t8k_cold_m20_m50_s5``)
     - TPS lock comes 86.3, 86.5 and 86.4 symbols after acquisition in 2K, 4K and 8K, above the
       target's 84, when acquisition completes about two symbols before a frame start (first
       transmitted symbol at frame 1, position 62). The other seeds lock within 57.4 to 79.5
       symbols.
   * - carrier loop (``t2k_drift_ramp`` in ``test-top-long``, ``t2k_drift_ramp_short`` in
       ``test-top``, 8K cold-start runs)
     - At the reset loop shifts the carrier loop barely moves after acquisition. A drift of 0.3
       carrier over 620 symbols moves ``NCO_FREQ`` by 0.06 carrier, so the equalized symbols
       become unusable (pooled MER -2.1 dB against the model's 20.2 dB) and the window leaves
       the ISI-free region in 137 of 2,120 reads, while ``STATUS`` keeps TRACK and TPS lock and no
       lock loss is counted. In the 8K cold start the acquisition's
       fraction is 0.039 carrier off and the loop takes it to 0.034 in 90 symbols, which costs
       0.8 to 4.7 dB of pooled MER against the model in five of seven runs. The sampling loop
       follows its ramp.
   * - echo near the guard at GI 1/32 (``t2k_echo90_g32`` in ``test-top``,
       ``t8k_echo90_g32``)
     - With a 0 dB echo at 90% of the guard, acquisition never completes in 2K or in 8K, so the
       ISI-free window is never checked. In 2K the acquisition correlator's checker fails after
       64 symbols (``a_issue_spacing``, samples issued closer than six clocks).
   * - window stability (every static run without clock offset)
     - Fine timing's placement overshoots and is taken back. After moves of +16 and +14 samples
       the window moves back by 8 or 9 samples three symbols later (2K, 4K and 8K), and on urban
       channels at GI 1/4 it first moves 48 samples early and then 96 late. The check is listed
       under ``known_checks`` in ``dv/top/top_tests.json``, so a test that fails it alone is a
       known failure. In ``t8k_cold_m20_m50_s5`` (with clock offset) the window hunts by 7
       samples every 2 to 6 symbols.
   * - MER in a 5 MHz channel (``t2k_bw5_ra`` in ``test-top``)
     - 25.15 dB against the model's 27.84 dB in 2K, rural, 25 dB. The 6 and 7 MHz runs are
       within 0.5 dB (``test-top-long``).
   * - ``test-acq-limits``
     - With an echo as strong as the main path delayed by 90% of the guard, 2K at GI 1/32 and
       4K at GI 1/16 give no acquisition result (2 of 6 cases). At half the guard the timing
       error reaches 7 samples.
   * - 64 MHz in synthesis (``make synth``)
     - The default build misses the clock before layout repair by 4.38 ns at the slow corner
       (237 failing ends), after one round of RTL fixes that took it from 1,057 ends at
       -4.64 ns. The remaining paths are the NCO's sine/cosine into its multiplier, the tracking
       unit's loop, rate and search multipliers, the equalizer's output shift and reciprocal,
       and the Farrow interpolator. The synthesis tool's layout estimate is +0.47 ns, and the 2K
       build met the clock after layout (+0.90 ns), but these paths are still to be pipelined.
   * - warm wake within 8 symbols
     - Not met: every wake is a cold start, because the warm path is not built (below). The
       2K sleep test reacquires 4.9 symbols after the wake (``test-top``).
   * - power during off-time
     - Not measured at the top level. While asleep the core is held in reset with its clock
       groups off, and the power controller's checker asserts that only its wake timer, keeper
       and tuner-enable flops have their enables asserted; the top's always-on tuner-gain and
       stop flops are not yet checked.
   * - mutant 32
     - The mutant that turns the rounding constant of the I rail's DC estimate from a half to
       minus a half survives ``test-frontend``: the DC test compares against the model by SNR
       and residual mean with margins wider than the one-LSB bias it adds. No test yet.
   * - mutant 2
     - The mutant of the macro-tiling area estimate in ``msh_ram_sp`` survives. It changes only
       which tiling is chosen for a size, and every tiling is the same single-port RAM, so no
       test can tell them apart; it is waived on that reason.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - warm path
     - The tracking unit has no warm check, offset verification or restore of retained state,
       so the power controller's retention, warm-start pulse and symbol keeper are unused and a
       retained offset is never checked against m-1, m and m+1. Only the AGC gain is restored at
       wake.
   * - TPS start from the search store
     - The tracking unit has no seed outputs, so the TPS decoder starts from the first tracked
       symbol. The measured lock is 79.5 symbols after acquisition in 2K (``test-top-long``).
   * - coverage, formal and mutants in CI
     - ``make coverage``, ``make formal`` and ``make mutants`` run outside CI. Coverage counts
       the unit suites only, because the top-level harness does not write coverage counts.
   * - equivalence and gate-level simulation
     - No routed netlist has been proven equal to its RTL, and no netlist has been simulated.

Weaknesses
----------

* The FFT's block exponent cannot go below zero, so a transform of a small input (largest
  component under 2^11, as for the channel estimator's pilot grid) has the looser error bound of
  ``2P + sqrt(N)`` LSB given in ``fft.rst``.
* The fine timing scan takes N + 5 clocks and decides at N + 30, against the schedule's 8,192 in
  8K.
* At the fine timing's default -18 dB threshold, leakage from the zero-padded pilot grid widens
  each path by about 2 samples, so an echo within about 4 samples of the guard reads as beyond it.
  Fine timing was tested down to about 7 dB per pilot; lower SNR may cause false early moves.
* The integer-search ratio test at 3.0 is marginal in 2K with 45 continual pilots at 20 dB on a
  two-path channel; the unit tests use 2.5.
* The sampling loop approximates the pilot halves' spacing as N/2 bins and folds 1 + Ng/N into
  its gain.
* The 31-tap prefilter rejects 48, 42, 39 and 34 dB for 8, 7, 6 and 5 MHz channels.
* With both consumers changing address every clock, an APB access to the 8K continual-pilot map
  waits until one of them holds its address.
* The acquisition unit queues up to four samples because the resampler can deliver two samples
  four clocks apart; the access budget of the design review assumed seven.
* The tracking unit reads its 12-entry pilot-power array with an index that can reach 15, where
  simulation and the netlist differ, as synthesis warns; the index is not yet guarded.
* On some rural seeds the reference MER swings by several dB from symbol to symbol because one or
  two deeply faded carriers dominate, so the MER comparison there rests on few carriers.
* The power controller's drain waits without limit for a downstream that never accepts the kept
  beat and its closing beat, because a presented beat cannot be withdrawn.
* Verilator 5.052 counts an ``if`` or ``case`` arm that returns from a function as never taken,
  so 33 branch points in saturating functions read as missed although they run.
* The test plan defines no cover points beyond the six in the register-file and TPS checkers.
* At 15 dB on a rural channel one or two deeply faded carriers set the MER of a symbol, for the
  model as for the design (model MER from -4.5 to 18 dB across the cold-start seeds), so the
  cold-start runs judge each symbol by its hard decisions against the model's as well as by its
  MER. The ISI-free check reads ``FINE_TIMING_STATUS`` from six symbols after ``TRACK_LOCK``,
  because a CIR describes a window a few symbols old.
