Power controller
================

The power controller (``msh_power_ctrl``) puts the receiver to sleep between DVB-H bursts and
wakes it with its loop, timing and mode state. It is always clocked. On a sleep request it lets
the symbols already in flight leave the equalizer, stops the symbol window, empties the FFT and the
channel estimator, drains the output FIFO and gates each clock gate group once every unit reports
idle. Through sleep only the wake timer, the symbol keeper and the retention registers hold an
enable. At the wake time, or on a wake request, it raises the group enables, hands the retained
state and the symbol position to the units and starts the warm path.

In this receiver the warm path is not built: each wake is a cold start, with only the gain
restored (see In the receiver below). The controller is built from ``msh_power_ctrl.sv`` (sequencer, wake timer, tuner enable,
retention), ``msh_power_keeper.sv`` (symbol keeper) and ``msh_power_pkg.sv`` (states). The
checker ``chk/msh_power_ctrl_chk.sv`` is bound into it.

Sleep entry
-----------

A sleep request is the pulse ``reg_pwr_sleep`` in clock ``q``. It is taken only while the
controller is awake. The entry runs these steps.

1. Three more symbols. If ``track_pwr_locked`` is high at ``q``, the controller counts
   ``win_all_boundary`` pulses after ``q`` and raises ``pwr_win_stop`` in the clock after the second
   one. The window ends with the first boundary it gives while ``pwr_win_stop`` is high, which is
   the third. The symbol that was being received at ``q`` and the two after it are in the FFT and
   the delay ring then, and every symbol completed before ``q`` leaves the equalizer during the
   drain of the third.
2. Empty. The controller waits until ``fft_busy`` and ``ft_busy`` are low, then another
   ``SETTLE_CLOCKS + 1`` clocks (65) so that the carriers of the delayed symbol leave the channel
   estimator.
3. Invalidate. ``pwr_ce_invalidate`` pulses for one clock (clock ``i``). The ring and pilot store
   hold only symbols later than the request, and each symbol completed after ``q`` is counted as
   discarded, so ``pwr_reg_sleep_discard`` pulses once per symbol (three times in a locked entry)
   in clocks ``i+1`` onwards.
4. Drain. The controller waits for ``eq_busy`` low, at most ``cfg.drain_timeout`` clocks (see
   the drain timeout below).
5. Gate. In the first clock ``g`` in which ``acq_busy``, ``fft_busy``, ``ce_busy``, ``eq_busy`` and
   ``ft_busy`` are all low, ``retain_out`` takes ``retain_in``. From ``g+1`` every group enable is
   low and ``pwr_reg_asleep`` is high.

The acquisition enable ``pwr_acq_enable_allow`` drops earlier, in the clock after the first clock
with ``acq_busy`` low once the window has stopped (or at once, for an entry that is not locked). The
top keeps a group's clock on while its busy flag is high (enable OR busy), as it does now for the
FFT and the carrier side, so a flag that rises in the clock where the controller decides is still
covered.

``retain_out.valid`` is set only when ``retain_in.valid`` and ``track_pwr_locked`` are high at
``g`` and the entry was locked at ``q`` with the window stopped on its third boundary. Otherwise
the wake is a cold start.

Wake
----

``cfg.wake_time`` is taken with the request and counts clocks from ``q``. When the controller is
asleep by then, ``pwr_restore`` pulses in clock ``q + wake_time``. A wake request
(``reg_pwr_wake`` in clock ``w`` while asleep) gives the pulse in ``w+1``. In that clock every
group enable rises, ``pwr_reg_wake`` pulses, ``pwr_keeper`` is valid and ``pwr_track_warm_start``
pulses with ``pwr_restore``. When nothing valid was retained, ``pwr_track_cold_start`` pulses
instead, ``pwr_restore`` stays low and ``pwr_keeper`` is zero.

``tuner_enable`` is high while awake. It drops with the group enables at ``g+1`` and rises in clock
``q + wake_time - cfg.tuner_lead``, or with the wake if that comes first. For example, with
``wake_time`` 31,234 and ``tuner_lead`` 4,321 the tuner is enabled 26,913 clocks after the request
and the units are restored at 31,234.

Symbol keeper
-------------

The keeper starts at the window's last boundary (clock ``b``) with the boundary's symbol count
``c``, the resampler step ``r = track_pwr_rate`` (ADC samples per elementary sample, 30 fraction
bits) and the symbol length ``L = N + Ng`` from ``retain_in.mode`` and ``retain_in.guard``. One
elementary sample lasts ``4r`` clocks. The keeper adds one clock per clock to an accumulator and
subtracts ``4r`` whenever the sum reaches it, so after ``E`` clocks exactly
``S = floor(E / 4r)`` samples have been counted with no divide. A sample counter wraps at ``L`` and
carries into a symbol count modulo 272.

At the wake, ``E`` is the number of clocks from ``b`` to the ``pwr_restore`` clock, and

* ``pwr_keeper.sym_count = (c + 1 + floor(S / L)) mod 272``, the count of the next symbol to
  complete,
* ``pwr_keeper.samples_to_boundary = L - (S mod L)``, between 1 and ``L`` elementary samples.

The keeper runs from ``b`` whether or not the entry is finished, so a wake that comes during the
drain loses no symbol. It ignores any window move that was pending at the stop, and its phase is
that of the boundary pulse, a fixed pipeline delay after the resampler's sample. The warm check
corrects both.

Special cases
-------------

Cancel
  A wake request, or the wake time (reached in clock ``q + wake_time - 1``), before the window has
  stopped cancels the entry. In the next clock the controller is awake, ``pwr_win_stop`` and
  ``pwr_acq_enable_allow`` are back and ``pwr_reg_wake`` pulses. No symbol is lost because the
  window never stopped.

Late wake
  A wake request or the wake time after the window has stopped (in the clock of the third
  boundary or later) cannot cancel. The entry finishes, the groups are gated for one clock and the
  wake follows at once (``pwr_restore`` in ``g+2``) with the keeper's position. The tuner stays
  on.

Drain timeout
  If ``eq_busy`` is high in every clock from ``i`` to ``i + drain_timeout``, ``pwr_eq_flush`` and
  ``pwr_reg_drain_timeout`` pulse in clock ``i + drain_timeout + 1``. The equalizer keeps the beat
  it is presenting, drops the FIFO entries behind it, and adds a closing beat with ``tlast`` and the
  truncated flag if that beat does not end its symbol. ``eq_busy`` stays high until both beats are
  accepted, and only then is the carrier group gated. There is no second timeout, because a beat
  once presented must not be withdrawn, so a downstream that never accepts holds the entry.

Sleep before lock
  A request while ``track_pwr_locked`` is low raises ``pwr_win_stop`` at once. The window stops at
  its next boundary, or, when the tracking state is idle or acquiring, as soon as the acquisition
  enable has dropped (after the running attempt ends), because no window can be placed then. The
  wake is a cold start. A lock lost during the three symbols ends the count the same way.

Reset
  ``rst_n`` returns the controller to awake with every group enable and ``tuner_enable`` high,
  ``pwr_win_stop`` low and ``retain_out`` cleared. A request in the first clock after the reset is
  taken.

Sleep and wake requests while an entry or a sleep is in progress are ignored, apart from the wake
cases above.

Other units
-----------

The sequence relies on these behaviours of the units around the controller.

* The symbol window ends after the boundary it gives while ``pwr_win_stop`` is high, and keeps
  running if the stop drops before that boundary.
* The channel estimator sends the last carrier of its delayed symbol within ``SETTLE_CLOCKS``
  (64) clocks of ``fft_busy`` falling. On ``pwr_ce_invalidate`` it drops the ring and pilot store
  and lowers ``ce_busy``.
* The equalizer takes ``pwr_eq_flush`` as described under the drain timeout.
* The top ORs each busy flag into its group's clock gate enable, and ANDs
  ``pwr_acq_enable_allow`` with the acquisition's own run condition.
* The tracking unit takes ``pwr_keeper`` with ``pwr_restore`` and runs the warm check on
  ``pwr_track_warm_start``, or acquisition on ``pwr_track_cold_start``.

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
acq_busy, fft_busy, ce_busy,  in    logic                  idle flags, low when idle
eq_busy, ft_busy
retain_in                     in    msh_retain_t           live state to retain
pwr_win_stop                  out   logic                  stop the window at its next boundary
pwr_ce_invalidate             out   pulse                  drop the delay ring and pilot store
pwr_eq_flush                  out   pulse                  drop the FIFO behind the presented beat
retain_out                    out   msh_retain_t           retained state, held
pwr_restore                   out   pulse                  units load ``retain_out``
pwr_keeper                    out   msh_keeper_t           next symbol count and samples to it
pwr_track_warm_start          out   pulse                  start the warm path
pwr_track_cold_start          out   pulse                  nothing valid retained, start cold
pwr_front_enable              out   logic                  front end group
pwr_acq_enable_allow          out   logic                  acquisition group, ANDed with its run
pwr_fft_enable                out   logic                  FFT and window group
pwr_carrier_enable            out   logic                  carrier side group
pwr_ft_enable                 out   logic                  fine timing group
tuner_enable                  out   logic                  tuner power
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
design.

=================== ===========================================================================
test                what is checked
=================== ===========================================================================
burst               request mid-symbol while locked: three boundaries to the stop, three ring
                    symbols invalidated and counted, every earlier symbol output whole, restore
                    and warm start at ``q + wake_time``, retained state, keeper
drain_slow          ``tready`` low through the invalidate, drained within the timeout, no flush
drain_timeout       ``tready`` low mid-symbol: flush at ``i + drain_timeout + 1``, presented beat
                    kept, closing beat added, gate only after both are accepted, one event
cancel              wake request after the second boundary and wake time before the stop: the
                    entry is cancelled and the window keeps running
wake_after_stop     wake request during the drain: the entry finishes, restore in the clock after
                    the gate, keeper from the last boundary
wake_time           tuner rises ``tuner_lead`` clocks before the restore
keeper              8K and 2K at plus and minus 50 ppm over 13 to 290 symbols (off-times not a
                    multiple of 4, across the 272 wrap), and 16 consecutive wake clocks
cold                request during acquisition: the attempt finishes, cold start, nothing valid
reset               reset during the drain, outputs at reset values, request in the first clock
                    after the reset
random              40 sleep cycles on a fixed seed: random request phase, mode, guard, rate,
                    backpressure, drain timeout and tuner lead, wake by time or by request
                    before, during or after the entry. Cancel or warm wake is predicted from the
                    rules and checked, with the keeper, the restore clock and output framing
=================== ===========================================================================

Keeper accuracy (``make test-power-ctrl``, test keeper): the count and the samples to the boundary
match the reference in every case, and the phase is behind the ideal position by 0 to 1 sample
(the floor), for example -0.38 samples after 290 symbols in 2K at -50 ppm. Rounding the rate to 30
fraction bits adds about 0.0001 samples over that time.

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
a_asleep_enables_low           while asleep and not waking, the sequencer and retention
                               enables are low (only timer, tuner enable and keeper may run)
a_asleep_holds                 state, retained state, keeper output and stop hold while asleep
a_no_cancel_after_stop         no return to awake from a step after the window stopped
a_entry_bound                  every entry ends asleep or cancelled within 40 clocks
============================== ===============================================================

The prove task (``abc pdr``) proves all of them without a depth limit. The bmc task checks them to
depth 44. A bound of 39 fails in BMC, so 40 is tight at this size. It is the sum of the steps: up to
three boundary gaps, the FFT latency after the stop, ``SETTLE_CLOCKS + 1``, ``drain_timeout + 1``
(at most 8 here), the flush latency and the last idle wait. At full size the same sum gives three
symbol periods, plus the FFT and fine-timing latency after the last boundary (about 42,500 clocks
in 8K), plus 65, plus ``drain_timeout + 1``, plus the time the downstream takes for the two last
beats after a flush, plus one acquisition attempt for an entry that was not locked.

Commands, from the repository root::

    make test-power-ctrl
    cd dv/formal/power_ctrl && sby -f msh_power_ctrl.sby

The same testbench also runs in the simulator (every test passed with seed 1, and random with
seed 3), and the checker's assertions fire there as in Verilator. Coverage was not measured.

In the receiver
---------------

``msh_ofdm_rx`` runs the controller on the always-on clock with the hardware reset
(``sys_rst_n``). Its inputs are wired as follows.

* ``reg_pwr_sleep`` and ``reg_pwr_wake`` are the register file's ``sleep_request`` and
  ``wake_request``, and ``cfg`` is the applied configuration.
* ``track_pwr_locked`` is high while the receiver state is RX_TRACK, and ``track_pwr_rate`` is
  ``cfg.rate_nominal`` plus the tracking unit's ``rate_corr``.
* ``retain_in`` takes the NCO word, rate correction, integer offset and pilot phase from the
  tracking status, the tuner gain word, the mode and guard, the window position, the TPS word,
  lock and frame offset. Its ``valid`` is ``track_pwr_locked``. The loop integrators are not
  retained (zero).

Its outputs drive the receiver:

* Each clock gate enable is the group's run condition ANDed with the group enable, ORed with the
  group's busy flag (FFT and window: ``fft_busy``, carrier side: ``ce_busy`` and ``eq_busy``, fine
  timing: ``ft_busy``, acquisition: ``acq_busy`` and its done and fail pulses). The front end has
  no flag. ``pwr_acq_enable_allow`` gates only the acquisition's start pulses.
* ``pwr_win_stop`` is glue in the top: the window's enable drops in the clock of the first
  boundary it gives while the stop is high, and stays low until the stop falls. The next window
  begins a guard interval after that boundary, so nothing of the last symbol is lost, and the
  FFT keeps its own enable. ``msh_window`` is unchanged.
* ``pwr_ce_invalidate`` is ORed into the channel estimator's ``ce_invalidate`` with the lock loss
  event, and ``pwr_eq_flush`` goes to the equalizer's flush input.
* ``tuner_enable`` is the receiver's output of that name. ``pwr_reg_asleep`` is ``STATUS.ASLEEP``,
  and while it is high ``STATUS.RX_STATE`` reads SLEEP. The three events feed the ``SLEEP_DISCARD``,
  ``DRAIN_TIMEOUT`` and ``WAKE`` counters.

Cold restart
  The warm path of the tracking unit is not built, so every wake is a cold start. The top holds
  the core reset while ``pwr_reg_asleep`` is high (registered once, then through the core reset
  synchronizer, as for a stop), which clears every core unit; at the wake the reset is released
  two to three clocks after the groups are enabled and the receiver acquires as after a start.
  This needs no new port on the tracking unit and covers the warm and cold start pulses alike, so
  ``pwr_track_warm_start``, ``pwr_track_cold_start`` and ``pwr_keeper`` are not used. The output
  stage of the equalizer is on the hardware reset and is empty by then. A late wake still passes
  through one asleep clock and so restarts the same way.

Gain restore
  ``retain_out`` still captures at the gate, but only its tuner gain is used. On ``pwr_restore``
  (a valid retained state) the top raises ``cond_gain_restore`` with ``retain_out.tuner_gain`` and
  holds it until the core reset has been released, so the AGC loads the retained word in its first
  clock; with the AGC off the manual gain is used as always.

Through sleep the front end, acquisition, FFT, carrier side and fine timing clocks are gated and
their units are in reset. The register file, the power controller, the core reset synchronizers
and the top's few always-on flops (stop and sleep, window stop, gain restore, tuner gain word) run
on the always-on clock, each with its enable.

``make test-top`` runs two sleep cases in 2K (``dv/top/top_tests.json``):

================ ==============================================================================
test             what is checked
================ ==============================================================================
t2k_sleep        sleep requested through ``SLEEP`` while a symbol is on the stream, wake time 7
                 symbols, ``TUNER_LEAD`` 4,321: no symbol left open and ``tvalid`` low while
                 asleep, ``STATUS.ASLEEP`` and RX_STATE SLEEP read during sleep, ``tuner_enable``
                 falls after the request and rises exactly ``q + WAKE_TIME - TUNER_LEAD``, the
                 wake comes at ``q + WAKE_TIME`` (between the last asleep and first awake read,
                 read back to back), counters ``SLEEP_DISCARD`` 3, ``DRAIN_TIMEOUT`` 0, ``WAKE``
                 1, acquisition within 10 symbols of the wake, and at least 3 equalized symbols
                 after the wake with MER within 0.5 dB of the reference model
t2k_sleep_stall  the same with ``tready`` held low from the request until the ``DRAIN_TIMEOUT``
                 counter reads 1 (``DRAIN_TIMEOUT`` 3,000 clocks): after the release only the
                 presented beat and, inside a symbol, its closing beat leave (the FIFO behind
                 was dropped), ``DRAIN_TIMEOUT`` counter 1
t2k_sleep_agc    the same as t2k_sleep with the AGC on: the gain word 64 clocks after the wake
                 equals the word when the tuner went off (the AGC took the retained word).
                 Listed as a known failure: the harness allows one gain change per 2K symbol,
                 while the AGC changes it every 288 samples, so each update fails that check
================ ==============================================================================

With the AGC off (the first two cases) the gain check only shows that the manual word is kept.
In t2k_sleep_agc the word was 697 before sleep and after the wake, and every other check of the
run passed.

The AXI4-Stream checks of the harness (handshake, framing, count continuity) run throughout.
Both pass (``python3 dv/top/run_top.py --list quick --tests t2k_sleep t2k_sleep_stall``): acquisition
4.9 and 5.0 symbols after the wake, MER after the wake 17.34 dB against a reference of 17.47 dB,
and 8.64 dB against 9.01 dB in the stalled run (its channel, RA at seed 91, is a hard one).
With the flush input of the equalizer tied low in a copy of the design, t2k_sleep_stall fails
(68 beats left after the release). A wake request, a cancelled entry, a sleep before lock and the 4K and 8K modes are not run at the
top; the unit test covers them.
