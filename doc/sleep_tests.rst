Sleep and wake at the top level
===============================

The top-level tests drive the receiver through sleep schedules the way software would: they
write ``WAKE_TIME`` and ``TUNER_LEAD``, request sleep with ``SLEEP.SLEEP_REQUEST`` and
``SLEEP.WARM_START`` set, and wake the receiver by its timer or by ``SLEEP.WAKE_REQUEST``. The
expected behaviour is the one ``interface.rst`` gives under Sleep and wake, and every expected
value comes from the reference model (``dv/model``), never from the design.

A test lists its bursts under the key ``bursts`` of ``dv/top/top_tests.json``. The model
(``dv/model/bursts.py``) turns the list into request clocks, lets the channel drift during each
off-time and writes the harness settings. The harness (``dv/harness/msh_tb_bursts.h``) sends the
requests and records the status, the counters, the ``tuner_enable`` edges and the drift points,
and ``dv/model/check_power.py`` judges the run.

Schedule
--------

Each sleep request is placed in the middle of a transmitted symbol, so the symbol in progress at
the request and the three boundaries of the entry are known from the transmitter's timing. The
channel drifts halfway between the latest end of the entry (four symbols after the request) and
the wake, while the tuner is off. The drift changes the carrier offset and delays every path, and
the model computes the reference for the symbols after it with its own acquisition on the drifted
signal. The receiver sees zeros from the tuner while ``tuner_enable`` is low.

============== ===================================================================================
field          meaning
============== ===================================================================================
sleep          transmitted symbol in whose middle the sleep is requested
gap            instead of ``sleep``: symbols from the previous wake to the request
off            ``WAKE_TIME`` in symbol periods
lead           ``TUNER_LEAD`` in clocks (4,321 if not given)
wake_request   symbol periods from the request to a ``SLEEP.WAKE_REQUEST`` write
cfo, delay     drift during the off-time, carrier spacings and elementary samples
tps_locked     the TPS must be locked at the request, and the frame position valid after the wake
expect         warm, warm_fail, cancel, late or cold
============== ===================================================================================

Checks
------

The wake clock is ``q + WAKE_TIME`` for a request pulse in clock ``q``, or the clock after the
wake request pulse. Times are counted in symbols of the test's mode and guard at the nominal
sample rate. Counters are read at every request and at the end of the run, so each count below is
the difference over one burst.

============ =====================================================================================
expect       checked
============ =====================================================================================
every burst  the request is taken within 2,000 clocks of its plan; the channel drifts only while
             ``tuner_enable`` is low; ``WAKE`` 1, ``DRAIN_TIMEOUT`` 0; every symbol after the wake
             matches a transmitted symbol; at least 3 symbols after the wake
warm         locked at the request (and TPS locked where asked); ``tuner_enable`` falls after the
             request and rises exactly ``q + WAKE_TIME - TUNER_LEAD``; ``STATUS.ASLEEP`` with
             RX_STATE SLEEP read while asleep; ``SLEEP_DISCARD`` 3; ``WARM_FAIL`` 0,
             ``LOCK_LOSS`` 0, ``ACQ_DONE`` 0 and no IRQ_STATUS.WARM_FAIL; RX_STATE never ACQUIRE,
             SET or SEARCH after the wake; the symbol in progress at the request and the two after
             it never sent and every earlier one sent; the first symbol after the wake is one of
             the two after the symbol in progress at the wake (W+2) and its first beat leaves
             within 8 symbols of the wake clock; the symbol count keeps its
             relation to the transmitted symbol index, and the frame position is valid from the
             first beat when the TPS was locked; MER over every symbol after the wake within
             0.5 dB of the reference
late         as warm, measured from the wake request clock, and ``tuner_enable`` stays high
cancel       ``tuner_enable`` stays high, ``STATUS.ASLEEP`` never read, ``SLEEP_DISCARD`` 0,
             ``ACQ_DONE`` 0, no symbol lost around the request and the count unchanged
warm_fail    ``WARM_FAIL`` 1 with IRQ_STATUS bit 10 and ``irq`` high; a cold state read after the
             wake and tracking lock within 10 symbols of the first such read; ``ACQ_DONE`` at
             least 1; MER after the first 4 symbols within 0.5 dB
cold         acquisition not complete at the request (``STATUS.ACQ_DONE`` clear); ``SLEEP_DISCARD``
             at most 1, and exactly 1 when a state with the window placed (SET, SEARCH or TRACK)
             is read between the request and sleep; acquisition and lock within 10 symbols of
             the wake; MER after the first 4 symbols within 0.5 dB
============ =====================================================================================

The polls of ``STATUS`` come every 4,096 clocks, so a fallback is seen up to a quarter of a 2K
symbol late, and the lock time after a fallback is short by as much. Every test that sleeps, the
three older sleep tests included, must end with the line ``power check: off-time clocks <N>,
violations <V>`` of the top's power checker (``power.rst``), with ``V`` = 0 and ``N`` > 0 unless
every entry was cancelled. A missing line fails the test.

Tests
-----

=================== ===================== ========================================================
test                channel               schedule
=================== ===================== ========================================================
t2k_warm_p01_p2     2K, 1/8, RA           sleep at 97 (TPS locked), 12.37 symbols, +0.1, +2
t2k_warm_m01_m2     2K, 1/32, TU          sleep at 97 (TPS locked), 10.81 symbols, -0.1, -2
t2k_warm_p01_m2     2K, 1/4, RA           sleep at 22, 9.5 symbols, +0.1, -2
t2k_warm_m01_p2     2K, 1/16, RA          sleep at 22, 11.2 symbols, -0.1, +2
t8k_warm_p01_p2     8K, 1/32, RA          sleep at 18, 9.4 symbols, +0.1, +2
t2k_warm_stale      2K, 1/8, RA           sleep at 22, 10.6 symbols, +1.0 carrier spacing
_offset                                   (the retained integer offset is one off): warm_fail
t2k_bursts_dvbh     2K, 1/32, RA, +10 ppm five timed bursts 15 symbols apart, off-times of 15.6
                                          to 25.1 symbols, leads 250 to 30,000 clocks, drifts
                                          up to 0.1 and 2 samples either way, TPS locked
t2k_wake_cancel     2K, 1/8, RA           wake request 1.2 symbols after the request: cancel
t2k_wake_late       2K, 1/8, RA           wake request 2.65 symbols after the request, after the
                                          window stopped: late
t2k_wake_cancel     2K, 1/16, RA          wake time 1.4 symbols: cancel
_timer
t2k_wake_late       2K, 1/16, RA          wake time 2.62 symbols, after the window stopped: late
_timer
t2k_sleep_before    2K, 1/8, RA           sleep at symbol 1, before acquisition completes: cold
_lock
t8k_warm_m01_m2     8K, 1/4, TU           sleep at 18, 10.6 symbols, -0.1, -2 (``test-top-long``)
=================== ===================== ========================================================

All but the last run in ``make test-top``. The seeds were chosen so that the static channel has
no deep fade, because a faded rural channel leaves the reference MER near 3 dB and the comparison
meaningless.

Results
-------

Measured with ``make test-top`` (``make test-top-long`` for ``t8k_warm_m01_m2``). The wake time
is counted from the wake clock to the first beat after it, in symbol periods, against the
specification's 8. MER is over every symbol after the wake (after the first 4 for a cold start)
against the reference over the same symbols. Failing tests are listed in ``known_issues.rst``.

===================== ================== ===================== =====================================
test                  wake to first beat MER after wake, dB    outcome
===================== ================== ===================== =====================================
t2k_warm_p01_p2       5.33               20.58 (ref. 20.80)    pass
t2k_warm_m01_m2       5.91               17.15 (18.26)         MER 1.11 dB below the reference
t2k_warm_p01_m2       6.18               19.91 (20.13)         pass
t2k_warm_m01_p2       5.51               22.88 (23.69)         MER 0.81 dB below the reference
t8k_warm_p01_p2       5.35               20.23 (20.53)         pass
t2k_warm_stale_offset 20.1 (cold, 8.1 to 20.65 (20.68)         pass, fallback as expected
                      acquisition)
t2k_bursts_dvbh       5.42, 5.92, 5.62,  20.82, 20.80, 20.65,  pass, every wake warm
                      6.12, 5.32         20.73, 20.76
t2k_wake_cancel       no wake            21.78 (21.81)         pass
t2k_wake_cancel_timer no wake            21.02 (21.09)         pass
t2k_wake_late         6.05 from the      22.56 (23.44)         MER 0.88 dB below the reference
                      request
t2k_wake_late_timer   6.09               21.89 (22.29)         pass
t2k_sleep_before_lock 14.7 (cold)        20.02 (20.05)         pass
t8k_warm_m01_m2       6.10               18.28 (18.61)         pass
===================== ================== ===================== =====================================

These are the figures of the warm check that confirms the timing in a gate from fine timing's
channel profile and leaves the window on the keeper's grid, with fine timing's placement that
keeps two samples of drift room, run by name with the top-level runner. The three older sleep
tests (``t2k_sleep``,
``t2k_sleep_stall``, ``t2k_sleep_agc``) fail with fine timing's placement merged
(``known_issues.rst``).

In every run that sleeps the power checker counted its off-time clocks (for example 1,260,610 in
``t2k_bursts_dvbh``, 1 in each late wake and 0 in each cancel) with no violation. The quick list
(``make test-top``, with the model's self-checks and the harness build) took about 10 min
with two tests at a time on a shared machine.
