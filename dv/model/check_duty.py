"""FFT duty at the top: the bound checker's closing line, with the engine's clock enable held to
the specification's limit in every 8K run at GI 1/32. The FFT and window group's gate is reported
beside it; the window fills through the whole useful part, so that gate is on nearly always."""

import re

from .params import MODE_CODE, GUARD_CODE, Geometry

DUTY_LINE = re.compile(r"fft duty: mode (\d+) guard (\d+), tracking clocks (\d+), "
                       r"group enabled clocks (\d+), engine enabled clocks (\d+)")
FFT_DUTY_LIMIT = 0.5  # the specification's limit, 8K at GI 1/32
MIN_TRACK_SYMBOLS = 4  # fewer tracking symbols than this measure nothing


def applies(config):
    return config["mode"] == "8K" and config["guard"] == "1/32"


def check_fft_duty(log, config, out):
    """Every 8K GI 1/32 run needs the line, enough tracking and a duty at or below the limit."""
    if not applies(config):
        return
    found = DUTY_LINE.findall(log)
    if not found:
        out.fail("fft duty: no closing line from the top's duty checker")
        return
    mode, guard, clocks, group, enabled = (int(v) for v in found[-1])
    g = Geometry(config["mode"], config["guard"], config.get("bandwidth", 8))
    if clocks < MIN_TRACK_SYMBOLS * g.clocks_per_symbol:
        out.fail(f"fft duty: {clocks} tracking clocks, fewer than {MIN_TRACK_SYMBOLS} symbols")
        return
    duty = enabled / clocks
    out.figures["fft_engine_duty_percent"] = round(100 * duty, 1)
    out.figures["fft_group_duty_percent"] = round(100 * group / clocks, 1)
    out.figures["fft_duty_tracking_symbols"] = round(clocks / g.clocks_per_symbol, 1)
    if (mode, guard) != (MODE_CODE["8K"], GUARD_CODE["1/32"]):
        out.fail(f"fft duty: the window ended in mode {mode} guard {guard}, not 8K GI 1/32")
    if duty > FFT_DUTY_LIMIT:
        out.fail(f"fft duty: FFT engine enabled {100 * duty:.1f}% of {clocks} tracking clocks, "
                 f"limit {100 * FFT_DUTY_LIMIT:.0f}%")


def self_checks(record):
    """The duty check passes 40%, fails 51%, a missing line, a short run and another mode."""
    from .check import Outcome
    config = {"mode": "8K", "guard": "1/32"}
    clocks = int(20 * Geometry("8K", "1/32").clocks_per_symbol)

    def verdict(log, test=config):
        out = Outcome()
        check_fft_duty(log, test, out)
        return out.passed

    def line(enabled, tracking=clocks, mode=2, guard=0):
        return (f"fft duty: mode {mode} guard {guard}, tracking clocks {tracking}, "
                f"group enabled clocks {tracking}, engine enabled clocks {enabled}\n")
    record("FFT duty check passes 40%, fails 51%, no line, 2 symbols and a 2K window",
           verdict(line(int(0.4 * clocks))) and not verdict(line(int(0.51 * clocks)))
           and not verdict("") and not verdict(line(1000, tracking=2000))
           and not verdict(line(int(0.4 * clocks), mode=0)), "8K GI 1/32")
