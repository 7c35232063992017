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
     - The default build misses the clock before layout repair by 0.41 ns at the slow corner
       (15 failing ends, from -3.83 ns and 205 ends before this round). Thirteen ends are the
       tracking unit's rate product into its correction register (-0.41 ns), still to be
       pipelined, and two run from the register file's applied settings into the window unit's
       next start register (-0.25 ns), whose logic sits in the window unit. The NCO, equalizer
       and Farrow paths now meet the clock. The 2K build meets it after layout (``make pnr``,
       +2.55 ns at the slow corner, no hold violation).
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
       retained offset is never checked against m-1, m and m+1. Only the AGC gain and the TPS
       decoder's word, lock and frame offset are restored at wake. Until the tracking unit
       restores the window's symbol count, a restored TPS lock reads in the status while the
       receiver reacquires, until the tracking unit's TPS start restarts the decoder.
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
* The test plan defines no cover points beyond the seven in the register-file and TPS checkers.
* After a start from reset or ``ce_invalidate`` the channel estimator holds pilots up to three
  symbols away for the first three outputs. On a moving channel these estimates are poorer than
  the reference receiver's two-sided interpolation: in ``make test-chan-est`` with Doppler of up
  to 0.01 cycles per symbol per path the first output's estimate error is 6 dB (rural, 2K) and
  9 dB (urban, 8K) above the reference's, and the MER bound is only checked on a static channel.
