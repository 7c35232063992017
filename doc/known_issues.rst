Known issues
============

These are the failing tests, missed targets, unbuilt features and weaknesses of the current
design. Each line gives its reason. A release has none of the first three kinds.

Failing tests and missed targets
--------------------------------

================================= ==============================================================
item                              reason
================================= ==============================================================
top-level tests (``test-top``)    The chain does not yet run end to end at the top level: in
                                  the quick tests acquisition never completes, so no equalized
                                  carrier leaves and every test ends in the cycle watchdog. The
                                  MER, acquisition-time and TPS-lock targets are therefore not
                                  measured at the top level.
``test-acq-limits``               With an echo as strong as the main path delayed by 90% of the
                                  guard, 2K at GI 1/32 and 4K at GI 1/16 give no acquisition
                                  result (2 of 6 cases fail). At half the guard the timing error
                                  reaches 7 samples.
``make elab``                     The elaboration check does not yet read the kit's clock gate
                                  cell model, so it stops before judging the design.
================================= ==============================================================

Features not yet built
----------------------

================================= ==============================================================
feature                           state
================================= ==============================================================
power controller                  Not in the top. Sleep and wake requests are accepted by the
                                  register file and go nowhere, ``tuner_enable`` is held high,
                                  and no retention or wake timer runs.
warm path                         The tracking unit has no warm check or offset verification
                                  states, so the warm-wake target is not met.
TPS start from the search store   The tracking unit has no seed outputs, so the TPS decoder
                                  starts from the first tracked symbol. Its unseeded worst case
                                  is at the 84-symbol limit in the unit test's timing.
coverage and mutant runs in CI    ``make coverage`` does not exist yet, and ``make mutants``
                                  has not been run on the table.
layout                            ``make pnr`` is not in this release.
================================= ==============================================================

Weaknesses
----------

* The cubic Farrow interpolator at 16 MS/s leaves a mu-dependent error of about -38 dB on
  average and -29 dB at the band edge in an 8 MHz channel (-55 and -45 dB at 5 MHz), found by
  calculation. It may cost MER on the edge carriers against an ideal resampler.
* The 31-tap prefilter rejects 48, 42, 39 and 34 dB for 8, 7, 6 and 5 MHz channels.
* The FFT's block exponent cannot go below zero, so a transform of a small input (largest
  component under 2^11, as for the channel estimator's pilot grid) has the looser error bound of
  ``2P + sqrt(N)`` LSB given in ``fft.rst``.
* The fine timing scan takes N + 5 clocks, against the schedule's 8,192 in 8K.
* At the fine timing's default -18 dB threshold, leakage from the zero-padded pilot grid widens
  each path by about 2 samples, so an echo within about 4 samples of the guard reads as beyond it.
  Fine timing was tested down to about 7 dB per pilot; lower SNR may cause false early moves.
* The integer-search ratio test at 3.0 is marginal in 2K with 45 continual pilots at 20 dB on a
  two-path channel; the unit tests use 2.5.
* The sampling loop approximates the pilot halves' spacing as N/2 bins and folds 1 + Ng/N into
  its gain.
* With both consumers changing address every clock, an APB access to the 8K continual-pilot map
  waits until one of them holds its address.
* The 8K continual-pilot map's APB read data passes two multiplexers before its register, one
  more than the house rule's single bank select.
* The acquisition unit queues up to four samples because the resampler can deliver two samples
  four clocks apart; the access budget of the design review assumed seven.
