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
       acquisition and TPS-lock targets (4.7 and 79.4 symbols), but two of the first four
       equalized symbols (counts 2 and 4, correlation 0.39 and 0.49) match no transmitted
       symbol. Symbols A+2 to A+4 drift by 0.46 samples each before the first sampling
       correction can take effect at A+5, because the first slope needs the tracked symbols
       A+2 and A+3. The channel estimator interpolates pilots of these symbols into the
       estimates up to A+5, and nothing marks those estimates as untrusted. The sampling loop
       now measures through window moves and is within 1 ppm of 50 ppm from 8 symbols after
       acquisition.
   * - ``t2k_sleep_stall`` (``test-top``)
     - MER 9.02 dB against 9.64 dB for the reference, 0.12 dB beyond the margin, and 8.32 against
       9.01 dB after the wake. On this seed two carriers sit in a deep fade (CSI 0) and carry up
       to three quarters of a symbol's error (72% in symbol 38), so the comparison rests on the
       noise of those two carriers. The reworked carrier and sampling loops and fine timing
       moved that noise. The same test at seeds 201 to 205 passes, with an MER within 0.1 dB of the
       earlier design's or above it.
   * - carrier drift over a long run
     - A 2K run of 640 symbols (GI 1/32, rural, 25 dB) with the carrier offset ramping by 0.3
       spacing and the sampling offset by 20 ppm holds TPS lock, but its symbols stop matching
       the transmitted ones after about 300 symbols. At the reset ``CARRIER_KI_SHIFT`` of 10 the
       carrier loop's integrator lags a ramp of ``r`` spacings per symbol by about ``r 2^10``,
       here 0.48 spacing, and the intercarrier interference grows with it. With
       ``CARRIER_KI_SHIFT`` at 4 every one of the 600 symbols matches its transmitted symbol
       (MER 24.9 dB against the transmitted carriers) and the window never moves. Measured with
       a local script around the top-level harness; the top-level test of this case is not yet
       in the lists.
   * - ``test-acq-limits``
     - With an echo as strong as the main path delayed by 90% of the guard, 2K at GI 1/32 and
       4K at GI 1/16 give no acquisition result (2 of 6 cases). At half the guard the timing
       error reaches 7 samples.
   * - 64 MHz in synthesis (``make synth``)
     - The default build misses the clock before layout repair by 4.78 ns at the slow corner
       (169 failing ends). The tracking loops' multipliers and filters and fine timing now meet
       it. The remaining paths are the integer search's ratio product, the equalizer's datapath
       and reciprocals, the sine/cosine generator inside every rotator and NCO (the carrier
       loop's move rotator included, -1.18 ns into its own stages and -0.62 ns into its complex
       multiplier), the Farrow interpolator and configuration into the symbol window. The
       synthesis tool's layout estimate is +0.08 ns, and the 2K build met the clock after layout
       (+0.90 ns), but these paths are still to be pipelined.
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
  its gain, so its seed reads about 13% low (43.5 ppm for 50 ppm in ``t8k_cold_target``) and
  the PI loop removes the rest over the next two symbols.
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
