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
       acquisition and TPS-lock targets (5.8 and 78.4 symbols), but the first two equalized
       symbols fall 6.0 and 3.3 dB below the model's MER, the first with 53% hard-decision errors
       against 11%. The drift of A+2 to A+4 before the first sampling correction no longer reaches
       the output, because the sampling loop's pull-in drops those symbols (``carrier_path.rst``).
       What is left comes with fine timing, which still places the window in 16-sample moves up
       to 14 symbols after the start, so the first symbols sent are taken while the window walks.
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
   * - cold-start target, first symbols (``test-top-long``)
     - The cold-start sweep runs rural 15 dB at plus and minus 20.3 carriers and plus and minus
       50 ppm on six or seven seeds per mode. Acquisition meets its target in every run (worst
       4.5, 4.9 and 4.9 symbols in 2K, 4K and 8K). Before the sampling loop's pull-in drops, the
       first equalized symbol was often not the transmitted symbol. With them,
       ``t2k_cold_target``, ``t2k_cold_p20_p50_s0``, ``t2k_cold_m20_m50_s3`` and
       ``t4k_cold_p20_p50_s0`` pass, while ``t8k_cold_target`` and ``t8k_cold_p20_p50_s0`` still
       send their first two symbols 3.3 to 8.6 dB below the model's MER as fine timing walks the
       window in 16-sample moves. The other seeds of the sweep and ``b_4k_cold_target``
       (``test-top-builds``) have not been run since and keep their earlier entries.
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
   * - echo near the guard at GI 1/32 (``t8k_echo90_g32`` in ``test-top-long``)
     - With a 0 dB echo at 90% of the guard, acquisition never completed in 8K when last run, so
       the ISI-free window is never checked. The 2K case (``t2k_echo90_g32``) passes since the
       correlator keeps its issue spacing through a restart. The 8K case was not rerun since.
   * - window stability (every static run without clock offset)
     - Fine timing's placement overshoots and is taken back. After moves of +16 and +14 samples
       the window moves back by 8 or 9 samples three symbols later (2K, 4K and 8K), and on urban
       channels at GI 1/4 it first moves 48 samples early and then 96 late. The check is listed
       under ``known_checks`` in ``dv/top/top_tests.json``, so a test that fails it alone is a
       known failure. In ``t8k_cold_m20_m50_s5`` (with clock offset) the window hunts by 7
       samples every 2 to 6 symbols.
   * - 64 MHz in synthesis (``make synth``)
     - The default build misses the clock before layout repair by 0.41 ns at the slow corner
       (15 failing ends, from -3.83 ns and 205 ends before this round). Thirteen ends are the
       tracking unit's rate product into its correction register (-0.41 ns), still to be
       pipelined, and two run from the register file's applied settings into the window unit's
       next start register (-0.25 ns), whose logic sits in the window unit. The NCO, equalizer
       and Farrow paths now meet the clock. The 2K build meets it after layout (``make pnr``,
       +2.55 ns at the slow corner, no hold violation).
   * - warm wake within 8 symbols
     - Met by every warm wake whose check passes (5.3 to 6.1 symbols to the first beat,
       ``test-top``), missed by the four listed below, which fall back to a cold start.
   * - power during off-time
     - The top's power checker finds no enable asserted outside the allowed flops in any
       sleeping test (``test-top``). The power itself is not estimated.
   * - mutant 2
     - The mutant of the macro-tiling area estimate in ``msh_ram_sp`` survives. It changes only
       which tiling is chosen for a size, and every tiling is the same single-port RAM, so no
       test can tell them apart; it is waived on that reason.
   * - ``t2k_warm_m01_m2`` (``test-top``)
     - On the 2K GI 1/32 TU channel the lead measured before sleep is 22 samples, but the wake's
       check finds the peak 10 samples before its prediction with -2 samples of drift (seen with
       a widened gate in a copy of the design). The urban delay spread (5 us, 46 samples of the
       64-sample guard) widens the top of the correlation, and the peak of a single symbol moves
       across it, so the check fails and the receiver falls back to a cold start (first beat 13.9
       symbols after the wake, count relabelled, frame position lost).
   * - ``t2k_warm_p01_m2`` (``test-top``)
     - The wake's check finds the peak 5 samples before its prediction with -2 samples of drift
       (2K GI 1/4, rural). The lead measured before sleep (13 samples) and the wake's estimate
       differ by 3 samples, which is the scatter of a single-symbol peak on this channel, and the
       check falls back to a cold start (13.2 symbols to the first beat). With the fixed lead of
       8 samples used before, this wake passed in 6.2 symbols.
   * - ``t2k_wake_late``, ``t2k_warm_m01_p2`` (``test-top``)
     - Both wakes pass their checks (first beat 6.05 and 5.51 symbols after the wake), but the
       MER after the wake is 22.56 dB against the model's 23.44 dB and 22.88 dB against 23.69 dB,
       beyond the 0.5 dB margin. This came with the merge of the reworked carrier and sampling
       loops and fine timing: main without the warm-path changes gives 22.55 dB in
       ``t2k_wake_late``, which gave 23.03 dB before that merge. Its cause (the loops' restart
       on their retained bases after a wake is the first suspect) has not been analysed.
   * - ``t8k_warm_m01_m2`` (``test-top-long``)
     - The 8K TU warm wake at GI 1/4 with -0.1 carrier spacing and -2 samples still falls back to
       a cold start with the measured lead (13.1 symbols to the first beat, MER after the wake
       0.7 dB below the model because of the cold restart). The estimates of its two checks were
       not inspected; the urban channel's scatter above is the likely cause.
   * - ``t2k_bursts_dvbh`` (``test-top``)
     - The third of five timed wakes (+0.1 carrier spacing and +2 samples) finds the peak 4
       samples after its prediction (tolerance 3) and falls back to a cold start, 12.6 symbols to
       the first beat. The wake estimates of the five wakes lie 0 to 2 samples after the true
       drift. The other four wake in 5.3 to 6.1 symbols with the count and frame position
       kept.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - warm path at the top level
     - Built. Warm wakes pass at the top level except the cases listed above, where the
       single-symbol estimate of the check scatters by more than the tolerance leaves after
       the drift.
   * - coverage, formal and mutants in CI
     - ``make coverage``, ``make formal`` and ``make mutants`` run outside CI. Coverage counts
       the unit suites only, because the top-level harness does not write coverage counts.
   * - equivalence and gate-level simulation
     - No routed netlist has been proven equal to its RTL, and no netlist has been simulated.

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
