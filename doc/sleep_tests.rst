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

The reference's channel estimator starts empty at every warm or late wake, as the receiver's does
(``carrier_path.rst``, Start and warm wake). The model's receiver runs through the off-time, so
without that its first symbols after the wake would interpolate pilots of symbols sent while the
tuner was off, which no receiver has. Its estimator restarts with W+2, the first symbol the warm
path transforms. The model takes W+1 as the first symbol whose guard starts 24 or more elementary
samples after the wake (the keeper's boundary lies about 8 samples ahead of the guard, the first
resampled sample comes about 4 samples after the wake, and the check needs 12 more, see
``tracking.rst``). While the slots fill, a grid position without a pilot on its earlier side holds
its next pilot, turned back by its distance times the common phase step that the continual pilots
of the symbols since the restart give.

A burst can also change the transmitter's guard interval during the off-time (``new_guard``).
The symbols from the first whole symbol after the drift point on are then sent with the new guard,
with the same data, so each keeps its index and its carriers, and the symbol times after the
change follow the new length. Only the TPS words differ, since they carry the guard. The model's
reference after the change acquires the new guard blindly, and the run fails if it finds another.

============== ===================================================================================
field          meaning
============== ===================================================================================
sleep          transmitted symbol in whose middle the sleep is requested
gap            instead of ``sleep``: symbols from the previous wake to the request
off            ``WAKE_TIME`` in symbol periods
lead           ``TUNER_LEAD`` in clocks (4,321 if not given)
wake_request   symbol periods from the request to a ``SLEEP.WAKE_REQUEST`` write
cfo, delay     drift during the off-time, carrier spacings and elementary samples
new_guard      guard interval of the transmitter from the drift point on
tps_locked     the TPS must be locked at the request, and the frame position valid after the wake
relock_tps     after a fallback, the TPS must lock again (see the checks)
beyond_room    the drift must leave the window's ISI-free room by half as much again (see
               Cases that must fall back)
ctrl           ``CTRL`` writes as pairs of symbol periods after the request and value
expect         warm, warm_fail, cancel, late, cold or stopped
============== ===================================================================================

Checks
------

The wake clock is ``q + WAKE_TIME`` for a request pulse in clock ``q``, or the clock after the
wake request pulse. Times are counted in symbols of the test's mode and guard at the nominal
sample rate. Counters are read at every request and at the end of the run, so each count below is
the difference over one burst. ``IRQ_STATUS`` is read at every request and its ``WARM_FAIL`` bit is
cleared there, because the bit is sticky. Each wake is therefore judged alone, and a run reports
three figures per wake: the time from the wake to the first beat, the MER of the symbols after the
wake against the reference over the same symbols, and the ``WARM_FAIL`` count. It also reports the
MER of each of the first 8 symbols after every wake less the reference's for that symbol
(``mer_shortfall_per_symbol_db``), which shows how a loss after the wake settles. That figure is
not checked.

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
             least 1; MER after the first 4 symbols within 0.5 dB. With ``relock_tps``,
             ``TPS_LOCK`` reads clear after the fallback if it was set at the request, and reads
             set within 84 symbols of that tracking lock. After a guard change every TPS word
             read is the resumed word or a word of the new guard, and at least one of the new
             guard is read
cold         acquisition not complete at the request (``STATUS.ACQ_DONE`` clear); ``SLEEP_DISCARD``
             at most 1, and exactly 1 when a state with the window placed (SET, SEARCH or TRACK)
             is read between the request and sleep; acquisition and lock within 10 symbols of
             the wake; MER after the first 4 symbols within 0.5 dB
stopped      ``CTRL`` holds ``RUN`` 0 or ``SOFT_RESET`` 1 at the wake, and a later ``ctrl`` write
             sets ``CTRL.RUN``. As warm up to the wake (``SLEEP_DISCARD`` 3, ``WARM_FAIL`` 0);
             after it no beat and no RX_STATE of a running receiver (ACQUIRE to VERIFY) before
             the ``CTRL.RUN`` write; then a cold acquisition state, ``ACQ_DONE`` at least 1,
             lock within 10 symbols of that write and MER after the first 4 symbols within
             0.5 dB
============ =====================================================================================

A ``ctrl`` write made before the wake must land in the off-time: the ``STATUS`` reads just
before and just after it must both show ``ASLEEP``.

The polls of ``STATUS`` come every 4,096 clocks, so a fallback is seen up to a quarter of a 2K
symbol late, and the lock time after a fallback is short by as much. Every test that sleeps, the
three older sleep tests included, must end with the line ``power check: off-time clocks <N>,
violations <V>`` of the top's power checker (``power.rst``), with ``V`` = 0 and ``N`` > 0 unless
every entry was cancelled. A missing line fails the test.

The three older sleep tests (``power.rst``) request sleep with ``WARM_START`` clear, so their one
wake is cold by the specification and never a fallback. They read the ``WARM_FAIL`` counter at the
end of the run and require 0, require that no ``IRQ_STATUS`` read shows ``WARM_FAIL``, and report
the time from the wake to the first beat. Their acquisition must complete within 10 symbols of
the wake, and the MER after the wake is checked as before.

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
t8k_warm_m01_m2     8K, 1/4, TU           sleep at 18, 10.6 symbols, -0.1, -2
t2k_ctrl_asleep     2K, 1/8, RA           sleep at 22, 8 symbols, ``CTRL`` = 3 then 1 at 5 and
                                          5.5 symbols; 15 symbols later the same with
                                          ``CTRL`` = 0 then 1: both warm
t2k_ctrl_asleep     2K, 1/8, RA           sleep at 22, 8 symbols, ``CTRL`` = 0 at 5 symbols and 1
_stop                                     at 11: stopped
t2k_ctrl_asleep     2K, 1/8, RA           as t2k_ctrl_asleep_stop with ``CTRL`` = 3 at 5 symbols:
_soft_held                                stopped
t2k_warm_tu32_pm2   2K, 1/32, TU          sleep at 22, 10.3 symbols, -0.1, -2, then 15 symbols
                                          later 9.7 symbols, +0.1, +2
=================== ===================== ========================================================

``t2k_warm_p01_m2``, ``t2k_warm_stale_offset``, ``t2k_wake_cancel``, ``t2k_wake_late_timer``,
``t2k_ctrl_asleep`` and ``t2k_ctrl_asleep_stop`` run in ``make test-top``, and the others in
``make test-top-long``. The three ``t2k_ctrl_asleep`` runs test the rule of the interface
chapter (Resets) for a ``CTRL`` write while asleep: the write changes the register only, the
core stays in reset through the off-time, and the receiver takes ``CTRL`` again in the clock in
which the off-time ends. ``t2k_warm_tu32_pm2`` is the
urban case at GI 1/32 in 2K whose single-symbol peak scattered by 8 samples, with the drift of 2
samples taken both ways on a second seed.

Warm-wake sweep
~~~~~~~~~~~~~~~

``make test-top-long`` runs eight runs of group ``warm_sweep``: 2K and 8K, rural and urban, GI 1/4
and 1/32, each with two timed wakes. The drift corners are split so that every mode sees all four
corners (+0.1 and -0.1 carrier spacing with +2 and -2 samples) on each profile. Every wake must be
warm, and the runner prints the worst first valid beat per mode.

============== ===== ======= ============ ===================== ============================
test           mode  guard   profile      first wake            second wake
============== ===== ======= ============ ===================== ============================
warm_2k_g4_ra  2K    1/4     RA           +0.1, +2              -0.1, -2
warm_2k_g32_ra 2K    1/32    RA           +0.1, -2              -0.1, +2
warm_2k_g4_tu  2K    1/4     TU           +0.1, -2              -0.1, +2
warm_2k_g32_tu 2K    1/32    TU           +0.1, +2              -0.1, -2
warm_8k_g4_ra  8K    1/4     RA           +0.1, +2              -0.1, -2
warm_8k_g32_ra 8K    1/32    RA           +0.1, -2              -0.1, +2
warm_8k_g4_tu  8K    1/4     TU           +0.1, -2              -0.1, +2
warm_8k_g32_tu 8K    1/32    TU           +0.1, +2              -0.1, -2
============== ===== ======= ============ ===================== ============================

The 2K runs sleep at symbol 22 and again 15 symbols after the first wake, with off-times of 9.4
and 11.2 symbols. The 8K runs sleep at symbol 18 and 12 symbols after the first wake, with
off-times of 10.6 and 9.4 symbols. The seeds were picked with the model's channel alone, outside
the suite, so that their static channels have no deep fade (zero-forcing MER at 25 dB SNR of
23.7 dB and above on the rural channel and 19.9 dB and above on the urban one).

Cases that must fall back
~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these runs in ``make test-top-long`` with one burst that expects ``warm_fail`` and
``relock_tps``, so it needs exactly one ``WARM_FAIL``, then a cold lock, the TPS lock and the MER
after it. ``t2k_warm_stale_offset`` in ``make test-top`` is the first such case and keeps its
checks without the TPS lock.

The window's ISI-free room follows from ``fine_timing.rst``. With the reset margin of 8 samples,
fine timing puts the first path 8 samples into the window whenever the spread leaves that room,
so an early drift of more than 8 samples brings the previous symbol into the window, and a late
drift of more than ``Ng - spread - 8`` samples brings in the next. The urban channel of seed 312
has its paths within 18 dB of the strongest (fine timing's threshold) spread over 45.7 samples, so
at GI 1/32 in 2K (``Ng`` = 64) the room is 8 samples early and 10.3 samples late. The two drift
cases go about twice as far. With ``beyond_room`` the check computes the room itself, from the
first path that ``FINE_TIMING_STATUS`` reads last before the request (8.0 samples in both runs)
and the model's spread of the paths, and fails the run when the drift is less than 1.5 times the
room, so the case cannot pass on a premise that no longer holds.

==================== ============= ===========================================================
test                 channel       off-time change
==================== ============= ===========================================================
t2k_warm_early_tu32  2K, 1/32, TU  -16 samples (early, room 8) and +0.05 carrier spacing
t2k_warm_late_tu32   2K, 1/32, TU  +24 samples (late, room 10.3) and -0.05 carrier spacing
t2k_warm_stale_minus 2K, 1/8, RA   -1.0 carrier spacing, so the retained integer offset is one
                                   carrier off the other way from ``t2k_warm_stale_offset``
t2k_warm_guard_8_32  2K, 1/8, RA   the transmitter changes to GI 1/32, so the retained guard is
                                   longer than the one sent
t2k_warm_guard_32_8  2K, 1/32, RA  the transmitter changes to GI 1/8, so the retained guard is
                                   shorter than the one sent
==================== ============= ===========================================================

The seeds of the older cases were chosen so that the static channel has no deep fade, because a
faded rural channel leaves the reference MER near 3 dB and the comparison meaningless.

Results
-------

The figures below are from one run of these tests on this release's final RTL, taken from the
``make test-top`` list of a ``.ci/run`` and from ``make test-top-long``. The wake time is counted
from the wake clock to the first beat after it, in symbol periods, against the specification's 8.
A cold wake sends its first beat three symbols later than before this release, because a cold
start now holds back the outputs whose estimate holds a pilot. MER is over every symbol after the
wake (after the first 4 for a cold start) against the reference over the same symbols, shown as
design (reference). Failing tests are listed in ``known_issues.rst``.

===================== ================== ====================== ====================================
test                  wake to first beat MER after wake, dB     outcome
===================== ================== ====================== ====================================
t2k_warm_p01_p2       5.33               20.63 (20.69)          pass
t2k_warm_m01_m2       5.91               17.90 (18.17)          pass
t2k_warm_p01_m2       6.18               19.94 (20.01)          pass
t2k_warm_m01_p2       5.51               23.48 (23.56)          pass
t8k_warm_p01_p2       5.35               20.26 (20.31)          pass
t2k_warm_tu32_pm2     5.42, 6.02         17.08 (17.15),         pass, both wakes warm
                                         17.10 (17.15)
t2k_warm_stale_offset 19.10 (cold)       20.68 (20.71)          pass, one ``WARM_FAIL`` as expected
t2k_bursts_dvbh       5.42, 5.92, 5.62,  20.80, 20.90, 20.84,   pass, every wake warm
                      6.12, 5.32         20.71, 20.85 (20.84
                                         to 20.91)
t2k_wake_cancel       no wake            21.78 (21.81)          pass
t2k_wake_cancel_timer no wake            21.03 (21.09)          pass
t2k_wake_late         6.05 from the      23.13 (23.33)          pass
                      request
t2k_wake_late_timer   6.09               22.10 (22.16)          pass
t2k_sleep_before_lock 13.70 (cold)       20.12 (20.14)          pass
t2k_sleep             15.00 (cold)       17.53 (17.57)          pass
t2k_sleep_stall       14.00 (cold)       10.37 (9.97)           pass
t2k_sleep_agc         14.00 (cold)       13.09 (11.76)          pass, pooled MER 13.23 (12.43)
t8k_warm_m01_m2       6.10               18.38 (18.39)          pass
===================== ================== ====================== ====================================

In ``t2k_warm_m01_m2`` the first symbol after the wake is now 0.13 dB short of the reference. It
was 3.51 dB short while the estimator held its first output's pilots with no phase step (17.39 dB
against 18.26 dB after the wake). Compared with the earlier reference, which interpolated pilots
of the off-time, the same beats give 17.93 dB against 18.26 dB, so the estimator's own step is
what makes the test pass, and the reference's restart takes 0.09 dB off the reference.

The warm-wake sweep of ``make test-top-long`` keeps every one of its 16 wakes warm:

================= ============== ============================= ========= =========
test              wake to first  MER after wake, dB            WARM_FAIL outcome
                  beat
================= ============== ============================= ========= =========
warm_2k_g4_ra     5.28, 5.48     28.04 (28.19), 27.97 (28.21)  0, 0      pass
warm_2k_g32_ra    5.32, 5.52     26.46 (26.54), 26.39 (26.47)  0, 0      pass
warm_2k_g4_tu     5.28, 5.48     19.91 (19.93), 20.25 (20.31)  0, 0      pass
warm_2k_g32_tu    5.32, 5.52     16.56 (16.61), 16.19 (16.25)  0, 0      pass
warm_8k_g4_ra     6.10, 5.30     23.15 (23.24), 23.06 (23.12)  0, 0      pass
warm_8k_g32_ra    6.15, 5.35     23.58 (23.67), 23.52 (23.57)  0, 0      pass
warm_8k_g4_tu     6.10, 5.30     20.18 (20.22), 20.41 (20.45)  0, 0      pass
warm_8k_g32_tu    6.15, 5.35     16.76 (16.79), 16.34 (16.43)  0, 0      pass
================= ============== ============================= ========= =========

The runner's worst first valid beat is 5.52 symbols in 2K and 6.15 in 8K.

Every case that must fall back does, with one ``WARM_FAIL``, a cold lock and the TPS lock:

==================== ============== ============== =========================
test                 wake to first  MER after      note
                     beat           wake, dB
==================== ============== ============== =========================
t2k_warm_early_tu32  16.11          20.39 (20.43)
t2k_warm_late_tu32   14.33          20.04 (20.10)
t2k_warm_stale_minus 18.60          28.16 (28.25)
t2k_warm_guard_8_32  14.83          23.28 (23.33)  TPS words of GI 1/32
                                                   read after the change
t2k_warm_guard_32_8  17.94          26.46 (26.60)  TPS words of GI 1/8
                                                   read after the change
==================== ============== ============== =========================

In every run that sleeps the power checker counted its off-time clocks (for example 1,260,574 in
``t2k_bursts_dvbh``, 1 in each late wake and 0 in each cancel) with no violation. The quick list
(``make test-top``, with the model's self-checks and the harness build) took about 10 min
with two tests at a time on a shared machine, before the sweep's quick case was added. A 2K run
with two wakes takes about a minute of simulation, an 8K one about three, and a fallback case
with its 100 symbols after the wake about a minute and a half.
