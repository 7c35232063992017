Unit interfaces
===============

Every unit is a module tree under ``rtl/<unit>/`` whose top module carries the ports below. Types,
widths and fixed latencies come from ``msh_pkg``. Every unit has ``clk`` (its clock gate group's
clock) and ``rst_n`` (active-low, asynchronous assert, synchronous release). The core units get the
core reset, which is asserted by the hardware reset and by the soft reset. The register file and the
output stage of the equalizer get the hardware reset only.

Signal names follow ``source_destination_meaning``. In the tables below ``all`` as a destination
means a broadcast, and a *pulse* is exactly one clock wide.

Conventions
-----------

Sample counts
  The resampler numbers its output samples with a wrapping count of ``SAMPLE_CNT_W`` bits. Every
  sample position in the receiver (coarse timing, window start, predicted boundary) is a value of
  this count, and positions are compared by their modular difference.

Symbol tag
  ``msh_sym_tag_t`` travels with each symbol. ``count`` runs modulo 272 (68 symbols by 4 frames)
  and is never relabelled, so it stays continuous modulo 8. It advances by one for every symbol
  window, whether or not the symbol is later dropped. ``win_pos`` is the window position, the sum
  modulo 2^16 of every move taken so far in samples. ``frame_known``, ``sym_in_frame`` and
  ``frame`` are filled in by the carrier sequencer once the TPS decoder has found the frame.

Carrier format
  A carrier on the stream is ``Y[k] * 2^-s`` rounded and saturated to ``CE_W`` bits, where
  ``Y[k] = sum x[n] e^{-j 2 pi k n / N}`` over the window samples ``x`` in resampler units, and the
  shift ``s`` is ``floor(log2 N / 2) + 14 - CE_W`` for the mode (the block exponent is folded into
  it by the sequencer), so the carrier keeps the same headroom in every build. At the AGC target
  a data carrier then has an RMS of about 2^(CE_W-4).
  The equalizer's CSI takes ``|H|^2`` of the estimate in this format relative to 2^(2 CE_W - 8), so
  a channel of magnitude 2^(CE_W-4) reads ``CSI_SCALE`` in every build, and the shift of
  ``interface.rst`` (16) is that of the default CE_W of 12.

Bin index
  ``bin`` of a carrier is its signed FFT bin, ``k - (K-1)/2 + m`` for active carrier ``k`` and
  integer offset ``m``. A window that starts ``D`` samples later multiplies bin ``k`` by
  ``e^{+j 2 pi k D / N}``. Phase alignment therefore rotates a value captured in symbol ``s`` and
  used with symbol ``l`` by ``e^{-j 2 pi bin (w_s - w_l) / N}``, with ``w`` the tag's ``win_pos``;
  with ``msh_rotator`` the delta is ``w_s - w_l``.

Frequency words
  The NCO word is in turns per ADC sample (16 MS/s) scaled by 2^NCO_FREQ_W, and the NCO derotates
  by ``e^{-j 2 pi f n}``. The fractional carrier offset from acquisition is in carrier spacings
  scaled by 2^PHASE_W, range plus or minus one half. The resampler step is in ADC samples per
  output sample with ``RATE_FRAC_W`` fraction bits (1.75 in an 8 MHz channel).

Input conditioning (``msh_input_cond``)
---------------------------------------

=======================  ===  =====================  ==========================================================
port                     dir  type                   meaning
=======================  ===  =====================  ==========================================================
adc_i, adc_q             in   signed [ADC_W-1:0]     ADC sample
adc_valid                in   logic                  one per 4 clocks; closer than 2 clocks is dropped
cfg                      in   msh_cfg_t              applied configuration
track_cond_nco_freq      in   signed [NCO_FREQ_W-1]  NCO frequency word (fractional CFO and loop)
track_cond_nco_load      in   pulse                  take the word; the phase stays continuous
cond_rsmp_sample         out  msh_sample_t           conditioned, derotated sample
cond_rsmp_valid          out  pulse                  one per accepted ADC sample
cond_tuner_gain          out  [GAIN_W-1:0]           tuner gain word, from the AGC or the manual gain
cond_tuner_gain_valid    out  logic                  the word is loaded; high from the second clock after reset
cond_gain_restore        in   pulse                  load the retained word (ignored in manual mode)
cond_gain_restore_value  in   [GAIN_W-1:0]           retained word
cond_loop_state          out  msh_cond_retain_t      DC and I/Q loop state, for retention
cond_loop_restore        in   pulse                  load the retained loop state (enabled loops only)
cond_loop_restore_value  in   msh_cond_retain_t      retained loop state
cond_reg_adc_drop        out  pulse                  event: ADC sample dropped
=======================  ===  =====================  ==========================================================

Resampler (``msh_resampler``)
-----------------------------

========================  ===  ========================  =============================================
port                      dir  type                      meaning
========================  ===  ========================  =============================================
cond_rsmp_sample, _valid  in                             from input conditioning
cfg                       in   msh_cfg_t                 ``rate_nominal``, ``bandwidth``
map_rsmp_coef             in   [PREFILTER_TAPS][COEF_W]  symmetric prefilter half, tap 0 is the centre
track_rsmp_rate_corr      in   signed [RATE_W-1:0]       correction added to ``rate_nominal``
track_rsmp_rate_load      in   pulse                     take the correction
rsmp_out_sample           out  msh_sample_t              sample at the elementary rate
rsmp_out_valid            out  pulse                     one per 7 to 11.2 clocks
rsmp_out_count            out  [SAMPLE_CNT_W-1:0]        count of this sample
========================  ===  ========================  =============================================

Acquisition (``msh_acquisition``)
---------------------------------

===============================  ===  ================  ====================================================================
port                             dir  type              meaning
===============================  ===  ================  ====================================================================
rsmp_out_sample, _valid, _count  in                     elementary-rate samples
cfg                              in   msh_cfg_t         thresholds, timeout, mode and guard overrides
track_acq_start                  in   pulse             start a cold attempt
track_acq_warm_start             in   pulse             start a warm check
track_acq_predicted              in   msh_acq_result_t  known mode, guard, predicted window start
track_acq_gate_first, _last      in   logic signed      warm gate in samples from the predicted symbol end
track_acq_abort                  in   pulse             stop and return to idle
acq_track_done                   out  pulse             result valid
acq_track_fail                   out  pulse             timeout or warm check failure
acq_track_result                 out  msh_acq_result_t  mode, guard, window start of a later symbol, fractional CFO, quality
acq_pwr_busy                     out  logic             attempt in progress (idle flag for power)
===============================  ===  ================  ====================================================================

``symbol_start`` in the result is the sample count of the first sample of the FFT window (the first
sample after the guard interval) of a symbol that has not yet started, so the window unit can take
it directly.

For a warm check ``track_acq_predicted.symbol_start`` (``S``) names the same sample for the symbol
to be checked (W+1): the first sample of its FFT window on the first path. The start pulse must
come before sample ``S - 2 Ng - 8`` arrives, or the check moves on by whole symbols. The check
searches for the symbol end within plus or minus 8 samples of ``S + N - 1``, with the same
estimator as a cold attempt, and passes when the matched sum reaches ``acq_guard_threshold`` and
the end lies within 3 samples of ``S + N - 1``. ``acq_track_done`` or
``acq_track_fail`` pulses at most 96 clocks after sample ``S + N + 7`` arrives, at least 40 samples
before the window of W+2 starts. On a pass ``symbol_start`` is the corrected window start of W+2
(``S + N + Ng`` plus the measured drift) and ``frac_cfo`` the residual fractional offset of the
stream, as in a cold result. ``acquisition.rst`` gives the details.

``acq_pwr_busy`` falls in the clock of ``acq_track_done`` or ``acq_track_fail``, whose registers
still need one clock edge to end the pulse. A clock gate in front of the unit must therefore stay on
while ``acq_pwr_busy``, ``acq_track_done``, ``acq_track_fail`` or a start is high.

Symbol window (``msh_window``)
------------------------------

===============================  ===  ==================  ===========================================
port                             dir  type                meaning
===============================  ===  ==================  ===========================================
rsmp_out_sample, _valid, _count  in                       elementary-rate samples
track_win_enable                 in   logic               run; low stops at once and drops the symbol
track_win_load                   in   pulse               place the next window
track_win_start                  in   [SAMPLE_CNT_W-1:0]  first sample of that window
track_win_mode, _guard           in   msh_mode_e, guard   symbol geometry
cfg                              in   msh_cfg_t           ``move_bound``
ft_win_move                      in   msh_move_t          requested move, samples, positive is later
ft_win_move_valid                in   logic               request held until acknowledged
ft_win_place                     in   logic               the request is a placement, not bounded
ft_win_place_move                in   msh_place_t         placement move, samples, positive is later
win_ft_move_ack                  out  pulse               request taken at a symbol boundary
win_fft_we                       out  pulse               fill write
win_fft_addr                     out  [FFT_ADDR_W-1:0]    sample index 0..N-1 in the window
win_fft_data                     out  msh_fft_word_t      sample, sign-extended to FFT_W
win_all_boundary                 out  pulse               window complete (last fill write done)
win_all_tag                      out  msh_sym_tag_t       tag of the completed symbol
win_reg_move                     out  pulse               event: a move was taken
win_reg_clamp                    out  pulse               event: a request was clamped to the bound
===============================  ===  ==================  ===========================================

The window takes ``track_win_load`` only while ``track_win_enable`` is high, so the tracking unit
raises the enable no later than the clock of the load.

A request is held unchanged until it is acknowledged, and may be withdrawn only in the clock of a
``win_all_boundary`` pulse. A move of ``d`` samples is taken at a boundary. The next window starts
at its nominal position plus ``d`` and every later window follows. ``win_pos`` of every later tag
includes ``d``.

The first window after a load, or after the enable was low, takes no move. A request that fine
timing made before a restart (a lock loss, a warm-path failure or a sleep) is therefore still
pending at that window's boundary, where fine timing, no longer enabled, withdraws it. So every
change of ``win_pos`` is a taken move with its ``win_reg_move`` event, or a load of the position
with ``track_win_count_load``.

FFT (``msh_fft``)
-----------------

=============================  ===  ==================  ==========================================
port                           dir  type                meaning
=============================  ===  ==================  ==========================================
track_fft_mode                 in   msh_mode_e          transform size of the next symbol
fft_enable                     in   logic               low drops all jobs and frees every bank
win_fft_we, _addr, _data       in                       fill port
win_all_boundary, win_all_tag  in                       symbol complete with its tag
fft_seq_ready                  out  pulse               a result bank is ready to drain
fft_seq_tag                    out  msh_sym_tag_t       its tag, held until the next ready
fft_seq_exponent               out  [BFP_EXP_W-1:0]     total block exponent, held likewise
seq_fft_rd                     in   logic               read a four-bin group
seq_fft_group                  in   [FFT_ADDR_W-3:0]    bins 4g to 4g+3, natural order, 0 is DC
fft_seq_data                   out  msh_fft_word_t [4]  FFT_RESULT_LATENCY clocks after seq_fft_rd
fft_seq_valid                  out  logic               marks fft_seq_data
seq_fft_done                   in   pulse               drain finished, bank released
ce_fft_we                      in   pulse               IFFT-load write
ce_fft_addr                    in   [FFT_ADDR_W-2:0]    pilot-grid index
ce_fft_data                    in   msh_fft_word_t      time-interpolated pilot estimate
ce_fft_done                    in   pulse               load complete, inverse may run
ce_fft_cancel                  in   pulse               load begun will not finish, banks released
ce_fft_win_pos                 in   [WIN_POS_W-1:0]     window position the load refers to
fft_ft_ready                   out  pulse               a CIR is ready
fft_ft_win_pos                 out  [WIN_POS_W-1:0]     its reference window position
fft_ft_exponent                out  [BFP_EXP_W-1:0]     its block exponent
ft_fft_rd, ft_fft_addr         in                       CIR read, address 0..N/2-1
fft_ft_data, fft_ft_valid      out                      FFT_CIR_LATENCY clocks after the read
ft_fft_done                    in   pulse               scan finished, banks released
fft_pwr_busy                   out  logic               any job or bank in use (idle flag)
fft_engine_active              out  logic               engine clock enabled this cycle
fft_reg_overrun                out  pulse               event: symbol dropped, no free bank
=============================  ===  ==================  ==========================================

When no inverse transform is wanted (fine timing stopped), the channel estimator never pulses
``ce_fft_done`` for that symbol, and the load bank is released with the drain. A load that has
begun (a ``ce_fft_we`` given) ends with exactly one of ``ce_fft_done`` and ``ce_fft_cancel``. The
estimator pulses ``ce_fft_cancel`` in the clock after a restart (reset excepted) that comes after
its first load write and before its ``ce_fft_done``, and the FFT then releases the result and load
banks at the drain's end, or at once if the drain is over.

Carrier sequencer (``msh_carrier_seq``)
---------------------------------------

=====================  ======  =====================  ==============================================
port                   dir     type                   meaning
=====================  ======  =====================  ==============================================
fft result port        in/out                         as above
cfg                    in      msh_cfg_t              carriers, lists, PRBS, boost
track_seq_mode         in      msh_mode_e             mode of the stream
track_seq_guard        in      msh_guard_e            guard (for the offset phase step)
track_seq_search       in      logic                  walk K + 128 bins centred on the band
track_seq_offset       in      signed [INT_OFFSET_W]  integer offset m
track_seq_pilot_phase  in      [1:0]                  l mod 4 = (count + pilot_phase) mod 4
tps_seq_frame_valid    in      logic                  frame position known
tps_seq_frame_offset   in      [SYM_CNT_W-1:0]        superframe position = (count + offset) mod 272
seq_map_cp_addr        out     [CP_MAP_ADDR_W-1:0]    continual-pilot list read
map_seq_cp_data        in      [CAR_IDX_W-1:0]        MAP_READ_LATENCY later
seq_map_tps_addr       out     [TPS_MAP_ADDR_W-1:0]   TPS list read
map_seq_tps_data       in      [CAR_IDX_W-1:0]        MAP_READ_LATENCY later
seq_all_carrier        out     msh_carrier_t          carrier
seq_all_valid          out     pulse                  at most one per two clocks
seq_all_search         out     logic                  this symbol is a search walk
seq_all_tag            out     msh_sym_tag_t          tag, valid from sym_start to sym_end
seq_all_sym_start      out     pulse                  before the first carrier
seq_all_sym_end        out     pulse                  after the last carrier
=====================  ======  =====================  ==============================================

In a search walk ``index`` runs 0 to K+127 and stands for active carrier ``index - 64``, and no
flag is set. Otherwise ``index`` is the active carrier k, and every carrier of symbol ``l`` is
rotated by ``e^{-j 2 pi m Ng l / N}``. The rotation phase is accumulated modulo one turn at every
symbol in a register that never follows the wrap of the symbol count.

Tracking (``msh_sync_track``)
-----------------------------

===========================  ===  ====================  ==========================================
port                         dir  type                  meaning
===========================  ===  ====================  ==========================================
cfg                          in   msh_cfg_t             run, loops, search, layout, PRBS, margin
pwr_track_warm_start         in   pulse                 warm wake, first clock out of reset
pwr_track_retain             in   msh_retain_t          retained state, held
pwr_track_keeper             in   msh_keeper_t          next symbol count and samples to it
acq_track_*                  in                         acquisition result
seq_all_*                    in                         carrier stream
win_all_boundary, _tag       in                         symbol boundary
tps_track_lock               in   logic                 TPS decoder locked
tps_track_sync_loss          in   pulse                 TPS sync lost for the programmed count
map_track_cp_data            in   [CAR_IDX_W-1:0]       continual-pilot list, second read port
track_map_cp_addr            out  [CP_MAP_ADDR_W-1:0]   its address
map_track_tps_data           in   [CAR_IDX_W-1:0]       TPS list, second read port
track_map_tps_addr           out  [TPS_MAP_ADDR_W-1:0]  its address
track_acq_*                  out                        acquisition control, warm check request
track_win_*                  out                        window control, warm count and position
track_tps_start              out  pulse                 TPS decoder restart
track_tps_seed_*             out                        TPS seed from the search store
track_all_mode, _guard       out                        current mode and guard
track_fft_mode               out  msh_mode_e            transform size
track_fft_enable             out  logic                 FFT enable, the window's one clock longer
track_ft_enable              out  logic                 fine timing enable, state TRACK one clock
                                                        later
track_seq_*                  out                        sequencer control
track_cond_nco_freq, _load   out                        NCO
track_rsmp_rate_corr, _load  out                        resampler
track_ce_invalidate          out  pulse                 pull-in: drop the ring and pilot store
track_ce_phase_valid         out  pulse                 a trusted common phase step follows
track_ce_phase_step          out  signed [PHASE_W-1:0]  common phase step per symbol, turns
track_ce_phase_slope         out  signed [PHASE_W-1:0]  phase slope per symbol, turns
track_pwr_locked             out  logic                 state TRACK, for the power controller
track_pwr_rate               out  [RATE_W-1:0]          resampler step in force
track_all_state              out  msh_rx_state_e        receiver state
track_reg_status             out  msh_status_t          acquisition, offset, lock and loop fields
track_reg_events             out  msh_event_t           acq_done, acq_fail, search_fail,
                                                        lock_loss, warm_fail
===========================  ===  ====================  ==========================================

``pwr_track_warm_start`` is taken only in the first clock out of reset (state IDLE with
``cfg.run`` high). The unit then loads the retained NCO word and rate correction two clocks later,
pulses ``track_acq_warm_start`` four clocks later with ``track_acq_predicted`` and the gate held
valid until the next request, and gives ``track_win_load`` and ``track_win_count_load`` for W+2
together in the clock after it. ``track_tps_start`` pulses in the clock after a
successful cold search and in the clock after a failed warm path, never after a verified one. The
seed port then carries the TPS carriers of A+1 in list order, at most one per 7 clocks, the last
with ``flags.last`` and the differential bit. ``track_ce_invalidate`` pulses while the sampling
loop pulls in after an acquisition from scratch, two clocks after a large rate load and in the
clock after the next tracked drain ends. ``doc/tracking.rst`` gives the rules and timing.

Channel estimator (``msh_chan_est``)
------------------------------------

=========================  ===  ===================  =====================================
port                       dir  type                 meaning
=========================  ===  ===================  =====================================
cfg                        in   msh_cfg_t            interpolation, boost
seq_all_*                  in                        carrier stream (search walks ignored)
ce_map_wiener_addr         out  [WIENER_ADDR_W-1:0]  Wiener coefficient read
map_ce_wiener_data         in   [COEF_W-1:0]         MAP_READ_LATENCY later
ce_fft_*                   out                       IFFT-load port, with ``ce_fft_cancel``
ce_eq_data                 out  msh_eq_in_t          delayed carrier and its estimate
ce_eq_valid                out  pulse                at most one per two clocks
ce_eq_tag                  out  msh_sym_tag_t        tag of the delayed symbol
ce_eq_sym_start, _sym_end  out  pulse                framing of the delayed symbol
ce_pwr_busy                out  logic                data in the ring, a symbol or a cancel
ce_invalidate              in   pulse                drop the ring and pilot store
pwr_ce_warm_start          in   pulse                warm wake, first clock out of reset
track_ce_phase_valid       in   pulse                common phase step of a trusted symbol
track_ce_phase_step        in   [PHASE_W-1:0]        that step, signed, turns per symbol
track_ce_phase_slope       in   [PHASE_W-1:0]        its phase slope, signed, turns per symbol
=========================  ===  ===================  =====================================

Inside the unit, ``msh_ce_pilot_path`` stores the scattered pilots and time-interpolates the pilot
grid, and ``msh_ce_held_gain`` below it keeps the turned gains of held pilots. ``msh_ce_data_delay``
holds the three-symbol ring, ``msh_ce_phase_meas`` measures the estimator's own phase step,
``msh_ce_freq_interp`` and ``msh_ce_wiener_cache`` interpolate in frequency, with
``msh_ce_target_turn`` turning every mode to fine timing's target window, and
``msh_ce_boost_recip`` forms the reciprocal of the boost.

The channel estimator needs at least 77 clocks between ``seq_all_sym_end`` and the next
``seq_all_sym_start`` (its checker asserts it); the sequencer's drains are a symbol apart.
After a reset or ``ce_invalidate`` the store is empty, and time interpolation holds a pilot up to
three symbols from its target while it fills. A grid position with no pilot that near has no valid
estimate. Every reset and every ``ce_invalidate`` make the next start cold, and only
``pwr_ce_warm_start`` after it makes it warm (the power controller's warm start, the pulse that also
starts the tracking unit's warm path, wired to both). After a warm
start the first symbol in leaves with a valid estimate in the drain of the fourth, three drains
later, with some of its pilots held. After a cold start no symbol is sent while any grid class of
its estimate holds a pilot or has none, so the first symbol sent is the fourth in, during the drain
of the seventh. The first symbol sent ends the cold start, and a later missing symbol holds pilots
as after a warm start. For a symbol that is sent, ``ce_eq_sym_start`` comes three clocks after the
accepted ``seq_all_sym_start``.

Equalizer (``msh_equalizer``)
-----------------------------

==============================================  ======  =========  ==================================
port                                            dir     type       meaning
==============================================  ======  =========  ==================================
out_rst_n                                       in      logic      hardware reset of the output stage
soft_reset                                      in      logic      soft reset request, level
pwr_eq_flush                                    in      pulse      drop the FIFO behind the presented beat
cfg                                             in      msh_cfg_t  ``csi_scale``
ce_eq_*                                         in                 from the channel estimator
m_axis_tvalid, _tready, _tdata, _tuser, _tlast  out/in             AXI4-Stream master
eq_reg_truncate                                 out     pulse      event: closing beat or symbol dropped
eq_pwr_busy                                     out     logic      a beat held, presented or owed
==============================================  ======  =========  ==================================

On ``pwr_eq_flush`` the output stage does what it does on a soft reset, but for one pulse: it keeps
the beat it presents, empties the FIFO and the queue behind it, and adds a truncated closing beat
if the presented beat does not end its symbol. The framer is told of the cut and of every write
the output stage refuses until it runs again, and drops the rest of the symbol concerned up to the
next symbol start (``interface.rst``, Output stream).

``eq_pwr_busy`` is high while a carrier or marker is in the datapath, a beat is in the FIFO or the
queue, a closing beat is still to be sent, or the last beat sent did not end its symbol. It is low
in the hold state after a soft reset or stop, so a sleep entry while the receiver is stopped or in
soft reset drains as soon as the cut has finished. After a flush it stays high until the kept beat
and its closing beat are accepted.

Power controller (``msh_power_ctrl``)
-------------------------------------

The ports and the sleep sequence are in the power controller page. In the top it runs on the
always-on clock with the hardware reset; its inputs and outputs are wired as described there under
the top.

TPS decoder and fine timing
---------------------------

The ports of ``msh_tps`` and ``msh_fine_timing`` are listed with their designs, in the TPS decoder
and fine timing pages. Both take the carrier stream or the CIR port above and follow the same
conventions. On ``pwr_tps_resume`` the TPS decoder takes back the retained word, lock and frame
offset, and since the symbol counts continue the keeper's count through sleep, the frame position
is known from the first symbol after a warm wake.

Two-branch build
----------------

The two-branch build is built and wired at the top (``rtl/top/msh_ofdm_rx.sv``). Every port
above that carries one branch's data is an array of ``ANTENNAS`` entries indexed by branch, and
every other port stays single. The arrays are the ADC sample, the gain word, its restore value and
the loop state and restore value of the input conditioning, ``cond_rsmp_sample``,
``rsmp_out_sample``, ``win_fft_data``, ``fft_seq_data`` and ``fft_seq_exponent``, ``ce_fft_data``,
``fft_ft_data`` and ``fft_ft_exponent``, ``seq_all_carrier`` and ``track_tps_seed_carrier``. The
channel estimator has one instance per branch (parameter ``BRANCH``) with single ports, so at the
top ``ce_eq_data``, ``ce_eq_valid``, ``ce_eq_tag``, ``ce_eq_sym_start``, ``ce_eq_sym_end`` and
``ce_pwr_busy`` are arrays indexed by branch, which the equalizer and the power controller take
whole. These ports are added, in both builds:

===============================  ===  ===========================  ================================================
signal                           dir  type                         meaning
===============================  ===  ===========================  ================================================
track_all_branch                 out  msh_branch_state_t [A]       each branch's state (off, settling, capturing,
                                                                   in service) and pending disable, to the TPS
                                                                   decoder and the power controller
track_seq_capture                out  [A]                          capture flag per branch, taken at the start of
                                                                   a drain
track_seq_weights                out  msh_weight_t [A]             weights of the next drain, u1.15
track_seq_roots                  out  msh_weight_t [A]             roots of those weights, u1.15
track_pwr_branch                 out  msh_branch_retain_t          applied mask, branch states and weights, kept
                                                                   through sleep
seq_all_branch_valid             out  [A]                          the branch's value is captured in this symbol
                                                                   (one bit to each estimator instance)
track_acq_branches               out  [A]                          branches that take part in an attempt or a
                                                                   warm check
acq_track_result.branches        out  [A]                          participants, or the qualified mask of a warm
                                                                   check
track_ce_drop                    out  pulse [A]                    drop one instance's ring and pilot store
                                                                   (enable, leave, failed warm check)
reg_track_branch_enable          out  msh_branch_mask_t            applied ``BRANCH_ENABLE``, from the register
                                                                   file to the tracking unit
track_reg_attempt                out  pulse                        a cold attempt starts in the next clock, so
                                                                   the register file applies ``BRANCH_ENABLE``
                                                                   now
ce_fft_tag                       out  msh_sym_tag_t                tag of the symbol the estimator is processing,
                                                                   for the weights of the IFFT load
fft_ft_branches                  out  msh_branch_mask_t            lanes whose weight was above zero in the load
                                                                   behind the CIR
cond_reg_level                   out  signed [A][BRANCH_LEVEL_W]   each branch's level, for ``BRANCHa_LEVEL``
pwr_branch_front_enable          out  [A]                          branch front end runs
pwr_branch_fft_enable            out  [A]                          branch FFT-lane group
pwr_branch_ce_enable             out  [A]                          branch estimator group
clk_branch (``msh_fft``)         in   [A]                          each FFT lane's gated clock, read in the
                                                                   two-branch build only
===============================  ===  ===========================  ================================================

``A`` is ``ANTENNAS``, and with one branch each array has the width of the release signal. The
tracking unit pulses ``track_reg_attempt`` in the clock before ``track_acq_start``. The register
file applies a staged ``BRANCH_ENABLE`` on that pulse, so the new mask is in force in the clock in
which the attempt takes it.

The weights and their roots ride in ``msh_sym_tag_t`` from the sequencer on, so the estimator's
ring slots, each instance's ``ce_eq_tag`` and ``ce_fft_tag`` carry them. ``ce_eq_data`` carries
each branch's weighted estimate ``G_a`` beside ``H_a``. The instances sweep the Wiener map and load
the IFFT in lockstep, so the top takes ``ce_map_wiener_addr``, the IFFT-load strobes,
``ce_fft_win_pos`` and ``ce_fft_tag`` from the first instance whose ``ce_pwr_busy`` is high
(branch 0 when none is). ``ce_fft_cancel`` is the OR of the instances' cancels in a clock in which
no other instance is busy, and low otherwise, because a cancelling instance is busy for the clock
of its cancel alone and any other busy one carries the load on. The tracking unit drives the branch status fields of ``msh_status_t``,
and the top fills the gain and level fields from the tuner words and ``cond_reg_level``.
