Carrier path
============

The channel estimator (``msh_chan_est``) and the equalizer (``msh_equalizer``) take the carrier
stream of the sequencer and turn it into equalized carriers on the AXI4-Stream output. While symbol
``l`` drains, the estimator stores its scattered pilots, time-interpolates every pilot-grid position
to symbol ``l-3``, loads that grid into the FFT's IFFT-load port, and reads symbol ``l-3`` out of a
three-symbol ring with its frequency-interpolated estimate. The equalizer divides each carrier by
its estimate and queues the result for the output. Neither unit ever stalls its input. Their ports
are those of ``doc/units.rst``, with the additions listed at the end of this page.

Every value that is combined with the current symbol is referred to the window of symbol ``l``. A
value captured with window position ``w_s`` is rotated by ``e^{+j 2 pi bin (w_l - w_s) / N}``,
because a window placed ``d`` samples later multiplies bin ``b`` by ``e^{+j 2 pi b d / N}``. The
rotator is given ``delta = w_s - w_l``. The delayed data, the two stored pilots and the IFFT-load
word all follow this rule, and ``ce_fft_win_pos`` is ``w_l``.

Channel estimator
-----------------

Pilots and the pilot store
  Grid position ``g`` is carrier ``3g``, and its class is ``g mod 4``. A scattered pilot is stored
  as ``Y * sign`` (sign -1 when its PRBS bit is one) in slot ``(count div 4) mod 2`` of its grid
  position. The store is two ``msh_ram_sp`` of ``(K_CAP-1)/3+1`` words of ``2 CE_W`` bits, one per
  slot, read at every grid carrier and written two clocks later, so each RAM sees at most one access
  per grid carrier. A table of eight entries, one per slot and class, keeps the count and window
  position of the symbol that wrote that slot's pilots of that class, its valid bit, and is cleared
  by ``ce_invalidate``. Every stored value is rotated by its own entry's window difference, so a slot
  that holds classes from symbols on both sides of a move is still aligned.

Time interpolation
  The target is the count of the delayed symbol (``l-3`` in steady state). At each grid position the
  candidates are both stored slots, or, where the current carrier is a scattered pilot, that pilot
  and the other slot. Two candidates four symbols apart around the target are interpolated linearly
  in quarters. Otherwise the nearest candidate no more than 7 symbols from the target is held, and
  with none the grid value is marked invalid. The weighted sum is multiplied by the reciprocal of
  ``cfg.pilot_boost``, so the grid value is ``H = Y / p`` in carrier units. The reciprocal comes
  from a seed table and one Newton step (relative error below 2^-13) and is valid 6 clocks after
  reset, long before the first grid value needs it.

Data delay
  Each carrier waits ``LOOKAHEAD`` = 7 strobes in a flop FIFO, and is then written to the ring
  address that was read one clock before for the delayed symbol. The ring is one ``msh_ram_sp`` of
  ``3 K_CAP`` words of ``2 CE_W`` bits, and every carrier slot costs exactly one read and one write.
  Each ring slot keeps its symbol's tag and pilot class. After the last carrier seven flush strobes,
  two clocks apart, empty the FIFO, and 24 more clocks let the pipelines drain before the slot and
  the pilot table take the new symbol and ``ce_fft_done`` pulses. The next ``seq_all_sym_start``
  must come after that, 39 clocks or more after ``seq_all_sym_end``.

Frequency interpolation
  The last four grid values are kept by grid index modulo 4. Carrier ``3g + r`` gets
  ``T[g] + (T[g+1] - T[g]) r / 3``, and above the last grid position of the symbol ``T[g]`` is held.
  ``INTERP_HOLD`` uses ``T[g]`` alone. The Wiener FIR is not built, and ``INTERP_WIENER`` runs the
  linear interpolator; ``ce_map_wiener_addr`` stays at zero. ``valid_estimate`` is low where a grid
  value used had no pilot at all.

Output
  ``ce_eq_data`` carries the delayed carrier rotated to the current window, its estimate, its index
  and flags. Scattered flags come from the delayed symbol's own class, and the other flags from the
  current symbol's carrier of the same index. ``ce_eq_sym_start`` and ``ce_eq_tag`` (the ring slot's
  tag) come one clock after the accepted ``seq_all_sym_start`` when the ring slot holds a symbol, and
  ``ce_eq_sym_end`` at the end of the tail.

Search walks (``seq_all_search``) are ignored. ``ce_invalidate`` drops the ring, the pilot table
and a symbol in progress, and ends an open output symbol with ``ce_eq_sym_end``. ``ce_busy`` is high
while the ring holds a symbol or a symbol is in progress. The number of carriers must not change
between two invalidates.

Equalizer
---------

The datapath forms ``Y H*`` and ``|H|^2``, normalizes ``|H|^2`` by its leading one to a mantissa
``m`` in [1, 2), takes a seed for ``1/m`` from a 64-entry table on the six bits after the leading
one and refines it with ``r1 = r0 (2 - m r0)``. The output is

* ``re, im = round(Z * 2^11)`` saturated to 16 bits, with ``Z = Y H* / |H|^2``, so a pilot of boost
  ``b`` gives ``+-b * 2^11``;
* ``csi = min(255, (|H|^2 * cfg.csi_scale) >> (2 CE_W))``, so with ``cfg.csi_scale`` read as u8.8
  the CSI is the scale times ``|H|^2`` relative to a channel of magnitude ``2^(CE_W-4)``.

A carrier whose estimate is not valid, or whose ``|H|^2`` is zero, is sent with zero I/Q and CSI.
Symbol start and end markers travel in the same pipeline as the carriers.

The output FIFO is an ``msh_ram_sp`` of 64 beats (``msh_axis_data_t``, ``msh_axis_user_t`` and
``tlast``), followed by a two-beat flop queue whose head is the presented beat, so ``tdata`` only
changes after a handshake. Writes take the RAM port first. While a symbol is open one FIFO entry is
kept free. A carrier that would take it is replaced by a closing beat with zero data, ``truncated``
and ``tlast``, the rest of the symbol is dropped and ``eq_reg_truncate`` pulses. A symbol that finds
the FIFO full at its first carrier is dropped whole and also pulses ``eq_reg_truncate``. A symbol
that ends without a last carrier is closed the same way. ``tuser`` carries the symbol index in
frame, the frame and the count of the delayed symbol, and ``tag_valid`` its ``frame_known``.

The output stage runs on ``out_rst_n`` alone. When ``soft_reset`` rises the RAM is emptied, the
presented beat stays until its handshake, an open symbol (last beat sent without ``tlast``) is
closed with a truncated closing beat, and ``tvalid`` then stays low until ``soft_reset`` falls.
During ``out_rst_n`` ``tvalid`` is low.

Latencies
---------

================================================= ========= =======================================
path                                              clocks    measured by
================================================= ========= =======================================
input carrier ``j+7`` to output carrier ``j``     14        ``make test-chan-est`` (tb_chan_est)
grid carrier in to its ``ce_fft_we``              17        ``make test-chan-est`` (tb_chan_est)
``ce_eq_valid`` to ``m_axis_tvalid``, FIFO empty  13        ``make test-chan-est`` (tb_equalizer)
================================================= ========= =======================================

Bounds and results
------------------

Every figure below was measured by ``make test-chan-est``. The estimator cases are 2K streams
(one 8K) through multipath channels of our own with slow Doppler, window moves of +3, -5, +1, -1,
+7, -2 samples (three moves in successive symbols, so the ring holds three windows) and of -4, +2,
+6, -3, +1, against a floating-point model of this page's rules fed the same quantized carriers.

============================================ =============== ========== ===========================
quantity                                     bound           measured   case
============================================ =============== ========== ===========================
delayed carrier against the model            2 LSB           0.72 LSB   all six estimator cases
estimate against the model                   3 LSB           1.74 LSB   ``three_path``
IFFT-load word against the model, FFT LSB    3 * 2^(15-CE_W) 13.6       ``two_path``
stored against current pilot phase, every    0.05 rad        0.013 rad  ``static_moves`` (static
class, after moves, ``|H|`` at least half                               channel, 50 dB SNR)
of ``2^(CE_W-4)``
ring address written before its read         never           never      shadow of every ring access,
                                                                        all cases; k-induction
equalizer reciprocal, relative               2^-13           2^-13.93   every mantissa and 2,000
                                                                        values per exponent
equalized I/Q against ``Y H* / |H|^2``       1 + ``|Z|``/4   1.33 LSB   ``flow``
                                             LSB
CSI                                          exact           exact      all equalizer cases
============================================ =============== ========== ===========================

The equalizer cases are ``flow`` (no truncation allowed), ``backpressure`` (sustained and random
``tready``, 11 symbols truncated and 3 dropped whole, every one framed), ``soft_reset`` (soft reset
with ``tvalid`` high and ``tready`` low, then a new symbol in the first clock after it) and
``hard_reset`` (reset in mid-stream, then a new symbol in the first clock after it). The estimator's
``urban`` case invalidates in mid-symbol and resets in mid-symbol with the next symbol in the first
clock after the reset, and ``rural`` starts with two search walks and invalidates between symbols.
The AXI4-Stream, FIFO and estimator assertions of the bound checkers run in every case.
``make formal-chan-est`` proves the ring property by k-induction (depth 8) and checks it to 24
clocks at the smallest build. ``make test-chan-est-widths`` runs ``static_moves``, ``urban`` and the
four equalizer cases again at ``CE_W`` of 10 and 14, where the same bounds hold (phase 0.031 rad at
10 bits, 0.012 rad at 14). Both units were synthesized alone at the slow corner and meet 64 MHz
by the synthesis estimate (0.22 ns to spare for the estimator, 0 for the equalizer, which trades
spare time for area).

Port additions
--------------

``msh_chan_est`` also takes ``track_all_mode`` (``msh_mode_e``), the transform size that the rotators
need. Both units take ``clk`` and ``rst_n``, and ``msh_equalizer``'s ``rst_n`` is the core reset.
