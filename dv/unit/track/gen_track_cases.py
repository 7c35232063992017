"""Writes the tracking unit test script: commands, carrier streams and expected results."""

import argparse
import math

import numpy as np

import track_model as tm

CP_MAP_DEPTH = 512
COHERENCE_RESET = 0xE0
RATIO_RESET = 0x30
STATE = {"idle": 0, "acquire": 1, "set": 2, "search": 3, "track": 4}


class Script:
    def __init__(self, rng, ce_w):
        self.rng = rng
        self.ce_w = ce_w
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))


def make_cp_list(rng, k_active, count):
    picks = rng.choice(np.arange(k_active), size=count, replace=False)
    return sorted(int(p) for p in picks)


class Case:
    """One configuration: mode, layout, search and loop settings."""

    def __init__(self, script, mode, k_active, cp_base, cp_list, span, ratio, retries,
                 bandwidth=0, kp=2, ki=3, lock_loss=3, sampling_kp=2,
                 sampling_ki=3, coherence=COHERENCE_RESET):
        self.s = script
        self.mode = mode
        self.k_active = k_active
        self.cp_list = cp_list
        self.span = span
        self.ratio = ratio
        self.coherence = coherence
        self.bandwidth = bandwidth
        self.tps_list = make_cp_list(script.rng, k_active, 17)
        self.tx = tm.Transmitter(script.rng, k_active, cp_list, self.tps_list, 0x002D, 0xACE1)
        # nominal resampler step 14 / BW with 30 fraction bits, written as a signed 32-bit word
        nominal = int(round(14.0 / tm.BANDWIDTH_MHZ[bandwidth] * (1 << 30)))
        nominal -= (1 << 32) if nominal >= (1 << 31) else 0
        script.add("cfg", mode, k_active, cp_base, len(cp_list), span, ratio, retries, kp, ki,
                   lock_loss, bandwidth, sampling_kp, sampling_ki, nominal, coherence)
        script.add("cpmap", cp_base, len(cp_list), *cp_list)

    def acq_done(self, guard, start, cfo_carriers):
        cfo_q16 = int(round(cfo_carriers * 65536))
        word = tm.nco_word(cfo_q16 << 8, self.bandwidth, self.mode)
        self.s.add("acq_done", self.mode, guard, start, cfo_q16 & 0xFFFF, word)

    def search_walk(self, frame_symbol, offset, channel, corrupt=False):
        x = self.tx.symbol(frame_symbol)
        if corrupt:
            x = x * np.exp(2j * math.pi * self.s.rng.uniform(size=len(x)))
        phase = self.s.rng.uniform(0, 2 * math.pi)
        return tm.receive_search_walk(self.s.rng, x, offset, phase, channel, 20.0, self.s.ce_w)

    def symbol(self, count, win_pos, walk):
        self.s.add("symbol", count, win_pos, 1, len(walk))
        self.s.lines.extend(f"{re} {im} 0" for re, im in walk)

    def pair(self, offset, frame_symbol_b, count_a, win_pos, expect_ok=True, corrupt=False,
             boundary_first=True):
        n = tm.fft_size(self.mode)
        channel = tm.two_path_channel(self.s.rng, self.k_active + 2 * tm.SEARCH_SPAN, n)
        walk_a = self.search_walk(frame_symbol_b - 1, offset, channel)
        walk_b = self.search_walk(frame_symbol_b, offset, channel, corrupt)
        count_b = (count_a + 1) % tm.SYM_MOD
        ok, found, pilot, best, runner = tm.offset_search(
            [w for w in walk_a], [w for w in walk_b], self.cp_list, self.span, self.ratio,
            count_b, self.s.ce_w, self.coherence)
        if expect_ok:
            assert ok and found == offset, (ok, found, offset, best, runner)
            assert pilot == (frame_symbol_b - count_b) % 4, (pilot, frame_symbol_b, count_b)
        else:
            assert not ok, (found, best, runner)
        if boundary_first:
            self.s.add("boundary")
        self.symbol(count_a, win_pos, walk_a)
        self.s.add("boundary")
        self.symbol(count_b, win_pos, walk_b)
        self.s.add("expect_search", int(ok), found, pilot)

    def walk_pair(self, walk_a, walk_b, count_a, win_pos):
        """A pair of given walks; the model's result is expected and returned."""
        count_b = (count_a + 1) % tm.SYM_MOD
        detail = tm.offset_search_detail([walk_a], [walk_b], self.cp_list, self.span, self.ratio,
                                         count_b, self.s.ce_w, self.coherence)
        self.s.add("boundary")
        self.symbol(count_a, win_pos, walk_a)
        self.s.add("boundary")
        self.symbol(count_b, win_pos, walk_b)
        self.s.add("expect_search", int(detail["success"]), detail["offset"],
                   detail["pilot_phase"])
        return detail


# Static rural channel whose continual pilots sit in the weak parts of the band (2K, 8 MHz):
# delays in us and complex gains
SELECTIVE_DELAYS = (0.0, 0.1, 0.2, 0.3, 0.4, 0.5)
SELECTIVE_GAINS = (-0.374 - 0.163j, 0.752 + 0.034j, -0.419 + 0.169j, 0.041 - 0.213j,
                   0.030 + 0.083j, 0.092 - 0.011j)


def selective_channel(k_active, offset):
    """Channel per walk index of a search walk at integer offset, unit mean power in the band."""
    useful_us = 2048 * 7 / 64
    k = np.arange(k_active + 2 * tm.SEARCH_SPAN) - tm.SEARCH_SPAN - offset - (k_active - 1) // 2
    response = sum(g * np.exp(-2j * math.pi * k * d / useful_us)
                   for g, d in zip(SELECTIVE_GAINS, SELECTIVE_DELAYS))
    band = np.abs(k) <= (k_active - 1) // 2
    return response / math.sqrt(np.mean(np.abs(response[band]) ** 2))


def coherence_cases(s, rng, cp_2k):
    """The coherence test: a selective channel that the ratio test refuses, noise and pilotless
    data, and both sides of the threshold on store contents set directly."""
    ce_w = s.ce_w
    # (a) offset +2 on the selective channel at 40 dB with the reset RATIO and COHERENCE: a draw
    # whose ratio test fails, so that the lock comes from the coherence test alone
    case = Case(s, 0, 1705, 7, cp_2k, 64, RATIO_RESET, 2)
    # the drawn TPS list may fall on a continual pilot, which a real map never does
    case.tx.tps -= set(cp_2k)
    channel = selective_channel(1705, 2)
    for _ in range(200):
        phase = rng.uniform(0, 2 * math.pi)
        walk_a = tm.receive_search_walk(rng, case.tx.symbol(4), 2, phase, channel, 40.0, ce_w)
        walk_b = tm.receive_search_walk(rng, case.tx.symbol(5), 2, phase + 0.4, channel, 40.0,
                                        ce_w)
        detail = tm.offset_search_detail([walk_a], [walk_b], cp_2k, 64, RATIO_RESET, 31, ce_w,
                                         COHERENCE_RESET)
        if not detail["ratio_pass"]:
            break
    assert not detail["ratio_pass"] and detail["success"] and detail["offset"] == 2, detail
    assert detail["pilot_phase"] == (5 - 31) % 4, detail
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 4000, 0.01)
    case.walk_pair(walk_a, walk_b, 30, 5)
    s.add("expect_state", STATE["track"])
    s.add("expect_events", 1, 0, 0, 0)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # (b) noise only, then random data with no pilot at any candidate on the selective channel:
    # two failures with one retry restart acquisition
    case = Case(s, 0, 1705, 7, cp_2k, 64, RATIO_RESET, 1)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 4000, 0.0)
    silent = np.zeros(1705)
    walks = [tm.receive_search_walk(rng, silent, 0, 0.0, channel, 0.0, ce_w) for _ in range(2)]
    detail = case.walk_pair(walks[0], walks[1], 50, 3)
    assert not detail["success"], detail
    s.add("expect_state", STATE["search"])
    walks = []
    for _ in range(2):
        data = (rng.choice([-1, 1], 1705) + 1j * rng.choice([-1, 1], 1705)) / math.sqrt(2)
        walks.append(tm.receive_search_walk(rng, data, 0, 0.3, channel, 40.0, ce_w))
    detail = case.walk_pair(walks[0], walks[1], 52, 3)
    assert not detail["success"], detail
    s.add("expect_acq_start")
    s.add("expect_events", 1, 0, 2, 0)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # (c) products set directly: walk A holds 32 in every store value, so d equals walk B's
    # store value. Offset -7 carries 15 pilots of d = 8, one of d = -8 and the rest 0, which is
    # |S| = 112 against A = 128, exactly 224/256; other bins carry small random products. RATIO
    # 0xFF fails, COHERENCE 224 meets the boundary and fails, 223 passes. Then random pilot
    # phases around one direction, at the largest passing COHERENCE and one above.
    unit = 1 << (ce_w - 8)
    length = 1705 + 2 * tm.SEARCH_SPAN
    walk_a = [(32 * unit, 0)] * length
    values = [(int(rng.integers(-3, 4)), int(rng.integers(-3, 4))) for _ in range(length)]
    for j, c in enumerate(cp_2k):
        values[c + tm.SEARCH_SPAN - 7] = (8, 0) if j < 15 else ((-8, 0) if j == 15 else (0, 0))
    exact_b = [(re * unit, im * unit) for re, im in values]
    values = [(int(rng.integers(-3, 4)), int(rng.integers(-3, 4))) for _ in range(length)]
    for c in cp_2k:
        angle = 0.6 + rng.normal(0, 0.45)
        size = rng.uniform(4, 20)
        values[c + tm.SEARCH_SPAN + 23] = (int(round(size * math.cos(angle))),
                                           int(round(size * math.sin(angle))))
    spread_b = [(re * unit, im * unit) for re, im in values]
    spread = tm.offset_search_detail([walk_a], [spread_b], cp_2k, 64, 0xFF, 0, ce_w, 1)
    limit = max(c for c in range(1, 256)
                if spread["best"] * 65536 > c * c * spread["amplitude"] ** 2)
    assert spread["offset"] == 23 and not spread["ratio_pass"] and limit < 255, (spread, limit)
    for walk_b, coherence, offset, lock in ((exact_b, 224, -7, False), (exact_b, 223, -7, True),
                                            (spread_b, limit, 23, True),
                                            (spread_b, limit + 1, 23, False)):
        case = Case(s, 0, 1705, 7, cp_2k, 64, 0xFF, 2, coherence=coherence)
        s.add("run", 1)
        s.add("expect_acq_start")
        case.acq_done(0, 4000, 0.0)
        detail = case.walk_pair(walk_a, walk_b, 90, 6)
        assert detail["offset"] == offset and detail["success"] == lock, (coherence, detail)
        assert not detail["ratio_pass"], detail
        s.add("expect_state", STATE["track"] if lock else STATE["search"])
        s.add("run", 0)
        s.add("expect_state", STATE["idle"])


BRANCH_STATE = {"off": 0, "settling": 1, "capturing": 2, "in_service": 3}
WEIGHT_ONE = 32768


def two_branch_walks(case, frame_symbol, offsets, gains, channels):
    """Search walks of one symbol on both branches: one transmitted symbol, each branch with its
    own channel, gain, phase and noise, and its own integer offset where a case needs one."""
    x = case.tx.symbol(frame_symbol)
    walks = []
    for offset, gain, channel in zip(offsets, gains, channels):
        phase = case.s.rng.uniform(0, 2 * math.pi)
        walks.append(tm.receive_search_walk(case.s.rng, x * gain, offset, phase, channel, 20.0,
                                            case.s.ce_w))
    return walks


def two_branch_pair(case, offsets, gains, service, frame_symbol_b, count_a, win_pos):
    """A search pair on both branches; the model sums the branches in service."""
    n = tm.fft_size(case.mode)
    length = case.k_active + 2 * tm.SEARCH_SPAN
    channels = [tm.two_path_channel(case.s.rng, length, n) for _ in offsets]
    walks_a = two_branch_walks(case, frame_symbol_b - 1, offsets, gains, channels)
    walks_b = two_branch_walks(case, frame_symbol_b, offsets, gains, channels)
    count_b = (count_a + 1) % tm.SYM_MOD
    used = [a for a in range(2) if service[a]]
    ok, found, pilot, best, runner = tm.offset_search_branches(
        [walks_a[a] for a in used], [walks_b[a] for a in used], case.cp_list, case.span,
        case.ratio, count_b, case.s.ce_w, case.coherence)
    for count, walks in ((count_a, walks_a), (count_b, walks_b)):
        case.s.add("boundary")
        case.s.add("symbol2", count, win_pos, 1, len(walks[0]))
        case.s.lines.extend(f"{r0} {i0} {r1} {i1} 0"
                            for (r0, i0), (r1, i1) in zip(walks[0], walks[1]))
    case.s.add("expect_search", int(ok), found, pilot)
    return ok, found, pilot


def two_branch_cases(s, cp_2k):
    """Cold starts of the two-branch build: branch states at the attempt and after acquisition,
    and the integer search over the branches in service."""
    capturing = BRANCH_STATE["capturing"]
    in_service = BRANCH_STATE["in_service"]
    # branch 0 carries noise only, branch 1 the signal; both take part
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2)
    s.add("participants", 3)
    s.add("run", 1)
    s.add("expect_acq_start")
    s.add("expect_branches", capturing, 0, capturing, 0)
    case.acq_done(0, 2000, 0.01)
    s.add("expect_branches", in_service, WEIGHT_ONE, in_service, WEIGHT_ONE)
    ok, found, _ = two_branch_pair(case, (33, 33), (0.0, 1.0), (1, 1), 9, 20, 4)
    assert ok and found == 33, (ok, found)
    s.add("expect_state", STATE["track"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # branch 1 10 dB below branch 0
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 2000, -0.02)
    ok, found, _ = two_branch_pair(case, (-45, -45), (1.0, 0.316), (1, 1), 14, 71, 4)
    assert ok and found == -45, (ok, found)
    s.add("expect_state", STATE["track"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # only branch 0 passed acquisition: branch 1 captures, weight zero, and stays out of the
    # search although it carries a strong signal at another offset
    s.add("participants", 1)
    s.add("run", 1)
    s.add("expect_acq_start")
    s.add("expect_branches", capturing, 0, capturing, 0)
    case.acq_done(0, 2000, 0.0)
    s.add("expect_branches", in_service, WEIGHT_ONE, capturing, 0)
    ok, found, _ = two_branch_pair(case, (12, -30), (1.0, 1.0), (1, 0), 22, 100, 4)
    assert ok and found == 12, (ok, found)
    s.add("expect_state", STATE["track"])
    # tracked symbols on branch 0 with branch 1 silent: both are measured, branch 0 qualifies
    # and branch 1, with no pilot power, does not
    s.add("symbol_gap", 400)
    s.add("clean_symbols", 3, 0)
    s.add("expect_branch_status", 1, 1, 1, 1, 0, 0)
    s.add("symbol_gap", 80)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])
    s.add("participants", 3)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--ce-w", type=int, default=12)
    parser.add_argument("--antennas", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    s = Script(rng, args.ce_w)

    cp_2k = make_cp_list(rng, 1705, 45)
    cp_8k = make_cp_list(rng, 6817, 177)

    # 8K with the reset loop gains, the acquisition's fractional offset 0.09 carrier spacing out
    # and the upper half of the pilots 10 dB down, while the sampling loop pulls in from 50 ppm:
    # the slope leans the whole sum's angle towards the lower half, the mean of the half angles
    # does not lean, and the seeded carrier loop is within 0.01 spacing by the sixth symbol
    case = Case(s, 2, 6817, 100, cp_8k, 64, 0x28, 2, bandwidth=0, kp=4, ki=4, sampling_kp=3,
                sampling_ki=2)
    s.add("run", 1)
    s.add("expect_acq_start")
    eps_fade = -0.3
    case.acq_done(0, 4242, eps_fade + 0.09)
    case.pair(-20, 10, 40, 8)
    s.add("expect_state", STATE["track"])
    s.add("loop_fade", f"{eps_fade:.6f}", f"{tm.nco_word_exact(1.0, 0, 2):.6f}", 0, 40,
          f"{tm.nco_word_exact(eps_fade, 0, 2):.3f}", 3, 42, 8, 100, 0, 0,
          f"{50e-6:.9f}", f"{tm.rate_word_exact(1.0, 0):.3f}", f"{tm.rate_word_exact(50e-6, 0):.3f}",
          f"{0.02 * tm.rate_word_exact(50e-6, 0):.3f}", "0.316", 6, "0.01")
    s.add("expect_invalidates", 2, 2 * 4)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])
    # acquisition fail, timeout, done; offset +64 at pilot phase 1; carrier loop; loss by pilots
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2)
    s.add("run", 1)
    s.add("expect_acq_start")
    s.add("acq_fail")
    s.add("expect_acq_start")
    s.add("acq_timeout")
    s.add("expect_acq_start")
    eps_true = 0.2173
    case.acq_done(0, 123456, eps_true + 0.02)
    case.pair(64, 9, 40, 17)
    s.add("expect_state", STATE["track"])
    n = tm.fft_size(0)
    spacing_word = tm.nco_word_exact(1.0, 0, 0)
    zeta_true = 50e-6
    ratio_word = tm.rate_word_exact(1.0, 0)
    s.add("loop", f"{eps_true:.6f}", f"{spacing_word:.6f}", 0, 60,
          f"{tm.nco_word_exact(eps_true, 0, 0):.3f}", 3, 42, 17, 30, 5, 1,
          f"{zeta_true:.9f}", f"{ratio_word:.3f}", f"{tm.rate_word_exact(zeta_true, 0):.3f}",
          f"{0.02 * tm.rate_word_exact(zeta_true, 0):.3f}")
    # the first rate load of the pull-in moves the correction by 50 ppm: a drop and its drain
    s.add("expect_invalidates", 2, 2 * 4)
    s.add("corr_loss", 6)
    s.add("expect_events", 1, 2, 0, 1)

    # offset -64 at pilot phase 2, across the count wrap; the loops run on with the kept rate
    # correction, so the pull-in drops nothing; loss by TPS
    s.add("expect_acq_start")
    eps_restart = -0.33
    case.acq_done(0, 5000, eps_restart + 0.02)
    case.pair(-64, 70, 271, 900)
    s.add("expect_state", STATE["track"])
    s.add("loop", f"{eps_restart:.6f}", f"{spacing_word:.6f}", 0, 40,
          f"{tm.nco_word_exact(eps_restart, 0, 0):.3f}", 3, 1, 900, 100, 0, 0,
          f"{zeta_true:.9f}", f"{ratio_word:.3f}", f"{tm.rate_word_exact(zeta_true, 0):.3f}",
          f"{0.02 * tm.rate_word_exact(zeta_true, 0):.3f}")
    s.add("expect_invalidates", 0, 0)
    s.add("lock_loss_tps")
    s.add("expect_events", 2, 2, 0, 2)

    # offset 0 at pilot phase 3, then the run bit drops
    s.add("expect_acq_start")
    case.acq_done(0, 77, 0.1)
    case.pair(0, 3, 99, 0)
    s.add("expect_state", STATE["track"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])
    s.add("run", 1)

    # offset +20 at pilot phase 0, loops from scratch at 0 ppm: the pull-in drops nothing
    s.add("expect_acq_start")
    eps_zero = 0.43
    case.acq_done(0, 99, eps_zero + 0.02)
    case.pair(20, 4, 14, 5)
    s.add("expect_state", STATE["track"])
    s.add("loop", f"{eps_zero:.6f}", f"{spacing_word:.6f}", 0, 40,
          f"{tm.nco_word_exact(eps_zero, 0, 0):.3f}", 3, 16, 5, 100, 0, 0,
          f"{0.0:.9f}", f"{ratio_word:.3f}", f"{0.0:.3f}",
          f"{0.02 * tm.rate_word_exact(zeta_true, 0):.3f}")
    s.add("expect_invalidates", 0, 0)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # ratio-test failure, retry on the next pair succeeds
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 1, -0.05)
    case.pair(-37, 21, 60, 3, expect_ok=False, corrupt=True)
    s.add("expect_state", STATE["search"])
    case.pair(-37, 23, 62, 3)
    s.add("expect_state", STATE["track"])
    s.add("expect_events", 1, 0, 1, 0)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # repeated failure restarts acquisition
    case = Case(s, 0, 1705, 7, cp_2k, 40, 0x28, 1)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 1, 0.0)
    case.pair(11, 2, 30, 3, expect_ok=False, corrupt=True)
    s.add("expect_state", STATE["search"])
    case.pair(11, 4, 32, 3, expect_ok=False, corrupt=True)
    s.add("expect_acq_start")
    s.add("expect_state", STATE["acquire"])
    s.add("expect_events", 1, 0, 2, 0)

    # reset in mid-stream, stray input in the first cycle after reset, then a clean start
    case.acq_done(0, 1, 0.0)
    s.add("boundary")
    n_walk = len(case.search_walk(0, 0, np.ones(1705 + 128)))
    s.add("reset_in_symbol", 200, n_walk)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 1, 0.0)
    case.pair(5, 6, 200, 3)
    s.add("expect_state", STATE["track"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # window set without a boundary times out, a search without walks stalls and retries
    cp_4k = make_cp_list(rng, 3409, 89)
    case = Case(s, 1, 3409, 300, cp_4k, 64, 0x28, 3, bandwidth=2)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(3, 10, 0.33)
    s.add("set_timeout")
    s.add("expect_acq_start")
    case.acq_done(3, 10, -0.12)
    s.add("boundary")
    s.add("boundaries", 8)
    s.add("expect_events", 2, 1, 1, 0)
    s.add("expect_state", STATE["search"])
    case.pair(-20, 11, 70, 4, boundary_first=False)
    s.add("expect_state", STATE["track"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # 8K, offset +20 at pilot phase 2, search duration measured; then both loops pull in while
    # the window moves by 16 samples on each of eight symbols, as fine timing does from the first
    # window, and every symbol after the first is measured
    case = Case(s, 2, 6817, 100, cp_8k, 64, 0x28, 2, bandwidth=0)
    s.add("run", 1)
    s.add("expect_acq_start")
    eps_8k = 0.18
    case.acq_done(0, 4242, eps_8k + 0.02)
    case.pair(20, 6, 150, 8)
    s.add("expect_state", STATE["track"])
    s.add("loop", f"{eps_8k:.6f}", f"{tm.nco_word_exact(1.0, 0, 2):.6f}", 0, 40,
          f"{tm.nco_word_exact(eps_8k, 0, 2):.3f}", 3, 152, 8, 3, 16, 8,
          f"{zeta_true:.9f}", f"{ratio_word:.3f}", f"{tm.rate_word_exact(zeta_true, 0):.3f}",
          f"{0.02 * tm.rate_word_exact(zeta_true, 0):.3f}")
    s.add("expect_invalidates", 2, 2 * 4)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # the run bit drops while acquiring, and again with the window being set: each stops to idle
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2)
    s.add("run", 1)
    s.add("expect_acq_start")
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 1, 0.0)
    s.add("expect_state", STATE["set"])
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # LOCK_LOSS_COUNT 8, four measured low symbols (the first tracked walk is not measured), then
    # the count is lowered to 3: the next low symbol has a run of five and gives the loss.
    # TRACK_LOCK is high from the search on and falls with the first measured low symbol.
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2, lock_loss=8)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 123456, 0.02)
    case.pair(20, 9, 40, 17)
    s.add("expect_state", STATE["track"])
    s.add("expect_track_lock", 1)
    s.add("low_symbols", 5, 0)
    s.add("expect_track_lock", 0)
    s.add("set_lock_loss_count", 3)
    s.add("low_symbols", 20, 1)
    s.add("expect_state", STATE["acquire"])
    s.add("expect_events", 1, 0, 0, 1)

    # LOCK_LOSS_COUNT 0 turns the loss by pilots off; a TPS sync loss still ends tracking
    s.add("set_lock_loss_count", 0)
    s.add("expect_acq_start")
    case.acq_done(0, 5000, 0.02)
    case.pair(-9, 30, 80, 4)
    s.add("expect_state", STATE["track"])
    s.add("low_symbols", 12, 0)
    s.add("lock_loss_tps")
    s.add("expect_events", 2, 0, 0, 2)

    # Carriers all zero after two clean measured symbols, LOCK_LOSS_COUNT 3: every zero symbol is
    # low (sum and power both zero), TRACK_LOCK falls with the first, the third gives the loss
    case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2, lock_loss=3)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 123456, 0.0)
    case.pair(20, 13, 44, 17)
    s.add("expect_state", STATE["track"])
    s.add("clean_symbols", 3, 0)
    s.add("expect_track_lock", 1)
    s.add("zero_symbols", 12, 3)
    s.add("expect_state", STATE["acquire"])
    s.add("expect_events", 1, 0, 0, 1)
    s.add("run", 0)
    s.add("expect_state", STATE["idle"])

    # A search result that meets the eighth boundary of the search: seven boundaries after SEARCH
    # starts, the pair back to back, then the last boundary. In the clock in which the result is
    # taken the result wins (TRACK, one TPS start, no failure); in the clock before, in which
    # the search answers, the stall wins (one failure, a new search, the answer dropped).
    n = tm.fft_size(0)
    for early in (0, 1):
        case = Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2)
        s.add("run", 1)
        s.add("expect_acq_start")
        case.acq_done(0, 123456, 0.02)
        channel = tm.two_path_channel(rng, 1705 + 2 * tm.SEARCH_SPAN, n)
        walk_a = case.search_walk(8, 20, channel)
        walk_b = case.search_walk(9, 20, channel)
        ok, found, _, _, _ = tm.offset_search(walk_a, walk_b, cp_2k, 64, 0x28, 41, args.ce_w,
                                              case.coherence)
        assert ok and found == 20, (ok, found)
        s.add("boundary")
        s.add("boundaries", 7)
        case.symbol(40, 17, walk_a)
        case.symbol(41, 17, walk_b)
        s.add("race_boundary", early)
        if early:
            s.add("expect_state", STATE["search"])
            s.add("expect_events", 1, 0, 1, 0)
            case.pair(20, 13, 44, 17)
            s.add("expect_state", STATE["track"])
        else:
            s.add("expect_state", STATE["track"])
            s.add("expect_events", 1, 0, 0, 0)
        s.add("run", 0)
        s.add("expect_state", STATE["idle"])
    coherence_cases(s, rng, cp_2k)
    if args.antennas == 2:
        two_branch_cases(s, cp_2k)
    s.add("end")

    with open(args.out, "w") as handle:
        handle.write("\n".join(s.lines) + "\n")


if __name__ == "__main__":
    main()
