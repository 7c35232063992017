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
  in quarters. Otherwise the nearest candidate no more than three symbols from the target is held,
  and with none the grid value is marked invalid. Holding only happens while the slots fill after
  a reset or ``ce_invalidate`` and around a missing symbol, and is described under "Start and warm
  wake" below. The weighted sum is multiplied by the reciprocal of
  ``cfg.pilot_boost``, so the grid value is ``H = Y / p`` in carrier units. The reciprocal comes
  from a seed table and one Newton step (relative error below 2^-13 plus half an output LSB) and is valid 6 clocks after
  reset, long before the first grid value needs it.

Data delay
  Each carrier waits ``LOOKAHEAD`` = 14 strobes in a flop FIFO, and is then written to the ring
  address that was read one clock before for the delayed symbol. The ring is one ``msh_ram_sp`` of
  ``3 K_CAP`` words of ``2 CE_W`` bits, and every carrier slot costs exactly one read and one write.
  Each ring slot keeps its symbol's tag and pilot class. After the last carrier 14 flush strobes,
  three clocks apart, empty the FIFO, and 32 more clocks let the pipelines drain before the slot
  and the pilot table take the new symbol and ``ce_fft_done`` pulses. The next
  ``seq_all_sym_start`` must come 77 clocks or more after ``seq_all_sym_end``.

  The look-ahead is set by the frequency interpolation. The Wiener window of carrier ``3g + r``
  reaches grid position ``g + 4``, which is carrier ``3g + 12``, so at most 11 carriers above the
  carrier being read out. A grid value leaves the pilot path 17 clocks after its carrier came in
  and reaches the grid buffer one clock later, after the products of the target window turn. The delayed
  carrier reaches the interpolator 12 clocks after the carrier ``LOOKAHEAD`` places behind it.
  With carriers two clocks apart this needs ``LOOKAHEAD`` of 14, with no clock to spare. The
  assertion ``a_grid_in_time`` checks every tap that is used.

Frequency interpolation
  The last 16 grid values are kept in flops by grid index modulo 16. The estimate of carrier
  ``3g + r`` is a weighted sum of up to eight of them, ``H = sum c[t] T[g - 3 + t]`` over taps ``t``
  from 0 to 7, with real coefficients. A carrier on the grid (``r = 0``) uses taps 0 to 6, so its
  window is symmetric, and a carrier between grid positions uses all eight. Taps that fall outside
  the band (below grid position 0 or above the top grid position of the symbol) are left out.
  Every mode runs through the same datapath, and only the coefficients differ:

  * ``INTERP_LINEAR`` uses ``T[g]`` with weight ``(3 - r) / 3`` and ``T[g+1]`` with weight
    ``r / 3``, so it gives ``T[g] + (T[g+1] - T[g]) r / 3``. Above the top grid position
    ``T[g]`` is held.
  * ``INTERP_HOLD`` uses ``T[g]`` alone.
  * ``INTERP_WIENER`` takes its coefficients from the Wiener map as described below. A carrier
    above the top grid position (only possible when ``K - 1`` is not a multiple of 3, never in
    DVB-T) holds ``T[g]``.

  ``valid_estimate`` is low where a grid value used had no pilot at all. For the linear and hold
  modes this means ``T[g]`` and, below the top grid position, ``T[g+1]``.

  The eight multipliers take the I parts of the window in one clock and the Q parts in the next.
  The grid values in the buffer carry ``TURN_FRAC_W`` = 4 fraction bits from the target window
  turn below. Products are registered, summed in pairs and summed in one register with a rounding
  constant. Without a turn the sum is shifted right by 18 with saturation to ``CE_W`` bits, so the
  estimate is ``floor(sum c[t] T[x] + 1/2)`` in carrier units. The built-in weights are 16384
  (one), 10923 and 5461 (two thirds and one third).

Target window turn
  A path ``tau`` samples into the window turns carrier ``k`` by ``e^{-j 2 pi k tau / N}``, so
  neighbouring grid values differ by ``2 pi 3 tau / N`` radians even on a flat channel, and
  every mode loses accuracy the deeper the paths lie in the window. The window may sit anywhere
  in the ISI-free region (before the placement, after a warm wake, on a clamped move), so the
  estimator interpolates as if the window were at fine timing's target instead, and only the
  target's depth (``ft_margin``, 8 samples by default) costs accuracy. At the
  accepted ``seq_all_sym_start`` the estimator takes ``tau = ft_ce_target_pos - w_l`` (signed,
  modulo 2^16), or 0 while ``ft_ce_target_valid`` is low. With ``phi = 2 pi tau / N``, every
  mode turns grid value ``g`` by ``e^{+j 3g phi}`` on its way into the grid buffer and the estimate
  of carrier ``k`` back by ``e^{-j k phi}`` after the weighted sum (``msh_ce_target_turn``), where
  ``k`` and ``3g`` count from the lowest carrier of the symbol. The estimate is therefore
  ``e^{-j k phi} sum c[t] T'[x]`` with ``T'[g] = e^{+j 3g phi} T[g]``, and the real built-in
  weights of the linear and hold modes become, for carrier ``3g + r``:

  * hold, and linear above the top grid position: ``e^{-j r phi} T[g]``
  * linear: ``(3-r)/3 e^{-j r phi} T[g] + r/3 e^{+j (3-r) phi} T[g+1]``

  A Wiener-mode carrier above the top grid position holds ``T'[g]`` with weight one.

  Both turns take the Q15 sine and cosine of ``msh_sincos`` (the cosine of 0 is 32767) and a
  complex multiply. The turned grid value is rounded half up to ``TURN_FRAC_W`` = 4 fraction bits
  and saturated to the ``CE_W``-bit range, and the weighted sum enters the turn back with the same
  4 fraction bits (rounded half up, saturated the same way). The turn back rounds half up to whole
  LSBs and saturates to ``CE_W`` bits, so the estimate is rounded to whole LSBs once, at the
  output.

  The fraction bits matter where an estimate is only a few LSBs, as in a deep fade, and four is
  the fewest we found that cost nothing measurable. In the 8K wide build, ``b_wide_2k_g32_tu``
  run alone outside the suite (the command of ``make test-top-builds``) gave 12.942, 12.945 and
  12.951 dB with two, three and four fraction bits, against 12.950 dB with the complex linear
  weights that this turn replaced and 13.317 dB for the model. An earlier build that rounded the
  turned grid values to whole LSBs gave 12.68 dB there.

  The phases are accumulated. ``3g phi`` starts at 0 for grid position 0 and gains ``3 phi`` at
  each grid carrier as it enters the pilot path, and it waits in a table of four entries by grid
  index, tagged with the grid index and epoch, until the grid value comes out 16 clocks later.
  ``-k phi`` starts at 0 for carrier 0 and loses ``phi`` at each delayed carrier as it enters the
  interpolator. The sums are exact modulo one turn because both streams ascend by one from 0 in
  every symbol, which the bound checker asserts (``a_turn_grid_ascending``,
  ``a_turn_carrier_ascending``). The grid value's four products are registered, and their rounded
  sums go straight into the grid buffer. The phase ``-k phi`` runs beside the carrier through the
  interpolator, so its sine and cosine are ready in the clock the sum is, and the estimate turn
  (``msh_cmul``) adds 3 clocks to the estimator's latency, with the carrier and its side data
  delayed alongside. With ``phi = 0`` both turns pass their values unchanged (a grid value with
  zero fraction bits, and the estimate rounded straight from the sum), so a window at the target
  gives exactly the estimate without a turn. The bound checker asserts that the phase of a symbol
  is loaded before its first delayed carrier (``a_turn_ready``), that every grid value finds its
  own phase in the table (``a_grid_turn_ready``) and that each estimate meets its phase
  (``a_estimate_turn_aligned``).

  We refer the turn to the target and not to the middle of the delay profile. The middle leaves
  the least interpolation error, but a copy turned to the middle, run outside the suite on an
  earlier build, gave a pooled MER of 5.28 dB on the 0 dB echo of ``t2k_echo90_g32`` against the
  reference's 6.77 dB (6.82 dB without a turn), and the reference receiver turned the same way
  reads 5.24 dB against 6.31 dB on symbols 12 to 30. With the target, a
  window at the target gives ``tau = 0`` and exactly the estimate without the turn. The turn
  matters most for symbols whose window lies away from the target, such as those sampled before
  the placement. On the twelve cold starts of ``make test-top-long`` in 2K and 4K and on
  ``t8k_cold_target``, the worst symbol's shortfall against the model fell by up to 0.11 dB and
  rose on none (one run each on an earlier build, before the cold-start rule below held back the
  first three outputs).

Wiener coefficient sets
  A map word is a signed Q2.14 coefficient (range -2 to just under 2, 1.0 is 16384), and tap
  ``t`` of set ``s`` is entry ``8 s + t``. Carriers more than eight carriers from either band edge
  are interior and use set ``r = k mod 3``. Carriers ``k = 0`` to 8 at the lower edge use set
  ``3 + k``, with the same tap numbering, so taps below grid position 0 are absent. The upper edge
  uses the lower-edge sets mirrored. A carrier ``d = 3 G_top - k`` carriers below the top grid
  position ``G_top`` (``d`` from 0 to 8) uses set ``3 + d`` read backwards, so tap ``t`` takes
  coefficient ``6 - t`` of the set when ``r = 0`` and ``7 - t`` otherwise. Sets 12 to 15 are not
  used.

  ====== ============================ =================================================
  set    carriers                     taps used
  ====== ============================ =================================================
  0      interior, ``k mod 3 = 0``    0 to 6 (grid ``g-3`` to ``g+3``)
  1      interior, ``k mod 3 = 1``    0 to 7 (grid ``g-3`` to ``g+4``)
  2      interior, ``k mod 3 = 2``    0 to 7
  3 + e  ``k = e``, ``e`` = 0 to 8    those at grid position 0 or above
  3 + d  ``k = 3 G_top - d``          the same set, mirrored about the carrier
  12-15  spare                        none
  ====== ============================ =================================================

  The mirror is exact for real coefficients. The best real filter for a delay profile is the
  Wiener filter of that profile mirrored about zero delay, whose correlation is symmetric, so the
  best upper-edge filter at distance ``d`` is the best lower-edge filter at ``k = d`` reversed. Nine
  cases on each side and three phases would need 21 sets, and the map has 16.

  Firmware computes each set as ``w = Re(R_pp)^-1 Re(r_hp)`` over the set's own taps, the Wiener
  solution of "Adaptive Baseband Processing Techniques for Cognitive Radio Systems" (section 4.2)
  restricted to real coefficients. ``R_pp`` is the frequency correlation between the grid
  positions used plus the noise variance of a grid value on its diagonal, and ``r_hp`` the
  correlation between the carrier and those positions. The noise variance of a grid value is the
  carrier noise divided by the squared boost, times the noise gain of the time interpolation
  (between 0.5 and 1). The test model's designs are given below.

Wiener map cache and settings
  The map has one read port with one clock of latency, and a carrier needs eight coefficients in
  two clocks, so the active bank is copied into 128 flops of 16 bits (``msh_ce_wiener_cache``).
  While the estimator is idle between symbols and ``cfg.freq_interp`` selects the Wiener map, it
  sweeps ``ce_map_wiener_addr`` over the 128 entries, one per clock, over and over. It stops
  sweeping from ``seq_all_sym_start`` to the end of the tail, and in the linear and hold modes,
  so those modes leave the copy and the map port still. A symbol therefore uses the bank that was active during the last 129 idle clocks
  before its start. The register file swaps banks only at a symbol boundary, and the forward
  transform (at least 3,072 clocks in 2K) separates that boundary from the drain that should use
  the new bank, so the whole drain sees the new bank and no drain mixes two. A change of
  ``cfg.freq_interp`` to the Wiener map takes effect at a boundary too, and the sweep starts
  there. ``cfg.freq_interp``
  is sampled at the accepted ``seq_all_sym_start`` for the same reason. Wiener coefficients are
  never used before one full sweep has completed after reset, which the bound checker asserts.

Output
  ``ce_eq_data`` carries the delayed carrier rotated to the current window, its estimate, its index
  and flags. Scattered flags come from the delayed symbol's own class, and the other flags from the
  current symbol's carrier of the same index. ``ce_eq_tag`` (the ring slot's tag) changes one clock
  after the accepted ``seq_all_sym_start``. ``ce_eq_sym_start`` comes three clocks after it when the
  ring slot holds a symbol that is sent (see "Start and warm wake"), because the decision waits for
  the pilot path's weights, and ``ce_eq_sym_end`` comes at the end of the tail. The bound checker
  asserts that no delayed carrier leaves before the decision.

Start and warm wake
  After a reset or ``ce_invalidate`` the ring and the source table are empty. The first symbol
  that comes in goes into the ring and leaves during the drain of the fourth, three drains later,
  like every other symbol. By then the store holds the pilots of the first three symbols and the
  fourth symbol's pilots are bypassed, so every grid class has one pilot no more than three
  symbols from the target and the whole first symbol has a valid estimate. It cannot be
  earlier. During the third drain one class has no pilot at all, and its positions would have to
  be invalid. In a warm wake the first transformed symbol is W+2 (W+1 is the acquisition unit's
  warm check), so W+2 leaves during the drain of W+5. With the schedule of ``architecture.rst``
  that drain starts about 0.24 symbol after the W+6 boundary and ends about 0.47 symbol after it in
  8K at GI 1/32 (0.17 and 0.36 in 2K at GI 1/4), and the equalizer adds 13 clocks. The first
  equalized carriers therefore leave by about W+6.5, inside the specification's 8 symbols.

  While the slots fill, a grid position whose class has a single pilot holds it:

  ============= =========================================== ========================
  output        classes held, by distance from the target   classes interpolated
  ============= =========================================== ========================
  first         +1, +2, +3 (the fourth class is at 0)       none
  second        +1, +2                                      the class at -1
  third         +1                                          those at -1 and -2
  fourth on     none                                        all
  ============= =========================================== ========================

  A held value has the noise of one pilot, where the interpolation averages two with a noise gain
  of 0.5 to 0.63, and it misses whatever the channel did over the distance. On a static channel
  the first output's estimate is therefore about 1.7 dB noisier than the interpolated one, and the
  difference is gone by the fourth output. On a moving channel the held pilot three symbols away
  dominates, as the results below show for Doppler of up to 0.01 cycles per symbol per path.

  Three symbols is exactly what the start needs, and a steady stream never holds at all because
  the two slots always give a pair around the target. A missing symbol (an FFT overrun) leaves its
  class with its nearest pilots four symbols on either side, and the outputs around it hold a pilot
  at most three symbols away too. A pilot further away is not trusted, so after a gap of four
  symbols or more some grid positions have no estimate, and the equalizer sends their carriers with
  zero I/Q and CSI. Note that a pilot that takes its slot evicts the one there, so after a gap the
  evicted pilot may be nearer the target than the one kept (case ``gaps`` below).

  Only a warm start sends the held outputs. After a cold start the loops are still pulling in, and
  a pilot held three symbols away was seen up to 39 degrees off in the top band
  (``t2k_cold_m20_m50_s5``), so the estimator sends no symbol until its time interpolation has
  pilots on both sides. A start is cold after every reset and every ``ce_invalidate`` (a lock loss,
  a failed warm path, a sleep entry, the sampling loop's pull-in and the window's placement). The
  power controller's warm start, the pulse in the first clock out of reset at a warm wake that also
  starts the tracking unit's warm path, makes it warm. The estimator sees it on
  ``pwr_ce_warm_start``. In a cold start the decision is taken for every symbol that would leave.
  At ``sym_load`` the pilot path marks each grid class clean when its estimate is an interpolated
  pair or a pilot of the target symbol itself, taking the bypassed pilot for the class of the
  current symbol (the delayed symbol's class plus the count difference) and both stored slots for
  the others, and the symbol is sent only when all four classes are clean. The first symbol sent
  ends the cold start, so a later missing symbol holds as above. A symbol that is not sent is
  drained, stored and loaded into the IFFT-load port like any other, and only its output is
  dropped. It is not counted, like the symbols dropped during the pull-in.

  ============= ===================== ======================
  output        after a warm start    after a cold start
  ============= ===================== ======================
  first         sent, three held      not sent
  second        sent, two held        not sent
  third         sent, one held        not sent
  fourth on     sent                  sent (the first sent)
  ============= ===================== ======================

  After a cold start the first symbol sent is therefore the fourth that came in, during the drain
  of the seventh, three symbols later than after a warm start.

Held pilots and the loops
  A held pilot also carries the common phase and the timing of its own symbol. While the carrier
  loop settles after a cold start, the common phase still moves by the loop's residual every
  symbol (0.035 carrier spacing, or 14 degrees a symbol at GI 1/8, when the first 8K symbol leaves
  in ``t8k_cold_target``), and a pilot held three symbols away would be 41 degrees off. While the
  sampling loop pulls in, the timing drifts as well, which turns each bin by a phase that grows
  linearly from the band centre. In ``t8k_cold_p20_p50_s0`` the seed of the sampling loop read 35%
  low, and the first output, holding pilots one to three symbols away, had a phase error of -18 to
  +13 degrees across the band. An interpolated pair needs no phase correction because a steady
  phase ramp interpolates to the target's own phase. A cold start sends none of these outputs (see
  "Start and warm wake"), so the turn below serves the warm start and the outputs around a missing
  symbol.

  We therefore turn every held pilot back by its distance from the target times the loops' last
  common phase step and phase slope. The tracking unit sends both with a pulse on
  ``track_ce_phase_valid`` for every symbol whose continual-pilot sum is not low:
  ``track_ce_phase_step`` is the common phase the symbol gained over the one before and
  ``track_ce_phase_slope`` the phase difference between the centres of the upper and the lower half
  of the band, about K/2 bins apart, both in turns. The slope is applied in four bands of bins,
  split at 0 and at ``+-(N/4 - N/32 - N/64)`` (about K/4). Band ``j`` takes the phase at its
  centre, ``step + w_j slope`` with ``w_j`` = -3/4, -1/4, 1/4 and 3/4, so at most 1/8 of the slope
  across the band is left per symbol of distance. ``msh_ce_held_gain`` keeps the gains
  ``e^{-j 2 pi d (step + w_j slope)} / p`` for d = 1, 2 and 3 and the four bands (one
  ``msh_sincos`` issued 12 times, refreshed within 17 clocks of the pulse). At ``sym_load`` it
  copies them and the held distance of every grid class, and each grid carrier takes the gain of
  its class's held source in its own band, the conjugate for a source before the target, or
  ``1/p`` when nothing is held. The gain replaces the reciprocal of the boost in the last
  multiply, so an estimate that holds nothing is exactly as before. Until the first step after a
  reset every class uses ``1/p``. A change of ``cfg.pilot_boost`` reaches the held gains at the
  next step and the others at the next ``sym_load``.

  A symbol loaded while the gains are refilled goes on copying them in every clock up to the clock
  after the last write, so it takes every gain of the step before its load, as a later symbol does.
  The gains are refilled band by band from the lowest bins. The first band's reach the copy 10
  clocks after the pulse (three issues, the five stages of ``msh_sincos``, the gain register and the
  copy), while the symbol's first grid carrier takes its gain 12 clocks after the load (the carrier
  register, two pilot-path stages and the rotator's nine), and the other bands come hundreds of
  carriers later. A step in the same clock as the load counts from the next load. A new step ends
  the copying, so no gain of a later step reaches the symbol, but a symbol loaded between two steps
  less than 17 clocks apart would then keep earlier values for the gains that the first refill had
  not written. At the top level that takes three events inside 17 clocks, which do not meet there
  (reasoning, not a test): the tracking unit's steps come a symbol apart, and an own step comes
  about 35 clocks after a tail, thousands of clocks before the next load. The bound checker's
  ``a_held_gain_refilled`` holds every carrier with a held source to the gain refilled for the last
  step before its symbol's load, or to ``1/p`` when no step came before it. ``refill_window`` in
  ``make test-chan-est`` loads a symbol 2, 7, 12 and 17 clocks after the first step after a reset.

  The slope is measured from power sums, so on a frequency-selective channel it reads what the
  halves' power centres see, which was 0.6 of the true slope in ``t8k_cold_p20_p50_s0``. The turn
  then removes most of the error but not all.

Own phase step while the ring fills
  The tracking unit's first step can come too late. After a warm wake the loops start measuring
  with W+4, so the first step pulse follows the walk of W+5, just after the drain of W+5 has
  loaded its gains for the first output W+2. The warm check leaves the carrier up to about 0.01
  carrier spacing off (3.9 degrees a symbol in ``t2k_warm_m01_m2``), and W+2's pilots held 2 and
  3 symbols away were then 8 and 12 degrees off, which cost 3.5 dB on that symbol. We therefore
  measure the step ourselves while the ring fills. In a drain that has no delayed symbol, the
  ring's read port is idle, so it reads the previous symbol's carrier of the same index instead
  (the side read), when the previous slot holds the symbol whose count is one lower. The rotator
  brings that carrier to the current window, and ``msh_ce_phase_meas`` sums
  ``Y(l) Y*(l-1)`` over the carriers flagged continual in the current symbol. At the end of the
  tail the angle of the sum (``msh_cordic_vec``, after the sum is scaled to 16 bits by its
  leading one) is the step in turns per symbol, the quantity the carrier loop measures. By the
  stages of its pipeline (scaling, the CORDIC and the gains' refresh) it reaches the held gains
  about 35 clocks after the tail ends. A step measured in one drain is therefore in force from the
  next load when that symbol starts 110 clocks or more after the previous one's end, as at the
  top level, where the transform puts thousands of clocks between them, and from the load after
  it otherwise.

  The own step is used only until the tracking unit has sent a step after the reset, and every
  tracking step replaces it. After a warm wake the second and third symbols in (W+3 and W+4)
  give own steps, and both come before the drain of W+5, so W+2 leaves with its held pilots
  turned back. The NCO word is not changed between W+2 and W+5, because the loop does not steer
  before it measures W+5, so the step is the same over all the symbols held. After a cold start
  only the outputs around a missing symbol hold pilots, and the tracking unit's steps are in force
  by then.
  Until the first step of either kind every class uses ``1/p``. The own step carries no slope, so
  the bands all take the common step until the tracking unit's first pulse.

Sampling loop pull-in
  While the sampling loop pulls in after a cold start with a large clock offset, the tracking
  unit drops the ring and the pilot store through ``ce_invalidate`` at each large early correction
  and again after the last symbol sampled at the old rate (``tracking.rst``, Sampling loop
  pull-in). At 50 ppm A+2 to A+4 are dropped and the estimator starts again from A+5 as after a
  reset. That start is cold, so A+5 to A+7 are not sent either, and the first output is A+8 during
  the drain of A+11. The dropped symbols are not counted. Downstream sees their count tags missing
  ahead of the first symbol sent.

Search walks (``seq_all_search``) are ignored. ``ce_invalidate`` drops the ring, the pilot table
and a symbol in progress, and ends an open output symbol with ``ce_eq_sym_end``. A symbol in
progress whose IFFT load has begun (a ``ce_fft_we`` given and no ``ce_fft_done`` yet) never gets its
``ce_fft_done``, so ``ce_fft_cancel`` pulses in the clock after the invalidate and the FFT releases
the banks it keeps for that load. An invalidate before the first load write, or once the done has
been given, sends no cancel. For example the pull-in's second invalidate at the end of a drain
falls in the flush or the tail, after every load write of the symbol and before its done, and
is followed by a cancel. ``ce_pwr_busy`` is high while the ring holds a symbol, a symbol is in
progress or the cancel is high, so the estimator's clock runs on to lower the cancel. The number of carriers must not change between two invalidates.

Equalizer
---------

The datapath forms ``Y H*`` and ``|H|^2``, normalizes ``|H|^2`` by its leading one to a mantissa
``m`` in [1, 2), takes a seed for ``1/m`` from a 64-entry table on the six bits after the leading
one and refines it with ``r1 = r0 (2 - m r0)``. The output is

* ``re, im = round(Z * 2^11)`` saturated to 16 bits, with ``Z = Y H* / |H|^2``, so a pilot of boost
  ``b`` gives ``+-b * 2^11``;
* ``csi = min(255, (|H|^2 * cfg.csi_scale) >> (2 CE_W - 8))``, so the CSI is ``cfg.csi_scale``
  times ``|H|^2`` relative to a channel of the carrier format's unit magnitude ``2^(CE_W-4)``
  (the shift is 16 in the default build, as in ``interface.rst``).

A carrier whose estimate is not valid, or whose ``|H|^2`` is zero, is sent with zero I/Q and CSI.
Symbol start and end markers travel in the same pipeline as the carriers. Every product wider than
about 28 bits is taken as partial products and summed a clock later, and the rounding shift is
done in two clocks (the shift with the saturation test, then the half-up add), so the datapath is
14 clocks long, 7 of them in the reciprocal.

The output FIFO is an ``msh_ram_sp`` of 64 beats (``msh_axis_data_t``, ``msh_axis_user_t`` and
``tlast``), followed by a four-beat flop queue whose head is the presented beat, so ``tdata`` only
changes after a handshake. Writes take the RAM port first, so during a drain reads have only every
other clock. The queue is deep enough that a sink with random stalls at 70% ready (the top-level
tests' pace) seldom costs one of those read slots, while a two-beat queue fills the FIFO within one
2K symbol. While a symbol is open one FIFO entry is kept free. A carrier that would take it is
replaced by a closing beat whose ``tdata`` holds only ``truncated`` (index and ``tag_valid`` are
zero too), with ``tlast`` and the symbol's tags in ``tuser``. The rest of the symbol is dropped
and ``eq_reg_truncate`` pulses. A symbol that finds the FIFO full at its first carrier is dropped
whole and also pulses ``eq_reg_truncate``. A symbol that ends without a last carrier is closed the
same way. ``tuser`` carries the symbol index in frame, the frame and the count of the delayed
symbol, and ``tag_valid`` its ``frame_known``.

The output stage runs on ``out_rst_n`` alone. When ``soft_reset`` rises, or ``pwr_eq_flush``
pulses, it cuts the stream. The RAM is emptied, the presented beat stays until its handshake, an
open symbol (last beat sent without ``tlast``) is closed with a truncated closing beat, and
``tvalid`` then stays low until the closing beat is taken and ``soft_reset`` has fallen. The
framer keeps writing on the core clock, so the output stage tells it of the cut and of each write
it refuses while cutting. The framer then drops the rest of its open symbol up to the next start
marker. Without this the tail of a flushed symbol that was still in the datapath would follow its
closing beat once the stream runs again, and a symbol that began during a long cut would be sent
from its middle. A refused write outside the cut clock can only be the first of a symbol that
began during the cut, so that symbol is dropped whole and counted. The closing beat of a cut also
pulses ``eq_reg_truncate``. When it falls in a clock where the framer pulses too, it is held in a
flop and sent in the next free clock. During ``out_rst_n`` ``tvalid`` is low.

The RAM's read data goes into the queue through the queue's entry select, without a register of
its own, although the RAM wrapper asks for one. The FIFO (64 beats of 89 bits) is above the
flop-array limit, so that path starts at a macro output. A register there would add a clock to
every read, so the queue would need a fifth entry to keep its slack at the drain's one-in-two read
slots, and the first beat would leave a clock later (the latency below). We keep the direct path
for that reason.

Latencies
---------

================================================= ========= =======================================
path                                              clocks    measured by
================================================= ========= =======================================
input carrier ``j+14`` to output carrier ``j``    22        ``make test-chan-est`` (tb_chan_est)
grid carrier in to its ``ce_fft_we``              17        ``make test-chan-est`` (tb_chan_est)
``ce_eq_valid`` to ``m_axis_tvalid``, FIFO empty  18        ``make test-chan-est`` (tb_equalizer)
================================================= ========= =======================================

Bounds and results
------------------

Every figure below was measured by ``make test-chan-est``. The estimator cases are 2K streams
(two 8K) through multipath channels of our own with slow Doppler, window moves of +3, -5, +1, -1,
+7, -2 samples (three moves in successive symbols, so the ring holds three windows) and of -4, +2,
+6, -3, +1, against a floating-point model of this page's rules fed the same quantized carriers.
The valid flag of every carrier in the linear and hold modes is also checked against the hold rule
computed on its own from the symbols the testbench saw the estimator accept.

============================================ =============== ========== ===========================
quantity                                     bound           measured   case
============================================ =============== ========== ===========================
first output after a warm start, valid       first symbol    as bound   ``wake_static``,
                                             in, 3 drains               ``wake_rural``,
                                             later                      ``wake_urban_8k``,
                                                                        ``cold_warm``
first output after a cold start, valid and   fourth symbol   as bound   ``cold_warm`` (from reset
holding no pilot                             in, 3 drains               and after an invalidate)
                                             later
MER of the first 8 outputs after an          0.5 dB below    0.10 dB    ``wake_static``
invalidate, held estimates included,         the reference   below      (static, 25 dB)
against the reference receiver's two-sided
time interpolation (``dv/model``)
the same with a common phase step of 2,600   0.5 dB below    0.87 dB    ``wake_phase_ramp``
(14.3 degrees) a symbol, sent to the         the reference   above      (static, 25 dB)
estimator before every symbol
the same ramp with no step sent, so the      0.5 dB below    0.86 dB    ``wake_own_step``
estimator's own step turns the held pilots   the reference   above      (static, 25 dB)
the sent ramp with a phase slope of 2,662    0.5 dB below    0.77 dB    ``wake_slope_ramp``
(a timing drift of 0.1 sample a symbol)      the reference   above      (static, 25 dB)
MER at every first-path position against     0.5 dB below    0.02 dB    ``window_positions``,
the model at the same position               the model       below      ``window_positions_fixed``
                                                                        (urban, 25 dB)
MER at every first-path position, with the   0.5 dB below    0.13 dB    ``window_positions``
target window at the reference margin,       the model       below      linear at 155 and 311
against the model with the first path at                                samples
8 samples
data carriers of an MER comparison at the    the count of    0 of       ``window_positions``;
equalized output limit in the design alone   the interface   20,992;    ``window_positions_fixed``
                                             (Saturated      96, model  (311 samples, Wiener)
                                             carriers)       alone 85
valid flag of every carrier against the      exact           exact      every linear-mode symbol;
hold rule                                                               ``gaps`` has 4,261 carriers
                                                                        without an estimate
delayed carrier against the model            2 LSB           0.72 LSB   all estimator cases
estimate against the model                   3 LSB           1.74 LSB   ``three_path``
estimate against the model in a fade, model  3 LSB           1.33 LSB   ``null`` (209 estimates)
estimate below ``2^(CE_W-9)`` (8 LSB)
Wiener estimate against the model            3 LSB           1.63 LSB   ``wiener_urban``
Wiener estimate against the model, band      3 LSB           1.28 LSB   ``wiener_urban``
edges (9 carriers each side)
Wiener estimate MSE against the true         model + 0.1 dB  +0.02 dB   ``wiener_rural``
channel
estimate with the target window turn         3 LSB           1.84 LSB   ``target_window``
against the model
mean estimate error against the model over   0.04 LSB        0.008 LSB  ``window_positions``
symbols with a turn, each error turned by                               linear at 311 samples
``e^{+j k phi}`` into the frame of the sum                              (at least 5,000 carriers)
linear estimate MSE against the true         below the same  -30.3 dB,  ``target_window``
channel with the target window turn          case without    -26.2 dB
                                                             without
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
equalized I/Q in a fade, ``|H|`` at most     1 + ``|Z|``/4   2.00 LSB   ``null`` (equalizer, 468
8.5 LSB                                      LSB, exact                 of 4,096 parts saturated)
                                             when saturated
CSI                                          exact           exact      all equalizer cases
============================================ =============== ========== ===========================

The Wiener cases run the same model with the frequency interpolation of this page in floating
point, from the same quantized map words as the design. Their maps are designed by the model as
real Wiener filters (``Re(R_pp)^-1 Re(r_hp)``) for an exponential delay profile with the given
RMS spread, or a uniform profile over the given span, and the given SNR.

=================== ============ ======= ============================== ======== ======== =========
case                channel      SNR     map in force                   design   model    model
                                                                        MSE      MSE      linear
=================== ============ ======= ============================== ======== ======== =========
``wiener_rural``    rural, 2K    20 dB   exponential, 8 samples, 20 dB  -30.64   -30.66   -26.03
``wiener_urban``    urban, 2K    15 dB   uniform, 64 samples, 15 dB     -24.54   -24.55   -21.15
``wiener_urban_8k`` urban, 8K    25 dB   uniform, 64 samples, 25 dB     -35.68   -35.75   -30.26
=================== ============ ======= ============================== ======== ======== =========

MSE is the estimate error power against the true channel relative to the channel power, in dB,
over every valid estimate of the symbols drained with the matched map (from the mode change at
symbol 8 in ``wiener_rural`` and from the bank swap at symbol 10 in ``wiener_urban``). The Wiener
map gains 4.6, 3.4 and 5.4 dB over linear interpolation in these cases. ``wiener_rural`` runs
linear for eight symbols and then changes ``cfg.freq_interp`` between symbols. ``wiener_urban``
starts with a mismatched map (exponential, 1 sample, 30 dB) and swaps banks between two symbols.
``wiener_sets`` fills all 16 sets, spares included, with random coefficients from -0.25 to 0.25,
swaps to another random bank, then changes to linear and to hold, so any set, tap or mirror
mistake shows as a large error. ``wiener_long`` uses 1,707 carriers, which puts two carriers above
the top grid position. The new settings are written while the previous symbol is still in its
flush and tail, which checks that a drain never sees them.

``target_window`` puts the urban paths (0 to 46 samples) 55 to 65 samples into the window at
25 dB, with the moves of ``three_path``. Fine timing's target is given 8 samples before the first
path for the first nine symbols, then withdrawn for six, then given again, with three symbols in
the hold mode. The turn brings the linear estimate 4.1 dB closer to the true channel.

The wake cases stream 22 symbols (20 in 8K) at 25 dB from reset and invalidate the estimator
between the eighth and the ninth, with a window move among the first outputs, and give the warm
start after the reset and after the invalidate. ``cold_warm`` streams 42 symbols on the rural
channel and starts cold from reset, warm after an invalidate, cold after the next invalidate and
warm after a reset in mid-symbol. Every other estimator case starts cold. The table gives the
estimate error against the true channel, relative to the channel power, of the first four outputs
after the invalidate, against the reference receiver's two-sided interpolation of the same
carriers, and the MER of the first eight outputs. Zero-forcing MER is set by the deepest fades, so
it is well below the SNR and varies from symbol to symbol. An MER comparison leaves out every data
carrier whose equalized I or Q, ``round(Z * 2^11)`` in 16 bits as the equalizer forms it, is at
the limit in the design or in the reference. In ``wake_urban_8k`` two of the reference's carriers
are left out, where one of its estimates is near zero. Only ``wake_static`` is held to the bound.
These three cases send no step from the tracking unit, so their held pilots are turned back by the
estimator's own step, which the model computes by the same rule from the same carriers.

================= ============== ======= ======= ======= ======= ========= =====================
case              channel        first   second  third   fourth  reference MER design/reference
================= ============== ======= ======= ======= ======= ========= =====================
``wake_static``   static, 2K     -28.1   -29.0   -29.8   -30.4   -30.5     14.45 / 14.55 dB
``wake_rural``    rural, 2K      -24.6   -27.3   -29.5   -30.4   -30.8     16.30 / 16.68 dB
``wake_urban_8k`` urban, 8K      -21.1   -24.7   -28.5   -30.4   -30.5     12.20 / 13.32 dB
================= ============== ======= ======= ======= ======= ========= =====================

``window_positions`` runs the documents' typical urban profile, static, in 2K at GI 1/4 as in
``t2k_sleep_agc``, at 25 dB, with every path delayed so that the first path lies 8, 59, 155, 311 or
458 samples into the window. The last path comes 46 samples after the first, so the window is free
of ISI up to 466 samples. The reference receiver places its window 8 samples before the first
path, and ``t2k_sleep_agc`` sampled with the first path 59 samples in before fine timing's
placement. The window word stays at 0, and the testbench drives fine timing's target window from
the first symbol on as the placement would set it, at the position less the reference margin of
8 samples. The estimator therefore turns its interpolation by 0, 51, 147, 303 and 450 samples.
Each position runs once with linear interpolation and once with the Wiener map of
``wiener_urban_8k`` (uniform over 64 samples, 25 dB). Every run is checked against the model fed
the same carriers, with the bounds of the table above, and its MER must also lie within 0.5 dB of
the model's MER with the first path at 8 samples (19.38 dB linear, 19.83 dB Wiener).
``window_positions_fixed`` runs the same streams with no target window, which measures the
untuned interpolation, and is held only to the model at the same position. The MER is pooled over
the 14 outputs of a run, since the start from reset is cold and sends the fourth symbol first.

===== ====== ========= ========= ========= ======= ========= ========= ========= =======
first        ``window_positions`` (target window)  ``window_positions_fixed`` (none)
----- ------ ------------------------------------- -------------------------------------
path  interp design    model     estimate  result  design    model     estimate  result
             MER       MER       error             MER       MER       error
===== ====== ========= ========= ========= ======= ========= ========= ========= =======
8     linear 19.38 dB  19.38 dB  1.59 LSB  pass    19.38 dB  19.38 dB  1.59 LSB  pass
59    linear 19.26 dB  19.27 dB  1.58 LSB  pass    18.31 dB  18.32 dB  1.59 LSB  pass
155   linear 19.25 dB  19.26 dB  1.63 LSB  pass    10.03 dB  10.04 dB  1.59 LSB  pass
311   linear 19.25 dB  19.25 dB  1.47 LSB  pass    -6.14 dB  -6.13 dB  1.55 LSB  pass
458   linear 19.29 dB  19.29 dB  1.55 LSB  pass    -5.64 dB  -5.65 dB  1.50 LSB  pass
8     Wiener 19.83 dB  19.83 dB  1.48 LSB  pass    19.83 dB  19.83 dB  1.48 LSB  pass
59    Wiener 19.78 dB  19.78 dB  1.85 LSB  pass    16.84 dB  16.86 dB  1.52 LSB  pass
155   Wiener 19.72 dB  19.72 dB  1.63 LSB  pass    -16.93 dB -16.94 dB 1.52 LSB  pass
311   Wiener 19.78 dB  19.78 dB  1.53 LSB  pass    -19.39 dB -19.39 dB 1.55 LSB  pass
458   Wiener 19.78 dB  19.78 dB  1.62 LSB  pass    -15.77 dB -15.77 dB 1.50 LSB  pass
===== ====== ========= ========= ========= ======= ========= ========= ========= =======

With the target window the design keeps its MER at every position, within 0.13 dB of the first
path at 8 samples in both modes, because the turn takes the delay out of the grid values before
they are weighted. It follows the model within 0.01 dB and 1.85 LSB, and no carrier reaches the
output limit.

Without the target window the design follows the model at every position, and both lose MER as
the first path moves in. The frequency interpolation then weights the grid values with real
coefficients and takes no delay out first, and a delay of ``d`` samples turns the channel by
``2 pi 3 d / N`` from one grid position to the next. In linear mode the estimate error against the
true channel reads -30.2, -26.3, -14.0, -3.7 and +0.9 dB at the five positions. The Wiener map
is the best real filter for its profile mirrored about zero delay, so it is matched to delays of
up to 64 samples. It loses 3.0 dB at 59 samples, and from 155 on its estimates have about as much
error as the channel has power (-1.2, -0.9 and +0.2 dB). There the design and the model both put
1,065, 1,406 and 71 of 20,992 data carriers at the output limit, and the design alone reaches it
on 40, 96 and 11 (the model alone on 47, 85 and 5), from estimates of 1.4 to 27 LSB that differ
by rounding. That is more than one in 5,000, but within the model's own count plus three standard
deviations (75.0, 125.4 and 17.0), so ``window_positions_fixed`` passes. At the top level the target window is
valid from fine timing's first placement or complete-grid decision after a start
(``fine_timing.rst``), so the untuned interpolation is used only before that decision.

``gaps`` leaves out four symbols twice in a row, so that one symbol has no neighbour within three
symbols on either side and three of its classes have no pilot.

``null`` has two equal static paths 9 samples apart at 25 dB, so its channel fades to within a few
LSB of zero about every 228 carriers. Zero forcing is most sensitive at such a carrier, because
its equalized value scales any error of the estimate by ``|Y| / |H|^2``. The estimates there stay
as close to the model as elsewhere.

Every estimator case also checks the IFFT-load cancel against the log of its load writes and
dones: each restart that follows a load write with no done after it must be followed by exactly one
``ce_fft_cancel``, in the next clock, and every other restart by none. ``load_cancel`` restarts the
estimator in the clock after a symbol's end (load written, done not given), in the clock after a
start (nothing written), in mid-symbol and while idle, and expects two cancels.

The equalizer cases are ``flow`` (no truncation allowed), ``backpressure`` (sustained and random
``tready``, 10 symbols truncated and 3 dropped whole, every one framed and each counted once),
``soft_reset`` (soft reset with ``tvalid`` high and ``tready`` low, then a new symbol in the first
clock after it), ``hard_reset`` (reset in mid-stream, then a new symbol in the first clock after
it), ``flush``, ``cut`` and ``null`` (eight symbols in a deep fade, ``|H|`` at most 8.5 LSB against
40 LSB of noise in each part of ``Y``, so the quotients are large and some saturate). Three cases
cut the stream in awkward places. ``flush_tail`` flushes in the clock after a symbol's last carrier
went in, with its tail still in the datapath, and expects the presented beat, one closing beat, one
truncation and the next symbol whole. ``soft_release`` ends a soft reset while the presented beat
still waits, so the next symbol comes in during the cut and must be dropped whole and counted.
``busy_hold`` holds a soft reset on an empty output and expects ``eq_pwr_busy`` low. ``random``
runs 62 symbols of 1 to 159 carriers on a fixed seed with flushes, soft resets, hardware resets
and ``tready`` changes at random carriers, checks the framing, the data and the truncation count of
every symbol, and expects the last two symbols whole. The same case passed on 60 other seeds
(``EQ_RANDOM_SEED`` 100 to 159, run by hand). The estimator's
``urban`` case invalidates in mid-symbol and resets in mid-symbol with the next symbol in the first
clock after the reset, and ``rural`` starts with two search walks and invalidates between symbols.
The AXI4-Stream, FIFO and estimator assertions of the bound checkers run in every case.
The testbench's shadow of every ring access runs in every simulation case.

Proofs
------

Two proofs run in ``make formal`` with SymbiYosys. ``make formal-chan-est`` proves the ring
property (no ring address is written before the symbol stored there has been read) by k-induction
of depth 8 at the smallest build (32-point transform, 27 carriers, 81 ring entries). ``make
formal-bmc`` also checks it to depth 36 outside CI. With 14 carriers of look-ahead the first ring
write comes 29 clocks after reset, so that bounded check reaches a few ring writes, and the
induction proof is what covers the ring.

``make formal-equalizer`` proves the output framing of the default build by PDR, without a depth
limit, on the framer and the output stage (``msh_eq_framer`` and ``msh_eq_output``) with their
64-entry FIFO. The carrier stream, the tags, ``tready``, the flush and both resets are free. The
core reset falls only together with the soft reset or the hardware reset, or after a flush has
drained the output, as in the receiver. The FIFO's SRAM is replaced by a memory whose read data is
free on every clock, so the framing holds whatever the beats contain. The "write stream" below is
the sequence of beats that the FIFO accepts. It is open from a beat without ``tlast`` to the next
beat with it, or until a cut (a soft reset or flush) empties the FIFO. A cut closes the open symbol
at the output, and ``a_cut_rest_dropped`` makes sure that nothing of it is written afterwards.

=================== ===========================================================================
property            statement
=================== ===========================================================================
a_open_room         while the write stream is open, at least one FIFO entry is free
a_reserve_kept      a beat without ``tlast`` is never written into the last free entry
a_symbol_closed     while the write stream is open, every beat written carries the open
                    symbol's count, so no symbol is followed by another without ``tlast``
a_cut_rest_dropped  from a cut, or a write refused by the output stage, to the next start
                    marker no beat is written
a_truncate_kept     the output's closing-beat event never meets one still held from before
a_truncate_counted  every truncation event of the framer and the output stage leaves on
                    ``eq_reg_truncate`` exactly once
a_hold_closed       the output stage holds ``tvalid`` low only after the last beat sent had
                    ``tlast``
=================== ===========================================================================

The same seven properties are concurrent assertions in ``msh_equalizer_chk``, so they run in every
equalizer and top-level simulation. The checker also asserts the framing of the output stream
itself, which the proof cannot see because its read data is free: a symbol's first beat is carrier
0 unless it is a closing beat, its carriers ascend by one under one count tag, and a closing beat
never follows the ``tlast`` of its own symbol. An earlier harness let the write stream forget the
open symbol at a cut and had no ``a_cut_rest_dropped``, so it proved the framing while the tail
of a flushed symbol could still follow its closing beat. On that RTL the present harness fails
``a_cut_rest_dropped`` at step 6, and ``flush_tail`` and ``soft_release`` stop on it in
simulation, or on ``a_symbol_first_carrier`` with it removed.

The eleven equalizer cases pass with every one of these assertions in Verilator (``make
test-chan-est``), and so do ``t2k_backpressure``, ``t2k_soft_reset``, ``t2k_soft_reset_stalled``,
``t2k_sleep``, ``t2k_sleep_stall`` and ``t2k_hw_reset`` in ``test-top``. The four earlier
properties also passed the first six cases in the simulator, which has not been run on the new
ones. The proof fails, with the assertion named here, on a copy of the RTL with any one of these
planted faults: the framer's room test taking the reserved entry (``a_reserve_kept``), the framer
ignoring the write it issued in the clock before (``a_reserve_kept``), an open symbol left unclosed
at the next start marker (``a_symbol_closed``), the output stage holding without its closing beat
(``a_hold_closed``), the framer ignoring the cut or the refused writes (``a_cut_rest_dropped``),
and the held closing-beat event never sent (``a_truncate_counted``). No simulation case reaches a
closing beat in the same clock as a framer event, so the held event is covered by the proof alone.

In ``wake_phase_ramp`` every symbol turns by 2,600/65,536 of a turn more than the one before. Its
first output after the invalidate holds pilots one, two and three symbols away and reaches 10.37 dB
against the reference's 9.77 dB. ``wake_own_step`` sends the same stimulus without the step
pulses, as after a warm wake, and the estimator's own step gives 10.29 dB for that output. In a
copy without the own step, run outside the suite on an earlier build, the first output reached
5.83 dB, and the case failed its estimate, load and MER bounds.

``wake_slope_ramp`` adds a timing drift, so the phase difference between bins K/4 and -K/4 grows
by 2,662/65,536 of a turn every symbol, and the slope goes with every step. Its first output
reaches 13.14 dB against the reference's 9.13 dB (whose two-sided interpolation loses magnitude on
the drift), with an estimate error of -21.8 dB against the true channel. The same stimulus with
the slope sent as zero, which is the estimator without the slope turn, gave 9.21 dB and -12.6 dB
for that output and failed the estimate and load bounds, in a run outside the suite on an earlier
build.

``make test-chan-est-widths`` runs ``static_moves``, ``null``, ``urban``, ``wiener_urban``,
``wiener_sets`` and the equalizer cases again at ``CE_W`` of 10 and 14. It was not run on the
release RTL. On the first build of the Wiener datapath the same bounds held there (phase
0.031 rad at 10 bits and 0.012 rad at 14, Wiener MSE 0.09 dB above the model at 10 bits and equal
at 14, and in ``null`` 255 estimates below 2 LSB within 1.24 LSB of the model at 10 bits and 267
below 32 LSB within 1.31 LSB at 14). On the same build both units were synthesized alone at the
slow corner, outside the make targets, and met 64 MHz by the synthesis estimate (1.24 ns to spare
for the estimator with the Wiener datapath, 73,638 cells of which 8,395 are registers in the
default build, and 0 for the equalizer, which trades spare time for area).

Two-branch build
----------------

In the two-branch build (``MSH_ANTENNAS=2``) each branch has a whole channel estimator of its own,
and the equalizer combines the branches by maximum ratio. Both units are built this way and pass
their unit tests in both builds. The two-branch top wires one estimator instance per branch,
each on its own clock gate, and its top-level results are in the Coverage plan (Two-branch
build). Neither unit has been synthesized with the two-branch datapath.

=================== ============================================== =================================
unit                per branch                                     shared
=================== ============================================== =================================
channel estimator   one instance: pilot store and source table,    configuration, Wiener map and its
                    data delay ring, held gains, own phase step,   sweep, target window, moves and
                    frequency interpolation, weighted estimate,    tags, the phase step and slope of
                    IFFT-load data                                 the tracking unit
equalizer           products ``Y_a G_a*`` and ``G_a H_a*``         sums, reciprocal, CSI, framer,
                                                                   FIFO, AXI4-Stream
=================== ============================================== =================================

Channel estimator instances
  The top has a generate loop of ``ANTENNAS`` instances of ``msh_chan_est``, and each knows its
  branch from the parameter ``BRANCH``. Both take the one carrier stream, each with its own
  branch's value and valid bit (``seq_all_branch_valid``), so they run in lockstep and their
  outputs and IFFT-load writes come in the same clocks. Each one follows this chapter as it
  stands, with its own start, its own send decision and its own ``valid_estimate`` per carrier.
  A symbol whose valid bit is low for the branch is ignored by that branch's instance, as a
  search walk is. On top of the shared restarts (reset and ``ce_invalidate``), an instance takes
  its own ``track_ce_drop``, which the tracking unit pulses when the branch is enabled, when it
  leaves and after a failed warm check. A drop does exactly what an invalidate does to that
  instance alone: it empties the ring, the pilot store and the source table, ends an open output
  symbol with ``ce_eq_sym_end`` and makes the next start a cold one, so after an enable the
  instance starts cold with the first symbol it captures. At a warm wake the instances of the
  branches that passed the warm check start warm, and every other instance starts cold. The
  Wiener map keeps its one read port, and the instances sweep it in lockstep, so the top drives
  the address of any instance that runs and gives the data to both. Each ring slot's tag carries
  the symbol's two weights with its other tags. In the 8K build each branch has its own data
  delay of 3 x 6,912 words and pilot store of 2 x 2,304 words of ``2 CE_W`` bits.

  Until the top is wired for two branches it connects the one-branch build's single instance
  with its valid bit high and its drop low, and takes the shared strobes (Wiener address,
  IFFT-load write, address, done and window) from branch 0's instance.

Weighted estimate
  We weight a branch before the equalizer, in the multiply that the estimate already passes
  through. Each instance turns its estimate sum twice, once with the sine and cosine of ``-k phi``
  as in release 1.0, which gives ``H_a``, and once with both scaled by the weight ``w_a`` of the
  delayed symbol's tag (``ce_eq_tag.weight[BRANCH]``), which gives ``G_a``. The scaled pair is
  ``floor((w_a c + 2^14) / 2^15)`` for ``c`` the sine and the cosine. ``G_a`` is rounded and
  saturated like ``H_a``, and ``G_a = H_a`` when ``w_a`` is one (32,768). The scaling is one more
  registered multiply on the sine and cosine, so the two-branch build accumulates the carrier phase
  one clock earlier, with the carrier's own strobe, and ``G_a`` leaves in the clock that ``H_a``
  does. ``ce_eq_data`` carries both, ``G_a`` in its field ``weighted``. The one-branch build has
  no second turn, and its ``weighted`` field is ``H``.

  Where the turn is not active (no target window, or ``tau = 0``), ``H_a`` is the rounded sum
  itself, and the pair ``(w_a, 0)`` multiplies that rounded estimate, so each part of ``G_a`` is
  ``floor((w_a h + 2^14) / 2^15)`` for ``h`` the same part of ``H_a``. Multiplying the sum with
  its fraction bits instead would round twice and miss ``G_a = H_a`` at a weight of one in about
  one carrier in 32. The scaled pair and ``(w_a, 0)`` are 18 bits wide, so that every code of the
  16-bit weight fits, although the weights never exceed one.

Combining
  Branch ``a``'s term of a carrier is valid when the weight ``w_a`` in the symbol's tag is above
  zero, the branch's instance sends the symbol, and its estimate of the carrier is valid. The
  equalizer forms over the valid terms

  * ``D = sum_a (G_a.re H_a.re + G_a.im H_a.im)``,
  * ``M = sum_a Y_a G_a*``, for the real and the imaginary part,

  and then takes ``Z = M / D`` and ``csi = min(255, (D * cfg.csi_scale) >> (2 CE_W - 8))`` by the
  release 1.0 rules of this chapter, with ``D`` in place of ``|H|^2`` and ``M`` in place of
  ``Y H*``. A term is ``w_a |H_a|^2`` and ``w_a Y_a H_a*`` to within the rounding of ``G_a``. No
  component of ``G_a`` has the sign opposite to the same component of ``H_a``, because the scaled
  coefficients are within a quarter of an estimate LSB of ``w_a`` times the unscaled ones, so ``D``
  is never negative, which the bound checker asserts. With one valid term of weight one,
  ``G_a = H_a`` and the release values come out bit for bit. A carrier with no valid term, or
  with ``D = 0``, is sent with zero I/Q and CSI. A symbol is sent when at least one branch's
  instance sends it and has a weight above zero in it. Otherwise it is dropped and not counted, as
  a symbol of a cold start is. The weights are relative to the least noisy branch, so the CSI is
  the combined channel power in units of that branch, which is the release meaning of the CSI
  when one branch is in service.

  ``ce_eq_data``, ``ce_eq_valid``, ``ce_eq_tag``, ``ce_eq_sym_start``, ``ce_eq_sym_end`` and
  ``ce_pwr_busy`` are arrays by branch. The tag is one of them because every instance tags the
  symbols of its own ring. The weight that admits branch ``a`` is ``w_a`` in branch ``a``'s own
  tag. A branch is in a symbol from its ``ce_eq_sym_start`` with a weight above zero to its own
  ``ce_eq_sym_end``, and the combined symbol starts with the first such branch and ends with the
  last. Its tags, index and flags come from the lowest branch in it, since they are the same on
  every branch. The bound checker asserts that branches opening a symbol in the same clock carry
  the same symbol count. The one-branch build reads no weight, because its one weight is one by
  definition, so it keeps release 1.0 whatever the tag's weight field holds.

  When a branch leaves at boundary ``n``, its instance drops its ring, so symbols ``n - 3`` to
  ``n - 1`` have no term of that branch and leave combined from the others with the weights of
  their tags. The join and leave rules (Interface chapter, Two-branch build) make sure the
  remaining branch's terms are valid in them.

Pipeline depth
  The equalizer's first stage forms ``Y_a G_a*`` and ``G_a H_a*`` for each branch, the products
  that release 1.0 forms with ``H`` in place of ``G``, and its second stage adds both branches'
  valid products in the release sums, four terms where release 1.0 has two. No stage is added, so
  the datapath stays 14 clocks long in both builds, the latency from ``ce_eq_valid`` to
  ``m_axis_tvalid`` stays at the 18 clocks of the Latencies table, and truncations, flushes and
  the drain land on the same beats in both builds and as in release 1.0. The estimator's latency
  is unchanged too. ``D`` and ``M`` are one bit wider than ``|H|^2`` and ``Y H*`` in the
  two-branch build (25 and 26 bits with ``CE_W = 12``), and the reciprocal takes the wider ``D``.
  Neither build has been synthesized with this datapath.

Tests of the two-branch build
  ``make test-chan-est`` also builds both testbenches with ``MSH_ANTENNAS=2`` and runs them in a
  folder of their own. The estimator testbench then drives branch 1's instance, with branch 0's
  weight in the tag set to another value, so a wrong branch index shows. Its cases reuse the
  one-branch streams and every check of them, and add the weighted estimate.

  ========================= ============================================ ===========================
  case                      checks                                       result
  ========================= ============================================ ===========================
  ``branch_weight``         ``target_window`` stream, ``w_1`` = 23,170   ``G`` within 1.55 LSB of
                            (0.707): ``G`` against ``w`` times the       ``w H`` of the model (bound
                            model's estimate, the unturned rule above    3.12) on 27,280 turned and
                            exactly, no part of ``G`` with the sign      10,230 unturned carriers,
                            opposite to ``H``, and the scaled sine and   both rules held everywhere;
                            cosine against ``floor((w c + 2^14) /        42,625 scaled pairs, all
                            2^15)`` from the unscaled pair beside them   exact
  ``branch_unit_weight``    the same stream at ``w_1`` = 32,768          ``G = H`` on every carrier
  ``branch_drop``           ``cold_warm`` with every invalidate given    as the one-branch case:
                            as the branch's drop                         cold and warm starts, MER
                                                                         loss 0.32 dB
  ``branch_walks``          ``rural`` with its search walks given as     as the one-branch case
                            symbols whose branch valid bit is low
  ``combine`` (equalizer)   9 symbols of two branches with different     7 symbols sent whole, 2
                            channels and weights: branch 1 at weight     dropped; ``D`` and ``M``
                            zero, each branch alone, no branch or a      of all 1,604 carriers bit
                            weight-zero branch alone (dropped), carriers for bit; CSI exact, ``Z``
                            with no valid term or ``D = 0``, both        within the release bound
                            branches at the format's limit
  every equalizer case      the one-branch stimulus with branch 0 alone, 22 runs, identical
  (11)                      then branch 1 alone, at weight one, against  streams and the same
                            the one-branch build's stream and latency    18-clock latency
  ========================= ============================================ ===========================

  The scaled pair is read inside the turn, since the output shows its rounding constant only as a
  bias of a few thousandths of an LSB. ``D`` and ``M`` are read where they enter the reciprocal
  and compared with the model's integer sums over the valid terms
  (``dv/unit/chan_est/eq_model.py``). A branch whose term must not count carries ``G = H`` in
  that case, so a wrong term changes the output. ``Z`` is checked against the
  exact quotient within the release bound (rounding and the reciprocal's relative error of
  ``2^-13``), not bit for bit, because this chapter gives the reciprocal's seed and refinement
  but not the rounding of every step. The comparison of the two builds is bit for bit. The
  one-branch unit logs of every estimator and equalizer case were also compared once, bit for
  bit, with those of the release RTL before this change, and were identical.

Port additions
--------------

``msh_chan_est`` also takes ``track_all_mode`` (``msh_mode_e``), the transform size that the rotators
need, ``track_ce_phase_valid`` (pulse) with ``track_ce_phase_step`` and
``track_ce_phase_slope`` (signed ``PHASE_W``, turns per symbol) from the tracking unit for the held
pilots, and ``ft_ce_target_valid`` (level) with ``ft_ce_target_pos`` (``WIN_POS_W``) from fine
timing for the target window turn. Both units take ``clk`` and ``rst_n``, and ``msh_equalizer``'s ``rst_n`` is the core reset.
For the two-branch build ``msh_chan_est`` also has the parameter ``BRANCH``, the inputs
``seq_all_branch_valid`` and ``track_ce_drop`` (one bit each, its own branch's) from the sequencer
and the tracking unit, which hold them high and low in the one-branch build, and the output
``ce_fft_tag``, the tag of the symbol it is processing, whose weights and roots scale the IFFT
load.
