Architecture
============

The receiver is one clock domain at 64 MHz. Samples enter at the ADC rate, are cleaned up and
derotated, resampled to the elementary rate of the channel, cut into FFT windows and transformed.
Everything after the FFT works on a stream of carriers in ascending order, at most one carrier every
two clocks, and nothing inside the core stalls. The only backpressure is at the AXI4-Stream output,
where a FIFO absorbs it and a full FIFO truncates the symbol.

.. code-block:: text

   ADC --> input_cond --> resampler --+--> acquisition
           (DC, I/Q, NCO)  (FIR, Farrow) |
                                         +--> window --> fft <-----------------+
                                                          | result      IFFT   |
                                                          v             load   |
                                                     carrier_seq ------> chan_est --> equalizer --> AXI4-Stream
                                                          |                 |
                                                          +--> sync_track   +--> (CIR) fine_timing --> window
                                                          +--> tps
   APB4 <--> regfile (settings, maps, status, counters, interrupts)

Rates
-----

The ADC delivers one sample every four clocks (16 MS/s). The resampler's prefilter runs at that
rate as the anti-alias filter for the cubic Farrow interpolator, which then steps through the input
at the ratio of ADC samples per elementary sample.

======================================= ===== ===== ====== ======
quantity                                8 MHz 7 MHz 6 MHz  5 MHz
======================================= ===== ===== ====== ======
clocks per elementary period            7     8     9.33   11.2
Farrow ratio (ADC samples per output)   1.75  2.0   2.333  2.8
======================================= ===== ===== ====== ======

The 8 MHz channel is the tightest case for every budget, and GI 1/32 the tightest guard. In 8K at
GI 1/32 a symbol lasts 59,136 clocks, of which the FFT window takes 57,344.

Units
-----

==================  ===============  ===================================================================================================================
unit                top module       what it does
==================  ===============  ===================================================================================================================
input conditioning  msh_input_cond   DC removal, blind I/Q gain and phase correction, AGC loop and tuner gain word, NCO derotator
resampler           msh_resampler    31-tap symmetric prefilter, cubic Farrow interpolator, rate accumulator
acquisition         msh_acquisition  cyclic-prefix correlators for mode, guard, coarse timing and fractional offset
symbol window       msh_window       window placement, symbol count and tags, bounded moves, FFT fill writes
FFT                 msh_fft          radix-4/radix-2 engine with block floating point over three SRAM banks
carrier sequencer   msh_carrier_seq  result drain, exponent removal, integer offset as index shift, flags, PRBS
tracking            msh_sync_track   receiver state machine, integer offset search, pilot phase, carrier and sampling loops
fine timing         msh_fine_timing  CIR scan for first path and energy window, bounded window moves
channel estimator   msh_chan_est     pilot store, three-symbol data delay, phase alignment, time interpolation, linear or Wiener frequency interpolation
equalizer           msh_equalizer    reciprocal of the channel power, one-tap equalization, CSI, output FIFO and AXI4-Stream
TPS decoder         msh_tps          DBPSK and combining, fast one-frame decode, parity, frame tracking, field-change events
register file       msh_regfile      APB4 slave, staged settings, map memories, status, counters, interrupts
==================  ===============  ===================================================================================================================

Shared blocks are in ``rtl/common``: the package, the single-port RAM wrapper (arrays over 4,096
bits become IHP SG13G2 SRAM macros, smaller ones flops), the clock gate and reset synchronizer
wrappers, and arithmetic used by several units (complex multiplier, sine and cosine, CORDIC
vectoring, and the rotator that applies ``e^{-j2 pi k delta/N}``). The ports between units are in
``units.rst``.

RAM macro tiling
----------------

The single-port RAM wrapper keeps an array of at most 4,096 bits in flops. A larger array of
``DEPTH`` words of ``WIDTH`` bits is tiled from one single-port SRAM macro type of the kit, in
``ceil(DEPTH / d)`` rows of ``ceil(WIDTH / w)`` macros of ``d`` words of ``w`` bits. The type is
the one whose tiling covers the least area, each macro counted with a 10 um halo on every side,
that is ``rows x columns x (outline width + 20 um) x (outline height + 20 um)``; on equal area the
type first in the table below is taken. A caller may name the macro type instead. The tiling sets
the macro count and area of each build, so it is part of the design, and the wrapper's unit test
checks the type it chooses against this rule.

The single-port macros of the kit, with their outlines from the kit's LEF views:

=====  ====  ==============  ===============
words  bits  outline width   outline height
=====  ====  ==============  ===============
64     64    784.48 um       64.36 um
256    8     236.8 um        74.1 um
256    16    236.8 um        118.78 um
256    32    416.64 um       118.78 um
256    48    596.48 um       118.78 um
256    64    784.48 um       118.78 um
512    8     236.8 um        110.38 um
512    16    236.8 um        191.34 um
512    32    416.64 um       191.34 um
512    64    784.48 um       191.34 um
1024   8     146.88 um       336.46 um
1024   16    236.8 um        336.46 um
1024   32    416.64 um       336.46 um
1024   64    784.48 um       336.46 um
2048   64    784.48 um       626.7 um
4096   8     236.8 um        618.3 um
4096   16    416.64 um       618.3 um
8192   32    1520.16 um      618.3 um
=====  ====  ==============  ===============

For example, a 6,912 x 24 array is one 8192 x 32 macro (six 4096 x 8 macros would be smaller
without the halo), a 2,304 x 24 array five 512 x 32 macros, and the acquisition's 2,048 x 48 guard
product ring of the 8K build one 2048 x 64 macro.

FFT banks
---------

The engine does one radix-4 butterfly per clock. Each of the three banks holds the largest
transform in four sub-banks, and the sub-bank of an address is the sum of its base-4 digits
modulo 4, so the four points of a butterfly come from four different macros and go to four
different macros of the other bank. Passes alternate between a source and a destination bank,
which keeps each single-port macro either read or written during a pass. The bank roles rotate
through fill, transform, result (drained by the carrier sequencer), IFFT load (written by the
channel estimator during the drain) and the inverse transform whose CIR feeds fine timing. The
details and the schedule are in ``fft.rst``.

Carrier side
------------

The carrier sequencer reads four-bin groups and emits one carrier per two clocks, so each
single-port RAM behind it gets one read and one write per carrier. Before the integer offset is
known it walks K + 128 bins centred on the band. Afterwards it walks the K active carriers shifted
by the integer offset ``m`` and rotates every carrier of symbol ``l`` by the common phase
``2 pi m Ng l / N`` that an uncorrected whole-carrier offset adds per symbol. We accumulate that
phase modulo one turn in its own register, because the symbol count wraps at 272 and a phase
derived from it would jump by half a turn at the wrap for odd ``m Ng / 32``. The integer offset
never goes to the NCO, so symbols already in flight when it is found stay usable.

The channel estimator interpolates in time for symbol ``l-3`` while symbol ``l`` drains. Each
pilot-grid position has two slots, and a new pilot goes to slot ``(l div 4) mod 2``, so no read is
needed to choose it. The data delay is a ring of three symbols, and each slot keeps its symbol's
tags so the output is tagged with the symbol it carries. Phase alignment is done on read: a value
captured in symbol ``s`` and used with symbol ``l`` is rotated by ``e^{-j 2 pi k (w_s - w_l)/N}``
with its own source symbol's window position, never once per slot.

Synchronization
---------------

After reset and ``CTRL.RUN``, the tracking unit starts acquisition. The mode comes from three
short-window correlators at the 2K, 4K and 8K lags, and the guard, coarse timing and fractional
offset from four moving sums matched to N/32, N/16, N/8 and N/4 of the detected mode. The window is
then placed and the NCO set at the next boundary, so the first clean symbol is A. Symbol A's
search walk is stored, and while A+1 drains the products ``Y(A+1,k) Y*(A,k)`` are formed and
summed over the continual-pilot list for every candidate offset, four candidates per clock. Twelve
accumulators of carrier power by bin modulo 12 give the scattered-pilot phase at the same time.
From A+2 on the sequencer walks the shifted active carriers, and the carrier loop takes the common
phase of the continual pilots to the NCO at each boundary.

Resets and clocks
-----------------

The hardware reset enters through a synchronizer. The core is held in reset by the hardware reset
and by the run flop, which is low while ``CTRL.RUN`` is low or ``CTRL.SOFT_RESET`` is high, and
the core reset leaves through its own synchronizer. While the receiver sleeps the run flop holds
and the power controller holds the core in reset. The register file and the equalizer's output
stage see only the hardware reset, so the output stage can close an open symbol before it holds
``tvalid`` low. While the core is in reset the register file takes only the events of the logic
on the hardware reset: the output stage's ``FIFO_TRUNCATE`` and the power controller's
``SLEEP_DISCARD``, ``DRAIN_TIMEOUT`` and ``WAKE``.
Each unit group has a clock gate: the front end, the acquisition unit (clocked only while an
attempt runs), the FFT with the symbol window, and the carrier side. The FFT gates its own
butterfly datapath between passes.
