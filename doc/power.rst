Power controller
================

The power controller (``msh_power_ctrl``) puts the receiver to sleep between DVB-H bursts and
wakes it with its loop, timing and mode state. It is always clocked. On a sleep request it lets
the symbols already in flight leave the equalizer, stops the symbol window, empties the FFT and the
channel estimator, drains the output FIFO and gates each clock gate group once every unit reports
idle. Through sleep only the wake timer, the symbol keeper and the retention registers hold an
enable. At the wake time, or on a wake request, it raises the group enables, hands the retained
state and the symbol position to the units and starts the warm path.

The controller is built from ``msh_power_ctrl.sv`` (sequencer, wake timer, tuner enable,
retention), ``msh_power_keeper.sv`` (symbol keeper) and ``msh_power_pkg.sv`` (states). The
checker ``chk/msh_power_ctrl_chk.sv`` is bound into it. How the receiver around it restores the
state and keeps the off-time quiet is described under In the receiver.

Sleep entry
-----------

A sleep request is the pulse ``reg_pwr_sleep`` in clock ``q``. It is taken only while the
controller is awake. The entry runs these steps.

1. Three more symbols. If ``track_pwr_locked`` is high at ``q``, the controller counts
   ``win_all_boundary`` pulses after ``q`` and raises ``pwr_win_stop`` in the clock after the
   second one. The window ends with the first boundary it gives while ``pwr_win_stop`` is high,
   which is the third, and that last window takes no move. The symbol that was being received at
   ``q`` and the two after it are in the FFT and the delay ring then, and every symbol completed
   before ``q`` leaves the equalizer during the drain of the third.
2. Empty. The controller waits until ``fft_pwr_busy`` and ``ft_pwr_busy`` are low, then another
   ``SETTLE_CLOCKS + 1`` clocks (65) so that the carriers of the delayed symbol leave the channel
   estimator.
3. Invalidate. ``pwr_ce_invalidate`` pulses for one clock (clock ``i``). The ring and pilot store
   hold only symbols later than the request, and each symbol completed after ``q`` (each
   ``win_all_boundary`` pulse after ``q``) is counted as discarded. For ``n`` such symbols
   ``pwr_reg_sleep_discard`` pulses in every clock from ``i+1`` to ``i+n``, so three times in a
   locked entry.
4. Drain. From ``i`` on the controller waits for ``eq_pwr_busy`` low, at most ``cfg.drain_timeout``
   clocks (see the drain timeout below). The drain is over in clock ``d``, the clock after the
   first clock from ``i`` on in which ``eq_pwr_busy`` is low, so ``d`` is ``i+1`` at the earliest.
5. Gate. The gate clock ``g`` is the first clock from ``d`` on, and no earlier than the last discard
   pulse (``i+n``), in which ``acq_pwr_busy``, ``fft_pwr_busy``, ``ce_pwr_busy``, ``eq_pwr_busy``
   and ``ft_pwr_busy`` are all low. In ``g`` ``pwr_all_retain`` takes ``all_pwr_retain``. From
   ``g+1`` every group enable is low and ``pwr_reg_asleep`` is high.

The gate waits for the last discard pulse because the event flop holds while asleep, and an event
still to come would be lost. So a locked entry is never gated before ``i+3``. For example, when the
output FIFO is already empty at the invalidate and the channel estimator lowers ``ce_pwr_busy`` in
``i+1``, every unit is idle from ``i+1`` but the gate is ``i+3``. Seen from the gate,
``ce_pwr_busy`` is last high in ``g-3``, the invalidate clock.

The acquisition enable ``pwr_acq_enable_allow`` drops earlier, in the clock after the first clock
with ``acq_pwr_busy`` low once the window has stopped (or at once, for an entry that is not
locked). The top keeps a group's clock on while its busy flag is high (enable OR busy), as it does
for the FFT and the carrier side, so a flag that rises in the clock where the controller decides is
still covered.

``pwr_all_retain.valid`` is set only when ``all_pwr_retain.valid`` and ``track_pwr_locked`` are high
at ``g`` and the entry was locked at ``q`` with the window stopped on its third boundary. Otherwise
the wake is a cold start.

Wake
----

``cfg.wake_time`` is taken with the request and counts clocks from ``q``. When the controller is
asleep by then, ``pwr_restore`` pulses in clock ``q + wake_time``. A wake request
(``reg_pwr_wake`` in clock ``w`` while asleep) gives the pulse in ``w+1``. In that clock every
group enable rises, ``pwr_reg_wake`` pulses, ``pwr_keeper`` is valid and ``pwr_track_warm_start``
pulses with ``pwr_restore``. When nothing valid was retained, ``pwr_track_cold_start`` pulses
instead, ``pwr_restore`` stays low and ``pwr_keeper`` is zero. When ``cfg.warm_start``
(``SLEEP.WARM_START``) is low in the wake clock, ``pwr_restore`` and the keeper are given as usual
but ``pwr_track_cold_start`` pulses in place of ``pwr_track_warm_start``, so only the tuner gain
and the input conditioning's loops are restored.

``pwr_core_hold`` holds the core reset. It is a flop of its own, because it feeds a reset
synchronizer, and it is high from ``g+1`` to the clock of the wake pulses, one clock longer than
``pwr_reg_asleep``.

``tuner_enable`` is high while awake. It drops with the group enables at ``g+1`` and rises in clock
``q + wake_time - cfg.tuner_lead``, or with the wake if that comes first. For example, with
``wake_time`` 31,234 and ``tuner_lead`` 4,321 the tuner is enabled 26,913 clocks after the request
and the units are restored at 31,234.

When ``q + wake_time - cfg.tuner_lead`` is ``g+1`` or earlier, which means a lead of at least
``q + wake_time - g - 1`` clocks, ``tuner_enable`` never drops and stays high through the sleep.
When it is ``g+2``, the tuner is off in ``g+1`` only. The reset value of ``TUNER_LEAD``, 64,000
clocks, keeps the tuner on through every sleep that ends within 64,001 clocks of its gate, so
software that wants the tuner off in a short sleep writes a shorter lead.

Symbol keeper
-------------

The keeper carries the window's symbol grid through sleep. Its origin is the window's last
boundary: clock ``b``, in which ``win_all_boundary`` pulses for the window completed while
``pwr_win_stop`` was high. The window pulses a boundary exactly 3 clocks after the clock in which
the resampler presents the window's last sample (``rsmp_out_valid``), and the last window takes no
move, so without drift the next symbol's window would end on the resampler sample presented at
``b - 3 + 4rL`` and pulse its boundary at ``b + 4rL``.

The keeper starts at ``b`` with the boundary's symbol count ``c``, the resampler step
``r = track_pwr_rate`` (ADC samples per elementary sample, 30 fraction bits) and the symbol length
``L = N + Ng`` from ``all_pwr_retain.mode`` and ``all_pwr_retain.guard``. One elementary sample
lasts ``4r`` clocks. The keeper adds one clock per clock to an accumulator and subtracts ``4r``
whenever the sum reaches it, so after ``E`` clocks exactly ``S = floor(E / 4r)`` samples have been
counted, with no divide. A sample counter wraps at ``L`` and carries into a symbol count modulo
272.

At the wake, ``E`` is the number of clocks from ``b`` to the ``pwr_restore`` clock ``R``, and

* ``pwr_keeper.sym_count = (c + 1 + floor(S / L)) mod 272``, the count of the next symbol to
  complete,
* ``pwr_keeper.samples_to_boundary = n = L - (S mod L)``, between 1 and ``L`` elementary
  samples.

So the boundary of symbol ``sym_count`` is expected in clock ``R + 4rn - p``, where
``p = E - 4rS`` is the part of a sample that the floor dropped (0 to ``4r`` clocks, unknown to the
units), and its window's last sample is the resampler output presented 3 clocks before that.
The symbols after it follow every ``L`` samples with counts ``sym_count + 1`` and so on, modulo
272. The keeper follows the window itself, wherever fine timing had placed it, and not the first
path. It runs from ``b`` whether or not the entry is finished, so a wake that comes during the
drain loses no symbol. The window after a warm wake continues this grid. What the keeper cannot
know is the drift of the tuner and the transmitter clock during the off-time. The warm check makes
sure that drift still leaves the window where fine timing can take it back, and measures the
carrier's share, and fine timing's first CIR after the wake corrects the timing.

For example, in 2K at GI 1/32 (``L`` = 2,112) with ``r`` = 1.75 (``4r`` = 7 clocks), a last
boundary with count 270 and a wake 30,000 clocks later give ``S`` = floor(4,285.71) = 4,285, so
``sym_count`` = (270 + 1 + 2) mod 272 = 1 and ``n`` = 2,112 - 61 = 2,051. With ``p`` = 5 clocks
the boundary of symbol 1 is expected 14,352 clocks after ``R``, which is 3 x 2,112 samples after
``b`` as it should be.

Special cases
-------------

Cancel
  A wake request, or the wake time, before the window has stopped cancels the entry. In the next
  clock the controller is awake, ``pwr_win_stop`` and ``pwr_acq_enable_allow`` are back and
  ``pwr_reg_wake`` pulses. No symbol is lost because the window never stopped. The wake time is
  reached in clock ``q + wake_time - 1`` when ``wake_time`` is 3 or more, and in ``q+1`` when it is
  0, 1 or 2, because the timer is loaded with ``wake_time - 2`` and stops at zero. So
  ``wake_time`` 0, 1 and 2 all cancel a locked entry in ``q+1`` with ``pwr_reg_wake`` in ``q+2``,
  and 3 cancels in ``q+2`` with the event in ``q+3``. Since 0 is the reset value of
  ``WAKE_TIME``, a sleep request made without writing ``WAKE_TIME`` is cancelled at once and
  raises a ``WAKE`` event. An entry before lock raises ``pwr_win_stop`` in ``q+1``, and with
  ``wake_time`` below 3 it falls again in ``q+2``.

Late wake
  A wake request or the wake time after the window has stopped (in the clock of the third
  boundary or later) cannot cancel, because the window has lost its place. The entry finishes,
  the groups are gated for one clock and the warm path follows at once (``pwr_restore`` in
  ``g+2``) with the keeper's position, which has run since the stop. The tuner stays on.

Drain timeout
  If ``eq_pwr_busy`` is high in every clock from ``i`` to ``i + drain_timeout``, ``pwr_eq_flush``
  and ``pwr_reg_drain_timeout`` pulse in clock ``i + drain_timeout + 1``. The equalizer cuts its
  output stream as ``interface.rst`` (Output stream) gives it: it keeps the beat it is presenting,
  drops everything behind it, including any carriers of that symbol still in its datapath, and adds
  a closing beat if the presented beat does not end its symbol. ``eq_pwr_busy`` stays high until
  both beats are accepted, and only then is the carrier group gated. There is no second timeout,
  because a beat once presented must not be withdrawn, so a downstream that never accepts holds
  the entry. Any ``drain_timeout``, 0 included, gives a framed stream.

Sleep before lock
  A request while ``track_pwr_locked`` is low raises ``pwr_win_stop`` at once. A running window
  stops at its next boundary. When the tracking state is idle or acquiring, an attempt already
  running at the request completes. If it places the window, the window stops at its first
  boundary and that symbol is discarded (``SLEEP_DISCARD`` 1). Otherwise the entry goes on as soon
  as the acquisition enable has dropped, with no symbol discarded. Nothing valid is retained and
  the wake is a cold start. A lock lost during the three symbols
  ends the count the same way.

Reset
  ``rst_n`` returns the controller to awake with every group enable and ``tuner_enable`` high,
  ``pwr_win_stop`` low and ``pwr_all_retain`` cleared. A request in the first clock after the reset
  is taken.

Sleep and wake requests while an entry or a sleep is in progress are ignored, apart from the wake
cases above.

Other units
-----------

The sequence relies on these behaviours of the units around the controller.

* The symbol window ends after the boundary it gives while ``pwr_win_stop`` is high, takes no
  move on that last window, and keeps running if the stop drops before that boundary (glue in
  the top, see Other wiring).
* The channel estimator sends the last carrier of its delayed symbol within ``SETTLE_CLOCKS``
  (64) clocks of ``fft_pwr_busy`` falling. On ``pwr_ce_invalidate`` it drops the ring and pilot
  store and lowers ``ce_pwr_busy``.
* With the window stopped, no boundary comes to release an FFT load that waits for its
  ``ce_fft_done``. Every load the estimator begins therefore ends with ``ce_fft_done`` or, when a
  restart (an invalidate from the tracking unit or fine timing, or a branch drop) cuts it, with
  ``ce_fft_cancel`` (FFT engine chapter, Bank roles and jobs), so ``fft_pwr_busy`` falls after the
  last drain and its CIR scan.
* The equalizer takes ``pwr_eq_flush`` as described under the drain timeout.
* The top ORs each busy flag into its group's clock gate enable, and ANDs
  ``pwr_acq_enable_allow`` with the acquisition's own run condition.
* The tracking unit and the TPS decoder take ``pwr_all_retain`` and ``pwr_keeper`` with the top's
  ``core_warm_start``, and the core starts from acquisition after a cold wake.
* Fine timing's channel profile in ``all_pwr_retain`` describes the window in force, which the last
  window before the stop no longer moves, so the profile taken at the gate matches the keeper's
  grid.

Ports
-----

============================= ===== ====================== ==========================================
port                          dir   type                   meaning
============================= ===== ====================== ==========================================
clk                           in    logic                  always-on clock
rst_n                         in    logic                  hardware reset, active low
cfg                           in    msh_cfg_t              ``wake_time``, ``tuner_lead``,
                                                           ``drain_timeout`` (clocks)
reg_pwr_sleep                 in    pulse                  sleep request
reg_pwr_wake                  in    pulse                  wake request
win_all_boundary              in    pulse                  symbol boundary
win_all_tag                   in    msh_sym_tag_t          its tag (``count`` is used)
track_all_state               in    msh_rx_state_e         receiver state
track_pwr_locked              in    logic                  acquisition complete and tracking
track_pwr_rate                in    [RATE_W-1:0]           resampler step, nominal plus correction
acq_pwr_busy, fft_pwr_busy,   in    logic                  idle flags, low when idle
ce_pwr_busy, eq_pwr_busy,
ft_pwr_busy
all_pwr_retain                in    msh_retain_t           live state to retain
pwr_win_stop                  out   logic                  stop the window at its next boundary
pwr_ce_invalidate             out   pulse                  drop the delay ring and pilot store
pwr_eq_flush                  out   pulse                  drop the FIFO behind the presented beat
pwr_all_retain                out   msh_retain_t           retained state, held
pwr_restore                   out   pulse                  units load ``pwr_all_retain``
pwr_keeper                    out   msh_keeper_t           next symbol count and samples to it
pwr_track_warm_start          out   pulse                  start the warm path
pwr_track_cold_start          out   pulse                  nothing valid retained, start cold
pwr_front_enable              out   logic                  front end group
pwr_acq_enable_allow          out   logic                  acquisition group, ANDed with its run
pwr_fft_enable                out   logic                  FFT and window group
pwr_carrier_enable            out   logic                  carrier side group
pwr_ft_enable                 out   logic                  fine timing group
tuner_enable                  out   logic                  tuner power
pwr_core_hold                 out   logic                  hold the core in reset, ``g+1`` to ``R``
pwr_reg_asleep                out   logic                  status: asleep
pwr_reg_sleep_discard         out   pulse                  event: one symbol discarded
pwr_reg_drain_timeout         out   pulse                  event: drain timed out, FIFO flushed
pwr_reg_wake                  out   pulse                  event: woken or entry cancelled
============================= ===== ====================== ==========================================

The parameters ``TIMER_W`` (32), ``DRAIN_W`` (24) and ``SETTLE_CLOCKS`` (64) keep their defaults
in the receiver. The formal harness sets them smaller.

Verification
------------

``make test-power-ctrl`` builds ``dv/unit/power_ctrl/tb_msh_power_ctrl.sv`` with Verilator and
runs each test below. The testbench models the window, FFT, delay ring, output FIFO with its
handshake, and acquisition, and freezes every model unit whose group is gated, so gating with data
in flight hangs or corrupts the model. Expected cycles and keeper values are computed in the
testbench from the rules above (exact integer arithmetic for the keeper), never read from the
design. The input conditioning's retained state (``cond``) and fine timing's profile
(``ft_profile``) in ``all_pwr_retain`` take new random values in every clock, awake or asleep, as
the live loops would, and the other fields are random per entry. The testbench finds the gate ``g``
of every entry from the rule of Sleep entry step 5, using only its own count of boundaries after
the request, the invalidate clock and the busy flags of its models. It requires
``pwr_reg_asleep`` to rise in ``g+1``, each discard pulse in its clock from ``i+1`` to ``i+n``,
and at every restore ``pwr_all_retain`` to equal ``all_pwr_retain`` as it was in ``g``, with
``valid`` as the entry gives it. A gate or a capture one clock early or late, or a field left out,
fails.

=================== ===========================================================================
test                what is checked
=================== ===========================================================================
burst               request mid-symbol while locked: three boundaries to the stop, three ring
                    symbols invalidated and counted, every earlier symbol output whole, restore
                    and warm start at ``q + wake_time``, retained state at the restore and after
                    it, keeper
drain_slow          ``tready`` low through the invalidate, drained within the timeout, no flush
drain_timeout       ``tready`` low mid-symbol: flush at ``i + drain_timeout + 1``, presented beat
                    kept, closing beat added, gate only after both are accepted, one event
cancel              wake request after the second boundary and wake time before the stop: the
                    entry is cancelled and the window keeps running
wake_after_stop     wake request during the drain: the entry finishes, restore in ``g+2``,
                    retained state, keeper from the last boundary
wake_time           tuner off from ``g+1``, rises ``tuner_lead`` clocks before the restore
keeper              8K and 2K at plus and minus 50 ppm over 13 to 290 symbols (off-times not a
                    multiple of 4, across the 272 wrap), and 16 consecutive wake clocks
cold                request during acquisition: the attempt finishes, cold start, nothing
                    valid, the state of ``g`` held with ``valid`` low
reset               reset during the drain, outputs and ``pwr_all_retain`` at reset values,
                    request in the first clock after the reset
warm_off            ``WARM_START`` clear in the wake clock: a locked entry wakes cold with the
                    restore, the retained state (the gain and conditioning loops use it) and its
                    keeper. With the bit set during the next sleep, that wake is warm with the
                    state of the second gate
lock_lost           lock lost after the first boundary of a locked entry: the count ends once
                    acquisition can no longer place a window, nothing valid is retained, cold
                    start at the wake time
short_wake          ``wake_time`` 0, 1, 2 and 3 on a locked entry: one wake event in ``q+2``,
                    ``q+2``, ``q+2`` and ``q+3``, no stop, invalidate or sleep, the enables and
                    the tuner kept, and each next request taken. Before lock with ``wake_time``
                    0, the stop high in ``q+1`` only and the event in ``q+2``
tuner_lead          leads that put the tuner's rise at ``g+2``, at ``g+1``, before the request
                    (a lead equal to the wake time, and the reset value 64,000) and at the
                    restore (lead 0): off in ``g+1`` only, on through the sleep, and off from
                    ``g+1`` to the restore
random              40 sleep cycles on a fixed seed: random request phase, mode, guard, rate,
                    backpressure, drain timeout and tuner lead, wake by time or by request
                    before, during or after the entry. Cancel or warm wake is predicted from the
                    rules and checked, with the keeper, the restore clock, the retained state and
                    output framing
=================== ===========================================================================

Keeper accuracy (``make test-power-ctrl``, test keeper): the count and the samples to the boundary
match the reference in every case, and the phase is behind the ideal position by 0 to 1 sample
(the floor). On the controller's first build it read -0.38 samples after 290 symbols in 2K at
-50 ppm, a figure the testbench does not print. Rounding the rate to 30 fraction bits adds about
0.0001 samples over that time.

The proof ``dv/formal/power_ctrl/msh_power_ctrl.sby`` runs the controller with ``TIMER_W`` 5,
``DRAIN_W`` 3 and ``SETTLE_CLOCKS`` 2 under free inputs, with these bounds on the receiver around
it: a boundary at least every 5 clocks, FFT and fine timing idle 8 clocks after the stop rises, the
ring and the output idle 4 clocks after the invalidate or flush, an output that stays empty once
drained, and acquisition attempts of at most 4 clocks. Each property is a single clocked
expression there and also concurrent SVA in the checker.

============================== ===============================================================
property                       statement
============================== ===============================================================
a_gate_idle_*                  a group enable (acquisition, FFT, carrier side, fine timing)
                               falls only after a clock in which that group's flag was low
a_gate_front_after_stop        the front end is gated only from the gate step
a_asleep_groups_off            every group enable low while asleep
a_asleep_enables_low           while asleep and not waking, the sequencer, core hold and
                               retention enables are low (only timer, tuner enable and keeper
                               may run)
a_hold_asleep                  the core reset hold is high whenever the controller is asleep
a_asleep_holds                 state, retained state, keeper output and stop hold while asleep
a_no_cancel_after_stop         no return to awake from a step after the window stopped
a_entry_bound                  every entry ends asleep or cancelled within 40 clocks
============================== ===============================================================

``make formal-power-ctrl`` proves all of them by PDR without a depth limit, and runs in ``make
formal``. It runs two tasks side by side, because ``a_entry_bound`` is proven only at about 47
frames and took most of the run time when it shared the search with the others: the entry task holds
that property alone, and the prove task the other ten (fifteen with the branch properties, see
Two-branch build). ``make formal-bmc`` runs the bmc task outside
CI, which checks all eleven to depth 44 with ``abc bmc3``. A bound of 39 fails in BMC, so 40 is
tight at this size. It is the sum of the steps: up to three boundary gaps, the FFT latency after the
stop, ``SETTLE_CLOCKS + 1``, ``drain_timeout + 1`` (at most 8 here), the flush latency and the last
idle wait. At full size the same sum gives three symbol periods, plus the FFT and fine-timing
latency after the last boundary (about 42,500 clocks in 8K), plus 65, plus ``drain_timeout + 1``,
plus the time the downstream takes for the two last beats after a flush, plus one acquisition
attempt for an entry that was not locked.

Commands, from the repository root::

    make test-power-ctrl
    make formal-power-ctrl

The same testbench was also run in the simulator, outside the make targets (every test passed
with seed 1, and random with seed 3), and the checker's assertions fired there as in Verilator.
That run predates the core hold output, the ``WARM_START`` rule, the testbench's own gate rule and
the tests warm_off, lock_lost, short_wake and tuner_lead, which were run in Verilator only.
Coverage was not measured.

In the receiver
---------------

``msh_ofdm_rx`` runs the controller on the always-on clock with the hardware reset
(``sys_rst_n``). The register file's ``sleep_request`` and ``wake_request`` are its requests and
the applied configuration is its ``cfg``. The tracking unit drives ``track_pwr_locked``, high
while the receiver state is RX_TRACK, and ``track_pwr_rate``, ``cfg.rate_nominal`` plus its rate
correction.

Retained state
~~~~~~~~~~~~~~

``all_pwr_retain`` is taken from the units as below and captured at the gate ``g``. Its ``valid``
is ``track_pwr_locked``. A bound checker of the top compares the fields marked "checked" at ``g``
against what the units run with (see The checker below).

=============================== ========================================= ====================
field                           source                                    checked against
=============================== ========================================= ====================
``nco_freq``                    tracking status ``nco_freq``              last word loaded
                                                                          into the NCO
``rate_corr``                   tracking status ``rate_corr``             last correction
                                                                          loaded into the
                                                                          resampler
``tuner_gain``                  the tuner gain word ``tuner_gain``        not checked
``mode``, ``guard``             ``track_all_mode``, ``track_all_guard``   the window's
``int_offset``, ``pilot_phase`` tracking status, same names               the carrier
                                                                          sequencer's
``win_pos``                     the last boundary's tag                   the window's own
                                                                          position
``ft_profile``                  fine timing's channel profile             not checked
``tps_word``, ``tps_lock``      ``tps_reg_word``, ``tps_reg_lock``        not checked
``frame_offset``                ``tps_seq_frame_offset``                  not checked
``cond``                        the input conditioning's                  not checked
                                ``cond_loop_state``: DC estimates and
                                stage, I/Q gain and phase
=============================== ========================================= ====================

The loop state is retained as the loops' outputs, the NCO word and the rate correction, into
which each loop's integrator is folded. The input conditioning's DC and I/Q loops are retained
whole, with estimates, start stage and correction (``frontend.rst``, Retained loop state),
because from scratch they settle far more slowly than the 8 symbols a warm wake is given. The
tracking unit restarts both loops on top of them (``tracking.rst``), so no integrator is retained
on its own. ``ft_profile`` is the first path's position in the window and the spread of fine
timing's last decision on a complete grid, from which the tracking unit sets the warm check's
gate.

Warm start
~~~~~~~~~~

The core (every unit but the register file and the power controller) is held in reset while
``pwr_core_hold`` is high, and while the receiver is stopped or soft-reset. The hold goes
straight into the core reset synchronizer, which asserts the reset at once and releases it two
clocks after the hold falls. At a warm wake the sequence is:

======== =====================================================================================
clock    event
======== =====================================================================================
``R-1``  the controller wakes, the last clock with ``pwr_reg_asleep`` high
``R``    ``pwr_restore``, ``pwr_track_warm_start`` and ``pwr_reg_wake`` pulse, every group enable
         is high, ``pwr_keeper`` holds the keeper's position, ``pwr_core_hold`` is high for the
         last clock
``R+3``  ``core_rst_n`` rises and ``core_warm_start`` pulses for this clock only
======== =====================================================================================

So ``core_warm_start`` comes exactly **3 clocks** after ``pwr_restore``, in the core's first clock
out of reset. The tracking unit adds these 3 clocks when it converts the keeper's position: seen
from ``core_warm_start``, the boundary of symbol ``sym_count`` is expected ``4rn - p - 3`` clocks
later and its window's last sample ``4rn - p - 6`` clocks later, with ``p`` between 0 and ``4r``
as above. The resampler restarts its sample count with the core reset.

``core_warm_start`` (``warm_start_q``, set by ``pwr_track_warm_start``, ANDed with ``core_rst_n``)
drives the tracking unit's warm start (with ``pwr_all_retain`` and ``pwr_keeper``) and the TPS
decoder's resume (with ``pwr_all_retain.tps_word``, ``tps_lock`` and ``frame_offset``). The
front-end restore runs beside it on ``pwr_restore``: the top holds ``cond_gain_restore`` and
``cond_loop_restore`` (``gain_restore_q``) with ``pwr_all_retain.tuner_gain`` and
``pwr_all_retain.cond`` from ``R+1`` to ``R+3``, so the AGC loads the retained word and the DC and
I/Q loops their retained state in the core's first clock. With the AGC off the manual gain is used
as always, and a disabled DC removal or I/Q correction ignores its part. The gain and the loop state
belong to the tuner and the ADC rather than to the signal's timing, so they are restored after every
locked entry, also when ``WARM_START`` is clear. The DC removal then goes on at the retained stage,
normally the last, and does not run its start stages again. The run flop holds through the off-time
and takes ``CTRL.RUN`` and the soft reset again in ``R``. ``gain_restore_q`` and ``warm_start_q``
take ``pwr_restore`` and ``pwr_track_warm_start`` ANDed with that same run value, so a receiver with ``RUN`` clear or the
soft reset set in ``R``, or stopped before ``R+3``, drops both. Its core stays in reset and its next
start is a cold one. The controller wakes as usual in that case, with the ``WAKE`` event,
``tuner_enable`` high and the wake pulses. At a cold wake (``pwr_track_cold_start``) the core leaves
reset at ``R+3`` in the same way and acquires from scratch. The output stage of the equalizer is on
the hardware reset and is empty by then.

A late wake (see Special cases) passes through one asleep clock, so the core is reset for that
clock and the warm path starts from the keeper like any other warm wake.

Other wiring
~~~~~~~~~~~~

* Each clock gate enable is the group's run condition ANDed with the group enable, ORed with the
  group's busy flag (FFT and window: ``fft_pwr_busy``, carrier side: ``ce_pwr_busy`` and
  ``eq_pwr_busy``, fine timing: ``ft_pwr_busy``, acquisition: ``acq_pwr_busy`` and its done and fail
  pulses). The front end has no flag. ``pwr_acq_enable_allow`` gates only the acquisition's start
  pulses.
* ``pwr_win_stop`` is glue in the top: the window's enable drops in the clock of the first
  boundary it gives while the stop is high, and stays low until the stop falls (``win_stopped_q``).
  The next window would begin a guard interval after that boundary, so nothing of the last symbol
  is lost. The FFT keeps its own enable. The fine timing's move request reaches the window only
  while the stop is low, so the last window takes no move and the window's grid and position
  stand exactly where the keeper and the retention take them. The stop rises in the clock after
  a boundary, so a request that fine timing holds is masked only from a boundary on, as the
  window's handshake allows, and is taken at the next boundary if the entry is cancelled.
* ``pwr_ce_invalidate`` is ORed into the channel estimator's ``ce_invalidate`` with the lock loss
  event, and ``pwr_eq_flush`` goes to the equalizer's flush input.
* ``tuner_enable`` is the receiver's output of that name. ``pwr_reg_asleep`` is ``STATUS.ASLEEP``,
  and while it is high ``STATUS.RX_STATE`` reads SLEEP. The three events feed the
  ``SLEEP_DISCARD``, ``DRAIN_TIMEOUT`` and ``WAKE`` counters.

Off-time power
~~~~~~~~~~~~~~

The off-time is every clock with ``pwr_reg_asleep`` high, from the first gated clock ``g+1`` to the
clock in which the controller wakes (``R-1``). Through it every clock gate enable is low, so no flop
of the front end, acquisition, FFT and window, carrier side or fine timing is clocked, and the core
is held in reset as well. The always-on flops of the top each have a named enable, which is low
through the off-time:

==================== ========================= ==============================================
flop                 enable                    asserted when
==================== ========================= ==============================================
``core_run_q``       ``core_run_enable``       ``CTRL.RUN`` or the soft reset differs from the
                                               flop while awake, so from the wake clock ``R``
                                               on and never in the off-time
``win_stopped_q``    ``win_stop_enable``       the window stops, or the stop falls at a wake
                                               or cancel
``tuner_gain_q``     ``tuner_gain_enable``     a new gain word from the running front end, or
                                               a new manual gain while stopped and awake
``gain_restore_q``   ``gain_restore_enable``   ``pwr_restore``, and the clock that ends the
                                               restore (gain and conditioning loops)
``warm_start_q``     ``warm_start_enable``     ``pwr_track_warm_start``, and the clock of
                                               ``core_warm_start``
==================== ========================= ==============================================

Only the flops below may run through the off-time. Each has a reason:

=================================== ===========================================================
allowed                             reason
=================================== ===========================================================
register file                       APB access while asleep, and the wake request itself
wake timer (``timer_q``)            counts down to the wake time
tuner enable flop (``tuner_q``)     raises ``tuner_enable`` the lead time before the wake
symbol keeper                       carries the symbol grid through sleep
retention registers                 hold ``pwr_all_retain`` (their enable is the gate clock
                                    only, which is before the off-time)
power controller sequencer          only in ``R-1``, the last clock of the off-time, in which
                                    the controller wakes (the core hold flop changes only at
                                    ``g`` and ``R``)
reset synchronizers (system, core)  a synchronizer has no enable by design. Through the
                                    off-time the core's is held in reset and the system's holds
                                    its released value, so neither changes
=================================== ===========================================================

No register write in the off-time enables one of these five flops. The run flop and the gain
word hold through it and take ``CTRL`` and the manual gain again from ``R``, so a stop or soft
reset written while asleep decides only whether the wake goes on (Interface chapter, Resets). The
other three flops see only the controller's outputs, which hold while asleep, the run flop and
the core, which is in reset.

The checker
~~~~~~~~~~~

``rtl/top/chk/msh_ofdm_rx_power_chk.sv`` is bound into the top in every top-level simulation
(``dv/top/msh_ofdm_rx_chk.f``). In each off-time clock it requires the five clock gate enables low,
the five enables above low, the controller's sequencer enable low except in the wake clock, its core
hold and retention capture enables low, and the core reset asserted, and it counts the clocks and
the clocks with any violation. At the end of the simulation it prints one line::

    power check: off-time clocks <N>, violations <V>

The top-level runner reads it in every test that sleeps and requires ``V`` = 0, and ``N`` > 0 unless
every entry of the test was cancelled. The checker also asserts that ``core_warm_start`` comes
exactly 3 clocks after ``pwr_restore`` and ``pwr_track_warm_start`` when the run flop is set in
``R+1`` and still set in ``R+3``, lasts one clock and never follows a cold wake, that the core is in
reset at either wake pulse, that no move is taken while the stop is high, and the comparisons of the
retained fields in the table above.

Top-level tests
~~~~~~~~~~~~~~~

``make test-top`` runs three sleep cases in 2K (``dv/top/top_tests.json``). Their request writes
``SLEEP`` with only ``SLEEP_REQUEST`` set, which clears ``WARM_START``, so each wake acquires from
scratch with the gain and the conditioning loops restored:

================ ==============================================================================
test             what is checked
================ ==============================================================================
t2k_sleep        sleep requested through ``SLEEP`` while a symbol is on the stream, wake time 7
                 symbols, ``TUNER_LEAD`` 4,321: no symbol left open and ``tvalid`` low while
                 asleep, ``STATUS.ASLEEP`` and RX_STATE SLEEP read during sleep, ``tuner_enable``
                 falls after the request and rises exactly ``q + WAKE_TIME - TUNER_LEAD``, the
                 wake comes at ``q + WAKE_TIME`` (between the last asleep and first awake read,
                 read back to back), counters ``SLEEP_DISCARD`` 3, ``DRAIN_TIMEOUT`` 0, ``WAKE``
                 1, and at least 3 equalized symbols after the wake with MER within 0.5 dB of
                 the reference model
t2k_sleep_stall  the same with ``tready`` held low from the request until the ``DRAIN_TIMEOUT``
                 counter reads 1 (``DRAIN_TIMEOUT`` 3,000 clocks): after the release only the
                 presented beat and, inside a symbol, its closing beat leave (the FIFO behind
                 was dropped), ``DRAIN_TIMEOUT`` counter 1
t2k_sleep_agc    the same as t2k_sleep with the AGC on: the gain word 64 clocks after the wake
                 equals the word when the tuner went off (the AGC took the retained word)
================ ==============================================================================

All three pass with the checker bound (``make test-top``), with 57,616, 54,585 and 46,864
off-time clocks and no violation. With the front end's clock gate enable made independent of the
power controller in a copy of the design, t2k_sleep stops on ``a_off_time_quiet``, which reports
the front end's gate enable.

A second group requests sleep while the sampling loop is still pulling in, the way a host on a
burst schedule would after a cold start at a large sampling offset. Each run writes ``CTRL.RUN``,
reads ``STATUS`` back to back until RX_STATE reads TRACK, and a set fraction of a symbol later
writes ``WAKE_TIME`` = 88,704 (six symbols of 2K at GI 1/32), ``TUNER_LEAD`` = 2,000 and
``SLEEP`` = 0x101. Half a symbol after the wake time it writes ``SLEEP`` = 0x102, which the
awake receiver ignores. The channel is flat at 28 dB with a carrier offset within 2 carriers.

========================== ======== ===================== ==================================
test                       offset   request after TRACK   list
========================== ======== ===================== ==================================
t2k_sleep_pull_in_p50      50 ppm   0.2 symbol            ``make test-top``
t2k_sleep_pull_in_p30      30 ppm   0.1 symbol            ``make test-top``
t2k_sleep_pull_in_p50_d05  50 ppm   0.05 symbol           ``make test-top-long``
t2k_sleep_pull_in_p50_d35  50 ppm   0.35 symbol           ``make test-top-long``
t2k_sleep_pull_in_p30_d30  30 ppm   0.3 symbol            ``make test-top-long``
div_2k_sleep_pull_in_p50   50 ppm   0.2 symbol            ``make test-top-long``, two-branch
                                                          build, both branches enabled
b_sleep_pull_in_p50        50 ppm   0.2 symbol            ``make test-top-builds``
========================== ======== ===================== ==================================

They are checked as t2k_sleep is, with the entry required to reach ``STATUS.ASLEEP`` and three
``SLEEP_DISCARD`` events, since RX_STATE TRACK at the request makes it a locked entry. The wake
may be warm or a fallback to a cold start, so ``WARM_FAIL`` may count once. ``WAKE`` must count
exactly once by the end of the run, ten equalized symbols must follow the wake with the MER of
the model's comparison, and the power line must report no violation. The flat channel gives a
CSI with no shape to compare, so these runs check only its range (``csi_shape_check`` 0).

Software that writes ``CTRL`` while the receiver is asleep is covered by ``t2k_ctrl_asleep`` and
its two variants, which run on the burst schedule (Sleep and wake at the top level, Tests). Each
requires the power line with ``V`` = 0.

The warm-wake tests (warm wake after off-times that are not a multiple of 4 symbols with 0.1
carrier and 2 samples of drift, a stale offset, bursts, wakes that cancel or come late, a sleep
before lock) belong to the top-level suite and are named in the design review.

Two-branch build
----------------

Each branch, branch 0 included, has three clock gate groups of its own:

============================ ==============================================================
group                        contents
============================ ==============================================================
branch front end             the branch's input conditioning (DC, I/Q, AGC, derotation
                             multiply) and its prefilter and Farrow datapath
branch FFT lane              the branch's butterfly lane and its three banks
branch channel estimator     the branch's channel estimator instance
============================ ==============================================================

The shared logic keeps the release 1.0 groups, now without any branch's parts: the front end
(NCO, rate accumulator and resampler timing), acquisition, the FFT engine control with the symbol
window, the carrier side (sequencer, tracking, TPS decoder and equalizer) and fine timing. Only
sleep turns these off, so gating a branch, branch 0 included, never stops the window or the
boundaries. The one-branch build merges each branch group back into its release 1.0 group. There
the controller drives every ``pwr_branch_*_enable`` with the shared group enable and
``tuner_enable`` straight from its tuner flop, and it ignores ``track_all_branch``, so the
one-branch build behaves as release 1.0 whatever the branch inputs carry.

Branch groups
~~~~~~~~~~~~~

The branch logic is in ``msh_power_branches.sv``, instantiated in the two-branch build only. A
branch is *on* while its bit of the applied mask ``cfg.branch_enable`` is set or its state in
``track_all_branch`` is not off. A pending disable keeps the state in service, so it counts as
enabled. We take the mask as well as the state because the tracking unit sets the states only at
a boundary or an attempt start. While the receiver is stopped, after a reset and up to the first
cold attempt start, the mask alone keeps an enabled branch's front end clocked, so its samples are
there when acquisition starts.

A branch's three group enables are always equal: the shared awake enable ANDed with the branch
being on. They rise in the first clock in which the branch is on, which is the clock after the
boundary or attempt start that applied the mask. When a branch leaves (its state goes off with its
mask bit clear), a flop per branch keeps it on while its estimator's ``ce_pwr_busy[a]`` is high,
and the three groups and the tuner enable fall in the clock after ``ce_pwr_busy[a]`` falls. A
branch that leaves with an idle estimator is gated in the clock after its state went off. A branch
enabled again before that is never gated.

The controller has no branch reset output, and the two-branch top gives none either: an off
branch's groups are gated but not held in reset, so they keep their state. The units restart a
branch instead: the front end at the rise of its enable, the estimator at its drop, and the FFT
lane by filling a whole bank before its results are used.

Branch clocks in the receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``msh_ofdm_rx`` builds the branch clocks with one ``msh_clock_gate`` per branch in a ``generate``
loop, on the root clock like the shared gates, so a branch clock and its shared group's clock
come from the same root through one gate each, and only the enables differ. In the one-branch build each branch clock
is the shared group's clock. All three branch groups are built:

============================ ==================== ======================================================
group                        clock                gate enable
============================ ==================== ======================================================
branch front end             ``clk_branch_front`` ``front_enable`` AND (``pwr_branch_front_enable[a]``
                                                  OR ``cond_pwr_branch_busy[a]`` OR
                                                  ``rsmp_pwr_branch_busy[a]``)
branch FFT lane              ``clk_branch_fft``   ``fft_group_enable`` AND ``pwr_branch_fft_enable[a]``
branch channel estimator     ``clk_branch_ce``    (``core_run_q`` AND ``pwr_carrier_enable`` AND
                                                  ``pwr_branch_ce_enable[a]``) OR ``ce_pwr_busy[a]``
============================ ==================== ======================================================

The front-end busy terms come from the input conditioning and the resampler. Each unit holds its
flag for 31 clocks after the branch's enable falls, so the samples the branch took before it left
drain through the AGC, the derotator multiply, the prefilter and the Farrow pipeline with the
clock running, as they did on the flop enables. Inside both units only the per-branch datapaths
run on the branch clock. The shared side keeps the sample acceptance, NCO, rate accumulator,
``mu``, output count and every valid on ``clk_front``, and it zeroes a gated branch's outputs with
a registered mask, so the port behaviour of an off branch is unchanged (Front end chapter,
Two-branch build). Because ``front_enable`` is in every term, sleep still stops a branch's front
end with the shared group.

The FFT lane needs no busy term of its own. The controller keeps ``pwr_branch_fft_enable[a]`` up
until a clock with the FFT idle, unless the branch has left and its lane's data is discarded
(``a_branch_gate_idle_fft``), and the lane's share of the engine sits behind a second gate inside
the unit (FFT chapter, Two-branch build). Inside the FFT, the lane's banks and datapath are the
only logic on the branch clock. The shared side reads a gated lane's held outputs, which only feed
that lane's own results.

With these clocks the two-branch top-level tests ``div_2k_equal_b0``, ``div_2k_equal_b1`` and
``div_2k_dead_mer`` pass (``dv/top/run_top.py`` with the list's own seeds). In ``div_2k_equal_b1``
branch 0 is off, so its FFT lane is gated for the whole run. The first version of the lane clocks
failed there, because the engine took its write strobe from lane 0 (FFT chapter, Two-branch build).

Sleep and wake
~~~~~~~~~~~~~~

Sleep entry and the off-time rule are unchanged. The gate waits for every branch's
``ce_pwr_busy``, and from ``g+1`` to the wake every branch group is off with the shared groups.
The per-branch flop takes the set of branches that are on in the gate clock ``g`` and holds it
through the off-time, because it runs with the sequencer enable, which is low there. Each branch's
tuner enable is the release tuner flop ANDed with that set, so a branch that was on at the gate
follows the release rule (off from ``g+1``, on again ``tuner_lead`` clocks before the wake) and
any other branch stays low. Both tuner enables come from the one tuner flop, so no always-on flop
is added.

The core is held in reset until ``R+3``, so the tracking unit shows its reset states until the
retained ones, loaded with ``core_warm_start`` in ``R+3``, appear in ``R+4``. We therefore hold
the gate's set on from the wake clock to ``R+4`` (parameter ``RESTORE_CLOCKS``, 4), and from
``R+5`` on a branch is on by the mask and the states again. A branch with a pending disable at the
gate therefore stays on through a warm wake. After a cold wake every pending disable ends, so such
a branch is gated from ``R+5``.

Retention
~~~~~~~~~

The controller captures ``all_pwr_retain`` whole at the gate, so the fields the package adds are
held and returned at the restore like every other field: each branch's gain word
(``tuner_gain[a]``) and input conditioning state (``cond[a]``), and ``branch`` with the applied
mask, each branch's state and pending disable, its weight and its root. The top fills them from
both tuner words, both branches' ``cond_loop_state`` and the tracking unit's ``track_pwr_branch``.
At the wake it restores both branches' gain words and loop states into the input conditioning, and
the tracking unit takes the branch states and weights from ``pwr_track_retain``.

Ports and checks
~~~~~~~~~~~~~~~~

The two-branch build changes these ports. Everything else is as in the table above.

======================== ===== =========================== =========================================
port                     dir   type                        meaning
======================== ===== =========================== =========================================
cfg                      in    msh_cfg_t                   also ``branch_enable``, the applied mask
track_all_branch         in    msh_branch_state_t [A]      each branch's state and pending disable
ce_pwr_busy              in    [A]                         each branch estimator's busy flag
pwr_branch_front_enable  out   [A]                         branch front-end group
pwr_branch_fft_enable    out   [A]                         branch FFT-lane group
pwr_branch_ce_enable     out   [A]                         branch estimator group
tuner_enable             out   [A]                         each branch's tuner enable; bit 1 is the
                                                           receiver's ``tuner1_enable``
======================== ===== =========================== =========================================

``A`` is ``ANTENNAS``. With one branch each array has the width of the release signal. In the
one-branch build the tracking unit drives ``track_all_branch`` as in service, the controller
ignores it, and the top leaves the branch group enables unused. Bit 0 of ``tuner_enable`` is the
receiver's ``tuner_enable`` in both builds.

The checker adds ``a_branch_groups_together`` (the three enables of a branch are equal),
``a_branch_asleep_off``, ``a_branch_on`` (an enabled branch is on while not asleep),
``a_branch_gate_idle_ce`` (a branch's estimator group falls only after a clock with its busy flag
low) and ``a_branch_gate_idle_fft`` (its FFT lane falls only after a clock with the FFT idle, or
after the branch has left, whose lane data is discarded). ``a_tuner_awake`` now requires each
tuner enable to equal its branch's front-end enable while awake.

``make test-power-ctrl`` builds the testbench a second time with ``MSH_ANTENNAS=2`` and runs the
two branch tests below and, in that build, burst, drain_timeout, wake_after_stop and random. The
testbench models the tracking unit's states, which read off from the gate to ``R+3`` as the core
reset gives them, and the estimator busy flags of each branch. Expected clocks come from the rules
above.

============= ===================================================================================
test          what is checked
============= ===================================================================================
branches      mask 01: groups and tuners 01. A join with the mask and state changed together:
              11 in that clock. A pending disable held for a symbol: 11 throughout. A leave with
              the estimator busy for seven clocks: on through the clock its busy falls, 01 in the
              next. A settling branch leaving with an idle estimator: off in the next clock. An
              enable while the estimator still drains: never off. Branch 0 alone disabled
              (mask 10): its groups fall after its estimator's busy flag, the shared groups stay on
              and the window gives exactly three boundaries in three symbols, then branch 0 joins
              again
branch_sleep  five sleeps: both branches on, branch 1 with a pending disable, branch 1 off with a
              lead longer than the sleep, branch 1 pending with a cold wake, and branch 0 off. In
              each: the branches on at the gate, every branch group off from ``g+1`` to the wake,
              each tuner off from ``g+1`` and on ``tuner_lead`` clocks before the restore for the
              branches on at the gate only, the gate's set on from ``R`` to ``R+4``, the set of mask
              and states from ``R+5``, and the retained state equal to ``all_pwr_retain`` in the
              gate clock, branch fields included
============= ===================================================================================

Every test of both builds passes (``make test-power-ctrl``: 14 tests in the one-branch build and
6 in the two-branch build). The two-branch build adds one Verilator compile and six short runs.
On copies of the design, taking out the estimator hold made branches fail (and
``a_branch_gate_idle_ce`` fire), and ``RESTORE_CLOCKS`` 2 made branch_sleep fail at ``R+3``.

The proof harness adds the five properties below, so the prove task now holds fifteen. A third
task, ``branches``, reads the sources with ``MSH_ANTENNAS=2`` and proves the same fifteen by PDR,
without a depth limit:

======================== =========================================================================
property                 statement
======================== =========================================================================
a_branch_gate_idle_ce    a branch's estimator group falls only after a clock with its
                         ``ce_pwr_busy`` low
a_branch_gate_idle_fft   a branch's FFT lane falls only after a clock with ``fft_pwr_busy`` low,
                         or with the branch no longer enabled
a_branch_gate_front      a branch's front end falls only at the gate step, or once the branch is
                         no longer enabled
a_branch_asleep_off      every branch group off while asleep
a_branch_on              every enabled branch has its three groups on while not asleep
======================== =========================================================================

In the one-branch prove task they reduce to the release groups. ``make formal-power-ctrl`` ran the
three tasks side by side and each passed in 70 to 80 seconds.
The entry bound is not proven in the two-branch build, because the branch logic does not take
part in the entry.

Not built or not run yet: a reset of an off branch, the off-time checker's branch groups, and the
top-level tests of branch changes and sleep with two branches (a branch joining and leaving
mid-run, mask 10, a mask written during sleep, a warm wake with two branches and the off-time
rule with two branches).

In 8K with two branches the memory is about 3.6 Mbit: FFT banks 6 x 8,192 x 32, data delays
2 x 3 x 6,912 x 2 ``CE_W``, pilot stores 2 x 2 x 2,304 x 2 ``CE_W``, search store value arrays
2 x 7,040 x 16 and one product array, acquisition sample delays 2 x 8,192 x 16 and guard rings
2 x 2,048 x 64, and pilot product buffers 2 x 512 x 34. Every per-branch RAM has its own wrapper,
so none takes a second access in a clock.
