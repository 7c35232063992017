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
   * - ``t8k_cold_target`` (``test-top-long``)
     - The requirement's cold-start case in 8K (rural, 15 dB, 20.3 carriers, 50 ppm) meets its
       acquisition and TPS-lock targets (4.7 and 79.4 symbols), but the first equalized symbols
       are invalid while the sampling loop settles: its first correction takes effect from
       symbol A+5, and after it the window moves on every symbol and the loop skips the symbol
       after each move.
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
   * - ``t2k_warm_m01_m2`` (``test-top``)
     - On the 2K GI 1/32 TU channel the warm check fails and the receiver falls back to a cold
       start, also with no drift at all. The first beat comes 13.9 symbols after the wake, the
       count is relabelled and the frame position is lost. The same wake on a rural channel
       passes, so the check's prediction or its tolerance does not hold for the urban channel's
       delay spread at the shortest guard.
   * - ``t2k_warm_m01_p2`` (``test-top``)
     - With +2 samples of drift in 2K at GI 1/16 the acquisition correlator's checker fires
       (samples issued closer than six clocks) during the warm check, 1.3 symbols after the
       wake. The same wake with -0.1 carrier spacing and no timing drift passes (5.5 symbols).
   * - ``t8k_warm_p01_p2`` (``test-top``)
     - With +2 samples of drift the 8K warm check fails and the receiver falls back to a cold
       start, so the first beat comes 12.4 symbols after the wake. With +0.1 carrier spacing
       alone the wake passes in 5.4 symbols.
   * - ``t8k_warm_m01_m2`` (``test-top-long``)
     - The 8K TU warm wake with -0.1 carrier spacing and -2 samples falls back to a cold start
       (13.1 symbols to the first beat).
   * - ``t2k_bursts_dvbh`` (``test-top``)
     - The third of five timed wakes (+0.1 carrier spacing and +2 samples) falls back to a cold
       start, 11.6 symbols to the first beat. The other four wake in 5.3 to 6.1 symbols with the
       count and frame position kept.
   * - ``t2k_warm_stale_offset`` (``test-top``)
     - The FFT memory checker fires (fill port without a bank) about 4.4 symbols after the
       wake, where the offset verification should find the stale offset and fall back, so the
       fallback is not seen.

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
