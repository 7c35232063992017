Registers
=========

Software controls the receiver through an APB4 slave on the core clock. The slave holds every
setting of the receiver, the map memories that firmware loads (continual-pilot list, TPS carrier
list, prefilter coefficients and Wiener coefficients), a window on the receiver's status, one event
counter per event and the interrupt status. The module is ``msh_regfile`` and the C view of this
chapter is ``include/msh_regs.h``, whose names are the ones used below with an ``MSH_`` prefix.

Every address is a byte address of a 32-bit word. The figures below are for the default build
(maximum FFT size 8K, ADC width 12, channel-estimate width 12). Where a figure depends on the build
it is given as a formula of the build parameters.

APB transfers
-------------

A register access completes in its first access cycle, without wait states. A map-memory access
has two wait states when the memory is free (``pready`` is high in the third access cycle). A
transfer that is refused completes in its first access cycle with ``pslverr`` high, whatever its
address. ``paddr[1:0]`` and ``pprot`` are ignored. Register writes honour ``pstrb``. A byte lane
whose strobe is low keeps its old contents, and write-1 bits in such a lane have no effect.
Map-memory writes and counter clears ignore ``pstrb``. Reserved bits read as 0 and ignore writes.

While the register file's own reset (its ``rst_n`` port, the synchronized hardware reset) is low,
and in the first clock after it rises, ``pready`` is low, so no transfer completes in reset. A
transfer whose setup phase is in the first clock after that reset completes without a wait state.
One whose access phase falls in that clock gets one wait state. At the receiver's ``rst_n`` port
the release first passes a two-stage synchronizer, so ``pready`` is low at the first three rising
edges of ``clk`` at which ``rst_n`` is high, and a transfer whose setup phase is at the first,
second or third of these edges gets 2, 1 or 0 wait states (Interface chapter, Resets).

A refused transfer changes nothing and returns ``pslverr`` high in these cases:

* an address that is not in the tables below, including a map address at or beyond the depth of its
  map in this build
* a write to a read-only register (ID, BUILD, the status block from 0x100 to 0x134, and the
  active Wiener bank)
* a write to the continual-pilot, TPS or prefilter map while ``CTRL.RUN`` is 1
* a write to the inactive Wiener bank while a bank swap is pending
* a setting beyond the build or a reserved code: ``MODE.MODE`` above the largest mode of the build
  or 3, a ``CARRIERS_*K`` count outside its range (below), a list whose base is not below its map
  depth or whose base plus length exceeds the map depth, ``SEARCH.SPAN`` above 64,
  ``EQUALIZER.FREQ_INTERP`` of 3

The carrier count of a mode that the build has must be at least 1 and at most 27/32 of that mode's
FFT size: 1 to 1728 for ``CARRIERS_2K``, 1 to 3456 for ``CARRIERS_4K`` and 1 to 6912 for
``CARRIERS_8K``. A larger count would make the carrier sequencer wrap its walk. The count of a mode
larger than the build is never used, because ``MODE.MODE`` cannot select that mode, and it accepts 0
to ``K_CAP``. In the 2K build, for example, ``CARRIERS_2K`` takes 1 to 1728 and ``CARRIERS_8K``
takes 0 to 1728.

The checks are made on the register value after the byte strobes are merged. A write of a register
that holds both writable and read-only bits is not refused, and its read-only bits are left alone.

Shadowing
---------

Settings that affect the datapath are written to a staging copy, and reads return the staging copy.
The staging copy is applied as a whole to the ``cfg`` output in the clock after a ``sym_boundary``
pulse, so ``cfg`` changes on the clock edge that ends the pulse. The staging copy is also applied
at the end of every clock in which ``CTRL.RUN`` is 0 or the ``rx_stopped`` input is high, so a write
to a stopped receiver shows on ``cfg`` in the clock after it completes. A write that clears
``CTRL.RUN`` stops the receiver from the next clock on, or from the wake when it is asleep
(Interface chapter, Resets). A write that completes in the same clock as a
``sym_boundary`` pulse is part of that apply. While the receiver sleeps with ``CTRL.RUN`` set, no
boundary pulse arrives and ``rx_stopped`` stays low, so settings written during the sleep wait in
the staging copy and apply at the first boundary after the wake. Software that changes several
staged registers together should write them within one symbol, or stop the receiver first, because
a boundary between two writes applies them to different symbols.

These registers act at once and have no staging copy: CTRL, SLEEP, WAKE_TIME, TUNER_LEAD,
DRAIN_TIMEOUT and IRQ_ENABLE. The ``cfg`` fields ``run``, ``warm_start``, ``wake_time``,
``tuner_lead`` and ``drain_timeout`` follow their register in the clock after the write.

Register map
------------

Access codes are RW (read and write), RO (read only), W1P (write 1 gives a one-clock pulse, reads 0),
W1S (write 1 sets, hardware clears), W1C (write 1 clears) and WC (any write clears). Fields of the
settings registers are RW unless a code is given. The update column says whether a register is
staged or acts at once.

.. list-table:: Control and settings
   :header-rows: 1
   :widths: 8 16 8 12 56

   * - offset
     - name
     - update
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4D534801
     - [31:0] block identifier
   * - 0x004
     - BUILD
     - RO
     - 0x1B000CCD
     - [3:0] MAX_FFT_LOG2, [7:4] ADC_W, [11:8] CE_W, [31:16] K_CAP
   * - 0x008
     - CTRL
     - at once
     - 0x00000000
     - [0] RUN (RW), [1] SOFT_RESET (RW), [8] WIENER_SWAP (W1S, reads 1 while the swap is
       pending), [9] WIENER_BANK (RO, bank the channel estimator reads)
   * - 0x00C
     - MODE
     - staged
     - 0x00001010
     - [1:0] BANDWIDTH (0 8 MHz, 1 7 MHz, 2 6 MHz, 3 5 MHz), [4] MODE_AUTO, [9:8] MODE (0 2K,
       1 4K, 2 8K), [12] GUARD_AUTO, [17:16] GUARD (0 1/32, 1 1/16, 2 1/8, 3 1/4)
   * - 0x010
     - CARRIERS_2K
     - staged
     - 1705
     - [15:0] COUNT, active carriers K of the 2K mode
   * - 0x014
     - CARRIERS_4K
     - staged
     - 3409
     - [15:0] COUNT, 4K mode
   * - 0x018
     - CARRIERS_8K
     - staged
     - 6817
     - [15:0] COUNT, 8K mode
   * - 0x020, 0x024, 0x028
     - CP_LIST_2K, _4K, _8K
     - staged
     - 0x00000000
     - [15:0] BASE, first entry in the continual-pilot map, [31:16] LENGTH, number of entries
   * - 0x030, 0x034, 0x038
     - TPS_LIST_2K, _4K, _8K
     - staged
     - 0x00000000
     - [15:0] BASE, first entry in the TPS map, [31:16] LENGTH
   * - 0x040
     - PRBS
     - staged
     - 0x07FF00A0
     - [15:0] POLY, [31:16] SEED
   * - 0x044
     - PILOT_BOOST
     - staged
     - 0x00005555
     - [15:0] BOOST, pilot amplitude as u2.14 (4/3)
   * - 0x050
     - COND
     - staged
     - 0x02000017
     - [0] DC_ENABLE, [1] IQ_ENABLE, [2] AGC_ENABLE, [7:4] AGC_SHIFT, [25:16] AGC_MANUAL_GAIN
   * - 0x054
     - AGC_TARGET
     - staged
     - 0x0000028F
     - [15:0] TARGET, mean ADC power E[I^2+Q^2] relative to full scale squared, in units of
       2^-16 (0x028F is -20 dBFS)
   * - 0x058
     - NCO_OFFSET
     - staged
     - 0x00000000
     - [23:0] OFFSET, signed, added to the NCO frequency word
   * - 0x05C
     - RATE_NOMINAL
     - staged
     - 0x70000000
     - [31:0] RATE, ADC samples per elementary sample as u2.30 (1.75)
   * - 0x060
     - ACQ
     - staged
     - 0x80008000
     - [15:0] MODE_THRESHOLD, [31:16] GUARD_THRESHOLD, both u0.16 of full correlation, each
       also setting the strong level (3 x + 1)/4 of its step's crossing pairs
   * - 0x064
     - ACQ_TIMEOUT
     - staged
     - 0x00000010
     - [7:0] TIMEOUT, periods of 5N/4 samples (see below), 0 never times out
   * - 0x068
     - SEARCH
     - staged
     - 0x0E033040
     - [6:0] SPAN, carriers either side, [15:8] RATIO, best over runner-up as u4.4, [19:16] RETRIES,
       [27:20] COHERENCE, least coherence of the best candidate as u0.8 (0 turns the coherence
       test off)
   * - 0x06C
     - LOOPS
     - staged
     - 0x00082344
     - [3:0] CARRIER_KP_SHIFT, [7:4] CARRIER_KI_SHIFT, [11:8] SAMPLING_KP_SHIFT,
       [15:12] SAMPLING_KI_SHIFT, [23:16] LOCK_LOSS_COUNT, low symbols in a row that lose the
       lock (0 turns the loss by pilots off)
   * - 0x070
     - FINE_TIMING
     - staged
     - 0x04000010
     - [6:0] MOVE_BOUND, samples, [31:16] THRESHOLD
   * - 0x074
     - FT_MARGIN
     - staged
     - 0x00000008
     - [23:0] MARGIN, target position of the first path in the window, samples (see below)
   * - 0x078
     - EQUALIZER
     - staged
     - 0x01000000
     - [1:0] FREQ_INTERP (0 linear, 1 Wiener, 2 hold), [31:16] CSI_SCALE
   * - 0x07C
     - TPS
     - staged
     - 0x00040377
     - [13:0] PARITY_POLY, [23:16] LOSS_COUNT
   * - 0x080
     - WAKE_TIME
     - at once
     - 0x00000000
     - [31:0] TIME
   * - 0x084
     - TUNER_LEAD
     - at once
     - 0x0000FA00
     - [23:0] LEAD, clocks
   * - 0x088
     - DRAIN_TIMEOUT
     - at once
     - 0x00010000
     - [23:0] TIMEOUT, clocks
   * - 0x08C
     - SLEEP
     - at once
     - 0x00000100
     - [0] SLEEP_REQUEST (W1P), [1] WAKE_REQUEST (W1P), [8] WARM_START (RW)

Notes on the settings:

* ``CARRIERS_*K`` of a mode that is larger than the build reset to 0, since its DVB-T count would
  exceed ``K_CAP``.
* The pilot PRBS is a 16-bit Fibonacci LFSR. At carrier k = 0 the state is SEED. Each carrier takes
  the bit w = state[0], then the state becomes {^(state & POLY), state[15:1]}. The reset values
  0x00A0 and 0x07FF give the DVB-T sequence of x^11 + x^2 + 1 started from all ones, because the
  state holds 16 successive bits of that sequence, which obey w(n+16) = w(n+7) xor w(n+5).
* ``TPS.PARITY_POLY`` bit i is the coefficient of x^i of the BCH generator for i = 0 to 13, and the
  x^14 term is implied. The reset value 0x0377 is x^14 + x^9 + x^8 + x^6 + x^5 + x^4 + x^2 + x + 1.
  The 15th bit of the ``tps_parity_poly`` field of ``cfg`` is driven 0.
* Fields narrower in the build than in the register (carrier counts, list bases and lengths) keep
  their full value, since every accepted value fits the build.
* ``ACQ_TIMEOUT`` counts periods of 5N/4 samples, with N the build's largest mode until the mode
  is found and the found mode after it (Acquisition chapter). The least value with which an
  attempt finishes on a signal is 4 when the signal's mode is the build's largest and 3 in a
  smaller mode or with ``MODE.MODE_AUTO`` 0. Below that every attempt times out.
* ``FT_MARGIN`` sets where fine timing aims the first path, ``MARGIN`` samples into the window,
  clipped to the room the guard leaves and to 4,095 (Fine timing chapter). The channel estimator
  interpolates as if the window were at that target, so the target's depth is what costs
  accuracy. The MER bound of the specification holds for a margin up to 8 samples, the reset value
  and the margin of every test. Interpolation referred to a first path 59 samples in lost 1.1 dB
  (linear) and 3.0 dB (Wiener) in 2K (Carrier path chapter, Verification).
* ``WAKE_TIME`` counts clocks from the sleep request to the wake and is taken with the request.
  Values 0, 1 and 2 act alike. The wake time is then reached in the clock after the request,
  which cancels the entry, and the ``WAKE`` event follows one clock later. Because 0 is the
  reset value, a sleep requested without writing ``WAKE_TIME`` is cancelled at once. From 3 on
  the wake time is reached in the clock before ``q + WAKE_TIME`` for a request in clock ``q``
  (Power controller chapter, Cancel).
* ``TUNER_LEAD`` is the time by which ``tuner_enable`` rises before the wake. A lead of at least
  ``q + WAKE_TIME - g - 1`` clocks, for the gate clock ``g`` of the entry, keeps ``tuner_enable``
  high through the sleep, so the reset value of 64,000 clocks does so for every sleep that ends
  within 64,001 clocks of its gate (Power controller chapter, Wake).
* ``SLEEP.WARM_START`` set (the reset value) lets a locked sleep end in a warm wake. Cleared, every
  wake acquires from scratch, but a locked entry still restores the tuner gain and the input
  conditioning's DC and I/Q loop state. The power controller reads it in the clock in which it
  wakes. A write of ``SLEEP_REQUEST`` or ``WAKE_REQUEST`` also writes this bit, so software sets
  bit 8 in the same word to keep it.

.. list-table:: Status, read only
   :header-rows: 1
   :widths: 10 18 72

   * - offset
     - name
     - fields
   * - 0x100
     - STATUS
     - [3:0] RX_STATE, [4] ACQ_DONE, [5] SEARCH_DONE, [6] TRACK_LOCK, [7] TPS_LOCK, [8] ASLEEP,
       [13:12] PILOT_PHASE
   * - 0x104
     - ACQ_RESULT
     - [1:0] MODE, [5:4] GUARD, [31:16] QUALITY
   * - 0x108
     - ACQ_TIMING
     - [23:0] SYMBOL_START
   * - 0x10C
     - ACQ_CFO
     - [31:0] fractional carrier offset in carrier spacings scaled by 2^16, sign-extended from 16
       bits
   * - 0x110
     - OFFSET
     - [15:0] INT_OFFSET, sign-extended from 8 bits, [31:16] SEARCH_METRIC
   * - 0x114
     - NCO_FREQ
     - [31:0] NCO frequency word, sign-extended from 24 bits
   * - 0x118
     - RATE_CORR
     - [31:0] sampling-loop rate correction, signed
   * - 0x11C
     - GAIN
     - [9:0] TUNER_GAIN
   * - 0x120
     - WINDOW
     - [15:0] WIN_POS, [20:16] FFT_EXPONENT. WIN_POS is the position of the window that ended
       last, so a move taken at a boundary shows one boundary later.
   * - 0x124
     - TPS_WORD0
     - [31:0] TPS word bits 31 to 0, where bit i holds s_i (bit 0 is s0, the frame-boundary
       bit, read as 0). Reading it copies bits 67 to 32 into a holding register.
   * - 0x128
     - TPS_WORD1
     - [31:0] held TPS word bits 63 to 32
   * - 0x12C
     - TPS_WORD2
     - [3:0] held TPS word bits 67 to 64
   * - 0x130
     - TPS_POSITION
     - [6:0] SYM_IN_FRAME, [9:8] FRAME
   * - 0x134
     - FINE_TIMING_STATUS
     - [15:0] FIRST_PATH, signed CIR bin of the first path (one bin is 2/3 sample), [23:16]
       LAST_MOVE, signed samples, [31:24] ENERGY, share of CIR energy within one guard of the
       first path in 1/256

Status registers show the ``status`` input of the clock in which the read completes. The TPS word
is read as WORD0, WORD1, WORD2 so that the three parts belong to one word, and the holding register
resets to 0.

Counters and interrupts
-----------------------

Each bit of the ``events`` input is a one-clock pulse. Event i (bit i of ``msh_event_t``) counts in
a 16-bit counter at ``0x180 + 4·i``, bits [15:0], which stops at 0xFFFF and is cleared by any write
to it. A write in the clock of an event leaves the counter at 1, and a read in the clock of an event
returns the count before the event. The same pulse sets bit i of IRQ_STATUS.

.. list-table:: Event bits
   :header-rows: 1
   :widths: 8 22 8 22 8 22

   * - bit
     - event
     - bit
     - event
     - bit
     - event
   * - 0
     - WAKE
     - 6
     - FIFO_TRUNCATE
     - 12
     - SEARCH_FAIL
   * - 1
     - DRAIN_TIMEOUT
     - 7
     - FFT_OVERRUN
     - 13
     - ACQ_FAIL
   * - 2
     - SLEEP_DISCARD
     - 8
     - WINDOW_MOVE
     - 14
     - ACQ_DONE
   * - 3
     - TPS_CHANGE
     - 9
     - MOVE_CLAMP
     - 15
     - ADC_DROP
   * - 4
     - TPS_SYNDROME
     - 10
     - WARM_FAIL
     -
     -
   * - 5
     - TPS_LOCK
     - 11
     - LOCK_LOSS
     -
     -

.. list-table:: Interrupt registers
   :header-rows: 1
   :widths: 10 16 10 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x140
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [15:0] sticky event bits
   * - 0x144
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [15:0] enable per event bit
   * - 0x180 to 0x1BC
     - COUNTER_0 to COUNTER_15
     - WC
     - 0x00000000
     - [15:0] event count, saturating

An event in the same clock as a W1C write of its bit leaves the bit set. A read of IRQ_STATUS in
the clock of an event returns the bit as it was before the event. The ``irq`` output is a register
loaded on every clock with the OR of the bitwise AND of IRQ_STATUS and IRQ_ENABLE, so it follows
them one clock behind. It is high from the second clock after an enabled event pulse, and from the
second clock after an IRQ_ENABLE write that enables a bit already set. It is low from the second
clock after the write that clears the last enabled bit or its enable.

Map memories
------------

.. list-table:: Map memories
   :header-rows: 1
   :widths: 12 12 14 12 50

   * - base
     - map
     - entries
     - entry bits
     - use
   * - 0x1000
     - CP
     - 512
     - CAR_IDX_W
     - continual-pilot carrier indices, ascending per list, read by the carrier sequencer and the
       tracking search
   * - 0x1800
     - TPS
     - 128
     - CAR_IDX_W
     - TPS carrier indices, ascending per list, read by the carrier sequencer and by the tracking
       unit for the TPS seed
   * - 0x1C00
     - PREFILTER
     - 16
     - 16
     - resampler prefilter coefficients, signed, driven as one array on
       ``map_rsmp_coef``
   * - 0x2000
     - WIENER
     - 128
     - 16
     - inactive Wiener bank, read and write (set s, tap t at entry 8·s + t)
   * - 0x2200
     - WIENER_ACTIVE
     - 128
     - 16
     - active Wiener bank, read only

Entry i of a map is at base + 4·i and holds bits [entry bits - 1:0] of the word. The CP map has
``CP_MAP_DEPTH`` entries (512 in 8K, 256 in 4K, 64 in 2K) and the TPS map ``TPS_MAP_DEPTH``
entries (128, 64, 32). Entries of both maps are ``CAR_IDX_W`` bits wide (11, 12 and 13 in builds
whose largest mode is 2K, 4K and 8K). Prefilter entry 0 is the centre tap of the symmetric
filter. The prefilter map resets to the 8 MHz set of the Front end chapter (Prefilter
coefficients), which matches the reset bandwidth and nominal rate. The other maps are not reset by
either reset, so they read as unknown until loaded.

Each consumer read port takes an address on every clock and gives the entry at that address one
clock later (``MAP_READ_LATENCY``). The Wiener port reads the active bank, and a read in the clock in
which the banks swap returns the old bank. A consumer read in the clock of an APB write to the same
entry returns the old entry.

The CP, TPS and prefilter maps are written only while ``CTRL.RUN`` is 0, and APB reads are allowed
at any time. Every map but the CP map of the 8K build is held in flops. Their APB accesses are taken
in the first access cycle, a write takes effect at the end of that cycle, and a read samples the
entry in the second access cycle. A read of either Wiener window therefore returns the bank that has
that role in the second access cycle.

The CP map of the 8K build (6,656 bits) is held in two single-port SRAM copies, one per consumer port,
and every APB write goes to both. A copy is busy in a clock in which its port's address differs from
the address of the clock before, in the first clock after reset and in the clock after an APB write.
In any other clock the port is served from a held copy of its last entry and the SRAM is free.
Consumer reads have priority. An APB read is taken in the first clock, from the first access cycle
on, in which at least one copy is free, and a write in the first clock in which both are free. The
transfer completes two clocks after it is taken, so the wait grows by one clock for each clock the
copies are busy. While both consumers change their address on every clock, an APB access to this
map waits.

Wiener double buffer
--------------------

Firmware writes a coefficient set into the inactive bank, then writes 1 to ``CTRL.WIENER_SWAP``.
The swap waits for the next apply of the staging copy, when ``CTRL.WIENER_BANK`` toggles and the new
bank becomes active together with the staged settings. While a swap is pending, writes to the
inactive bank are refused, and writing 1 to WIENER_SWAP again changes nothing. A swap written in
the clock of a boundary pulse, or while the receiver is stopped, takes effect at the end of that
clock, so it is never seen pending. After a swap the inactive bank holds the previously active
coefficients, and the channel estimator port reads the new bank from the next clock on.

Each entry is a signed Q2.14 coefficient (16384 is 1.0), and set ``s``, tap ``t`` is entry
``8s + t``. Tap ``t`` of a set weights pilot-grid position ``g - 3 + t`` for carrier
``k = 3g + r``. Sets 0 to 2 are the interior sets for ``r`` = 0, 1 and 2, and set 0 uses taps 0
to 6 only. Sets 3 to 11 serve carriers ``k`` = 0 to 8 at the lower band edge (set ``3 + k``), and
taps below grid position 0 are ignored. A carrier ``d`` = 0 to 8 carriers below the top grid
position uses set ``3 + d`` read backwards: tap ``t`` takes coefficient ``6 - t`` of the set when
``r = 0``, and ``7 - t`` otherwise. Sets 12 to 15 are spare and never read. The channel estimator
copies the active bank into flops while it is idle between symbols with the Wiener map selected,
so a swap applies from the first symbol drained after it.

Sleep, wake and soft reset
--------------------------

A write of 1 to ``SLEEP.SLEEP_REQUEST`` or ``SLEEP.WAKE_REQUEST`` gives a one-clock pulse on
``sleep_request`` or ``wake_request`` in the clock after the write completes. If both are written
together, only ``wake_request`` pulses. The power controller takes ``cfg.wake_time`` with the sleep
request, so WAKE_TIME is written first.

``soft_reset`` follows ``CTRL.SOFT_RESET`` and stays high until software writes it to 0. The register
file is not reset by it and keeps its settings, maps, counters and interrupt state. The hardware
reset ``rst_n`` returns every register to its reset value, clears counters, interrupt state and the
pending swap, selects Wiener bank 0, and leaves the map contents as they were.

Branch registers
----------------

These registers belong to the two-branch build (Interface chapter, Two-branch build).
``BRANCH_ENABLE`` is mapped in both builds, and ``DIVERSITY`` and the branch status registers in
the two-branch build only. They sit in free space of the map and move no release 1.0 register. ``BUILD`` bit 12 (``TWO_BRANCH``) reads 1 in the two-branch build
and 0 in the one-branch build, so ``BUILD`` keeps its release 1.0 value there.

.. list-table:: Branch settings
   :header-rows: 1
   :widths: 8 16 8 12 56

   * - offset
     - name
     - update
     - reset
     - fields
   * - 0x090
     - BRANCH_ENABLE
     - staged, see below
     - 0x00000001
     - [1:0] ENABLE, bit ``a`` enables branch ``a``
   * - 0x094
     - DIVERSITY
     - staged
     - 0x04000308
     - [7:0] SETTLE, settle time of an enabled branch in symbols, 1 to 255, [10:8] NOISE_AVG,
       a noise average covers ``2^NOISE_AVG`` measured symbols (1 to 128), [31:16] SNR_FLOOR,
       the ratio of pilot power to noise power that qualifies a branch, u8.8 (4.0)

.. list-table:: Branch status, read only, ``a`` = 0 or 1
   :header-rows: 1
   :widths: 14 18 68

   * - offset
     - name
     - fields
   * - 0x1C0 + 16a
     - BRANCHa_STATUS
     - [9:0] GAIN, the branch's tuner gain word, [10] ENABLED, [11] SETTLING, [12] IN_SERVICE,
       [13] DISABLE_PENDING, [14] AVERAGED (a full noise average is valid), [15] QUALIFIED,
       [31:16] WEIGHT, u1.15, the weight formed at the last boundary
   * - 0x1C4 + 16a
     - BRANCHa_LEVEL
     - [15:0] LEVEL, signed, the AGC's last block power in 1/256 octave, ``L(sum) - 256 (2 ADC_W -
       10)`` in the terms of the Front end chapter (AGC loop), so a loop at its target reads
       ``L(AGC_TARGET)``
   * - 0x1C8 + 16a
     - BRANCHa_NOISE
     - [31:0] the last full noise average, the noise power summed over the continual-pilot list
       (half the noise sum), mean per counted symbol, in squared LSB of the search store, rounded
       down
   * - 0x1CC + 16a
     - BRANCHa_PILOT
     - [31:0] the last full pilot average, the pilot sum over the same list, mean per counted
       symbol, in the same unit

The states, the settle time, the averages, the qualification and the weights are defined in the
Interface chapter (Two-branch build) and the Carrier sequencer and tracking chapter (Two-branch
build). The status shows the applied state, not the staging copy, so after a write ``ENABLED``
changes at the boundary that applies it, and a pending disable shows ``ENABLED`` and
``DISABLE_PENDING`` both set until the branch leaves. A branch that is off reads ``ENABLED``,
``SETTLING``, ``IN_SERVICE`` and ``WEIGHT`` as 0, ``GAIN`` as the word it held when it left (0
after reset), and ``LEVEL``, ``NOISE`` and ``PILOT`` as they were when it left. An enable clears
``LEVEL``, ``NOISE``, ``PILOT``, ``AVERAGED`` and ``QUALIFIED``. ``SNR`` in dB, for software, is
``10 log10(PILOT / NOISE - 1)``, and dividing ``NOISE`` by the list length gives the noise power of
one pilot. No event or interrupt is added.

``BRANCH_ENABLE`` follows the staging rules of Shadowing and reads its staging copy, with two
additions. Its staging copy is also applied at every start of a cold acquisition attempt, so a
change written while acquisition runs without a boundary applies to the next attempt. Its effect
at a boundary follows the join and leave rules of the Interface chapter, so a disable can stay
pending. While the receiver sleeps no boundary and no attempt start comes, so a write waits for
the first boundary after the warm check, or the attempt start of a cold wake.

A write is refused with ``pslverr`` in these cases, which join the list of APB transfers above:

* ``BRANCH_ENABLE.ENABLE`` of 0, and in the one-branch build any value but 1 (a bit for branch 1,
  which the build lacks),
* ``DIVERSITY.SETTLE`` of 0,
* a write to a branch status register, as to any read-only register.

In the one-branch build ``BRANCH_ENABLE`` reads 0x00000001 and a write of 1 is accepted and changes
nothing. ``DIVERSITY`` and the branch status registers are not mapped there, so an access to
0x094 or 0x1C0 to 0x1DC is refused like any address outside the map, as in release 1.0.

In the RTL the mask has an applied copy of its own beside the other settings. It takes the staging
copy in every clock of the apply window of Shadowing and in the clock of ``track_reg_attempt``, and
a write completing in that clock is forwarded into the apply, as for every staged setting. It drives
``reg_track_branch_enable`` and ``cfg.branch_enable``. ``DIVERSITY`` is applied with the other
settings, so an attempt start leaves it staged. The bits of ``BRANCH_ENABLE`` above ``ENABLE`` are
reserved and ignored like every reserved bit, so a write of 0xFFFFFFF1 is taken as 1. The register
file itself reads ``WEIGHT`` as 0 for a branch whose state is off.

Ports
-----

.. list-table:: Ports of ``msh_regfile``
   :header-rows: 1
   :widths: 30 6 26 38

   * - port
     - dir
     - type
     - meaning
   * - clk, rst_n
     - in
     - logic
     - clock, hardware reset (asynchronous, active low)
   * - psel, penable, pwrite, paddr, pwdata, pstrb, pprot
     - in
     - APB4, ``paddr`` of ``APB_ADDR_W`` bits
     - APB4 request
   * - pready, prdata, pslverr
     - out
     - APB4
     - APB4 response
   * - sym_boundary
     - in
     - pulse
     - symbol boundary, applies the staging copy
   * - rx_stopped
     - in
     - logic
     - receiver stopped, staging applied on every clock
   * - track_reg_attempt
     - in
     - pulse
     - start of a cold acquisition attempt, applies ``BRANCH_ENABLE``
   * - reg_track_branch_enable
     - out
     - ``msh_branch_mask_t``
     - applied ``BRANCH_ENABLE``, also in ``cfg.branch_enable``
   * - cfg
     - out
     - ``msh_cfg_t``
     - applied settings
   * - soft_reset
     - out
     - logic
     - ``CTRL.SOFT_RESET``
   * - sleep_request, wake_request
     - out
     - pulse
     - from ``SLEEP``
   * - irq
     - out
     - logic
     - interrupt, registered
   * - status
     - in
     - ``msh_status_t``
     - receiver status
   * - events
     - in
     - ``msh_event_t``
     - event pulses
   * - seq_map_cp_addr, map_seq_cp_data
     - in, out
     - [CP_MAP_ADDR_W-1:0], [CAR_IDX_W-1:0]
     - CP map, carrier sequencer port
   * - track_map_cp_addr, map_track_cp_data
     - in, out
     - [CP_MAP_ADDR_W-1:0], [CAR_IDX_W-1:0]
     - CP map, tracking search port
   * - seq_map_tps_addr, map_seq_tps_data
     - in, out
     - [TPS_MAP_ADDR_W-1:0], [CAR_IDX_W-1:0]
     - TPS map, carrier sequencer port
   * - track_map_tps_addr, map_track_tps_data
     - in, out
     - [TPS_MAP_ADDR_W-1:0], [CAR_IDX_W-1:0]
     - TPS map, tracking unit port (TPS seed)
   * - ce_map_wiener_addr, map_ce_wiener_data
     - in, out
     - [WIENER_ADDR_W-1:0], [COEF_W-1:0]
     - active Wiener bank, channel estimator port
   * - map_rsmp_coef
     - out
     - [PREFILTER_TAPS-1:0][COEF_W-1:0]
     - prefilter coefficients, entry t at index t

Verification
------------

``make test-regfile`` builds ``dv/unit/regfile/tb_msh_regfile.sv`` with Verilator for the default,
4K, 2K and two-branch (``MSH_ANTENNAS=2``) builds and runs it from random initial register values with a fixed seed. The testbench
holds its own register model, written from this chapter, and checks every clock: ``cfg``,
``reg_track_branch_enable``,
``irq``, ``soft_reset``, the sleep and wake pulses, every consumer read port, the prefilter array,
and ``pready``, ``pslverr`` and ``prdata`` of every transfer. Its tests cover:

* the reset value of every register, and all-ones, all-zeros and random writes with random strobes
  to every settings register
* the apply at a boundary and not before, at once while stopped, and in the boundary clock
* each refusal listed above, and the carrier count of every mode at its limit, one above it and at 0
* counter saturation and clearing, W1C status with the interrupt line, and Wiener swaps while
  running
* requests that meet in one clock: bank swaps in the boundary clock, an IRQ_ENABLE write over a set
  status bit, reads of a counter and of IRQ_STATUS in the clock of an event, and a map write right
  after the stop
* map reads from every port with APB reads and writes competing for the SRAM copies
* 4,000 random transfers over the whole address space, and back-to-back transfers (``psel`` held
  high from one completion into the next setup phase, about a third of the random traffic and a
  burst of 1,000, with at least 2,000 counted per run)
* twelve hardware resets in the middle of traffic, each followed by an access in the first clock
  after reset, and map accesses in the first clock after a reset
* the branch registers with the values of this chapter: the reset values (``BRANCH_ENABLE`` 1,
  ``DIVERSITY`` 0x04000308 on the port and read back, ``BUILD.TWO_BRANCH``), the refusals (mask
  0, mask 4, ``SETTLE`` 0, writes to the branch status), the mask read back from its staging copy
  at once and applied only at a boundary and at an attempt start, ``DIVERSITY`` applied at the
  boundary but not at an attempt start, reserved bits dropped, and the four status words of both
  branches in service with a pending disable, off (weight hidden), settling and capturing. In the
  one-branch build: masks 2 and 3 refused, ``BRANCH_ENABLE`` still 1, and ``DIVERSITY`` and 0x1C0
  to 0x1DC refused. Random traffic covers the branch registers too, with attempt starts in 1% of
  clocks

On a copy of the register file whose mask ignores ``track_reg_attempt``, the branch test of the
two-branch build fails at the first attempt start, on the mask and on ``cfg``.

The bound checker ``msh_regfile_chk`` holds the APB4 protocol and the register-file invariants as
concurrent assertions in every run. The same testbench runs in the simulator as well. The
two-branch build and the branch test were run in Verilator only.

``make formal-regfile`` proves the slave's handshake by PDR, without a depth limit, on
``msh_regfile`` of the default build. The map SRAM copies of the 8K build are replaced by memories
whose read data is free on every clock. The master keeps the APB4 rules whenever ``rst_n`` was high
in this clock and the one before (``penable`` only with ``psel``, access after setup, request held
until ``pready``, ``penable`` low after a completion). Every other input is free, so a transfer may
already be in its access phase when the reset ends. The same properties are concurrent assertions
in ``msh_regfile_chk``, and the testbench passed with them on the three release builds, in
Verilator and in the simulator, and on the two-branch build in Verilator.

====================== ========================================================================
property               statement
====================== ========================================================================
a_ready_in_access      ``pready`` only in an access phase (``psel`` and ``penable``)
a_error_with_ready     ``pslverr`` only together with ``pready``
a_no_ready_in_reset    ``pready`` low while ``rst_n`` is low
a_no_ready_after_reset ``pready`` low in the first clock after ``rst_n`` rises
a_access_decoded       in every access cycle the registered word address, direction, write data
                       and strobes are those on the bus
====================== ========================================================================

The specification sets no rule for ``prdata`` outside a completed read, so no stability property
is stated for it. The proof fails, with the assertion named here, on a copy of the RTL with any
one of these planted faults: the setup register kept after a completion, ``pready`` in the setup
phase, or the setup register set by reset (each ``a_access_decoded``), and ``pslverr`` from
``psel`` alone (``a_error_with_ready``).
