Known issues
============

These are the failing tests, missed targets, unbuilt features and weaknesses of the current
design, each with its reason. Every feature is built. Under an echo of nearly the main path's power
late in the guard, acquisition misses its 10-symbol bound in about 2% of streams (strong-echo set,
below).

Failing tests
-------------

``div_2k_weights_cold`` (long list, two-branch build) fails its weight check on the first value of
``w1 / w0``: the design reads 0.1568 and the model 0.1215, 1.11 dB apart against the
specification's 0.5 dB (``make test-top-long``). The next two values agree within 0.2 dB (0.1347
against 0.1295, 0.1205 against 0.1156). An earlier acquisition unit gave 0.1532 against 0.1259.
The model now times the weights from the run's acquisition and forms the sums from 8+8-bit store
values, so the remaining gap is in the first average of a 50 ppm cold start, while the sampling
loop pulls in. Its cause has not been found. The design's MER and every other check of the run
pass.

``t2k_sleep_pull_in_p30`` (quick list) and ``t2k_sleep_pull_in_p30_d30`` (long list) fail their MER
check after the warm wake by 0.02 and 0.05 dB: the design reads 26.37 and 26.47 dB against the
model's 26.89 and 27.02 dB, bound 0.5 dB. Both sleep 0.1 and 0.3 symbol after ``RX_STATE`` reads
TRACK, while the sampling loop is still between its seed loads (Tracking chapter, Sampling loop).
The retained rate is then the first seed alone (22.7 ppm for 30 ppm), the warm path trusts it, and
the loop's next seed steps the rate by about 9.5 ppm some 6.5 symbols after the wake, inside the
compared symbols, whose pilot time interpolation then spans the step. Nothing drops those symbols,
because the pull-in rule is armed only after a cold acquisition and the step is below its limit.
The 50 ppm runs retain 88% of the offset and pass, and the same seed slept 2.5 symbols after TRACK
passes. A warm wake should either take a sampling loop that has finished its seeds, or resume the
pull-in rule after the wake; neither is built.

Seven acquisition cases of the rural set (``test-acq-rural-all``, both builds, four of them also
in ``test-acq``) fail their coarse timing check: ``rural_static15_2k_1_32_08``,
``rural_static40_2k_1_32_20``, ``_30``, ``_31``, ``_34``, ``_35`` and ``_36`` start 12, 11, 12,
11, 16, 10 and 9 samples early against the 8 samples (3 plus the channel's spread) allowed, with
the right mode, guard and offset. All seven are 2K GI 1/32 on the static rural channel, whose
notches make the matched N/32 sum's peak wander by several samples from symbol to symbol, and the
coarse timing is the mean of two such peaks. The start lies inside the 64-sample guard, where fine timing
finds the first path and moves the window, so the top-level runs on that channel lose no symbol.
They are listed in ``dv/unit/acq/known_fail.list`` and fail nothing else.

Seventeen cases of the strong-echo set (``test-acq-echo-all``, both builds for the 2K ones, some
of them also in ``test-acq-echo``) and ``echo_2k_1_8_50`` of ``test-acq`` (2K build) are listed
known failures in ``dv/unit/acq/known_fail.list``.

* Seven give the right mode and guard after the 10 symbols of the bound: ``echo_strong_2k_1_16_11``,
  ``_13``, ``_32`` and ``_35``, ``echo_strong_2k_1_8_37``, ``echo_strong_8k_1_16_11`` and
  ``echo_strong_8k_1_8_03``, at 10.33 to 15.42 symbols, with an echo of 0.88 to 1.0 times the
  first path at 86 to 95% of the guard. The mode step took the mode 6.1 to 10.1 symbols after the
  first sample in six of them: the main path's plateau of the N/32 correlator lies near the
  threshold and near the strong level, so the crossings of each prefix wander by up to the echo
  delay, and two strong ones or three weak ones one symbol of one guard apart (within N/64) come
  late. In three the cold gate failed, because its matched peak lies near the threshold under
  such an echo, and the attempt spent another span. In ``echo_strong_2k_1_16_13`` it failed twice
  in a row, so the attempt went back to the mode step and took the mode again at 13.4 symbols. Neither the mode step nor the gate test
  was changed for this. Traced with a probe build outside the suite.
* ``echo_strong_2k_1_16_24`` (echo 0.95 at 95% of the guard, 15.5 dB) reads GI 1/8 for GI 1/16.
  Its span peaks of 0.51, 0.47, 0.45 and 0.29 pass the GI 1/8 share test and the relative level
  test, and the pairs, which read GI 1/32, are refused by the spread test. At that delay the sums
  of Ng and 2Ng differ by less than their noise.
* ``echo_strong_2k_1_32_01``, ``_25`` and ``_31``, ``echo_strong_8k_1_32_06``,
  ``echo_strong_2k_1_8_16`` and ``echo_2k_1_8_50`` start 4 to 7 samples early against the 3 (plus
  clock drift) allowed, with the right mode and guard in time. We take the noise on the sharpened
  sum's peak to be the cause, but it has not been traced. About 2% of the 2K GI 1/8 echo streams
  at half the guard start more than 3 samples early, before and after the crossing-pair take-over
  (128 streams outside the suite), and ``echo_2k_1_8_50`` now falls among them. The start lies
  inside the guard, and fine timing reads the first path from ``-N/24`` samples and moves the
  window.
* ``echo_strong_2k_1_32_38``, ``echo_strong_2k_1_16_37`` and ``echo_strong_4k_1_32_06`` miss the
  offset limit by 0.0049, 0.0010 and 0.0037 carrier. Their limit is three standard deviations of a
  three-symbol mean of the matched correlation's angle, estimated from the case's own 16 symbols,
  so the limit itself is uncertain by about a fifth, and a few cases of a set of this size land
  beyond it.

``t2k_acq_rural_40db_s0``, ``t2k_acq_rural_40db_s1`` and ``t2k_acq_rural_40db_r1518`` (long list)
fail their MER check by 0.05 to 0.22 dB beyond the bound: the design reads 17.97, 18.11 and 17.04
dB against the model's 18.55, 18.66 and 17.76 dB, bound 0.5 dB (``make test-top-long``).
``b_acq_rural_40db_s1`` fails it in the 2K build (8.93 against 10.38 dB, bound 0.61 dB) and
``b_acq_rural_40db_s2`` in the 4K build (15.87 against 16.61 dB, bound 0.5 dB) of ``make
test-top-builds``, and each passes in the other build. Every acquisition, search and event check of
these runs passes. They run at 40 dB on the static rural channel of the cold-start set, whose null
at carrier 561 lies 33 dB below its mean, and the check holds them to the 0.5 dB bound that the
requirements set at 25 dB. At 40 dB the noise no longer hides the design's rounding, and the
data carriers more than 20 dB below the median channel power (about 3.5% of them) carry 52 to 69%
of the design's error power, so the pooled MER rests on a few hundred faded carriers. The design's
error is above the model's in every output symbol (0.25 to 2 dB per symbol) and in every band of
channel power, so the gap is not a settling after acquisition. We take the rounding of the channel
estimates and of the reciprocal on the faded carriers to be the cause, which fits the larger gap
with the 2K build's 10-bit estimates, but it has not been traced. In the 2K build the comparison
also swings the other way on this channel (``b_acq_rural_40db_r2512``: 9.58 dB against the model's
7.05 dB). The per-symbol and per-band figures were computed outside the suite from the runs'
outputs.

``t2k_sleep_stall`` (quick list) fails its window-stability check: fine timing moves the window
+23 samples 6.9 symbols into the run and -5 two symbols later, where the check allows no move back
within 8 symbols on a static channel. The acquisition completes 5.1 symbols into the run, against
4.8 with the earlier acquisition unit, whose run of the same stream made the one move of +23 and
passed. Every other check of the run passes. Fine timing follows its chapter and model in every
decision of the run. The placement reads the first path at bin 46 on the grid of three classes
(threshold 1/4) and moves by ``floor((92 - 24 + 1) / 3) = 23``. The first complete grid, from the
window before the move, reads bin 40 at threshold 1/64 and puts the first path at 11 thirds in the
moved window, inside the band of 9 to 39. The CIR of the moved window reads bin 4, which is 8
thirds and just below the band, and asks for ``floor((8 - 24 + 1) / 3) = -5``. On this channel
the lower threshold reads the first path 4 samples earlier than the placement's, which is nearly
the half-width of the band (5 samples), so the rounding of the placement decides whether the first
complete grid corrects it. The unit's model without noise gives this pair of moves for 12 of 80
starts spaced a tenth of a sample apart, among them the new acquisition's start, and the single
move for the earlier unit's start one sample earlier. The chapter lets the first complete grid
correct a placement in either direction, so the design keeps to its rules. The check is stricter
and stays as it is, because a window that goes back two symbols after its placement on a static
channel is a weakness of the placement, which a later change of fine timing should remove (for
example by placing for the complete grid's lower threshold). The test passed before the
acquisition's crossing pairs only because that unit's start fell outside those 12 starts.

CI does not keep to the 90 minutes it must on two CPUs. A ``.ci/run`` of commit 2f9818d held to
two CPUs with ``taskset`` (the other six running layout, equivalence and test runs) took 70
minutes in its test step (4,226 s, the quick list's build, 56 runs and 49 self-checks taking 3,905
s of it beside the unit suites) and 634 s in its coverage step, whose four whole-design builds
for the other builds' points take most of it. It was stopped 45 minutes into its mutant step,
128 minutes from its start, after the baselines of the table's 12 tests (about 3,300 s of
processor time) and 25 of the 73 rows. The rural set's share (``test-acq-rural``) has since taken
about two thirds of that suite out of ``make test``, but the rest of the growth since the 55.5
minutes of commit e7efbf4 is in suites and lists that were already in CI. Keeping to 90 minutes
needs runs moved from ``make test`` to the release lists, or the mutants' baselines shared with
the test step, and neither is done. The eight-CPU run of commit a148ac3 took 3,187 s on a machine
shared with test runs, above the aim of 30 minutes.

Features not yet built
----------------------

Every feature of the requirements is built. The two-antenna maximum-ratio diversity, which the
requirements list as later work, is built as a second build (``rtl/msh_ofdm_rx_two.f``, Interface
chapter, Two-branch build) with the receiver's main path through every unit and its top-level
tests (Coverage plan, Two-branch build). These parts of it are not done yet:

* Branch changes while tracking. The tracking unit builds the join and leave rules and the pending
  disable, and ``make test-track`` checks them on ``msh_sync_track_branch`` alone against the
  model's rules, but no top-level test changes ``BRANCH_ENABLE`` mid-run (design review rows D1,
  D2 and D3 have no top-level test yet).
* Sleep and warm wake with two branches. The retention of the second branch's gain,
  input-conditioning state, mask, states and weights is wired, but the only test that sleeps the
  two-branch build is ``div_2k_sleep_pull_in_p50``, whose entry completes and whose warm path falls
  back to a cold start (one ``WARM_FAIL``, first valid beat 15.5 symbols after the wake), which that
  test accepts. ``tb_sync_track_warm`` runs in the one-branch build only, and the rows D5 and D7
  have no test.
* The branch front-end clock groups. The input conditioning and the resampler run on the shared
  front-end clock and hold an off branch through flop enables (Front end chapter, Two-branch
  build). The FFT-lane and estimator groups have clock gates of their own. No branch is held in
  reset while it is off; the units restart a branch instead (Power controller chapter, Two-branch
  build).
* Layout, equivalence and netlist runs of the two-branch build, its coverage in ``make coverage``
  and mutants drawn from the lines added for it. The two-branch 8K build is synthesized
  (``README.rst``).
* The per-branch TPS seed values are sent but no test compares them with the model, and the
  noise and pilot sums are tested at unit level without a window move.

Weaknesses
----------

* In the two-branch build each tuner enable is the release tuner flop ANDed with the branch's
  state (Power controller chapter, Two-branch build), not a flop of its own as ``tuner_enable``
  is in release 1.0, so the receiver's tuner outputs there come through a gate from several flops
  and could glitch when they change in the same clock. Found by reasoning, not measured. The
  branch groups and tuners also rely on the tracking unit showing its retained branch states from
  ``R+4`` after a wake, which no two-branch sleep test has exercised yet.

* The acquisition unit's two-branch build adds its participants' sums with equal weight, because
  no weight exists before acquisition. A participant far noisier than the other (for example
  5 dB against 25 dB) pulls the normalized peaks of the guard step towards the mean of the two,
  and the guard step's level tests assume an SNR well above 5 dB. The participants also stay
  fixed until the attempt goes back to the mode step, so a branch that fades after its pair keeps
  adding noise. Found by reasoning, not measured. The weak case of ``make test-acq`` keeps its
  weak branch out of the attempt (Acquisition chapter, Two-branch build).

* The acquisition unit's two-branch build is tested in the 8K build only. The 2K-maximum
  two-branch build, ``test-acq-sweep`` and ``test-acq-limits`` on the two-branch build, and
  abort, reset and echo cases with two branches were not run.

* In the specified two-branch build the noise estimate takes the sampling loop's slope per bin,
  ``2 s / N``, which leaves a part of the slope in the noise sum while the loop pulls in, and
  Doppler raises every branch's estimate in proportion to its own pilot power (Carrier sequencer
  and tracking chapter, Two-branch build). The model has the same rules, so the comparison with
  it is not affected, but the weights of a moving channel lean towards the weaker branch. Found
  by reasoning. The model's self-check (run before the top-level lists of ``make test-top``)
  measures the slope's share in 2K on the rural channel with 50 ppm left uncorrected: branch 0's
  noise average reads 1.30 dB above the same run without the offset.

* In the specified two-branch build an ADC stuck at one code reaches the acquisition as a
  decaying DC while the DC removal runs its start stages (1.5 ms). A constant correlates with
  itself at every lag, so the branch can pass the mode threshold, take part in a cold attempt,
  add a flat correlation to the guard step's sums and get weight one until its first average.
  The model removes the code exactly and cannot show this. Found by reasoning, not measured.

* The saturated-carrier count of the MER rule (interface, Saturated carriers) compares rates, so
  a run in which the model saturates many carriers hides a fault that adds saturations of the
  design's own until it passes ``m + 3 sqrt(d + m)``, and such carriers leave the MER pools. In
  ``t4k_cold_m20_m50_s5`` of ``make test-top-long`` (run alone) the design alone saturates 80
  of 270,811 compared data carriers and the model alone 96, so the run would fail only with 143
  or more, where the share of one in 5,000 alone allowed 54.16. In ``window_positions_fixed`` of
  ``make test-chan-est`` the three deepest Wiener runs give 40 against 47, 96 against 85 and 11
  against 5 of 20,992, which would fail with 81, 129 and 21 or more.
* One mutant of ``dv/mutants/mutants.csv`` survives its test and is waived, the table's only
  waiver. Row 83 puts the fault of row 27, which had left the table with its rewritten line, on
  the line that now does its job: the carrier loop subtracts the imaginary parts of its whole
  pilot sum instead of adding them. That sum's only use is its magnitude, for the rule that a
  symbol is low when twice the magnitude is at most the pilot power, and a conjugate has the same
  magnitude. The vectoring CORDIC's floor rounding makes the two differ by 1 LSB for a few sums
  (``make mutant-evidence-83``), which the rule does not fix, so no test can hold the design to
  either and no proof of equivalence exists. Row 52 also survives its test and is proved
  equivalent (``make mutant-proof-52``); row 2, waived before, is now killed by the RAM wrapper's
  tiling check.
* No power figure is estimated. The requirements set a rule for the off-time (no enable outside
  the wake timer, the retention registers and the register file), which every sleeping top-level
  test checks, and a duty bound for the FFT engine, which the 8K GI 1/32 runs check, but no power
  target, so no activity-based estimate was made.
* The routed netlist that ``make eqcheck`` proves is written after a layout step has moved unit
  inputs that nothing inside the unit reads back onto their drivers' nets (739 in the 2K
  layout of the current RTL, by the flow's log, a count that the layout's summary does not print).
  The router leaves such inputs on a net with no driver when it buffers or rebuilds the net
  ahead of them. They have no loads, so the layout itself is unchanged, and the top's job
  compares every unit input, so a wrong move would be caught. An input with loads left on such
  a net is not moved, and the top's job would then be refused (``tools/README.rst``).
* ``make gls`` runs ``t2k_g4_ra`` and ``t8k_g32_ra_short`` on the default build's netlist from
  unknown state, outside CI because the two take about an hour. The harness's and the model's
  checks judge them, and each netlist run must match the same test's RTL run, with the top's
  checkers, in the verilated harness record for record: every accepted beat's clock, tdata, tuser
  and tlast, every status line (APB reads and interrupt samples, with their clocks) and the
  harness's notes. Port values on clocks the harness does not record, such as tdata before its
  handshake or prdata outside a read, meet only the harness's own checks and the check that they
  are known. The assertion checkers are bound into the RTL and the netlist has none, so the FFT
  duty line of 8K GI 1/32 runs and the off-time power line of sleeping runs are reported as not
  checked. No other top-level test has been run on a netlist, and no routed netlist has been
  simulated.
* The warm check takes the matched sum's peak of one symbol, which on a dispersive channel lies
  anywhere between the first and the last path: 2 to 8 samples after the first path in the
  urban drift cases of ``make test-acq`` (2K at GI 1/32 and 8K at GI 1/8). Its gate must hold the
  whole retained spread, so a drift past the window's ISI-free room by up to the spread plus
  5 samples can pass, and the window then takes intersymbol interference until fine timing's first
  CIR after the wake moves it back (``tracking.rst``, Gate). A probe outside the suite on an
  earlier build, on the urban channel in 2K at GI 1/32 with a drift of -20 samples (12 samples
  past the room), passed with its peak 15 samples after the first path, which is why the failing
  urban case of ``test-acq`` drifts by -58.
* The warm gate ends 32 samples before the end of the guard, so that the check's offset is in
  force for W+2. A peak in the last 32 samples of the guard fails even where the window would be
  free of interference, which needs a first path further into the guard than fine timing places
  it.
* The offset verification scans three candidates only. With the scrambled (uncorrelated) walks
  of the ``ambiguous`` case in ``make test-track`` and a different random draw of the pilots,
  the ratio test was seen to pass on ``m``, so noise alone can verify the retained offset now and
  then.

* The blind I/Q correction's loop step is 2^-12, so its time constant is about 13 ms at the unit
  test's level and about 51 ms at the AGC's target. A strong tuner imbalance takes tens of
  milliseconds to remove after a reset or a soft reset. A wake restores the retained correction
  and does not pay this again. The top-level stimulus has no I/Q imbalance.
* The DC removal's start stages after a reset (time constant 2^10 rising to 2^16 samples over
  1.5 ms) each last 4,096 samples, so the later ones average for less than their own time
  constant. The estimate leaves them holding the signal's own content near DC at about 35 dB
  below the signal (a float run of the stage rules on the ADC stream of ``t2k_wake_late``, outside
  the suite), and this decays only with the final time constant of 4.1 ms, about 15 symbols in
  2K. In copies of ``t2k_wake_late`` and ``t2k_warm_m01_p2`` with the removal disabled, run
  outside the suite on an earlier build, single symbols after the cold acquisition gained up to
  0.9 dB. A wake restores the retained estimate and stage, so it runs no start stage but keeps
  what is left of that residue.
* The FFT's block exponent cannot go below zero, so a transform of a small input (largest
  component under 2^11, as for the channel estimator's pilot grid) has the looser error bound of
  ``2P + sqrt(N)`` LSB given in ``fft.rst``.
* The fine timing scan takes N + 5 clocks and decides at N + 31, against the schedule's 8,192 in
  8K.
* Fine timing places the window from a grid of three pilot classes with the threshold raised to
  -6 dB, so an early path more than 6 dB below the strongest one is not seen by the placement.
  The first decision on a complete grid then moves the window back with bounded moves (for
  example +129 then -1 and -8 samples in ``t8k_cold_m20_p50_s2`` before the carrier loop's seed
  was added, which now leaves that run with the placement alone), and the symbols in between are
  sent.
* A held pilot is turned by its distance times the loops' last common phase step and phase
  slope, measured on one symbol. The step carries that symbol's noise (a few degrees in 2K at
  15 dB, three times that at a distance of three), and loops whose residuals change within three
  symbols are followed only to first order. The slope is applied at the centre of four bands, so
  up to 1/8 of the slope across the band is left per symbol of distance, and it is read from
  power sums, which on the rural channel of ``t8k_cold_p20_p50_s0`` gave about 0.6 of the true
  slope. This touches only the first three outputs after a warm start and the outputs around a
  missing symbol, because a cold start sends no symbol whose estimate holds a pilot.
* The Wiener map is designed for the delay span of the paths as seen from fine timing's target
  window. While ``ft_ce_target_valid`` is low (before the first placement) the estimator takes
  ``tau = 0``, so a map for a span that starts at the window start meets paths wherever they lie.
* The placement must be taken at the end of the window two after the one whose CIR it comes
  from, or the first symbol of the refilled estimator leaves before the drop. The schedule meets
  that, but no check enforces it.
* In the two-branch build the equalizer takes the instances that open a symbol in the same clock
  with a weight above zero to be sending the same symbol. The join and leave rules make sure of
  it, because every instance restarts from a drop when its branch is enabled and captures nothing
  while it settles. Only the bound checker's assertion of equal symbol counts stands behind this.
  An instance whose valid bit fell for one symbol without a drop would be one symbol behind and
  would have an older symbol of its ring combined with the others. Found by reasoning.
* In the two-branch build the top passes an estimator's ``ce_fft_cancel`` only in a clock in which
  no other instance is busy, taking a busy instance to carry the load on. An instance that is busy
  only because its ring holds symbols, and that did not capture the symbol being loaded, does not.
  If the loading instance then drops alone, the FFT's load gets neither its done nor a cancel and
  waits for the next boundary, which a stopped window never gives. Found by reasoning, not tested.
* The combiner's unit test (``combine`` in ``make test-chan-est``) checks ``D``, ``M`` and the CSI
  bit for bit, but ``Z`` only within the release bound, because the Carrier path chapter does not
  give the rounding of every step of the reciprocal. The two-branch build with one branch at a
  weight of one is compared bit for bit with the one-branch build.
* On a tight channel (room of 4 to about 11 samples as read) fine timing centres the first path
  in the room with a band of 4/3 sample either side, which is less than the 2 samples of drift that
  a sleep may add, because a wider band would not stop noise from walking the window.
* At the fine timing's default -18 dB threshold, leakage from the zero-padded pilot grid widens
  each path by about 2 samples, so an echo within about 4 samples of the guard reads as beyond it.
  Fine timing was tested down to about 7 dB per pilot; lower SNR may cause false early moves.
* The integer search's coherence test has no false-lock bound for noise far below the AGC's
  level. With noise 12 dB below it the store's values are about 4 and the rounding of small
  products makes their sum lean, and the Chernoff bound in 2K is above 1 (``tracking.rst``,
  Integer offset search). Random data with no pilots on a frequency-selective channel is not
  bounded either, because the channel leaves about 15 effective terms of 45. The best coherence
  in 2,000 such draws on the selective rural channel was 0.81 against the reset 0.875.
* In 8K at 50 ppm the true candidate's coherence falls to 0.57 to 0.75, so the coherence test
  does not help there and the ratio test decides alone.
* The sampling loop approximates the pilot halves' spacing as N/2 bins and folds 1 + Ng/N into
  its gain, and the halves' power centres move with the channel, so its seed was seen 13% low in
  ``t8k_cold_target`` (43.5 ppm for 50 ppm), 35% low in ``t8k_cold_p20_p50_s0`` and 13% high in
  ``t8k_cold_m20_p50_s7`` (read outside the suite on an earlier build). The PI loop then needs 6
  to 8 symbols to come within 5%, and the first outputs are estimated while the timing still
  drifts (see the held-pilot slope above).
* The carrier loop's first errors are taken while the sampling loop has not yet pulled in. The
  mean of the half angles removes most of the lean that the slope gives the whole sum, but not
  all: in ``t8k_cold_m20_p50_s7`` the first error read 75% of the residual (read outside the
  suite on an earlier build), so the seed removed about three quarters of the acquisition's error
  of 0.095 carrier spacing. The loop settles 9.9 symbols after the run start in ``make
  test-top-long``. The top-level check reported 15.9 with the older seed from two errors and 34.9
  without a seed and the mean, on the earlier builds that had them.
* On a noise-free input the carrier loop can hold a two-symbol limit cycle of one rounding step of
  the 8+8-bit pilots (+-336 units of 2^-16 turn, 15 NCO words apart in 2K). It was seen in the
  2K restart case of ``tb_sync_track`` with the older seed from two errors, and the case now
  comes to rest 0.8 word from the expected word, but nothing in the design rules the cycle out
  at the reset gains. Noise should break it, which has not been tested.
* The 31-tap prefilter's stopband rejects 48, 42, 39 and 34 dB at its worst frequency for 8, 7, 6
  and 5 MHz channels. White noise folds onto the band 62.7, 56.2, 49.6 and 41.4 dB down
  (``rsmp_alias8`` to ``rsmp_alias5``), which is ample, but a strong adjacent channel just above
  the stop edge of a 5 MHz channel would fold onto the band only 34 dB down. No test has an
  adjacent channel.
* With both consumers changing address every clock, an APB access to the 8K continual-pilot map
  waits until one of them holds its address.
* The acquisition unit queues up to four samples because the resampler can deliver two samples
  four clocks apart; the access budget of the design review assumed seven.
* The mode step takes a mode from two strong crossings or three weak ones one symbol apart. Two
  strong stray excursions of the 2K correlator one 2K symbol apart on a 4K or 8K stream still
  take 2K: in a NumPy model of the pair rules on the static rural channel (outside the tests) that
  happened in 1 of 40 8K GI 1/4 streams at 15 dB and in none of 40 each of 4K GI 1/32 and 1/8 and
  8K GI 1/32 at 15 and 40 dB, with an edge keeping one chain guard. Since each edge keeps every
  guard it was chained at, three weak stray crossings chain more easily: in
  ``rural_static40_8k_1_4_2`` of ``test-acq`` (8K GI 1/4, 40 dB) the 2K tracker pairs at GI 1/8,
  the attempt goes back and the result comes at 7.96 symbols against 4.96 before, the slowest of
  the rural set, whose other cases end by 5.74 symbols. The model was not run again with the
  guard masks. Such a mode passes the guard level on twice the 2K lag's N/16 peak (0.35 to 0.39
  there), and a failed gate sends the attempt back to the guard step with the same mode, but a
  second failed gate in a row sends it back to the mode step.
* ``rtl/acquisition/msh_acquisition.sv`` holds about 680 lines of logic, above the house limit
  of about 600, after its pair entries, span tracker and saved pairs moved to
  ``msh_acq_pairs.sv``. Its attempt sequence, gates and result were not split further.
* A strong echo near the guard length splits each prefix into weak excursions whose first
  crossings wander, so the mode waits for three crossings one symbol apart. The 4K GI 1/16 echo at
  90% of the guard in ``test-acq`` takes 9.53 symbols against the 10 of the bound. When the
  crossing pairs and the share tests disagree after two spans, the latest pair decides only if the
  best peak reaches 7/8, which such an echo never leaves it, and the share tests decide otherwise.
* The spread test that refuses a GI 1/32 or 1/16 pair (the sum four times the guard at 11/16 of
  the sum twice as long) also refuses right GI 1/32 pairs on the notched rural channel, whose
  noise lifts the longer sums: 7 of 96 streams at 40 dB (ratios 0.69 to 0.77, outside the suite),
  and ``rural_static15_8k_1_32_0`` and ``rural_fixed_2k_1_32`` of ``test-acq``. The share tests
  read GI 1/32 in each, so every result was right, but a stream on which the share tests read
  GI 1/16 and the pairs are refused would be read wrong. None of the rural sets shows one. The
  step of the share tests from GI 1/16 to GI 1/8 on the same test was not extended to GI 1/32,
  because on the rural channel it read GI 1/16 in three streams that pass without it.
* Acquisition's guard test compares the sum twice as long as the candidate guard with a fixed 3/8
  (for GI 1/8 also with 7/16 of the best peak). For the correct guard that sum peaks at half of
  SNR/(SNR+1), so below about 5 dB SNR the guard can be read one step short. The unit tests run
  the rural channels at 15 to 40 dB and the other channels at 15 dB, and nothing below 15 dB. A sampling offset lowers every peak further in 8K, because the prefix slips against its
  copy by 0.41 sample at 50 ppm. ``t8k_cold_p20_m50_s6`` (rural, 15 dB, -50 ppm, seed 126) shows
  it: the channel puts its power near the band edges, where the slip turns the most, and the
  stream's normalized peaks fall to 0.70, 0.68, 0.66 and 0.35 for the N/32 to N/4 sums at the
  nominal clock, against 0.92, 0.91, 0.90 and 0.48 with the clock corrected (means over 98
  spans, computed outside the suite from the test's stimulus with the reference model's
  resampler). Before the relative test the design took GI 1/16 in the first three acquisitions
  (N/4 peak 0.34 to 0.37 in both spans), the walks came 8,704 samples apart, the integer search
  failed on every pair and TPS locked 96.4 symbols after the first acquisition. The model finds
  offset 20 with a best-to-runner-up ratio of 3.5 to 5.5 on every pair of the stream at the
  nominal clock and GI 1/8 (same computation), so the search was never at fault. With the
  relative test the run acquires at 4.6 symbols and locks TPS 69.4 symbols later (``make
  test-top-long``). The relative test's margin on the echo side is small. The 4K GI 1/16 echo at
  90% of the guard in ``test-acq-limits`` left the N/4 sum at 0.38 of the best peak on an earlier
  build (the target was not run on the release RTL), against the limit of 7/16 (0.44), and was
  decided after a second span. At GI 1/16 the level test stays absolute, so an 8K GI 1/16 stream
  on such a channel at 50 ppm can still be read as GI 1/32. No test covers that case.
* The TPS word shown at a fresh lock can mix two parameter sets. When fields of s17 to s39 or s48
  to s53 change at a superframe boundary while the decoder assembles its first word from the last
  frame before the boundary and the first frame after it, the word has a valid parity but was
  never transmitted. Such a lock is always provisional (``tps.rst``, False sync words), so the
  first codeword of its framing replaces the word with the transmitted one, with a
  ``TPS_CHANGE`` event, at most 50 symbol periods after the lock (``mixed_boundary`` in
  ``test-tps``, 38 symbols). No cheap rule removes it, because any start after s17 of a frame must
  take bits from two frames to lock within the 84-symbol target.
* A false TPS sync word still holds the lock if the 67 bits of its framing happen to form a
  codeword too, with about one chance in 2^14 for each false sync word met without the frame
  before it held. None of the settings of ``test-tps`` does, and no test covers the case.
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
* The FFT and window group's clock gate (``fft_group_enable``) is on in every tracking clock of
  the 8K GI 1/32 runs, because the window fills a bank through the whole useful part of each
  symbol. Only the engine's own clock gate is off between transforms (on 34.2% to 34.8% of the
  tracking clocks in ``make test-top-long`` and ``make test-top-builds``), so the 50% target is met by the engine alone and gating the group saves
  nothing while tracking.
* After a warm start the channel estimator holds pilots up to three symbols away for the first
  three outputs. On a moving channel these estimates are poorer than the reference receiver's
  two-sided interpolation: in ``make test-chan-est`` with Doppler of up to 0.01 cycles per symbol
  per path the first output's estimate error is 6 dB (rural, 2K) and 9 dB (urban, 8K) above the
  reference's, and the MER bound is only checked on a static channel. A cold start sends none of
  these outputs.
* A symbol loaded while the held gains are refilled keeps copying them until the refill ends
  (``carrier_path.rst``). If a second phase step came less than 17 clocks after the first, with a
  load between them, the refill of the first would be cut short and that symbol would keep older
  values for the gains not yet written, which the checker's ``a_held_gain_refilled`` would report.
  The tracking unit sends one step a symbol, thousands of clocks before the next load, so the top
  level cannot do this (reasoning), and no test drives it.
* The target window turn saturates a turned grid value to the ``CE_W`` range, in every mode.
  The complex linear weights that it replaced saturated only the estimate, so a grid value of
  more than ``2^(CE_W-1)`` in magnitude (eight times the nominal unit ``2^(CE_W-4)``) can now be
  clipped before the interpolation, depending on its phase and the turn. This follows from the
  design and was not measured, and no test is aimed at it.
* ``window_positions`` runs at the default estimate width only. A probe at ``CE_W`` of 10, run
  outside the suite on an earlier build, put the Wiener estimate's error 0.5 to 0.6 dB above the
  model's, beyond the unit check's 0.1 dB, with and without the target window turn, so the 10-bit
  rounding and not the turn causes it.
* At 15 dB on a rural channel one or two deeply faded carriers set the MER of a symbol, for the
  model as for the design (the model's pooled MER runs from -3.45 to 18.1 dB across the
  cold-start seeds of ``make test-top-long``), so the
  cold-start runs judge each symbol by its hard decisions against the model's as well as by its
  MER. The ISI-free check reads ``FINE_TIMING_STATUS`` from six symbols after ``TRACK_LOCK``,
  because a CIR describes a window a few symbols old.
* The output-framing and APB proofs replace each SRAM macro with a memory whose read data is free,
  so they say nothing about the data a beat or a map read carries. The FIFO proof covers the
  framer and the output stage only, with the datapath's markers and carriers free.
* At a lock loss an open output symbol is closed with a truncated closing beat and counted as a
  ``FIFO_TRUNCATE`` event (interface, Errors). ``t2k_lock_loss`` accepts 0 or 1 such events,
  because the reference does not tell whether a symbol was open when the lock was lost; the run
  counts one.
* Acquisition delivers a symbol start at least five samples ahead of the newest sample, and the
  tracking unit loads the window ``Ng/8`` samples before it. When the start is less than about
  ``Ng/8 + 6`` samples ahead, the load finds its start already passed and the window moves it on
  by a whole symbol, so the first clean symbol and everything after it come one symbol later.
  By reasoning this happens in about ``(Ng/8 + 2) / (N + Ng)`` of cold starts (0.5% in 2K at
  GI 1/32, 2.5% in 8K at GI 1/4). It costs latency only, and the acquisition target still holds.
  No test places a result there.
