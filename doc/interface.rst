Interface specification
=======================

This page is what the receiver shows at its ports, written so that the block can be verified from
it. The register map is in the Registers chapter, and the ports between units are in the Unit
interfaces chapter. Widths and offsets are named after their constants in ``rtl/common/msh_pkg.sv``
and the C header ``include/msh_regs.h``.

The receiver runs in one clock domain at 64 MHz. The ADC side runs at 16 MS/s, one sample every
four clocks, and the output side delivers equalized carriers on AXI4-Stream at up to one beat
every two clocks.

Ports
-----

===================== ===== ==================== ==========================================================
port                  dir   width                description
===================== ===== ==================== ==========================================================
clk                   in    1                    64 MHz clock, rising edge
rst_n                 in    1                    asynchronous reset, active low, released through a synchronizer
adc_i                 in    ADC_W                ADC in-phase sample, two's complement
adc_q                 in    ADC_W                ADC quadrature sample, two's complement
adc_valid             in    1                    ``adc_i`` and ``adc_q`` hold a sample this clock
tuner_gain            out   GAIN_W               gain word to the tuner, unsigned, larger is more gain
tuner_enable          out   1                    tuner power enable, low while asleep
m_axis_tvalid         out   1                    AXI4-Stream master
m_axis_tready         in    1
m_axis_tdata          out   64                   ``msh_axis_data_t``, see below
m_axis_tuser          out   24                   ``msh_axis_user_t``, see below
m_axis_tlast          out   1                    last beat of a symbol
psel                  in    1                    APB4 slave
penable               in    1
pwrite                in    1
paddr                 in    14                   byte address, bits 1:0 ignored
pwdata                in    32
pstrb                 in    4                    byte strobes (a register write changes only its strobed bytes)
pprot                 in    3                    ignored
pready                out   1
prdata                out   32
pslverr               out   1
irq                   out   1                    level interrupt, registered OR of the enabled interrupt status bits
===================== ===== ==================== ==========================================================

Build options
-------------

================  ========  =======  ===============================================================
define            range     default  effect
================  ========  =======  ===============================================================
MSH_MAX_FFT_LOG2  11 to 13  13       largest transform (2K, 4K or 8K); modes above it are refused
MSH_ADC_W         8 to 12   12       width of ``adc_i`` and ``adc_q``
MSH_CE_W          10 to 14  12       width of carriers and channel estimates inside the carrier path
================  ========  =======  ===============================================================

The file lists in ``rtl/`` name one build each (``msh_ofdm_rx.f`` is the default).

ADC input
---------

A sample is taken on every clock where ``adc_valid`` is high. Samples come at an average of one
every four clocks. A spacing of two or three clocks is jitter, allowed for at most 14 samples in a
row. That limit is the acquisition's four-entry input queue in an 8 MHz channel (Acquisition
chapter, Schedule and memories), and it rises to 23, 38 and 155 samples in 7, 6 and 5 MHz channels.
Every other unit on the sample path takes a sample every two clocks. A sample whose ``adc_valid``
comes less than two clocks after the previous accepted one is dropped and counted (``ADC_DROP``
counter and interrupt). While ``rst_n`` is low, the soft reset is on or ``CTRL.RUN`` is 0, samples
are ignored and not counted. The samples are complex baseband at 16 MS/s, with the channel centred
at 0 Hz up to the residual tuner offset.

``tuner_gain`` is zero during the hardware reset and holds ``AGC_MANUAL_GAIN`` while the receiver is
stopped. While asleep it keeps its word, so a manual gain written while a stopped receiver sleeps is
taken in the clock after the wake clock. While it runs with ``AGC_ENABLE`` set, the AGC loop changes
the word at most once per 288 accepted ADC samples (a measurement block of 256 samples after 32
settling samples), so that a 30 dB step settles within the first 2K symbol. The loop assumes a tuner
whose gain rises by about 1/16 dB per step. With ``AGC_ENABLE`` clear the ADC level must lie from
15 dB below to 12 dB above ``AGC_TARGET``. Over that range a flat 2K channel at 25 dB SNR locked and
met the MER bound, while at 18 dB below it no symbol was sent and at 15 dB above it the MER was
3.6 dB below the model (one run per level, outside the test lists). ``tuner_enable`` is high
whenever the receiver is awake, drops when the block is asleep and rises a programmed lead time
(``TUNER_LEAD``) before the wake time. When that rise would fall in the first asleep clock or
earlier, ``tuner_enable`` stays high through the whole sleep, as it does for a short sleep with the
reset lead of 64,000 clocks (Power controller chapter, Wake).

While asleep (``STATUS.ASLEEP``, ``RX_STATE`` SLEEP) the receiver's core is held in reset with its
clocks gated, ``m_axis_tvalid`` is low and every symbol that had begun on the stream before the
sleep has been completed or closed with a truncated beat. Sleep and wake are described below.

Output stream
-------------

Every active carrier of every symbol that has passed the channel estimator is sent, pilots
included, in ascending carrier order, as one beat. ``m_axis_tlast`` marks the last carrier of a
symbol. The stream is valid from the first symbol equalized after acquisition completes.

A symbol whose channel estimate cannot be trusted is never sent as valid data. Either it is sent
with zero I/Q and CSI on every beat, or it is not sent at all and its count is skipped. After a cold
start with a large sampling offset, the symbols sampled while the sampling loop pulls in are dropped
in this way. A start at 50 ppm drops three or more of them, and a start at 0 ppm none.
The rule is given in ``tracking.rst`` (Sampling loop pull-in). After every cold start fine
timing places the window once from the channel impulse response. When the window it moves was not
free of intersymbol interference, the five symbols sampled with it (A+2 to A+6 for the search pair
A, A+1) are dropped in the same way, so no symbol leaves from a window with intersymbol
interference. The rule is given in ``fine_timing.rst`` (Grid fill and placement). These symbols are
not counted, and the next symbol sent carries its own count. A symbol from a window that was free
of intersymbol interference is sent wherever the first path lay in that window, and the window's
place inside the ISI-free region costs no accuracy, because the channel estimator refers its
frequency interpolation, in every mode, to fine timing's target window (``carrier_path.rst``,
Target window turn). The target puts the first path ``FT_MARGIN`` samples into the window, and the
MER bound holds for a margin up to 8 samples (Registers chapter, FT_MARGIN).

The channel estimator starts empty after acquisition and again after each of the drops above, a
failed warm path and each loss of lock, and the first three symbols it takes would hold pilots from
up to three symbols away. After a cold start none of them is sent. The estimator sends no symbol
until its time interpolation has pilots on both sides in every pilot class, so the first symbol sent
is the fourth the estimator takes after acquisition or after the drop, and the three before it are
not counted, like the drops above. After a warm wake the three are sent, and each held pilot is
turned back by its distance times the carrier loop's last common phase step and the sampling loop's
last phase slope (``carrier_path.rst``, Start and warm wake). A symbol missing in mid-stream, an FFT
overrun, is no restart, and the symbols around it are sent with their nearest pilots held. After a
cold start the carrier loop seeds its frequency from its first two measurements (``tracking.rst``,
Carrier and sampling loops), so the residual carrier offset that the first symbols sent see is a
small part of the acquisition's error.

``m_axis_tdata`` (``msh_axis_data_t``):

========= =========== =================================================================
bits      field       meaning
========= =========== =================================================================
15:0      re          equalized in-phase value, ``round(Z * 2^11)`` saturated
31:16     im          equalized quadrature value, same scale
39:32     csi         channel-state information, ``min(255, |H|^2 * CSI_SCALE >> (2 CE_W - 8))``
52:40     index       active carrier index k, 0 is the lowest active carrier
53        scattered   carrier is a scattered pilot in this symbol
54        continual   carrier is a continual pilot
55        tps         carrier is a TPS carrier
56        truncated   closing beat of a truncated symbol, every other field is zero
57        tag_valid   the frame position in ``m_axis_tuser`` is known
63:58     reserved    zero
========= =========== =================================================================

``Z`` is the received carrier divided by its channel estimate, so a pilot of boost ``b`` arrives at
``±b * 2^11`` and a data carrier at its transmitted constellation point on the same scale. The CSI
shift is 16 in the default build (``CE_W`` 12), so a channel of the carrier format's unit magnitude
``2^(CE_W-4)`` gives a CSI of ``CSI_SCALE`` in every build. A flat channel at the AGC target
has ``|H|^2`` of about 1.5 of that unit in 2K and 8K and 0.76 in 4K, because the carrier shift
rounds ``log2 N / 2`` down. Its CSI is therefore about 1.5 ``CSI_SCALE`` in 2K and 8K (saturated
at 255 with the reset value 256) and 0.76 ``CSI_SCALE`` in 4K, in every build. With a
``CSI_SCALE`` of 64, for example, it reads 98, 49 and 98 in 2K, 4K and 8K. The
carrier index needs 13 bits in every build; ``index`` is zero-extended where CAR_IDX_W is smaller.

``m_axis_tuser`` (``msh_axis_user_t``):

========= ============= ================================================================
bits      field         meaning
========= ============= ================================================================
6:0       sym_in_frame  symbol index in the frame, 0 to 67, when ``tag_valid``
8:7       frame         frame number in the superframe, 0 to 3, when ``tag_valid``
17:9      count         symbol count modulo 272; continuous, never relabelled
23:18     reserved      zero
========= ============= ================================================================

The stream follows AXI4-Stream: once ``m_axis_tvalid`` is high, it and every other output stay
unchanged until a clock with ``m_axis_tready`` high. Every symbol the downstream sees starts at
carrier 0 and carries exactly one ``tlast``. It is either whole, or its first carriers are followed
by a closing beat with ``m_axis_tlast`` and ``truncated`` set and the symbol's tags in
``m_axis_tuser``. A symbol that cannot be sent either way is dropped whole, and its count is
missing from the stream.

A FIFO absorbs backpressure. When it is full, the rest of the current symbol is dropped and one
reserved entry carries its closing beat. A symbol that finds no room at its first carrier is
dropped whole. The next symbol starts complete if the FIFO has room by then. A symbol that ends
before its last carrier for another reason, such as a loss of lock that empties the symbols in
flight, is closed the same way.

A soft reset or a stop (see Resets) or a flush of the power controller (``power.rst``, Drain
timeout) cuts the stream at the presented beat. That beat stays until its handshake, every beat
behind it is dropped, and a closing beat follows if the presented beat, or the last beat sent when
none is presented, does not end its symbol. The rest of the symbol that was coming in at the cut is
dropped up to the next symbol's start, so none of its carriers follow the closing beat. A symbol
whose first carrier reaches the output stage before it runs again is dropped whole. The output stage
takes writes again two clocks after the handshake of its last beat (the closing beat, or the
presented beat when it ended its symbol), three clocks after the cut at the earliest, and for a soft
reset not before the first clock after the bit is cleared (for a stop, after ``RUN`` is set again).

Each of these events raises the ``FIFO_TRUNCATE`` counter, a sticky status bit and an interrupt
once:

* a closing beat, for a full FIFO, an early end or a cut,
* a symbol dropped whole at a full FIFO,
* a symbol dropped whole because it came in during a cut.

Symbols dropped by the cut itself are not counted. These are the symbols behind the presented beat
and the symbol coming in at the cut when none of its beats had been presented. A symbol whose
closing beat for a full FIFO was still in the FIFO at a cut is closed again by the cut and so is
counted twice. For example, with ``tready`` high, a flush while carrier 51 of a 60-carrier symbol
is presented and carriers 52 to 59 are still in the FIFO or the datapath sends carrier 51 and a
closing beat, counts one truncation, and sends the next symbol whole from carrier 0.

Sleep and wake
--------------

Software requests sleep with ``SLEEP.SLEEP_REQUEST`` after writing ``WAKE_TIME`` (clocks from the
request to the wake) and ``TUNER_LEAD``, and can wake the receiver early with
``SLEEP.WAKE_REQUEST``. The entry, the wake time and the tuner lead are specified in the Power
controller chapter (Sleep entry and Wake). This section gives what is seen at the ports after the
wake. The wake clock is the clock in which ``STATUS.ASLEEP`` falls (``q + WAKE_TIME`` for a request
in clock ``q``, or the clock after a wake request). Times after the wake are counted in symbols of
the retained mode and guard at the nominal sample rate.

A wake is warm when the entry was locked (RX_TRACK at the request and through the three symbols
that follow it) and ``SLEEP.WARM_START`` is set at the wake. Every other wake is cold, and the
receiver acquires from the first samples after the wake. A cold wake after a locked entry (with
``WARM_START`` clear) still restores the tuner gain and the input conditioning's DC and I/Q loop
state, so acquisition starts with the AGC, DC removal and I/Q correction where they were before the
sleep. A cold wake after an entry that was not locked restores nothing and starts as after a soft
reset. A sleep request before acquisition completes therefore always gives a cold wake. Note that
``SLEEP`` is one register, so software that writes ``SLEEP_REQUEST`` or ``WAKE_REQUEST`` writes
``WARM_START`` in the same word.

``WAKE_TIME`` is taken with the request, so it is written first. It resets to 0, and every value
below 3 reaches the wake time in the clock after the request, so a request made without writing
``WAKE_TIME`` is cancelled at once (see Cancel and late wake below) and raises one ``WAKE`` event.

Warm wake
~~~~~~~~~

At a warm wake the receiver restores its mode, guard, integer offset, pilot phase, window
position, loop state, tuner gain, TPS word, lock and frame position and fine timing's channel
profile, and continues the symbol count modulo 272 from the symbol keeper. The window continues
the grid it had before the sleep. Let W+1 be the first symbol after the wake that the warm check
can still take (the symbol in progress at the wake, or the next one when the wake comes too close
to its guard, see the Warm path section of the Carrier sequencer and tracking chapter). The warm
check runs on W+1, confirms the signal, mode, guard and timing, and corrects up to 0.1 carrier
spacing of drift. The FFT restarts with W+2, the integer offset is verified on W+2 and W+3, the
first equalized symbol is W+2, and fine timing takes up to 2 samples of timing drift with its
first window move after the wake. Seen at the ports:

* The first beat after the wake belongs to symbol W+2, and it leaves within **8 symbols** of the
  wake clock when the offsets have drifted at most 0.1 carrier spacing and 2 samples during the
  off-time (the specification's warm-wake target). The design budget is about W+6.5.
* The channel estimator starts empty with W+2, because the core is held in reset through sleep,
  so the first three symbols after the wake leave with some of their pilots held rather than
  interpolated (Carrier path chapter, Start and warm wake). The reference model's estimator
  restarts with W+2 in the same way wherever the MER after a wake is compared.
* The symbol count in ``m_axis_tuser`` continues the count before the sleep as if the receiver had
  kept running, so the first count after the wake is the count before the sleep plus the number
  of symbols that passed. The scattered-pilot flags follow the same count, and with ``TPS_LOCK``
  retained the frame position is valid (``tag_valid``) from the first beat.
* ``TPS_LOCK`` stays set if it was set before the sleep and the next sync word agrees. It drops,
  with its usual loss count, if not.
* No ``ACQ_DONE`` event is raised by a warm wake that passes.
* Every symbol completed before the request has left the stream before ``STATUS.ASLEEP`` rises,
  and none of the symbols discarded by the entry is sent after the wake.

Fallback
~~~~~~~~

The warm path falls back to a cold start when the warm check fails (a correlation peak below the
threshold, or outside the gate that the retained channel profile leaves, see the Warm path section
of the Carrier sequencer and tracking chapter), or when the integer verification on W+2 and W+3
finds any winner but the retained offset, or no clear winner. The verification catches
a stale retained offset, for example a tuner that drifted by 0.8 carrier spacing, which the warm
check alone would read as -0.2. On a fallback:

* the ``WARM_FAIL`` event is raised once (counter 10 and ``IRQ_STATUS`` bit 10, so ``irq`` if
  enabled),
* the receiver acquires from scratch, so ``ACQ_DONE`` follows, and the TPS decoder restarts,
* no carrier of the failed warm path is sent. The first beat after the fallback belongs to a
  symbol equalized after the new acquisition, and acquisition and TPS lock then take the
  cold-start times of the specification.

Cancel and late wake
~~~~~~~~~~~~~~~~~~~~

A wake request, or the wake time, before the symbol window has stopped cancels the entry: the
receiver stays locked, ``STATUS.ASLEEP`` never rises, no symbol is discarded, the stream continues
without a gap in its count, and one ``WAKE`` event is raised. A wake after the window has stopped
cannot cancel. The entry finishes, ``STATUS.ASLEEP`` is set for at least one clock and the warm
wake follows at once with the symbol count kept running, so the stream resumes exactly as after a
timed warm wake. ``tuner_enable`` stays high through a late wake.

Events
~~~~~~

============== ===================================================================================
event          raised
============== ===================================================================================
SLEEP_DISCARD  once for each symbol the window completes after the request, all of which are
               dropped: 3 in a locked entry, none in a cancelled one, and before lock 1 if the
               window was running (placed after acquisition) or an attempt running at the request
               places it, and 0 otherwise
DRAIN_TIMEOUT  once when the output FIFO has not drained within ``DRAIN_TIMEOUT`` clocks
WAKE           once at every wake, and once when an entry is cancelled
WARM_FAIL      once at each fallback of the warm path
ACQ_DONE       at the end of each acquisition from scratch, so after a cold wake or a fallback,
               never for a passed warm check
============== ===================================================================================

Interrupts
----------

``irq`` is a register loaded on every clock with the OR of the ``IRQ_STATUS`` bits whose
``IRQ_ENABLE`` bit is set, so it follows the status one clock behind. Each event sets its
``IRQ_STATUS`` bit, which stays set until software writes one to it. The events, their bits and
counters, and the outcome of an event that meets a register access in the same clock, are given in
the Registers chapter (Counters and interrupts). The sleep and wake events are described above.

Resets
------

=========================== ======================================================================
reset                       effect
=========================== ======================================================================
hardware, ``rst_n`` low     everything is reset. ``m_axis_tvalid`` is low, ADC samples are ignored,
                            and the APB slave completes no transfer (``pready`` low). The release
                            passes a two-stage synchronizer, and the APB slave then holds ``pready``
                            low for one clock of its own, so ``pready`` is low at the first three
                            rising edges of ``clk`` at which ``rst_n`` is high. A transfer whose
                            setup phase is at the first of these edges completes at the fourth, in
                            its third access clock (two wait states). One whose setup is at the
                            second edge gets one wait state, and one whose setup is at the third
                            edge or later completes as it would at any other time.
soft, ``CTRL.SOFT_RESET``   every unit but the register file and the output stage is reset while the
                            bit is set. The output stage cuts the stream as in Output stream (it
                            finishes the presented beat and closes an open symbol with a counted
                            closing beat) and then holds ``m_axis_tvalid`` low until the bit is
                            cleared. Registers, counters and map memories keep
                            their contents. After the bit is cleared the receiver starts again from
                            acquisition if ``CTRL.RUN`` is set.
stop, ``CTRL.RUN`` cleared  the same as the soft reset, for as long as ``CTRL.RUN`` is 0
=========================== ======================================================================

While the receiver is asleep (``STATUS.ASLEEP`` reads 1) a write of ``CTRL.RUN`` or
``CTRL.SOFT_RESET`` changes the register only. The core is held in reset through the off-time
anyway, and the receiver takes the two bits again in the wake clock, the first clock in which
``STATUS.ASLEEP`` reads 0 (a ``CTRL`` write counts there when it completes in the clock before
it or earlier). If ``RUN`` is 1 and ``SOFT_RESET`` is 0 in the wake clock, the wake goes on as
programmed, warm or cold. Otherwise the warm start and the restore of the gain and the
conditioning loops are dropped, the core stays in reset, and the receiver starts from a cold
acquisition once ``RUN`` is 1 and ``SOFT_RESET`` is 0, as after any stop or soft reset. A stop or
soft reset that is written and cleared again within the off-time therefore has no effect on the
core or the wake. The wake itself is the same in every case: ``STATUS.ASLEEP`` falls, the
``WAKE`` event is raised and ``tuner_enable`` follows its lead time. Note that a write that clears
``RUN`` applies the staging copy and opens the maps to writes as at any other time (Registers
chapter, Shadowing and Map memories), so staged settings written before it are in force at the
wake rather than from the first boundary after it.

No port accepts a transfer while the logic behind it is in reset.

Errors
------

================================================ ======================================================
error                                            outcome
================================================ ======================================================
ADC valid closer than 2 clocks apart             sample dropped, counter, interrupt
acquisition timeout                              retry, status, counter, interrupt
integer search failure                           retry on the next pair of symbols; repeated failure
                                                 restarts acquisition, counter, interrupt
loss of lock (``LOCK_LOSS_COUNT`` low symbols in  back to acquisition, symbols in flight marked invalid,
a row, or the TPS sync loss)                     an output symbol left open closed with a truncated
                                                 beat (``FIFO_TRUNCATE``), status, counter, interrupt.
                                                 ``TPS_LOCK`` and the frame tags drop at once. The
                                                 low symbols before the loss are sent as usual, and
                                                 only the symbols in flight at the loss are withheld
false TPS sync word                              lock refused, or dropped at the first codeword at
                                                 most 50 symbols after it was taken (TPS decoder,
                                                 False sync words), ``TPS_SYNDROME`` counter and
                                                 interrupt
move request beyond the bound                    clamped to the bound, counter, interrupt
                                                 (``MOVE_CLAMP``, ``IRQ_STATUS`` bit 9)
warm check or offset verification failure        cold start, counter, interrupt (``WARM_FAIL``)
FFT overrun (no free bank)                       symbol dropped, counter, interrupt
output FIFO full                                 symbol truncated with a closing beat, counter, sticky
                                                 status, interrupt
unmapped address, write to a read-only register  PSLVERR, no change
map write while its consumer runs                PSLVERR, no change
configuration beyond the build                   PSLVERR, no change
================================================ ======================================================

Bounds for verification
-----------------------

====================================================== ===============================================
quantity                                               bound
====================================================== ===============================================
equalized-carrier MER against the floating-point       within 0.5 dB, at 25 dB SNR, rural and urban
model                                                  profiles, 2K and 8K, GI 1/4 and 1/32, in the
                                                       default build (other builds in the table below)
FFT engine clock enabled over tracking, 8K at GI 1/32  at most 50% of the clocks
acquisition complete                                   within 10 symbols of the first sample
first beat after a warm wake (drift at most 0.1        within 8 symbols of the wake clock
carrier spacing and 2 samples)
TPS lock after acquisition complete                    at most 84 symbols
stored against current pilot phase after a window move at most 0.01 rad, every grid class
window position once locked                            never outside the ISI-free region
====================================================== ===============================================

The FFT engine's error bound is given with its design in ``fft.rst``.

MER bounds per build
~~~~~~~~~~~~~~~~~~~~

The 0.5 dB bound holds for the default channel-estimate width of 12 bits. The reference receiver
takes the same ADC words as the design, so the ADC width adds nothing to the bound. The carrier
path rounds each carrier ``Y`` and each estimate ``H`` to ``CE_W`` bits. With a data carrier at the
carrier format's RMS of ``2^(CE_W-4)`` LSB, each rounding adds an error power of
``q = 2^(-2 (CE_W-4)) / 6`` relative to the carrier. The equalized carrier ``Y / H`` scales both
roundings by ``1/|H|^2``, exactly as it scales the channel noise, so against the noise power
``n = 10^(-2.5)`` of 25 dB SNR the error power grows by ``(n + 2 q(CE_W)) / (n + 2 q(12))``. A
narrower build adds this growth in dB to the bound, rounded up to 0.01 dB, and a wider build keeps
0.5 dB. For example, at 10 bits ``q`` is 4.1e-5, the growth is 0.10 dB and the bound is 0.61 dB.

===========================  ===========  ========  ====  =========================
file list in ``rtl/``        largest FFT  ADC bits  CE_W  MER bound below the model
===========================  ===========  ========  ====  =========================
``msh_ofdm_rx.f``            8K           12        12    0.50 dB
``msh_ofdm_rx_2k.f``         2K           8         10    0.61 dB
``msh_ofdm_rx_4k.f``         4K           10        14    0.50 dB
``msh_ofdm_rx_8k_wide.f``    8K           12        14    0.50 dB
``msh_ofdm_rx_8k_narrow.f``  8K           8         10    0.61 dB
===========================  ===========  ========  ====  =========================

The top-level runner takes ``CE_W`` from the build's file list and applies the build's bound to
every MER comparison of its runs, the pooled MER, the MER after a wake and the pool around a window
move.

Saturated carriers
~~~~~~~~~~~~~~~~~~

The MER of zero-forced carriers is decided by the deepest null in its pool. On a Rayleigh-faded
carrier ``1/|H|^2`` has no finite mean, and the output format clips the quotient at plus or minus
16. ``acc_2k_g4_ra_move`` of ``make test-top-long`` has one such value (symbol 28, carrier 1703,
16-16j from the design and 0.52-16j from the model). Kept in the pool, it moved the pooled figure
by 0.7 dB, in a computation outside the suite on an earlier build.

A data carrier whose equalized I or Q is at the format's limit in the design or in the model
therefore has no usable value. The limit is a magnitude of ``2^15 - 1`` LSB or more, which the
model's clip and the design's ``-2^15`` both reach. Such a carrier is left out of both the design's
and the model's pool of every MER comparison, in every build: the pooled MER, the MER after a
wake, the pool around a window move and the per-symbol check with its hard decisions. Every such
carrier is counted and listed with the run's figures.

The count then tests whether the design saturates more often than the model. Of the ``C`` data
carriers of a run's comparisons, ``d`` are at the limit in the design alone and ``m`` in the model
alone (a carrier at the limit in both counts in neither). A run fails when both of these hold::

    d > max(1, C / 5000)
    d > m + 3 sqrt(d + m)

The first lets a few design-only carriers pass in every run. The second is a test at three
standard deviations. If the two receivers saturate equally often, each of the ``d + m`` carriers
at the limit in one of them alone is the design's or the model's with equal odds, so ``d - m``
has a spread of ``sqrt(d + m)``. For example, with ``C`` = 270,000 and ``m`` = 50 the allowance
is 54. A design with ``d`` = 120 fails, because 120 is above both 54 and ``50 + 3 sqrt(170)`` =
89.1. With ``d`` = 80 the second bound is ``50 + 3 sqrt(130)`` = 84.2, so the run passes although
80 is above the allowance. A failing run prints ``d``, ``m``, ``C`` and both bounds. The
channel estimator's testbench applies the same count to each MER comparison of its cases. The MER
bounds above are unchanged.

Two-branch build
----------------

The two-branch build is built from the file list ``rtl/msh_ofdm_rx_two.f``, and its top-level
results are in the Coverage plan (Two-branch build). This section and the sections it names
specify it.

The build define ``MSH_ANTENNAS`` is given only by the two-branch build, and only as 2. Without
the define the build has one branch (the default), and the package constant ``ANTENNAS`` follows
it. The top tests the define for its branch 1 ports, and any other value stops elaboration with
an error. Both tuners share the crystal and the LO reference, and the two
antennas are centimetres apart, so both branches see one carrier offset, one sampling offset and
one symbol timing. They differ in their channel, their level and their noise. We therefore keep
one NCO, one resampler timing, one symbol window and one set of loops, give each branch its own
front end, FFT lane and channel estimator, and combine the branches by maximum ratio in the
equalizer. Each unit's chapter has a section "Two-branch build" that says what is per branch and
what is shared. The rules below are the ones seen at the ports and in the status, and every unit
follows them.

One-branch build
~~~~~~~~~~~~~~~~

The one-branch build keeps every port, register, event, output value, latency and target of
release 1.0, and its clock gate groups are the release 1.0 set. One thing changes.
``BRANCH_ENABLE`` is mapped and reads 1 (Registers chapter, Branch registers). The weights are
applied inside stages that both builds have anyway, in the channel estimator's estimate turn
(Carrier path chapter, Two-branch build) and on the IFFT-load words (FFT chapter, Two-branch
build), so neither the equalizer nor fine timing's scan gains a stage. Every beat leaves in the
clock it leaves in release 1.0, and the two builds have the same depth.

Ports
~~~~~

Branch 0 uses the release 1.0 ports. The two-branch build adds branch 1's ports with the same
types. Both branches' samples are taken on the one ``adc_valid``, so a sample pair is accepted or
dropped together (one ``ADC_DROP`` event per dropped pair).

===================== ===== ==================== ==========================================================
port                  dir   width                description
===================== ===== ==================== ==========================================================
adc_i, adc_q          in    ADC_W                branch 0 ADC sample, two's complement
adc1_i, adc1_q        in    ADC_W                branch 1 ADC sample, two's complement, two-branch build only
adc_valid             in    1                    both branches' samples are valid this clock
tuner_gain            out   GAIN_W               branch 0 tuner gain word
tuner1_gain           out   GAIN_W               branch 1 tuner gain word, two-branch build only
tuner_enable          out   1                    branch 0 tuner power enable
tuner1_enable         out   1                    branch 1 tuner power enable, two-branch build only
===================== ===== ==================== ==========================================================

Each gain word follows its own AGC loop exactly as ``tuner_gain`` does in release 1.0. A branch's
tuner enable is high while the branch is enabled (including a pending disable) and the receiver is
awake, and follows the release 1.0 rule through sleep for a branch that was enabled at the gate.
It rises in the first clock in which the branch is enabled and falls in the clock in which the
branch's groups are gated after it leaves. While a branch's tuner enable is low its ADC samples
are ignored. Every other port is the release 1.0 port.

Output stream
~~~~~~~~~~~~~

The beat format, the framing, the truncation and the flush are those of release 1.0. Each
equalized carrier is the maximum-ratio combination of the branches whose term is valid for it
(Carrier path chapter, Two-branch build), and the CSI is taken from the combined channel power
with the release scale, so a branch of weight one alone gives exactly the release 1.0 values.

With one branch enabled, the two-branch build gives the same stream as the one-branch build, beat
for beat and clock for clock, under the same stimulus on that branch and the same ``tready``
pattern, whatever the other branch's ADC ports carry. That holds for truncations, flushes and the
drain, because the datapath has the same depth in both builds, and for every status and counter
of release 1.0. Which branch is enabled does not matter, except that branch 1's stimulus then
comes on ``adc1_i`` and ``adc1_q`` and its gain on ``tuner1_gain``.

Branch states
~~~~~~~~~~~~~

Every symbol boundary (the ``win_all_boundary`` of the window that ends symbol ``n``, called
boundary ``n`` below) and every start of a cold acquisition attempt update the branches' states.
A change made at boundary ``n`` holds from the drain of symbol ``n`` on. Since symbol ``n - 3``
leaves the equalizer during that drain, a change at boundary ``n`` reaches the output from symbol
``n - 3`` on.

=============== ==================================================================================
state           meaning
=============== ==================================================================================
off             not enabled. The tuner enable is low, the branch's groups are gated and held in
                reset, its ADC samples are ignored.
settling        enabled, within the settle time. The front end runs, but its carriers are neither
                stored nor measured.
capturing       enabled and settled. Its channel estimator stores its carriers and its noise is
                measured, but it takes no part in the synchronization measurements.
in service      capturing and in the synchronization measurements. Its products are summed into
                the integer search, the pilot-phase accumulators, the loops' phase and slope and
                the TPS bits, and its weight may be above zero.
=============== ==================================================================================

A branch's term is valid in symbol ``l`` when its weight in the symbol's tag is above zero and
its channel estimator sends symbol ``l`` (its cold start is over). The term of one carrier also
needs a valid estimate of that carrier.

Noise average and weights
  Each capturing branch gets a noise sum and a pilot sum from every measured symbol, and the sums
  are averaged in blocks of ``2^NOISE_AVG`` measured symbols (Carrier sequencer and tracking
  chapter, Two-branch build). A branch is qualified when its last full average has a pilot power
  above ``SNR_FLOOR`` times its noise power, which also fails a branch whose noise and pilot
  power are both zero. At every boundary the weights of the symbol that drains next are formed:
  ``w_a = sigma2_min / sigma2_a`` for every qualified branch in service, with ``sigma2_min`` the
  least noise of those branches, so that branch's weight is exactly one, and 0 for every other
  branch. The format is u1.15 (one is 32,768), rounded half up. A branch whose noise equals
  ``sigma2_min`` gets exactly one, also when it is zero. Beside each weight the tag carries its
  root ``s_a = floor(sqrt(32,768 w_a) + 1/2)``, also u1.15, so a weight of one has a root of
  one. A 16-step shift-and-subtract root forms it in the clocks after the boundary, three symbols
  before the load that uses it (FFT chapter, Two-branch build). When no branch in service is qualified,
  the weights of the previous symbol are kept. A symbol's weights travel with its tag through the
  data delay, so it is combined with the weights of its own drain.

Joining the measurements
  At every boundary a capturing branch is in service when it is qualified, and a branch in service
  leaves the measurements when its new full average is not qualified. When that would leave no
  branch in service, the set of the previous boundary is kept. Before the first full average
  after a start, the start decides (below).

Cold start
  At every start of a cold acquisition attempt (after ``CTRL.RUN`` rises, a soft reset, a lock
  loss, a failed warm path or a cold wake) every pending disable takes effect, every settle time
  ends and every enabled branch takes part in acquisition, which qualifies each branch by its own
  mode correlator (Acquisition chapter, Two-branch build). The branches that take part in the
  guard step are in service with weight one until their first full average. The others are
  capturing with weight zero and join by the rule above. Every branch's average starts empty.

Enabling a branch
  A branch enabled at boundary ``n`` settles for ``SETTLE`` symbols (``n + 1`` to ``n + SETTLE``),
  so the first symbol it captures is ``c = n + SETTLE + 1``. At the enable its pilot store, its
  data-delay slots and its noise average are emptied. Its first measured symbol is ``c + 1``, its
  first full average is complete after symbol ``c + 2^NOISE_AVG``, and when that average is
  qualified the branch is in service from boundary ``c + 1 + 2^NOISE_AVG``. Its estimator starts
  cold with ``c``, so its first two-sided estimate is for symbol ``c + 3``. Its term is therefore
  first valid in symbol ``n + SETTLE + max(4, 2 + 2^NOISE_AVG)`` when no symbol in between is low
  or missing (each such symbol delays the average by one), and no symbol before that carries any
  of its data.

Disabling a branch
  A disabled branch that is settling or capturing leaves at the boundary at which the change is
  applied. A disabled branch in service leaves at the first boundary, from that one on, at which
  another branch is in service and that branch's term is valid in each of the three symbols held
  in the data delay. Until then the disable is pending (``DISABLE_PENDING``) and the branch keeps
  its place in everything. When it leaves at boundary ``n``, it drops out of the measurements
  from symbol ``n`` and out of the combiner for every symbol not yet output, so symbols ``n - 3``
  to ``n - 1`` are combined from the remaining branches with the weights of their tags and no
  symbol is lost. Its estimator drops its ring and pilot store, and its groups are gated and its
  tuner enable falls once that estimator is idle (Power controller chapter, Two-branch build). Its averages are kept for
  reading and marked not valid. Enabling a branch whose disable is pending cancels the disable,
  and the branch goes on as before, with no settle time.

Acquisition and sleep
  During acquisition (before the window is placed) no boundary comes, and a change of
  ``BRANCH_ENABLE`` is applied at the next attempt start or at the first boundary, whichever comes
  first. Neither a join nor a leave restarts acquisition or drops the lock. A change written
  between the sleep request and the wake waits in the staging copy, as every staged setting does,
  and is applied at the first boundary after the warm check (boundary ``W+2``), or at the attempt
  start of a cold wake. Retention keeps the applied mask, each branch's state, pending disable
  and weight, and each branch's gain and input-conditioning loop state. The warm check correlates
  the branches that were in service at the gate and qualifies each by its own peak. Those that
  pass stay in service with their retained weights until their first full average after the wake,
  and the check fails to a cold start when none passes. Every other enabled branch is capturing
  from ``W+2`` and joins by the rule above. Every branch's average starts empty at the wake.

Examples
~~~~~~~~

Join in 8K at GI 1/32, with the reset settings (``SETTLE`` 8, ``NOISE_AVG`` 3). Branch 0 runs alone
and software writes ``BRANCH_ENABLE`` = 3 during symbol 100, so the mask is applied at boundary
100. ``tuner1_enable`` rises in the clock after that boundary pulse. Branch 1 settles through
symbols 101 to 108 and captures from 109. Symbols 110 to 117 are its first eight measured
symbols, and their average is complete before boundary 118. With branch 1 qualified, it is in
service from boundary 118, symbol 118 is the first whose tag carries a weight above zero for it,
and its estimator has two-sided estimates from symbol 112 on. Symbol 118 is therefore the first
output combined from both branches, and it leaves during the drain of symbol 121, about 21.5
symbols (1.27 million clocks, 19.9 ms) after boundary 100. Every output before it is branch 0's
alone. If branch 0's noise is 0.8 times branch 1's, symbol 118 carries ``w0`` = 32,768 and
``w1`` = 26,214.

Swap while branch 1 settles. Branch 0 runs alone with the same settings. ``BRANCH_ENABLE`` = 3 is
applied at boundary 200, and ``BRANCH_ENABLE`` = 2 (the swap 11 to 10) at boundary 203. Branch 0
is the only branch in service, so its disable is pending from boundary 203 and
``BRANCH0_STATUS.DISABLE_PENDING`` reads 1. Branch 1 captures from 209, is measured over 210 to
217 and, qualified, is in service from boundary 218, with its term valid from symbol 218. At
boundaries 218, 219 and 220 the data delay still holds symbols without branch 1's term (215 to
217, then 216 to 218, then 217 to 219). At boundary 221 it holds 218 to 220, all with branch 1's
term, so branch 0 leaves there. Symbols 218 to 220 leave combined from branch 1 alone with the
weights of their tags, symbol 221 carries ``w1`` = 32,768 and ``w0`` = 0, ``tuner_enable`` falls
a few clocks later, and the pending flag clears. Every symbol is sent
and the lock holds throughout. Had the mask gone straight to 2 without the pending rule, no branch
would have been in service from boundary 203 to 218.

Targets of the two-branch build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the specification's figures for the two-branch build, taken from the release targets.
The runs that measure them, and their results, are in the Coverage plan (Two-branch build).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case
     - bound
   * - MER against the reference model's combiner, both branches on independent channels of one
       profile
     - within the build's bound of MER bounds per build (0.5 dB by default), at 25 dB on each
       branch, rural and urban, 2K and 8K, GI 1/4 and 1/32, with a window move
   * - cold start, rural, 15 dB on each branch, 20.3 carriers, 50 ppm
     - acquisition within 10 symbols, TPS lock at most 84 symbols later
   * - warm wake, drift at most 0.1 carrier and 2 samples
     - first beat within 8 symbols of the wake
   * - off-time and FFT duty, 8K at GI 1/32
     - as release 1.0
   * - one branch noise only at the AGC's level
     - the cold-start target, and MER within the build's bound of the model
   * - one branch enabled
     - stream equal to the one-branch build's, beat for beat and clock for clock
   * - a branch joining or leaving mid-run
     - no lost symbol, no lock loss, and no valid symbol with a branch's data from before the end
       of its settle time

Reference model for two branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model (``dv/model``) keeps its transmitter and extends its channel and its
floating-point receiver. The channel gives each branch:

* the transmitted signal through its own multipath channel of the run's profile, with the same
  path delays and path powers but path gains drawn independently (a seed per branch), and its own
  Doppler process where the run has Doppler,
* the run's one carrier offset, one sampling offset, one timing step and one ADC clock, so both
  branches are sampled at the same instants,
* its own level, its own SNR and its own AWGN, drawn independently,
* its own tuner, with the gain law of release 1.0 driven by its own gain word, and zeros while its
  tuner enable is low.

A branch can be set to noise only (the signal left out, the noise at the level the branch's AGC
then brings to its target), to one constant ADC code, to zeros, or to about one LSB of the ADC's
own noise whatever the gain, as with its tuner unpowered. The noise-only branch gets full-band
noise with the power that the branch's signal would have had. The receiver takes each branch after
an ideal DC removal, so a constant code reaches it as zeros, as it leaves the design's DC removal
once its start stages are over.

The receiver follows the rules of this section and of the units' sections, symbol for symbol.

* Acquisition sums the cyclic-prefix correlation and energy over the branches whose own
  normalized correlation at the found mode reaches ``ACQ.MODE_THRESHOLD``, and every branch is
  transformed at the one window with the one fractional and integer offset. The found mode is the
  one of the branch with the highest correlation, and a branch's own correlation is its best over
  the guards of that mode, folded over six symbols as in the one-branch model.
* The integer search and the pilot phase use the products and powers summed over the branches in
  service, and so do the TPS bits.
* Each branch has its own channel estimate by the release rules, started empty where the branch's
  estimator starts empty (an enable, a leave, and every restart of release 1.0).
* The noise and pilot sums of each capturing branch are the formulas of the tracking chapter in
  floating point on the model's own carriers, with the common phase step and the slope measured
  from the summed continual-pilot products of the branches in service, and the same block average,
  qualification, weight rule and u1.15 rounding.
* The branch states, the settle time, the joins, the leaves and the pending disables follow the
  rules above exactly, from the boundaries at which the harness applied ``BRANCH_ENABLE``, so the
  set of branches combined in each symbol is the design's, bit for bit.
* Fine timing's profile is ``sum s_a^2 |h_a(n)|^2`` with the root weights of the loaded symbol's
  tag.
* The combiner is ``Z = sum w_a H_a* Y_a / sum w_a |H_a|^2`` over the branches whose term is
  valid, and the CSI is ``sum w_a |H_a|^2`` with the release scale.

The model's weights come from its own carriers, so they follow the design's to within the noise of
the averages, not bit for bit. A run compares them with a tolerance of 0.5 dB on the ratio
``w1 / w0`` and places its qualification cases at least 3 dB from the floor. Where a unit test
gives both the design and the model the same quantized inputs (the weight division, the combiner,
the weighted profile), the model follows the integer rules and the comparison is exact. The rest
of the model, the MER rules and the saturated-carrier count are those of release 1.0, with each
branch's stream from its own ADC ports.
