FFT engine
==========

The FFT unit (``msh_fft``) transforms every symbol window with one memory-based engine. It owns
three banks of ``MAX_FFT`` words of 2 x 16 bits, and the banks take turns as fill bank, transform
source and scratch, result bank, IFFT-load bank and CIR bank. A symbol is written by the symbol
window, transformed forward in place between its bank and a free one, drained by the carrier
sequencer while the channel estimator writes the pilot grid into the other bank, and then
transformed backwards into the channel impulse response (CIR) for fine timing. Its ports are those
of ``doc/units.rst``.

The engine does one radix-4 butterfly per clock. It reads four words from the source bank, runs
them through a nine-clock pipeline and writes four words to the same addresses of the other
bank. A pass covers N/4 butterflies and the banks swap roles between passes, so every single-port
macro is either only read or only written during a pass.

Banks and sub-banks
-------------------

Each bank consists of four sub-banks (``msh_ram_sp``, ``MAX_FFT/4`` words each). Address ``a`` is
stored in sub-bank ``s(a)``, the sum of the base-4 digits of ``a`` modulo 4, at word ``a >> 2``.
For example ``a = 0x1B6`` has the digits 1, 2, 3, 1, 2, so it sits in sub-bank 1 at word 109.

The four points of a butterfly differ in one 2-bit field of the address and agree everywhere
else. If the field is a base-4 digit, the digit sums of the four points differ by 0, 1, 2 and 3.
If the field straddles two digits (odd sizes, where the passes start at the top bit), its low
bit adds 2 and its high bit adds 1, so the sums differ by 0, 2, 1 and 3. Either way the four
points sit in four different sub-banks. The radix-2 pass takes two butterflies at once, on
addresses ``4b`` to ``4b+3``, which differ in the lowest digit. A result group (bins ``4g`` to
``4g+3``) differs in the top 2-bit field after the bin reordering below, so it also spans four
sub-banks. The fill and IFFT-load ports write one word per clock. ``make test-fft`` runs
``fft_bank_check.py``, which checks every butterfly of every pass of 1K, 2K, 4K and 8K and every
result group (28,672 groups, no conflict), and the testbench's bound checker checks the sub-banks
of every butterfly that the engine issues and every result group that is read.

Passes
------

The engine is a decimation-in-frequency transform. Pass ``p`` varies the 2-bit field at bit
``L-2-2p`` of the ``L``-bit address. With ``j`` the address bits below that field and
``q = 2^(L-2-2p)``, the butterfly outputs 1 to 3 are multiplied by ``e^{-j 2 pi m j / 4q}``. An odd
``L`` ends with a radix-2 pass on bit 0, which needs no twiddle.

======== ======== ================================ ============================
size     L        passes                           engine clocks per job
======== ======== ================================ ============================
1K       10       5 radix-4                        1,336
2K       11       5 radix-4, 1 radix-2             3,139
4K       12       6 radix-4                        6,211
8K       13       6 radix-4, 1 radix-2             14,414
======== ======== ================================ ============================

A pass takes N/4 + 11 clocks (N/4 butterflies, the nine-clock pipeline drain and two clocks to
swap the banks), and a job one clock more. The inverse 1K transform (2K mode) has five radix-4
passes, because 1K is a power of 4. The clock counts are the engine-enable runs measured by
``make test-fft`` (logs ``rate8k`` and ``rate2k``).

After the last pass bin ``k`` is at address ``A(k)``: the base-4 digits of ``k``, lowest first,
fill the 2-bit fields from the top down, and for odd ``L`` the top bit of ``k`` goes to bit 0.
The result and CIR ports apply ``A`` to the requested index, so both present natural order.

The inverse transform of N/2 points uses the same passes with I and Q swapped as the first pass
reads and as the last pass writes, which turns the forward sum into ``sum X[k] e^{+j 2 pi kn/M}``
(no 1/M). In the first inverse pass every address above the highest pilot-grid index written since
the drain began reads as zero, so the load bank is never cleared. The channel estimator is
expected to write every grid index from 0 up to its last one.

Datapath
--------

The table gives what is registered at the end of each clock after the butterfly is issued.

===== ==========================================================================================
clock registered
===== ==========================================================================================
0     four addresses, their sub-banks, each sub-bank's word address, the three twiddle angles
1     sub-bank read (inside the macro); twiddle table outputs after the octant fold
2     read data, straight from the bank select; coarse times the two halves of fine
3     lanes in butterfly order, with the zero mask and the I/Q swap; coarse-times-fine products
4     radix-4 sums (or two radix-2 butterflies); twiddles, rounded and unfolded
5     twiddle partial products of the low and high twiddle halves
6     twiddle products
7     rounding shift, saturation and output swap
8     lanes back in sub-bank order; the sub-banks write at the end of clock 9
===== ==========================================================================================

Twiddles come from ``msh_fft_twiddle_rom.sv``, generated by ``msh_fft_twiddle_gen.py``. The angle
is counted in 1/8,192 of a turn whatever the build. We fold it into the first octant, split the
folded angle into a coarse part (33 entries, steps of 1/256 turn) and a fine part (32 entries),
multiply the two rotations and unfold the product by the octant's swaps and signs. The tables hold
18-bit values scaled by 2^17, and the twiddle is rounded to 18 bits scaled by 2^16.

Block floating point
--------------------

Every word in a bank is a 16-bit pair. For each pass the engine knows ``b``, the number of bits of
the largest one's complement magnitude of the pass's input components (for the first pass taken
from the fill or IFFT-load writes, otherwise from the previous pass's outputs). The pass shifts its
outputs right by ``s = max(0, b + G - 15)``, with a growth ``G`` of 3 bits for a radix-4 pass with
twiddles (gain up to ``4 sqrt 2``), 2 for the radix-4 pass without twiddles and 1 for the radix-2
pass, so no output can overflow. The shift is applied with the twiddle product's own rounding,
rounded half to even, because half-up rounding biased the bins near DC by up to 15 LSB in a 2K
test.

The exponent ``E`` is the sum of the shifts and goes out with the result
(``fft_seq_exponent``, ``fft_ft_exponent``). The transform is then

``Y[k] = sum_n x[n] e^{-j 2 pi k n / N} = result[k] * 2^E``

and the same with ``e^{+j ...}`` for the CIR, without a 1/N. ``E`` is at most 19 (8K).

Error bound
~~~~~~~~~~~

Each component of a result is within ``2P`` LSB of ``2^E`` of the exact transform of its input,
with ``P`` the number of passes (12 LSB for 2K and 4K, 14 for 8K, 10 for the 1K inverse). Each
pass adds at most half an LSB of rounding and a quarter LSB of twiddle error at its own scale, and
the later passes keep the RMS gain of that error near one, so the RMS error is about one LSB and
the bound leaves a factor of two for the peak over all bins. The bound holds for an input whose
largest component is at least 2^11. A smaller input keeps the exponent near 0, the first pass then
rounds at the input's own LSB, and its rounding noise reaches the output with a standard deviation
of ``sqrt(N)/6``. For such inputs the bound is ``2P + sqrt(N)`` LSB (six standard deviations).

=========================== ======= ============== ===================
transform                   passes  bound (LSB)    below 2^11 (LSB)
=========================== ======= ============== ===================
1K inverse                  5       10             42
2K forward, 2K inverse      6       12             57
4K forward, 4K inverse      6       12             76
8K forward                  7       14             105
=========================== ======= ============== ===================

The testbench compares every bin and CIR sample with NumPy's ``fft`` and ``ifft`` of the same
input and fails above the bound. ``make test-fft`` (seed 1) measured these worst errors, in LSB
of ``2^E`` (a dash where the run has no such input):

================================= ========= ========= ============ ============
run                               forward   inverse   forward,     inverse,
                                                      below 2^11   below 2^11
================================= ========= ========= ============ ============
accuracy, 2K build (2K, 1K)       3.3       4.6       28.8         17.8
accuracy, 4K build (2K to 4K)     4.5       4.6       43.3         24.1
accuracy, 8K build (2K to 8K)     6.0       5.4       62.6         37.7
8K at GI 1/32, six symbols        3.8       \-        7.4          18.6
2K at GI 1/32, eight symbols      \-        \-        5.5          22.2
================================= ========= ========= ============ ============

The channel estimator's pilots (``CE_W`` bits) are inputs below 2^11, so the CIR has the larger
bound.

The RMS error and the long sweep were measured on the engine's first build only, before the extra
pipeline stage per pass and before the exponent-end cases joined the accuracy set. On that build
the RMS error of the accuracy runs was 0.7 to 0.8 LSB forward and 1.1 to 1.3 LSB inverse, and
``make test-fft-long`` (ten more seeds, 24 symbols at the 8K rate) measured at most 8.1 LSB
forward and 6.0 LSB inverse, and 24.8 LSB for inputs below 2^11. Neither has been measured on
the release RTL.

Bank roles and jobs
-------------------

Every bank holds exactly one role. The role table (``msh_fft_ctrl``) moves the roles as follows:

============ ====================================================================================
role         meaning
============ ====================================================================================
free         unused
fill         written by the fill port
queued       a completed window waiting for a scratch bank
engine read  source of the running pass
engine write destination of the running pass
result       read by the result port
load         written by the IFFT-load port, later the inverse transform's first source
held         result bank after the drain, kept while the load finishes
CIR          read by the CIR port
============ ====================================================================================

1. A free bank becomes the fill bank whenever there is none.
2. At ``win_all_boundary`` the fill bank becomes queued and a free bank the new fill bank. If no
   bank is free, or a window is already queued, the symbol is dropped: the fill bank stays and
   is overwritten by the next window, ``fft_reg_overrun`` pulses, and the bound checker's overrun
   assertion fires.
3. While no job runs, the queued bank and a free bank start the forward transform. The mode is the
   ``track_fft_mode`` taken with the boundary.
4. After the last pass the destination bank becomes the result bank and the other one the load
   bank. ``fft_seq_ready`` pulses with the window's tag and the exponent.
5. At ``seq_fft_done`` the inverse transform starts if ``ce_fft_done`` has come. If the load has
   begun but is not done, the result bank is held until ``ce_fft_done``. If no load write came,
   both banks are released, which is the case of a stopped fine timing.
   ``ce_fft_cancel`` during the drain forgets the load written so far, so the drain's end then
   releases both banks as if no load write had come.
6. After the inverse, its destination becomes the CIR bank and the other bank is freed at once.
   ``fft_ft_ready`` pulses with the load's ``ce_fft_win_pos`` and the exponent.
7. At ``ft_fft_done`` the CIR bank is freed.

A boundary or ``ce_fft_cancel`` while the result bank is held abandons the load and frees both
banks, with no inverse transform. The channel estimator pulses ``ce_fft_cancel`` when it is
restarted after its first load write and before its ``ce_fft_done``. Without it a restart in the
last symbol before the window stops would leave the result bank held, with no boundary to come,
and ``fft_pwr_busy`` high for good. A cancel in any other job is ignored. Events of one
clock are applied in this order: engine, load, drain and scan ends, boundary, fill, start. A
window that completes during the CIR scan of the one before waits queued, so one job can queue
behind the scan. Ports that find no bank of their role do nothing, and the checker flags them:
a result read outside the drain, a CIR read outside the scan, an IFFT-load write outside the
drain, and ``seq_fft_done``, ``ft_fft_done`` or ``ce_fft_done`` out of turn.

``fft_enable`` low frees every bank, drops every job and stops the engine in the next clock. The
reset does the same. ``fft_pwr_busy`` is high while a window is being filled, a window is queued, a
job holds banks or the engine runs.

Schedule
--------

The engine runs on its own clock gate (``msh_clock_gate``), which is on from the start of a job to
its last write and is reported by ``fft_engine_active``. The rate runs of ``make test-fft`` play
the window at 7 clocks per sample with the guard gap, drain one group per 8 clocks over the active
carriers, load one pilot per 6 clocks and scan the CIR at one sample per 2 clocks:

============================ ================== =================
measure                      8K, GI 1/32        2K, GI 1/32
============================ ================== =================
symbol period                59,136             14,784
forward transform            14,414             3,139
inverse transform            6,211              1,336
boundary to end of CIR scan  42,477             9,959
engine enabled               34.9%              30.3%
============================ ================== =================

The engine enable in 8K at GI 1/32 is 34.9% of the clocks, against the specification's limit of
50%. The accuracy runs report higher figures because they start the next window as soon as the
CIR is ready.

At the top the figure is measured with the real schedule in every 8K run at GI 1/32 of
``make test-top``, ``make test-top-long`` and ``make test-top-builds``. The bound checker
``rtl/top/chk/msh_ofdm_rx_fft_duty_chk.sv`` counts the clocks in which the tracking unit is in
``RX_TRACK``. Of those it counts the clocks with ``fft_engine_active`` high (forward transforms
and fine timing's inverse transforms alike) and the clocks with the FFT and window group's gate
enable (``fft_group_enable``) high, and it prints both at the end of the simulation. The runner
fails a run whose engine figure is above 50% or whose line is missing. Over tracking the engine
reads 34.2% to 34.8% in the ten such runs of ``make test-top-long`` and the one of ``make
test-top-builds`` on the release RTL. The group's gate reads 100%, because the window fills a bank
through the whole useful part of every symbol and ``fft_pwr_busy`` holds the gate on.

Ports and timing
----------------

Every input is registered once before it reaches a bank or the role table. A fill or IFFT-load
write is written into its bank at the end of the clock after the port, and a boundary is taken
in that same clock, so a last fill write may come with the boundary. Result data (four bins, bin
``4g`` in lane 0) and CIR data come ``FFT_RESULT_LATENCY`` and ``FFT_CIR_LATENCY`` (3) clocks
after the read, from a register through the lane select, with ``fft_seq_valid`` and
``fft_ft_valid``. A read while no bank holds the port's role returns nothing and no valid.
``fft_seq_ready`` comes three clocks after the clock in which the engine's last write is made, and
the engine's start pulse two clocks after a boundary that finds a scratch bank free.

Verification
------------

``make test-fft`` builds the testbench ``dv/unit/fft/msh_fft_tb.sv`` with Verilator in the 2K, 4K
and 8K maximum builds, with random initial register values, and runs:

* the bank check script;
* the accuracy run of every build: forward 2K, 4K and 8K (up to the build) and their N/2
  inverses on random, impulse, tone, DC, full-scale and alternating inputs, loads of the full N/2
  and of the pilot grid only, both orders of ``ce_fft_done`` and ``seq_fft_done``, and a CIR scan
  slow enough that the next window waits queued;
* back-to-back symbols at the 8K and 2K GI 1/32 rates, checking that every symbol finishes its CIR
  scan inside its period and reporting the engine enable;
* the overrun run, in a build that counts the overrun event instead of failing on it, which
  expects exactly one dropped symbol and correct results before and after it;
* the reset run: a reset in the middle of a transform with a fill write in the first clock after
  it, and ``fft_enable`` low in the middle of a transform;
* the jobs run: a symbol without any load (both banks released at the drain), a
  ``ce_fft_done`` without load writes (the CIR must be exactly zero), and a load whose
  ``ce_fft_done`` never comes (released by the next boundary), each followed by a normal symbol;
* the cancel run: a load cancelled in the middle of its drain (a quarter of the grid written, the
  rest of the result read and checked) and one cancelled in the load wait (half the grid written),
  each with no boundary behind it. After each the testbench expects every bank free or filling, no
  job, no inverse transform and ``fft_pwr_busy`` low, and the symbol after them runs its forward
  and inverse transforms against NumPy.

``make test-fft-long`` repeats the accuracy runs with ten more seeds and runs 24 symbols at the 8K
rate. ``make formal-fft`` proves with SymbiYosys, unbounded (PDR), that the 2K build's role table
never gives one role to two banks, that the engine's two roles exist exactly while a transform
job runs, and that a cancel taken in the load wait leaves no held or load bank in the next clock,
with every input free (``ce_fft_cancel`` included). ``make formal-bmc`` also checks them to depth
24, outside CI.

Two-branch build
----------------

The two-branch build (``MSH_ANTENNAS=2``) keeps one engine and gives it a lane per branch. The
lanes run in lockstep: one job sequencer, one address generator, one twiddle source and one bank
role table drive both, and each lane has its own butterfly datapath and its own three banks of
four sub-banks (``msh_ram_sp`` instances of its own), which hold the roles of the release role
table. Each lane chooses its own block-floating-point shift in every pass from its own largest
input, and keeps its own exponent.

========================== ========================================== ==================================
part                       per branch                                 shared
========================== ========================================== ==================================
datapath                   butterfly lane, rounding, saturation       addresses, twiddles, pass count,
                                                                      pipeline timing
banks                      three banks of MAX_FFT words               role table, overrun rule
block floating point       ``b`` and shift of every pass, exponent    none
ports                      fill data, result data and exponent,       every address, strobe, ready,
                           IFFT-load data, CIR data and exponent      done, tag and window position
========================== ========================================== ==================================

Both forward transforms and both inverse transforms of a symbol therefore take the time of one.
The schedule of this chapter holds unchanged, and ``fft_engine_active`` (one for both lanes) reads
34.9% of the clocks in the two-branch 8K rate run, the release figure. The error bound of Error
bound holds for each lane on its own, against NumPy's transform of that lane's own input, with
that lane's exponent. Because the shifts are per lane, a weak branch keeps its precision next to
a strong one.

The ports carry one data word (fill, IFFT load) or one data group (result, CIR) per lane, as
packed arrays indexed by branch, with one exponent per lane on ``fft_seq_exponent`` and
``fft_ft_exponent``. Addresses, strobes and the done pulses are shared. The channel estimator
instances of both branches see the same carrier stream, so their IFFT-load writes and
``ce_fft_done`` come in the same clocks. The top takes the strobes, ``ce_fft_win_pos`` and
``ce_fft_tag`` from the first instance whose ``ce_pwr_busy`` is high, so an off branch's idle
estimator never drives the load. An instance that cancels has already lowered its busy flag, and
a busy instance carries the load on, so the top passes ``ce_fft_cancel`` only in a clock in which
no instance is busy.

The IFFT-load port scales each lane's word by the root ``s_a`` of its branch's weight, both parts
rounded half up as ``floor((s_a x + 2^14) / 2^15)``, between the port and its input register. The
write still lands in its bank at the end of the clock after the port, and ``ce_fft_we`` keeps its
17 clocks, so the load and the inverse transform keep their timing. A root of one passes the word
unchanged. This is how fine timing's profile is weighted (Fine timing chapter, Two-branch build).
The specification names no port for the load's weights, so the unit has two more ports in both
builds:

=================== ===== ================== ============================================================
port                dir   type               meaning
=================== ===== ================== ============================================================
ce_fft_tag          in    msh_sym_tag_t      tag of the symbol whose grid is loaded. Its roots are taken
                                             with every ``ce_fft_we`` and its weights with
                                             ``ce_fft_done``. Only read in the two-branch build.
fft_ft_branches     out   msh_branch_mask_t  with ``fft_ft_ready``: the lanes whose weight was above zero
                                             at ``ce_fft_done`` of the load behind the CIR. All ones in
                                             the one-branch build.
=================== ===== ================== ============================================================

The estimator drives ``ce_fft_tag`` with the tag of the symbol it is processing (its
``current_tag_q``, taken when it accepts that symbol's ``seq_all_sym_start``). The sequencer sets
the weights and roots of that tag at the symbol's drain, so the load of a symbol is scaled by the
weights of its own drain, which the tracking unit formed at the boundary before it. The one-branch build does
not scale the load and ignores ``ce_fft_tag``, so it keeps release 1.0 bit for bit. In the 8K build the lanes hold six banks of 8,192 x 32 bits.

Each lane runs on its branch's FFT-lane clock, ``clk_branch[a]``, which the top gates with the
unit's group enable ANDed with ``pwr_branch_fft_enable[a]``. The lane's three banks, and the
read, lane-order, butterfly, largest-output and write-back registers of its datapath, sit on that
clock. The lane's part of the engine needs the engine's gate as well, so the unit puts a second
``msh_clock_gate`` per lane on ``clk_branch[a]`` with ``fft_engine_active`` as its enable. The
role table, the sequencer, the port registers and the result and CIR output registers stay on the
unit's clock. The engine's write strobe used to come from lane 0's butterfly valid, which stops
with branch 0, so the two-branch engine keeps its own four-clock copy of that valid pipeline. The one-branch build ignores ``clk_branch`` and keeps its lane on the unit's own
clocks, so it is unchanged.

A lane whose clock is off holds its banks and every register, so what the shared logic reads from
it (the engine's read data and write data, the result and CIR read data and the largest output)
does not change. The shared side still reads it. The lane's shift and exponent are computed from
a stale largest output, and the result and CIR registers take its stale words, but only for that
lane, whose results are not used: the power controller keeps a branch's lane enable up until
the FFT is idle, unless the branch has left (Power controller chapter, Two-branch build). A lane
whose clock comes back is usable from the first window filled wholly with the clock on, because
the fill writes every word of that bank and the first pass takes its shift from the fill port's
largest sample, which is on the unit's clock. For a branch enabled at boundary ``n`` the clock is
on from the clock after that boundary, before the first fill write of window ``n + 1``, and the
first symbol the branch can capture is ``n + SETTLE + 1`` (Interface chapter, Two-branch build).

Two-branch verification
~~~~~~~~~~~~~~~~~~~~~~~

``make test-fft`` also builds the testbench with ``MSH_ANTENNAS=2`` in the 8K build and runs the
accuracy set, the 8K rate run, the jobs run, the cancel run and the lane_off run on two lanes at
once. The testbench gates each lane's clock with its own ``msh_clock_gate``, as the top does. The vectors give the second
lane unrelated data 30 dB below the first lane (``fft_vectors.py --lanes 2``), and every case
weights the lanes differently: one of them at one and the other at a random weight, both at one,
or the second at zero. The expected CIR of a lane is NumPy's inverse transform of that lane's load
after the scaling above. Every bin and CIR sample of each lane is checked against its own bound
with its own exponent, and ``fft_ft_branches`` against the weights of the case (seed 1):

============================== =========== =========== ============== ============== ===============
run                            forward     inverse     forward,       inverse,       worst error,
                                                       below 2^11     below 2^11     share of bound
============================== =========== =========== ============== ============== ===============
accuracy, 8K two-branch        6.0         5.4         62.6           46.4           0.60, 0.61
8K at GI 1/32, six symbols     3.8         \-          61.3           46.5           0.50, 0.61
jobs, 2K                       \-          \-          25.7           20.0           0.42, 0.48
============================== =========== =========== ============== ============== ===============

The last column gives the worst error of lane 0 and of lane 1 as a share of the bound that
applies to each sample. The second lane's inputs are all below 2^11, so its bins and CIR samples
fall under the larger bound.

The lane_off run plays the four symbols of the jobs vectors, once with lane 0 stopped and once
with lane 1 stopped. It stops the lane's clock in the middle of symbol 1's forward transform and
starts it again with the first fill write of symbol 3. The other lane is checked on every symbol
and the stopped lane on symbols 0 and 3. In every clock that follows a clock with the lane's clock
off, the testbench compares the lane's engine read and write data, result and CIR read data and
largest output with the clock before (11,382 such clocks in each run, no change). The worst errors
are 0.42 and 0.48 of the bound for lanes 0 and 1 in both runs. On copies of the testbench and
design, the clock coming back 300 clocks into symbol 3's fill made symbol 3's lane 1 bins fail,
the lane's banks on the unit's clock made the hold check fail, and the engine's write strobe
taken from lane 0's butterfly stalled the engine with lane 0 stopped.

The role-table proof of ``make formal-fft`` runs twice, in the one-branch build (task ``prove``)
and with ``MSH_ANTENNAS=2`` (task ``prove2``). Both lanes take their banks' roles from that one
table, so the proof covers the banks of both lanes. Each lane's ``msh_fft_memory`` instance
carries its own bound checker, so the sub-bank ownership assertions run on both lanes in every
two-branch simulation. The path from the estimator's load register through the multiply to the
port's input register has not been synthesized, and no two-branch build of the unit has been
synthesized.
