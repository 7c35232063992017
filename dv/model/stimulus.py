"""Stimulus of one top-level test: tuner-input samples, harness settings and the reference."""

import dataclasses
import json
import os

import numpy as np

from . import agc, channel, check, drift, maps, rx, tps, tx
from .params import (ADC_RATE_HZ, AGC_TARGET, BANDWIDTH_CODE, CLOCKS_PER_ADC_SAMPLE, GUARD_CODE,
                     MODE_CODE, OUT_FRAC_BITS, Geometry)

DEFAULTS = {
    "mode": "2K", "guard": "1/4", "bandwidth": 8, "profile": "AWGN", "snr_db": 25.0,
    "offset": 0.0, "ppm": 0.0, "doppler": 0.0, "constellation": "16QAM", "first_symbol": 0,
    "symbols": 24, "want_symbols": 8, "seed": 1, "level": 0.1, "manual_gain": 512, "agc": 0,
    "adc_w": 12, "ready_probability": 0.7, "ready_pace": "random", "stall_on": 0, "stall_off": 1,
    "hw_reset_at": 0, "hw_reset_len": 16, "soft_reset_at": 0, "soft_reset_len": 2000,
    "mode_auto": 1, "guard_auto": 1, "window_margin": 8, "settle_symbols": 4,
    "min_compared": 3, "mer_margin_db": 0.5, "expect_truncation": 0, "budget_factor": 1.0,
    "delay_step": 0, "delay_step_symbol": 0, "move_lag": 4, "echo_delay": 0.0, "echo_gain": 0.7,
    "adc_early_at": 0, "soft_reset_stall": 0, "csi_scale": 64,
    "sleep_after_symbols": 0, "sleep_wake_symbols": 0, "sleep_tuner_lead": 0,
    "sleep_drain_timeout": 65536, "sleep_stall": 0, "min_compared_after_wake": 3,
    "sleep_track_delay": 0.0, "sleep_warm": 0, "sleep_wake_request": 0.0,
    "cut": "", "cut_at_symbols": 0.0, "cut_len": 3000, "cut_stall": 0,
    "offset_ramp": 0.0, "ppm_ramp": 0.0,
    "blank": [], "tps_change_symbol": -1, "tps_change": {}, "tps_flip_symbol": -1,
    "reference": 1, "acq_timeout": -1, "end_at_symbols": 0, "reacquire_segment": 0,
    "branches": [], "branch_enable": None, "as_one_branch": 0, "branch_poll": 1,
}

# CTRL value that cuts the stream: a soft reset or a stop
CUT_CTRL = {"soft": 3, "stop": 0}

# clocks between STATUS reads until ACQ_DONE, for a test that checks ACQ_RESULT
ACQ_WATCH_CLOCKS = 64

# Settings of each branch after the first; branch 0 is the run's own channel
BRANCH_DEFAULTS = {"snr_db": None, "level": None, "fault": "", "code": [0, 0],
                   "signal_until_symbol": None, "gain": None}


def full_config(test: dict) -> dict:
    config = dict(DEFAULTS)
    config.update(test)
    return config


def signal_chain(c: dict):
    """Transmitter and channel of one full test config: geometry, sent signal, stream start,
    channel settings, ADC sample count and the analog stream at the ADC rate."""
    g, tx_result, start, chan, adc_count = transmission(c)
    analog, _ = channel.apply(tx_result.signal, g, chan, adc_count)
    return g, tx_result, start, chan, adc_count, analog


def branch_chain(c: dict):
    """signal_chain for every branch of the config: the same values and the branches' analog
    streams, branch 0 first and equal to signal_chain's stream."""
    g, tx_result, start, chan, adc_count = transmission(c)
    branches = [channel.Branch()]
    for settings in c["branches"]:
        b = dict(BRANCH_DEFAULTS, **settings)
        until = b["signal_until_symbol"]
        branches.append(channel.Branch(
            snr_db=b["snr_db"], level=b["level"], fault=b["fault"], code=tuple(b["code"]),
            signal_until=None if until is None else until * g.symbol_length))
    streams = channel.apply_branches(tx_result.signal, g, chan, branches, adc_count)
    return g, tx_result, start, chan, adc_count, branches, [analog for analog, _ in streams]


def branch_inputs(c: dict, branches, streams):
    """The reference receiver's samples of each branch, at the manual gain or the branch's own
    gain word."""
    gains = [c["manual_gain"]] + [dict(BRANCH_DEFAULTS, **b)["gain"] for b in c["branches"]]
    return [channel.receiver_input(channel.adc_words(
        analog, c["manual_gain"] if gain is None else gain, c["adc_w"], b), c["adc_w"], b)
        for b, analog, gain in zip(branches, streams, gains)]


def transmission(c: dict):
    g = Geometry(c["mode"], c["guard"], c["bandwidth"])
    info = tps.TpsInfo(mode=g.mode, guard=g.guard, constellation=c["constellation"])
    changed = dataclasses.replace(info, **c["tps_change"])
    tx_result = tx.transmit(tx.TxConfig(g, constellation=c["constellation"],
                                        first_symbol=c["first_symbol"], symbols=c["symbols"],
                                        seed=c["seed"], tps_change_at=c["tps_change_symbol"],
                                        tps_change_info=changed, tps_flip_at=c["tps_flip_symbol"]))
    # the transmitter is silent over each blank span of symbols, so the tuner sees noise alone
    for first, last in c["blank"]:
        tx_result.signal[first * g.symbol_length:last * g.symbol_length] = 0.0
    rng = np.random.default_rng(c["seed"] + 17)
    start = float(rng.uniform(0.1, 0.9) * g.symbol_length)
    adc_count = int((tx_result.signal.size - start - g.symbol_length) * ADC_RATE_HZ
                    / g.elementary_rate)
    chan = channel.ChannelConfig(profile=c["profile"], snr_db=c["snr_db"],
                                 offset_carriers=c["offset"], sampling_ppm=c["ppm"],
                                 doppler_hz=c["doppler"], level=c["level"], start=start,
                                 seed=c["seed"] + 5, delay_step=c["delay_step"],
                                 delay_step_at=c["delay_step_symbol"] * g.symbol_length,
                                 echo_delay=c["echo_delay"], echo_gain=c["echo_gain"],
                                 offset_ramp=c["offset_ramp"], ppm_ramp=c["ppm_ramp"],
                                 **channel.path_settings(c, g.elementary_rate))
    return g, tx_result, start, chan, adc_count


def generate(test: dict, outdir: str) -> dict:
    """Write adc.f32, harness.cfg and reference.npz for one test; return the full config."""
    c = full_config(test)
    os.makedirs(outdir, exist_ok=True)
    if c["branches"]:
        return generate_branches(c, outdir)
    g, tx_result, start, chan, adc_count, analog = signal_chain(c)
    write_stream(outdir, "adc.f32", analog)

    # reference receiver on the same ADC words at the manual gain
    adc = channel.adc_quantize(analog, c["manual_gain"], c["adc_w"])
    full = 2 ** (c["adc_w"] - 1) - 1
    # The reference follows a timing step move_lag symbols later. From 4 symbols on, no estimate
    # mixes pilots from before the step with pilots after the move, so outside the 7 symbols
    # around the step a correct phase alignment leaves no trace in the MER.
    moves = window_moves(c, g, start)
    # with ramps the reference is given the ideal clock and carrier correction
    ramped = c["offset_ramp"] or c["ppm_ramp"]
    samples = (adc[:, 0] + 1j * adc[:, 1]) / full
    if not c["reference"]:
        return generate_unreferenced(c, outdir, g, tx_result, start, adc_count)
    ref = rx.receive(samples, c["bandwidth"], ppm_correction=c["ppm"],
                     window_margin=c["window_margin"], window_moves=moves,
                     elementary=drift.elementary(samples, g, chan) if ramped else None,
                     restart_times=[last * g.symbol_length - start for _, last in c["blank"]])
    save_received(c, outdir, g, tx_result, start, ref)
    write_harness_config(c, outdir, g, adc_count)
    return c


def window_moves(c: dict, g: Geometry, start: float):
    step_time = (c["delay_step_symbol"] + c["move_lag"]) * g.symbol_length - start
    return [(step_time, c["delay_step"])] if c["delay_step"] else []


def save_received(c, outdir, g, tx_result, start, ref, extra=None):
    """The reference's symbols by transmitted index, saved with the transmission."""
    ref_eq, ref_csi, ref_mer = placed(c, g, tx_result, start, ref)
    save_reference(c, outdir, g, tx_result, start, ref_eq, ref_csi, ref_mer, extra)
    summary = {
        "acquisition": dataclasses.asdict(ref.acquisition), "integer_offset": ref.integer_offset,
        "window_start": ref.window_start, "reference_mer_db": [
            None if np.isnan(m) else round(float(m), 2) for m in ref_mer],
    }
    summary["acquisition"]["frac_offset"] = float(summary["acquisition"]["frac_offset"])
    with open(os.path.join(outdir, "reference.json"), "w") as f:
        json.dump(summary, f, indent=1)


def placed(c, g, tx_result, start, ref):
    """The reference's equalized carriers, CSI and MER by transmitted symbol index."""
    ramped = c["offset_ramp"] or c["ppm_ramp"]
    window_tx = start + (ref.window_times - ref.window_pos) * (1.0 + c["ppm"] * 1e-6)
    if ramped:
        window_tx = start + ref.window_times - ref.window_pos
    if c["delay_step"]:
        window_tx -= np.where(window_tx >= c["delay_step_symbol"] * g.symbol_length,
                              c["delay_step"], 0)
    tx_index = np.floor(window_tx / g.symbol_length).astype(int)
    ref_mer = np.full(tx_result.carriers.shape[0], np.nan)
    ref_eq = np.full(tx_result.carriers.shape, np.nan + 0j)
    ref_csi = np.full(tx_result.carriers.shape, np.nan)
    limit = (2 ** 15 - 1) / 2 ** OUT_FRAC_BITS
    for i in np.flatnonzero(ref.estimated):
        j = tx_index[i]
        if 0 <= j < tx_result.carriers.shape[0]:
            z = ref.equalized[i]
            z = np.clip(z.real, -limit, limit) + 1j * np.clip(z.imag, -limit, limit)
            ref_eq[j] = z
            ref_csi[j] = ref.csi[i]
            ref_mer[j] = rx.mer_db(z, tx_result.carriers[j], tx_result.data_mask[j])
    # time interpolation reaches three symbols ahead, into the blank span
    for first, last in c["blank"]:
        ref_mer[max(first - 3, 0):last] = np.nan
    return ref_eq, ref_csi, ref_mer


def write_stream(outdir: str, name: str, values: np.ndarray):
    """Interleaved I/Q as 32-bit floats, the harness's stimulus format."""
    np.stack([values.real, values.imag], axis=1).astype(np.float32).tofile(
        os.path.join(outdir, name))


def expected_gain_word(analog: np.ndarray, target: int = AGC_TARGET) -> float:
    """The tuner word at which the mean ADC power of a stream meets the AGC target, by the tuner
    law and the ADC scale of the channel model."""
    power = float(np.mean(np.abs(analog) ** 2))
    return channel.GAIN_MID + channel.GAIN_STEPS_PER_20DB / 2 * np.log10(
        target / 2 ** 16 / power)


def generate_branches(c: dict, outdir: str, timing: dict = None) -> dict:
    """generate for a two-branch test: adc.f32 and adc1.f32, and the reference of the model's
    combiner over the branches that BRANCH_ENABLE enables. With as_one_branch the enabled branch's
    stream alone goes to adc.f32, for the one-branch build's run of the same stimulus.

    timing: the run's own acquisition clock and end of the first AGC block (rereference), with
    which the reference is formed again after the run; the streams and settings stay."""
    g, tx_result, start, chan, adc_count, branches, streams = branch_chain(c)
    inputs = branch_inputs(c, branches, streams)
    timing = timing or {}
    agc_words = None
    if c["agc"] and timing.get("agc_first_end") is not None:
        # each branch quantized at the word sequence of its own AGC loop
        # the loop sees the harness's tuner input, the streams as written in 32-bit floats
        sequences = [agc.word_sequence(analog.astype(np.complex64).astype(complex), c["adc_w"],
                                       timing["agc_first_end"], c["manual_gain"])[0]
                     for analog in streams]
        agc_words = np.array(sequences)
        inputs = [channel.receiver_input(channel.adc_words(analog, words, c["adc_w"], b),
                                         c["adc_w"], b)
                  for b, analog, words in zip(branches, streams, sequences)]
    elif c["agc"]:
        # before the run the reference takes the word at which each branch's loop settles
        inputs = [channel.receiver_input(channel.adc_words(
            analog, int(round(expected_gain_word(analog))), c["adc_w"], b), c["adc_w"], b)
            for b, analog in zip(branches, streams)]
    mask = c["branch_enable"] or (1 << len(branches)) - 1
    enabled = [a for a in range(len(branches)) if mask >> a & 1]
    if c["offset_ramp"] or c["ppm_ramp"]:
        raise ValueError("two-branch stimulus has no ramp reference")
    if c["as_one_branch"]:
        if len(enabled) != 1:
            raise ValueError("a one-branch twin needs exactly one enabled branch")
        chosen = enabled[0]
        branches, streams, inputs = [branches[chosen]], [streams[chosen]], [inputs[chosen]]
        enabled = [0]
    raw = [b.fault in channel.ADC_FAULTS for b in branches]
    for a, (branch, analog) in enumerate(zip(branches, streams)):
        if timing:
            break
        name = "adc.f32" if a == 0 else f"adc{a}.f32"
        if branch.fault == "stuck":
            analog = np.full(analog.size, branch.code[0] + 1j * branch.code[1])
        elif branch.fault == "zeros":
            analog = np.zeros(analog.size, complex)
        write_stream(outdir, name, analog)
    restarts = [last * g.symbol_length - start for _, last in c["blank"]]
    enable_at = [0 if a in enabled else None for a in range(len(branches))]
    ref = rx.receive_branches(inputs, c["bandwidth"], ppm_correction=c["ppm"],
                              window_margin=c["window_margin"],
                              window_moves=window_moves(c, g, start), restart_times=restarts,
                              enable_at=enable_at, acquired_clock=timing.get("acquired_clock"),
                              adc_w=c["adc_w"])
    extra = {"weights": ref.states.weights, "branch_enabled": np.array(enable_at) == 0,
             "gain_words": np.array([np.nan if r else expected_gain_word(x)
                                     for r, x in zip(raw, streams)])}
    if timing.get("acquired_clock") is not None:
        extra["acquired_clock"] = np.array(timing["acquired_clock"])
    if agc_words is not None:
        extra["agc_words"] = agc_words
    # each enabled branch received alone, for the combining gain
    if len(enabled) > 1 and c.get("single_branch_mer"):
        singles = []
        for a in enabled:
            alone = rx.receive_branches([inputs[a]], c["bandwidth"], ppm_correction=c["ppm"],
                                        window_margin=c["window_margin"],
                                        window_moves=window_moves(c, g, start),
                                        restart_times=restarts)
            singles.append(placed(c, g, tx_result, start, alone)[2])
        extra["single_mer"] = np.array(singles)
    save_received(c, outdir, g, tx_result, start, ref, extra)
    if timing:
        return c
    write_harness_config(c, outdir, g, adc_count)
    with open(os.path.join(outdir, "harness.cfg"), "a") as f:
        if len(branches) > 1:
            f.write(f"stimulus1 {os.path.join(outdir, 'adc1.f32')}\n")
            f.write(f"stimulus1_raw {int(raw[1])}\n")
        if raw[0]:
            raise ValueError("branch 0 has no ADC fault setting")
        f.write(f"branch_enable {1 if c['as_one_branch'] else mask}\n")
        f.write(f"branch_poll {c['branch_poll']}\n")
    return c


def tx_clock(c: dict, g: Geometry, start: float, symbol: int) -> int:
    """Clock at which transmitted symbol index symbol begins at the tuner input."""
    adc = (symbol * g.symbol_length - start) * ADC_RATE_HZ / g.elementary_rate
    return int(adc * (1.0 + c["ppm"] * 1e-6) * CLOCKS_PER_ADC_SAMPLE)


def save_reference(c, outdir, g, tx_result, start, ref_eq, ref_csi, ref_mer, extra=None):
    extra = dict(extra or {})
    if c["tps_change_symbol"] >= 0:
        extra["tps_words_after"] = np.array([tx_result.tps_words_after[f] for f in range(4)])
        extra["tps_change_clock"] = np.array(tx_clock(c, g, start, c["tps_change_symbol"]))
    if c["blank"]:
        extra["blank_clocks"] = np.array([[tx_clock(c, g, start, first),
                                           tx_clock(c, g, start, last)]
                                          for first, last in c["blank"]])
    np.savez_compressed(
        os.path.join(outdir, "reference.npz"), carriers=tx_result.carriers,
        data_mask=tx_result.data_mask, scattered=tx_result.scattered,
        continual=tx_result.continual, tps_carrier=tx_result.tps_carrier,
        positions=tx_result.positions, ref_eq=ref_eq, ref_csi=ref_csi, ref_mer=ref_mer,
        tps_words=np.array([tx_result.tps_words[f] for f in range(4)]),
        symbol_clocks=g.clocks_per_symbol, start=start, **extra)


def generate_unreferenced(c, outdir, g, tx_result, start, adc_count):
    """A stream with no signal to receive: no reference symbols, only the harness settings."""
    shape = tx_result.carriers.shape
    save_reference(c, outdir, g, tx_result, start, np.full(shape, np.nan + 0j),
                   np.full(shape, np.nan), np.full(shape[0], np.nan))
    write_harness_config(c, outdir, g, adc_count)
    return c


def write_harness_config(c, outdir, g, adc_count):
    clocks = adc_count * CLOCKS_PER_ADC_SAMPLE
    budget = int(min(clocks - 64, c["budget_factor"] * clocks))
    lines = {
        "stimulus": os.path.join(outdir, "adc.f32"),
        "beats": os.path.join(outdir, "beats.bin"),
        "status": os.path.join(outdir, "status.txt"),
        "mode": MODE_CODE[c["mode"]], "guard_code": GUARD_CODE[c["guard"]],
        "mode_auto": c["mode_auto"], "guard_auto": c["guard_auto"],
        "bandwidth_code": BANDWIDTH_CODE[c["bandwidth"]],
        "rate_nominal": int(round(ADC_RATE_HZ / g.elementary_rate * 2 ** 30)),
        "carriers": g.carriers, "manual_gain": c["manual_gain"], "agc": c["agc"],
        "seed": c["seed"], "ready_probability": c["ready_probability"],
        "ready_pace": c["ready_pace"], "stall_on": c["stall_on"], "stall_off": c["stall_off"],
        "hw_reset_at": c["hw_reset_at"], "hw_reset_len": c["hw_reset_len"],
        "soft_reset_at": c["soft_reset_at"], "soft_reset_len": c["soft_reset_len"],
        "soft_reset_stall": c["soft_reset_stall"], "adc_early_at": c["adc_early_at"],
        "csi_scale": c["csi_scale"],
        "sleep_after_symbols": c["sleep_after_symbols"],
        "sleep_wake_time": int(round(c["sleep_wake_symbols"] * g.clocks_per_symbol)),
        "sleep_tuner_lead": c["sleep_tuner_lead"], "sleep_drain_timeout": c["sleep_drain_timeout"],
        "sleep_stall": c["sleep_stall"],
        "sleep_track_delay": int(round(c["sleep_track_delay"] * g.clocks_per_symbol)),
        "sleep_warm": c["sleep_warm"],
        "sleep_wake_request": int(round(c["sleep_wake_request"] * g.clocks_per_symbol)),
        "cycle_budget": budget, "want_symbols": c["want_symbols"],
        "end_at": int(round(c["end_at_symbols"] * g.clocks_per_symbol)),
        "reacquire_segment": c["reacquire_segment"],
    }
    if c["acq_timeout"] >= 0:
        lines["acq_timeout"] = c["acq_timeout"]
    if c.get("acq_result_check"):
        lines["acq_watch"] = ACQ_WATCH_CLOCKS
    if c["cut"]:
        lines.update({"cut_at": int(round(c["cut_at_symbols"] * g.clocks_per_symbol)),
                      "cut_ctrl": CUT_CTRL[c["cut"]], "cut_len": c["cut_len"],
                      "cut_stall": c["cut_stall"]})
    if c.get("branch_registers"):
        lines["branch_registers"] = 1
        if not c["branches"]:
            lines["branch_enable"] = 1
    for mode in ("2K", "4K", "8K"):
        cp, tps_list = maps.carrier_maps(mode)
        lines["cp_" + mode] = " ".join(str(k) for k in cp)
        lines["tps_" + mode] = " ".join(str(k) for k in tps_list)
    with open(os.path.join(outdir, "harness.cfg"), "w") as f:
        for key, value in lines.items():
            f.write(f"{key} {value}\n")


def expected_beats(outdir: str, mode: str, count: int = None):
    """Beats an ideal design would send for the reference's symbols, as (tdata, tuser, tlast)."""
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    cp, tps_list = maps.carrier_maps(mode)
    words = []
    csi_unit = 64.0 / np.nanmean(ref["ref_csi"])
    for j in np.flatnonzero(~np.isnan(ref["ref_mer"]))[:count]:
        z = ref["ref_eq"][j]
        position = int(ref["positions"][j])
        user = (position % 68) | ((position // 68) << 7) | ((position % 272) << 9)
        for k in range(z.size):
            re = int(np.clip(np.rint(z[k].real * 2 ** OUT_FRAC_BITS), -32768, 32767)) & 0xFFFF
            im = int(np.clip(np.rint(z[k].imag * 2 ** OUT_FRAC_BITS), -32768, 32767)) & 0xFFFF
            csi = min(255, int(ref["ref_csi"][j][k] * csi_unit))
            data = re | (im << 16) | (csi << 32) | (k << 40)
            data |= int(ref["scattered"][j][k]) << 53
            data |= int(ref["continual"][k]) << 54
            data |= int(ref["tps_carrier"][k]) << 55
            data |= 1 << 57
            last = int(k == z.size - 1)
            words.append((data, user, last))
    return words


def run_timing(outdir: str) -> dict:
    """The clocks of a finished run that the two-branch reference follows: the last STATUS read
    before ACQUIRED showed after the last run start, and the end of the first AGC block, from the
    first word change the harness logs after the reset's load (shown 10 clocks after the block's
    last sample is taken)."""
    timing = {}
    status = check.read_status(os.path.join(outdir, "status.txt"))
    run = [int(e[1]) for e in status if e[0] == "run"]
    polls = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "status"]
    if run:
        after = [(cycle, value) for cycle, value in polls if cycle > run[-1]]
        for index, (cycle, value) in enumerate(after):
            if (value >> 4) & 1:
                timing["acquired_clock"] = after[index - 1][0] if index else run[-1]
                break
    changes = []
    path = os.path.join(outdir, "harness.log")
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                parts = line.split()
                if len(parts) == 5 and parts[1] in ("tuner_gain", "tuner1_gain") \
                        and parts[2] != "0" and parts[0].startswith("@"):
                    changes.append(int(parts[0][1:-1]))
    if changes:
        timing["agc_first_end"] = (min(changes) - 10) // CLOCKS_PER_ADC_SAMPLE
    return timing


def rereference(test: dict, outdir: str) -> dict:
    """The two-branch reference formed again from the run's own timing (run_timing); returns the
    timing used."""
    c = full_config(test)
    timing = run_timing(outdir)
    if c["branches"] and c["reference"] and timing:
        generate_branches(c, outdir, timing)
    return timing
