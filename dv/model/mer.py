"""MER of the design's equalized data carriers against the model's, with the saturation rule."""

import math
from dataclasses import dataclass

import numpy as np

from .params import OUT_FRAC_BITS, OUT_IQ_W

# The model clips to +-(2^15 - 1) LSB, so the design's -2^15 counts as saturated with it
LIMIT_LSB = 2 ** (OUT_IQ_W - 1) - 1
SATURATION_SHARE = 1.0 / 5000  # design-only saturations allowed per compared data carrier
SATURATION_LEAST = 1
SATURATION_SIGMAS = 3
FAILURE = "saturation"  # begins the failure line of the rule


def saturated(values):
    """I or Q of each value at the output format's limit, once rounded to the format."""
    scaled = np.asarray(values) * 2.0 ** OUT_FRAC_BITS
    with np.errstate(invalid="ignore"):
        return ((np.rint(np.abs(scaled.real)) >= LIMIT_LSB)
                | (np.rint(np.abs(scaled.imag)) >= LIMIT_LSB))


def _db(power, error):
    if np.isnan(error):
        return float("nan")
    return float(10 * np.log10(power / max(error, 1e-30)))


@dataclass
class SymbolPool:
    """Error sums of one output symbol over the data carriers that both pools keep."""

    key: int  # clock of the symbol's first beat, which names it within a run
    symbol: int  # transmitted index
    carriers: int  # data carriers compared, left-out ones included
    usable: np.ndarray  # carrier mask of the kept data carriers
    power: float
    design_error: float
    model_error: float
    left_out: list  # (carrier, design value, model value) of each left-out carrier
    design_only: int  # left out because the design saturates where the model does not
    model_only: int = 0  # left out because the model saturates where the design does not

    @property
    def design_db(self):
        return _db(self.power, self.design_error)

    @property
    def model_db(self):
        return _db(self.power, self.model_error)


def symbol_pool(design, model, sent, mask, symbol, key):
    """A data carrier whose I or Q is saturated in the design or in the model has no usable
    value, so it leaves both pools."""
    design_hit = saturated(design) & mask
    model_hit = saturated(model) & mask
    usable = mask & ~design_hit & ~model_hit
    a = sent[usable]
    left = np.flatnonzero(design_hit | model_hit)
    return SymbolPool(
        key=int(key), symbol=int(symbol), carriers=int(np.count_nonzero(mask)), usable=usable,
        power=float(np.sum(np.abs(a) ** 2)),
        design_error=float(np.sum(np.abs(design[usable] - a) ** 2)),
        model_error=float(np.sum(np.abs(model[usable] - a) ** 2)),
        left_out=[(int(k), complex(design[k]), complex(model[k])) for k in left],
        design_only=int(np.count_nonzero(design_hit & ~model_hit)),
        model_only=int(np.count_nonzero(model_hit & ~design_hit)))


@dataclass
class SaturationCount:
    """Data carriers compared (C), and those at the limit in the design alone (d) and in the
    model alone (m)."""

    compared: int
    design_only: int
    model_only: int

    @property
    def allowance(self):
        return max(SATURATION_LEAST, SATURATION_SHARE * self.compared)

    @property
    def model_bound(self):
        # If both saturate at the same rate, each of the d + m one-sided carriers is the design's
        # or the model's with equal odds, so d - m has a spread of sqrt(d + m).
        return self.model_only + SATURATION_SIGMAS * math.sqrt(self.design_only + self.model_only)

    @property
    def failed(self):
        return self.design_only > self.allowance and self.design_only > self.model_bound

    def text(self):
        return (f"d {self.design_only}, m {self.model_only}, C {self.compared}, allowance "
                f"{self.allowance:.2f}, m + 3 sqrt(d + m) {self.model_bound:.2f}")

    def failure(self):
        return f"{FAILURE}: the design saturates more often than the model ({self.text()})"

    def figures(self):
        return {"compared": self.compared, "design_only": self.design_only,
                "model_only": self.model_only, "allowance": round(self.allowance, 2),
                "model_bound": round(self.model_bound, 2)}


def pooled(pools):
    """Design and model MER in dB over the kept carriers of the given symbols."""
    pools = list(pools)
    power = sum(p.power for p in pools)
    return (_db(power, sum(p.design_error for p in pools)),
            _db(power, sum(p.model_error for p in pools)))


def record(out, name, pools):
    """The left-out carriers of one comparison go into its figures, and its symbols into the
    run's count of saturations."""
    pools = list(pools)
    left = [value for p in pools for value in p.left_out]
    design = sum(1 for _, d, _ in left if saturated(d))
    model = sum(1 for _, _, m in left if saturated(m))
    out.figures[f"{name}_left_out"] = (
        f"{len(left)} of {sum(p.carriers for p in pools)} data carriers (design {design}, "
        f"model {model}, design only {sum(p.design_only for p in pools)}, model only "
        f"{sum(p.model_only for p in pools)})")
    for p in pools:
        out.mer_pools.setdefault(p.key, p)


def judge(out):
    """Every saturated carrier of the run's comparisons is listed, and the run fails when the
    design saturates more often than the model (SaturationCount)."""
    pools = sorted(out.mer_pools.values(), key=lambda p: p.key)
    count = SaturationCount(compared=sum(p.carriers for p in pools),
                            design_only=sum(p.design_only for p in pools),
                            model_only=sum(p.model_only for p in pools))

    def text(value):
        return f"{value.real:.2f}{value.imag:+.2f}j"
    out.figures["saturated"] = dict(
        count.figures(), carriers=[f"s{p.symbol} k{k} design {text(d)} model {text(m)}"
                                   for p in pools for k, d, m in p.left_out])
    if count.failed:
        out.fail(count.failure())
