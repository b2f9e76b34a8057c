#!/usr/bin/env python3
import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "unit" / "fft"))
import check_fft as fft_model  # noqa: E402

CLOCK_HZ = 98.208e6
FS_IN = 32.736e6
L1_HZ = 1575.42e6
CARR_PER_BIN = 33587232
CAP_RATIO = [1074791425, 2149582850, 4198404]
REP_STORE_SHIFT = 7
POWER_BASE_SHIFT = 7
STORE_LIMIT = 127
START_LEAD = 64
MAX_RETRIES = 3

BASE = 0x03000
REG = {
    "code": 0x000, "coh": 0x004, "start": 0x008, "stop": 0x00C, "step": 0x010,
    "sig": 0x014, "inv": 0x018, "test": 0x01C, "handoff": 0x020, "arms": 0x024,
    "carr": 0x028, "rate": 0x02C, "aid": 0x030, "margin": 0x034, "submit": 0x040,
    "refusals": 0x044, "status": 0x048, "reason": 0x04C, "records": 0x050,
}
READ_ONLY = ("refusals", "status", "reason", "records")
RESET = {
    "code": 0x0010_0000, "coh": 0x0000_0101, "start": 0, "stop": 0, "step": 1,
    "sig": 0x0006_03FF, "inv": 0x0000_7F80, "test": 0x0000_8020, "handoff": 0, "arms": 0,
    "carr": 0, "rate": 0x0800_0000, "aid": 0x002A_8E4C, "margin": 0x0400,
}
KIND_SWEEP, KIND_RECOMPUTE, KIND_FIVE = 3, 4, 5
MOD_NAMES = {"bpsk": 0, "bpsk10": 1, "sinboc": 2, "cboc": 3}


def bit_reverse(bits):
    return fft_model.bit_reverse(bits)


# ARITHMETIC OF THE SEARCH

def store8(value, shift):
    """Round half up by 2^shift and clip to +-127."""
    value = np.asarray(value, dtype=np.int64)
    rounded = value if shift == 0 else (value + (1 << (shift - 1))) >> shift
    clipped = (rounded > STORE_LIMIT) | (rounded < -STORE_LIMIT)
    return np.clip(rounded, -STORE_LIMIT, STORE_LIMIT), int(np.count_nonzero(clipped))


def transform(re, im, size_log2, mask, inverse):
    """Bit-exact svr_fft, returned in natural bin order with the clip count."""
    out_re, out_im, clips, _ = fft_model.model(re, im, size_log2, mask, inverse)
    order = bit_reverse(size_log2)
    nat_re = np.empty_like(out_re)
    nat_im = np.empty_like(out_im)
    nat_re[order] = out_re
    nat_im[order] = out_im
    return nat_re, nat_im, clips


def replica_rails(code, code_log2, mod, comp_data, sinboc):
    n = 1 << code_log2
    phase = np.arange(n, dtype=np.int64) * len(code)
    chip = phase >> code_log2
    frac = phase & (n - 1)
    c = np.where(code[chip] != 0, -1, 1)
    s1 = np.where((frac >> (code_log2 - 1)) & 1, -1, 1)
    s6 = np.where(((12 * frac) >> code_log2) & 1, -1, 1)
    if mod in (0, 1):
        return c << 12
    if mod == 2 or (mod == 3 and sinboc):
        return (c * s1) << 12
    level = 19 * s1 + (6 * s6 if comp_data else -6 * s6)
    return (c * level) << 8


def replica_mask(code_log2):
    return (1 << (code_log2 // 2 + 2)) - 1


QUARTER = np.floor(2048.0 * np.cos(2 * np.pi * np.arange(17) / 64) + 0.5).astype(np.int64)


def turn_tables():
    cos_table = np.zeros(64, dtype=np.int64)
    sin_table = np.zeros(64, dtype=np.int64)
    for turn in range(64):
        quadrant, index = divmod(turn, 16)
        c, s = QUARTER[index], QUARTER[16 - index]
        cos_table[turn], sin_table[turn] = [(c, s), (-s, c), (-c, -s), (s, -c)][quadrant]
    return cos_table, sin_table


COS_TABLE, SIN_TABLE = turn_tables()


def play(capture_i, capture_q, start, count, inc):
    """Rails as svr_rsmp plays them: exp(-j 2 pi e / 64) at 2^11 per level."""
    index = np.arange(count, dtype=np.int64)
    turn = (((index * inc) & 0xFFFF_FFFF) + (1 << 25)) % (1 << 32) >> 26
    xi = capture_i[start:start + count]
    xq = capture_q[start:start + count]
    turned_i = xi * COS_TABLE[turn] + xq * SIN_TABLE[turn]
    turned_q = xq * COS_TABLE[turn] - xi * SIN_TABLE[turn]
    return turned_i, turned_q


class Search:
    """Bit-exact model of one search, from the specification."""

    def __init__(self, case, capture_i, capture_q, code):
        self.case = case
        self.rate = case["rate"]
        self.m = 13 + int(math.log2(case["coh_ms"])) + self.rate
        self.n = 13 + int(math.log2(case["code_ms"])) + self.rate
        self.fold = self.m - self.n
        self.ncoh = case["ncoh"]
        self.passes = 2 if case["half"] else 1
        self.power_shift = {1: 0, 2: 1, 3: 2, 4: 2}.get(self.ncoh, 3)
        self.half_inc = 1 << (31 - self.m)
        self.capture_i = capture_i
        self.capture_q = capture_q
        self.code = code
        self.length = len(code)
        self.clips = 0
        self.sat = {"rep": False, "sig": False, "row": False}

    def cap_count(self):
        return max(self.ncoh << self.m, (1 << self.m) + (1 << self.n))

    def run_replica(self):
        case = self.case
        rails = replica_rails(self.code, self.n, case["mod"], case["comp"] == 1, case["sinboc"])
        re, im, clips = transform(rails, np.zeros_like(rails), self.n, replica_mask(self.n), False)
        self.sat["rep"] |= clips > 0
        self.rep_re, c1 = store8(re, REP_STORE_SHIFT)
        im8, c2 = store8(im, REP_STORE_SHIFT)
        self.rep_im = -im8
        self.clips += c1 + c2
        self.side = ((1 << self.n) + self.length) // (2 * self.length)
        self.replica_float = np.fft.fft(rails.astype(np.float64))

    def signal_spectrum(self, start, inc):
        case = self.case
        re, im = play(self.capture_i, self.capture_q, start, 1 << self.m, inc)
        s_re, s_im, clips = transform(re, im, self.m, case["sig_mask"], False)
        self.sat["sig"] |= clips > 0
        r8, c1 = store8(s_re, case["sig_shift"])
        i8, c2 = store8(s_im, case["sig_shift"])
        self.clips += c1 + c2
        return (r8, i8, s_re, s_im, re, im, clips)

    def row(self, spectrum, dopp, shift):
        """Power of one row in output order, with the complex output."""
        n = 1 << self.n
        index = ((np.arange(n) << self.fold) + dopp) % (1 << self.m)
        s_re, s_im = spectrum[0][index], spectrum[1][index]
        y_re = s_re * self.rep_re - s_im * self.rep_im
        y_im = s_re * self.rep_im + s_im * self.rep_re
        out_re, out_im, clips, _ = fft_model.model(y_re, y_im, self.n, self.case["inv_mask"], True)
        self.sat["row"] |= clips > 0
        power = (out_re * out_re + out_im * out_im) >> shift
        return power, out_re, out_im, y_re, y_im, index

    def rows(self):
        case = self.case
        dopp = case["start"]
        while dopp <= case["stop"]:
            for pass_index in range(self.passes):
                yield dopp, pass_index
            dopp += case["step"]

    def run(self):
        case = self.case
        self.run_replica()
        n = 1 << self.n
        self.lags = bit_reverse(self.n)
        self.spectra = {}
        for pass_index in range(self.passes):
            for block in range(self.ncoh):
                inc = self.half_inc if pass_index else 0
                self.spectra[(pass_index, block)] = self.signal_spectrum(block << self.m, inc)
        self.surface = []
        best = None
        shift = POWER_BASE_SHIFT + self.power_shift
        for dopp, pass_index in self.rows():
            total = np.zeros(n, dtype=np.int64)
            for block in range(self.ncoh):
                power = self.row(self.spectra[(pass_index, block)], dopp, shift)[0]
                total = total + power
            assert total.max() < (1 << 24)
            self.surface.append((dopp, pass_index, total))
            position = int(np.argmax(total))
            if best is None or total[position] > best[0]:
                best = (int(total[position]), int(self.lags[position]), dopp, pass_index)
        self.best_value, self.best_lag, self.best_dopp, self.best_pass = best
        self.recomputed = None
        if self.ncoh > 1:
            row = [values for dopp, pass_index, values in self.surface
                   if dopp == self.best_dopp and pass_index == self.best_pass][0]
            self.recomputed = row
        # Rows r sit at best + (r - 2) / 2 bins: even rows from the block played with the
        # peak's pass, odd rows from the block played with the other pass
        aligned = [self.signal_spectrum(self.best_lag, self.half_inc if self.best_pass else 0),
                   self.signal_spectrum(self.best_lag, 0 if self.best_pass else self.half_inc)]
        self.five = []
        for offset in range(5):
            if offset % 2:
                dopp = self.best_dopp + self.best_pass + (offset - 3) // 2
            else:
                dopp = self.best_dopp + offset // 2 - 1
            power = self.row(aligned[offset % 2], dopp, POWER_BASE_SHIFT)[0]
            self.five.append(power)
        self.five_peaks = [int(power[np.where(self.lags == 0)[0][0]]) for power in self.five]
        self.interpolate()
        self.verdict()

    def stats(self, values, centre):
        n = 1 << self.n
        by_lag = np.empty(n, dtype=np.int64)
        by_lag[self.lags] = values
        offset = (np.arange(n) - centre) % n
        mirror = (n - offset) % n
        zone = 3 * self.side
        outside = ~((offset <= zone) | (mirror <= zone))
        return {
            "peak": int(by_lag[centre % n]),
            "runner": int(by_lag[outside].max()) if outside.any() else 0,
            "sum": int(by_lag.sum()),
            "left": int(by_lag[(centre - self.side) % n]),
            "right": int(by_lag[(centre + self.side) % n]),
            "below": int(by_lag[(centre - 1) % n]),
            "above": int(by_lag[(centre + 1) % n]),
        }

    def interpolate(self):
        values = self.five_peaks
        best = 1 + int(np.argmax(values[1:4]))
        root_lower = math.isqrt(values[best - 1])
        root_upper = math.isqrt(values[best + 1])
        denominator = root_lower + root_upper
        fraction = 1 << 11 if denominator == 0 else (root_upper << 12) // denominator
        self.row_best = best
        self.freq = (self.best_dopp << 12) + (self.best_pass << 11) + ((best - 3) << 11) + fraction

    def verdict(self):
        case = self.case
        if self.ncoh == 1:
            self.chosen = self.stats(self.five[self.row_best], 0)
        else:
            self.chosen = self.stats(self.recomputed, self.best_lag)
        chosen = self.chosen
        self.ratio_pass = chosen["peak"] > 0 and 16 * chosen["peak"] >= case["ratio"] * chosen["runner"]
        side = max(chosen["left"], chosen["right"])
        self.clean = 256 * side < case["fraction"] * chosen["peak"]
        self.attempt = case["handoff"] and self.ratio_pass and (self.clean or not case["require_clean"])
        self.lag_frac = lag_fraction(chosen["peak"], chosen["below"], chosen["above"])

    def handoff_words(self, start_sample, t_cap, t_cap_frac):
        case = self.case
        coh_log2 = int(math.log2(case["coh_ms"]))
        shift = 20 + coh_log2
        carr_dopp = (self.freq * CARR_PER_BIN + (1 << (shift - 1))) >> shift
        carr_dopp = ((carr_dopp + (1 << 31)) % (1 << 32)) - (1 << 31)
        code_dopp = (carr_dopp * case["aid"]) >> 32
        rate = (case["rate_base"] + code_dopp) % (1 << 32)
        elapsed = (((start_sample + 1 - t_cap) % (1 << 32)) << 16) - t_cap_frac
        term2 = (elapsed * rate) >> 16
        offset = (((1 << self.n) - self.best_lag) * 128 - self.lag_frac) * self.length << (25 - self.n)
        phase = term2 + offset
        chip = (phase >> 32) % self.length
        frac = phase & 0xFFFF_FFFF
        carr = (case["carr_base"] + carr_dopp) % (1 << 32)
        return chip, frac, carr, rate


def lag_fraction(peak, below, above):
    # 2^-7 sample, from the peak and its two neighbours
    diff = abs(above - below)
    span = peak - min(below, above)
    if diff == 0:
        return 0
    value = 64 if span <= diff else (64 * diff) // span
    return value if above > below else -value


# SIGNALS

def make_code(rng, length, pattern=None):
    if pattern:
        return np.resize(np.array(pattern, dtype=np.int64), length)
    return rng.integers(0, 2, length).astype(np.int64)


def synthesize(rng, log2_max, case, code):
    """Stored 4-bit samples of the capture, with the truth of the signal."""
    total = 1 << (log2_max + 1)
    rate = case["rate"]
    fs_out = 8.192e6 * (1 << rate)
    length = len(code)
    chips_per_second = length / (case["code_ms"] * 1e-3)
    m = np.arange(total, dtype=np.float64)
    signal = np.zeros(total, dtype=np.complex128)
    paths = [(case["phase0"], 1.0)]
    if case.get("echo"):
        delay, gain = case["echo"]
        paths.append((case["phase0"] - delay * chips_per_second / fs_out, gain))
    for phase0, gain in paths:
        signal += gain * path(case, code, m, phase0, chips_per_second / fs_out, fs_out)
    noise = rng.normal(0.0, case["sigma"], total) + 1j * rng.normal(0.0, case["sigma"], total)
    samples = signal + noise
    quant_i = np.clip(np.floor(samples.real + 0.5), -7, 7).astype(np.int64)
    quant_q = np.clip(np.floor(samples.imag + 0.5), -7, 7).astype(np.int64)
    return quant_i, quant_q


def path(case, code, m, phase0, chips_per_sample, fs_out):
    """One propagation path of the synthesized satellite."""
    length = len(code)
    doppler = case["doppler_hz"]
    chips = phase0 + m * chips_per_sample * (1.0 + doppler / L1_HZ)
    whole = np.floor(chips).astype(np.int64)
    chip = whole % length
    frac = chips - np.floor(chips)
    value = np.where(code[chip] != 0, -1.0, 1.0)
    mod = case["mod"]
    s1 = np.where(frac >= 0.5, -1.0, 1.0)
    if mod == 2:
        value = value * s1
    elif mod == 3:
        s6 = np.where(np.floor(12 * frac).astype(np.int64) % 2 == 1, -1.0, 1.0)
        sign = 1.0 if case["comp"] == 1 else -1.0
        value = value * (19 * s1 + sign * 6 * s6) / math.sqrt(19 ** 2 + 6 ** 2)
    epochs = whole // length
    if case.get("flips"):
        signs = np.array(case["flips"], dtype=np.float64)
        value = value * signs[np.clip(epochs - epochs.min(), 0, len(signs) - 1)]
    carrier = np.exp(1j * (2 * np.pi * doppler * m / fs_out + case["theta"]))
    return case["amplitude"] * value * carrier


def write_capture(path, quant_i, quant_q):
    with open(path, "w") as handle:
        for i_value, q_value in zip(quant_i, quant_q):
            handle.write(f"{((int(i_value) & 15) << 4) | (int(q_value) & 15):02x}\n")


def write_chips(path, code):
    words = (len(code) + 31) // 32
    padded = np.zeros(words * 32, dtype=np.int64)
    padded[:len(code)] = code
    with open(path, "w") as handle:
        handle.write(f"{len(code)}\n")
        for word in range(words):
            value = 0
            for bit in range(32):
                value |= int(padded[32 * word + bit]) << bit
            handle.write(f"{value:08x}\n")


def default_case(**changes):
    case = {
        "band": 0, "slot": 5, "mod": 0, "sinboc": 0, "comp": 0, "rate": 0, "code_ms": 1,
        "coh_ms": 1, "ncoh": 1, "half": 0, "start": -10, "stop": 10, "step": 1,
        "sig_mask": 0x03FF, "sig_shift": 6, "inv_mask": 0x7F80, "ratio": 0x20, "fraction": 0x80,
        "require_clean": 0, "channel": 1, "handoff": 1, "hardware": 1, "coef_set": 2,
        "lock_set": 1, "arms": (0x100 << 16) | 0x080, "carr_base": 0x0123_4567,
        "rate_base": 1 << 27, "aid": 2788940, "margin": 1024,
        "length": 1023, "doppler_hz": 3300.0, "phase0": 311.7, "theta": 0.4,
        "amplitude": 0.55, "sigma": 2.4, "late": 0, "stall": 0, "pause": -1, "tfrac": 0x2345,
        "capclk": 1, "model": True, "expect": {},
    }
    case.update(changes)
    return case


def register_words(case):
    code_ms = case.get("code_ms_raw", case["code_ms"])
    coh_ms = case.get("coh_ms_raw", case["coh_ms"])
    return {
        "code": case["slot"] | (case["mod"] << 8) | (case["band"] << 12) | (case["sinboc"] << 13)
        | (case["comp"] << 14) | (case["rate"] << 16) | (code_ms << 20),
        "coh": coh_ms | (case["ncoh"] << 8) | (case["half"] << 16),
        "start": case["start"] & 0xFFFF,
        "stop": case["stop"] & 0xFFFF,
        "step": case["step"] & 0xFFFF,
        "sig": case["sig_mask"] | (case["sig_shift"] << 16),
        "inv": case["inv_mask"],
        "test": case["ratio"] | (case["fraction"] << 8) | (case["require_clean"] << 16),
        "handoff": case["channel"] | (case["handoff"] << 8) | (case["hardware"] << 12)
        | (case["coef_set"] << 16) | (case["lock_set"] << 20),
        "arms": case["arms"],
        "carr": case["carr_base"],
        "rate": case["rate_base"],
        "aid": case["aid"],
        "margin": case["margin"],
    }


# PLANS

def unit_cases(rng):
    cases = []
    cases.append(default_case(name="bpsk", doppler_hz=3300.0, phase0=311.7))
    cases.append(default_case(name="boc", mod=2, require_clean=1, doppler_hz=-2150.0, phase0=777.2,
                              start=-6, stop=6, stall=40, expect={"clean": True}))
    cases.append(default_case(name="ncoh2", ncoh=2, amplitude=0.4, doppler_hz=-4620.0,
                              phase0=95.4, start=-8, stop=8))
    cases.append(default_case(name="half", half=1, doppler_hz=1480.0, phase0=600.1, start=-5, stop=5))
    cases.append(default_case(name="late", late=2, doppler_hz=-700.0, phase0=40.9, start=-3, stop=3,
                              expect={"late": True}))
    flips = [1.0, -1.0, 1.0, 1.0]
    cases.append(default_case(name="flip", flips=flips, doppler_hz=2000.0, phase0=1023 - 511.3,
                              amplitude=0.7, start=-5, stop=5, expect={"flip": True}))
    cases.append(default_case(name="cboc", mod=3, comp=0, doppler_hz=-5400.0, phase0=12.6,
                              start=-7, stop=-3, tfrac=0))
    cases.append(default_case(name="ratio_fail", ratio=0xFF, doppler_hz=300.0, start=-1, stop=1,
                              amplitude=0.25, expect={"no_handoff": True}))
    cases.append(default_case(name="odd_length", length=1100, doppler_hz=-2600.0, phase0=250.25,
                              start=-4, stop=0, rate_base=round(2 ** 32 * 1.1e6 / FS_IN),
                              aid=round(2 ** 32 * 1.1e6 / L1_HZ)))
    cases.append(default_case(name="echo", echo=(12, 0.6), doppler_hz=800.0, phase0=1023 - 2570 * 1023 / 8192,
                              amplitude=0.6, start=-2, stop=2, expect={"echo": True}))
    cases.append(default_case(name="zeros", amplitude=0.0, sigma=0.0, start=-2, stop=2,
                              expect={"no_handoff": True, "zeros": True}))
    cases.append(default_case(name="too_long", length=10230, start=0, stop=0, model=False,
                              expect={"too_long": True}))
    cases.append(default_case(name="gap", pause=3000, start=-1, stop=1, doppler_hz=100.0,
                              model=False, expect={"gap": True}))
    # Alternating chips put the signal and the replica into a few strong lines,
    # which drive both spectrum stores into clipping from values above 2^14.
    cases.append(default_case(name="lines", length=1000, pattern=(0, 1), sig_mask=0x00FF,
                              doppler_hz=1500.0, start=-3, stop=3,
                              expect={"no_handoff": True, "clipped": True}))
    return cases


def legal_reasons(case, log2_max, channels=3, bands=1):
    """Reasons a submit is refused, from the legal set of the specification."""
    code_ms = case.get("code_ms_raw", case["code_ms"])
    coh_ms = case.get("coh_ms_raw", case["coh_ms"])
    log2 = {1: 0, 2: 1, 4: 2}
    m = 13 + log2.get(coh_ms, 0) + case["rate"]
    reasons = 0
    reasons |= (case["band"] >= bands) << 0
    reasons |= (case["rate"] > 2) << 1
    reasons |= (code_ms not in log2) << 2
    reasons |= (coh_ms not in log2 or code_ms > coh_ms) << 3
    reasons |= (case["ncoh"] == 0 or case["ncoh"] << log2.get(coh_ms, 0) > 8) << 4
    reasons |= (m > log2_max) << 5
    reasons |= ((case["ncoh"] << case["half"]) << m > 1 << (log2_max + 1)) << 6
    limit = 1 << (m - 1)
    reasons |= (case["step"] == 0 or case["start"] > case["stop"] or case["start"] < -limit
                or case["stop"] >= limit) << 7
    reasons |= (case["handoff"] == 1 and case["channel"] >= channels) << 8
    reasons |= (case["mod"] == 1 and case["rate"] == 0) << 9
    return reasons


def refusal_cases(log2_max):
    bad = [
        ("band", {"band": 1}, 0),
        ("rate", {"rate": 3}, 1),
        ("code period", {"code_ms_raw": 3}, 2),
        ("coh_ms", {"coh_ms_raw": 3}, 3),
        ("code longer than block", {"code_ms": 2, "coh_ms": 1}, 3),
        ("ncoh zero", {"ncoh": 0}, 4),
        ("ncoh nine", {"ncoh": 9}, 4),
        ("block too long", {"coh_ms": 2}, 5),
        ("spectra", {"ncoh": 3}, 6),
        ("half spectra", {"ncoh": 2, "half": 1}, 6),
        ("Doppler order", {"start": 3, "stop": 2}, 7),
        ("Doppler step", {"step": 0}, 7),
        ("Doppler limit", {"stop": 4096}, 7),
        ("Doppler low", {"start": -4097}, 7),
        ("channel", {"channel": 3}, 8),
        ("BPSK(10) at 8.192 Msps", {"mod": 1}, 9),
    ]
    if log2_max > 13:
        bad = [entry for entry in bad if entry[0] not in ("block too long", "spectra", "half spectra")]
    return bad


def gen(run_dir, log2_max, set_name, seed, only=None):
    rng = np.random.default_rng(seed)
    run_dir.mkdir(parents=True, exist_ok=True)
    plan = []
    searches = []
    refusals = []

    def write(name, value):
        plan.append(f"write {BASE + REG[name]:05x} {value & 0xFFFF_FFFF:08x}")

    def read(name):
        plan.append(f"read {BASE + REG[name]:05x}")

    def program(case):
        for name, value in register_words(case).items():
            write(name, value)

    def submit(case, capture_name):
        if case["length"] not in codes:
            code = make_code(rng, case["length"], case.get("pattern"))
            codes[case["length"]] = code
            write_chips(run_dir / f"chips_{case['length']}.txt", code)
        plan.append(f"chips {run_dir / ('chips_%d.txt' % case['length'])}")
        quant_i, quant_q = synthesize(rng, log2_max, case, codes[case["length"]])
        capture_path = run_dir / f"capture_{capture_name}.txt"
        write_capture(capture_path, quant_i, quant_q)
        np.savez_compressed(run_dir / f"capture_{capture_name}.npz", i=quant_i, q=quant_q,
                            code=codes[case["length"]])
        plan.append(f"capture {capture_path}")
        plan.append(f"capclk {case['capclk']}")
        plan.append(f"tfrac {case['tfrac']}")
        plan.append(f"late {case['late']}")
        plan.append(f"stall {case['stall']}")
        plan.append(f"pause {case['pause']}")
        program(case)
        write("submit", 1)
        entry = dict(case)
        entry["capture"] = capture_name
        searches.append(entry)

    codes = {}
    if only:
        chosen = [case for case in unit_cases(rng) if case["name"] == only]
        submit(chosen[0], chosen[0]["name"])
        plan.append("records 1")
        set_name = "only"
    elif set_name == "default":
        case = default_case(name="e1", mod=2, comp=0, coh_ms=4, code_ms=4, length=4092,
                            start=-40, stop=40, doppler_hz=-3412.0, phase0=1711.35, amplitude=0.3,
                            sigma=2.4, capclk=12, require_clean=1, channel=2,
                            flips=[1.0, -1.0, 1.0])
        plan.append("surface 1")
        submit(case, "e1")
        plan.append("records 1")
        read("records")
        read("status")
    else:
        # Reset values, an unmapped word and writes to the read-only registers
        for name in RESET:
            read(name)
        read("refusals")
        plan.append(f"read {BASE + 0x0FC:05x}")
        for name in READ_ONLY:
            plan.append(f"write {BASE + REG[name]:05x} ffffffff")
        for name in READ_ONLY:
            read(name)
        plan.append(f"read {BASE + 0x100:05x}")

        # Refused submits, one limit at a time
        for label, changes, bit in refusal_cases(log2_max):
            case = default_case(**changes)
            program(case)
            write("submit", 1)
            read("reason")
            refusals.append({"label": label, "bit": bit, "reasons": legal_reasons(case, log2_max)})
        read("refusals")

        # Searches
        count = 0
        for case in unit_cases(rng):
            submit(case, case["name"])
            count += 1
            plan.append(f"records {count}")

        # A full queue: five short searches fill the engine and the queue
        filler = default_case(name="filler", start=0, stop=0, handoff=0, doppler_hz=200.0,
                              model=False)
        for index in range(5):
            submit(dict(filler, name=f"filler{index}"), f"filler{index}")
        program(filler)
        write("submit", 1)
        read("reason")
        refusals.append({"label": "queue full", "bit": 15})
        read("status")
        count += 5
        plan.append(f"records {count}")
        read("refusals")
        read("records")

        # Reset in the middle of a search, then a search from the first clock after it
        reset_case = default_case(name="before_reset", start=-2, stop=2, model=False)
        submit(reset_case, "before_reset")
        plan.append("wait 30000")
        plan.append("reset")
        read("status")
        searches[-1]["lost"] = True
        after = default_case(name="after_reset", doppler_hz=-1234.0, phase0=500.5, start=-4, stop=4)
        submit(after, "after_reset")
        plan.append("records 1")
    plan.append("end")
    (run_dir / "plan.txt").write_text("\n".join(plan) + "\n")
    meta = {"log2_max": log2_max, "set": set_name, "seed": seed, "searches": searches,
            "refusals": refusals}
    (run_dir / "cases.json").write_text(json.dumps(meta, indent=1, default=int))
    print(f"{len(searches)} searches, {len(refusals)} refusals, plan in {run_dir / 'plan.txt'}")


# CHECKS

class Failures:
    def __init__(self):
        self.items = []

    def check(self, condition, message):
        if not condition:
            self.items.append(message)
        return condition


def parse_log(path):
    events = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields:
            events.append(fields)
    return events


def load_surface(path):
    """Values the peak unit saw, split into runs between resets."""
    if not path.exists() or path.stat().st_size == 0:
        return [np.zeros((0, 8), dtype=np.int64)]
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    marks = np.where(table[:, 0] < 0)[0]
    runs = []
    begin = 0
    for mark in marks:
        runs.append(table[begin:mark])
        begin = mark + 1
    runs.append(table[begin:])
    return runs


def surface_bound(model, spectrum, dopp):
    """RMS error of one row's complex output against exact float arithmetic, and its bound."""
    case = model.case
    n = 1 << model.n
    _, _, _, _, rails_re, rails_im, _ = spectrum
    _, sig_worst = fft_model.error_bounds(rails_re, rails_im, model.m, case["sig_mask"])
    rep_rails = replica_rails(model.code, model.n, case["mod"], case["comp"] == 1, case["sinboc"])
    _, rep_worst = fft_model.error_bounds(rep_rails, np.zeros_like(rep_rails), model.n,
                                          replica_mask(model.n))
    sig_exp = bin(case["sig_mask"] & ((1 << model.m) - 1)).count("1") + case["sig_shift"]
    rep_exp = bin(replica_mask(model.n)).count("1") + REP_STORE_SHIFT
    inv_exp = bin(case["inv_mask"] & (n - 1)).count("1")
    signal = np.fft.fft(rails_re + 1j * rails_im) / float(1 << sig_exp)
    replica = np.conj(model.replica_float) / float(1 << rep_exp)
    index = ((np.arange(n) << model.fold) + dopp) % (1 << model.m)
    e_sig = sig_worst / float(1 << case["sig_shift"]) + math.sqrt(0.5)
    e_rep = rep_worst / float(1 << REP_STORE_SHIFT) + math.sqrt(0.5)
    delta = np.abs(signal[index]) * e_rep + e_sig * (np.abs(replica) + e_rep)
    _, out_re, out_im, y_re, y_im, _ = model.row(spectrum, dopp, 0)
    inv_rms, _ = fft_model.error_bounds(y_re, y_im, model.n, case["inv_mask"])
    exact = np.fft.ifft(signal[index] * replica) * n / float(1 << inv_exp)
    exact = exact[bit_reverse(model.n)]
    error = math.sqrt(float(np.mean(np.abs(out_re + 1j * out_im - exact) ** 2)))
    bound = math.sqrt(float(np.sum(delta ** 2))) / float(1 << inv_exp) + inv_rms
    return error, bound


class RegisterLog:
    """Register accesses of the run, taken in plan order."""

    def __init__(self, events, fails):
        self.events = [event for event in events if event[0] in ("wr", "rd")]
        self.cursor = 0
        self.fails = fails

    def next(self, kind, addr):
        while self.cursor < len(self.events):
            event = self.events[self.cursor]
            self.cursor += 1
            if event[0] == kind and int(event[2], 16) == addr:
                return int(event[3], 16), int(event[4])
        self.fails.check(False, f"missing {kind} of {addr:05x}")
        return 0, 1


def last_before(events, cycle):
    earlier = [event for event in events if int(event[1]) < cycle]
    return earlier[-1] if earlier else None


def check_search(entry, record, record_cycle, run, log, rows, fails, run_dir):
    name = entry["name"]
    record_words = [int(word, 16) for word in record[2:]]
    cap_req = last_before(log["capreq"], record_cycle)
    cap_done = last_before(log["capdone"], record_cycle)
    t_cap = int(cap_done[2])
    t_cap_frac = int(cap_done[3])
    search_ms = (record_cycle - int(cap_done[1])) / CLOCK_HZ * 1e3
    flags = record_words[0] >> 20
    expect = entry["expect"]
    fails.check(record_words[0] & 0xF == 3, f"{name}: record type {record_words[0] & 0xF}")
    fails.check((record_words[0] >> 4) & 0xFF == entry["tag"], f"{name}: tag {(record_words[0] >> 4) & 0xFF}")
    fails.check(record_words[1] >> 16 == entry["sequence"], f"{name}: sequence {record_words[1] >> 16}")
    fails.check(record_words[1] & 0xFFFF == 0, f"{name}: lost field not left to the writer")
    fails.check(record_words[15] == t_cap & 0xFFFF_FFFF, f"{name}: T_cap word")
    if not expect.get("too_long") and flags & (1 << 10):
        fails.check(False, f"{name}: abandoned as longer than the row")
        return
    if expect.get("too_long"):
        fails.check(flags == 1 << 10, f"{name}: flags {flags:03x}, expected the too-long flag only")
        fails.check(all(word == 0 for word in record_words[2:15]), f"{name}: words not zero")
        rows.append((name, "abandoned, code longer than the row", f"flags {flags:03x}", ""))
        return
    if expect.get("gap"):
        fails.check(flags & (1 << 9) != 0, f"{name}: gap flag missing")
        rows.append((name, "playback paused inside a frame", f"flags {flags:03x}", ""))
        return
    fails.check(flags & (1 << 9) == 0, f"{name}: unexpected gap flag")
    if not entry["model"]:
        rows.append((name, "record only", f"flags {flags:03x}", f"{search_ms:.3f} ms"))
        return

    data = np.load(run_dir / f"capture_{entry['capture']}.npz")
    model = Search(entry, data["i"], data["q"], data["code"])
    model.run()
    fails.check(int(cap_req[5]) == model.cap_count(), f"{name}: capture count {cap_req[5]}")
    fails.check(int(cap_req[4]) == CAP_RATIO[entry["rate"]], f"{name}: capture ratio")
    fails.check(int(cap_req[3]) == entry["rate"] and int(cap_req[2]) == entry["band"],
                f"{name}: capture band or rate")

    # Surface, bit for bit, in the order the peak unit saw it
    expected = [values for _, _, values in model.surface]
    if model.recomputed is not None:
        expected.append(model.recomputed)
    expected.extend(model.five)
    want = np.concatenate(expected)
    mine = run[(run[:, 0] == entry["tag"]) & (run[:, 2] == 1)]
    got = mine[:, 7]
    same = len(got) == len(want) and np.array_equal(got, want)
    differ = np.count_nonzero(got != want) if len(got) == len(want) else f"{len(got)} of {len(want)}"
    fails.check(same, f"{name}: surface differs from the model ({differ})")
    if len(got) == len(want):
        lags = np.tile(model.lags, len(expected))
        fails.check(np.array_equal(mine[:, 6], lags), f"{name}: lag order")

    # Surface against exact arithmetic around the peak. The bound leaves out store
    # clipping, so a clipped case is checked bit for bit only.
    worst = 0.0
    near = [] if expect.get("clipped") else [model.best_dopp - 1, model.best_dopp, model.best_dopp + 1]
    for dopp in near:
        error, bound = surface_bound(model, model.spectra[(model.best_pass, 0)], dopp)
        worst = max(worst, error / bound)
        fails.check(error <= bound, f"{name}: row {dopp} error {error:.2f} over bound {bound:.2f}")

    # Record words
    chosen = model.chosen
    words = {
        2: model.best_value | (model.best_pass << 24) | (model.row_best << 25),
        3: (model.best_lag & 0xFFFF) | ((model.best_dopp & 0xFFFF) << 16),
        4: chosen["peak"],
        5: chosen["runner"],
        6: chosen["sum"] >> model.n,
        7: chosen["left"] | ((model.side & 0xFF) << 24),
        8: chosen["right"] | ((model.lag_frac & 0xFF) << 24),
        9: model.freq & 0xFFFF_FFFF,
    }
    for word, value in words.items():
        got_word = record_words[word] & (0x3FFF_FFFF if word == 2 else 0xFFFF_FFFF)
        fails.check(got_word == value, f"{name}: record word {word} {got_word:08x}, model {value:08x}")
    fails.check(bool(flags & 1) == model.ratio_pass, f"{name}: ratio flag")
    fails.check(bool(flags & 2) == model.clean, f"{name}: clean flag")
    fails.check(bool(flags & 4) == model.attempt, f"{name}: attempt flag")
    fails.check(bool(flags & (1 << 5)) == model.sat["sig"], f"{name}: signal saturation flag")
    fails.check(bool(flags & (1 << 6)) == model.sat["row"], f"{name}: row saturation flag")
    fails.check(bool(flags & (1 << 7)) == model.sat["rep"], f"{name}: replica saturation flag")
    fails.check(bool(flags & (1 << 8)) == (model.clips > 0), f"{name}: store clip flag")

    # Handoff words from the start sample in the record
    start_sample = record_words[10] | ((record_words[11] & 0xFFFF) << 32)
    chip, frac, carr, rate = model.handoff_words(start_sample, t_cap, t_cap_frac)
    fails.check((record_words[11] >> 16) & 0x3FFF == chip,
                f"{name}: start chip {(record_words[11] >> 16) & 0x3FFF}, model {chip}")
    fails.check(record_words[12] == frac, f"{name}: start fraction")
    fails.check(record_words[13] == carr, f"{name}: carrier word {record_words[13]:08x}, model {carr:08x}")
    fails.check(record_words[14] == rate, f"{name}: code word {record_words[14]:08x}, model {rate:08x}")
    retries = record_words[2] >> 30
    starts = [event for event in log["start"] if int(cap_done[1]) < int(event[1]) < record_cycle]
    answers = [event for event in log["answer"] if int(cap_done[1]) < int(event[1]) < record_cycle]
    if model.attempt:
        fails.check(len(starts) == retries + 1 and len(answers) == retries + 1,
                    f"{name}: {len(starts)} start requests for {retries} retries")
        last = starts[-1]
        fails.check(int(last[3]) == start_sample and int(last[4]) == chip and int(last[5]) == frac
                    and int(last[6]) == carr and int(last[7]) == rate,
                    f"{name}: start request differs from the record")
        fails.check(int(last[2]) == entry["channel"], f"{name}: start channel")
        fails.check(int(last[8]) == entry["slot"] and int(last[9]) == entry["mod"]
                    and int(last[10]) == entry["band"], f"{name}: start code words")
        fails.check(int(last[11]) == entry["hardware"] and int(last[12]) == entry["coef_set"]
                    and int(last[13]) == entry["lock_set"]
                    and int(last[14]) == ((entry["arms"] & 0x1FFF) << 13) | ((entry["arms"] >> 16) & 0x1FFF),
                    f"{name}: start loop words or arm offsets")
        for index in range(1, len(starts)):
            fails.check(int(starts[index][3]) == int(answers[index - 1][4]) + entry["margin"],
                        f"{name}: retry start sample")
        accepted = int(answers[-1][2]) if answers else 0
        fails.check(bool(flags & 8) == bool(accepted), f"{name}: accepted flag")
        if accepted:
            fails.check((record_words[0] >> 12) & 0xFF == int(answers[-1][3]), f"{name}: generation")
        fails.check(bool(flags & 16) == (retries > 0 or not accepted), f"{name}: late flag")
        fails.check(retries == min(entry["late"], MAX_RETRIES), f"{name}: {retries} retries")
    else:
        fails.check(not starts, f"{name}: start request without an attempt")
        fails.check(flags & (8 | 16) == 0 and retries == 0, f"{name}: handoff flags without attempt")
    if expect.get("no_handoff"):
        fails.check(not model.attempt, f"{name}: handoff expected to be withheld")

    # Truth of the synthesized signal
    n = 1 << model.n
    length = entry["length"]
    true_bin = entry["doppler_hz"] * entry["coh_ms"] * 1e-3
    freq_bins = model.freq / 4096.0
    chips_per_sample = length / (entry["code_ms"] * 1e-3) / FS_IN * (1 + entry["doppler_hz"] / L1_HZ)
    true_lag = ((-entry["phase0"]) % length) * n / length
    lag_error = (model.best_lag - true_lag + n / 2) % n - n / 2
    true_phase = (entry["phase0"] + (start_sample + 1 - t_cap - t_cap_frac / 65536.0) * chips_per_sample) % length
    phase_error = (chip + frac / 2.0 ** 32 - true_phase + length / 2) % length - length / 2
    carr_hz = (((carr - entry["carr_base"] + (1 << 31)) % (1 << 32)) - (1 << 31)) * FS_IN / 2.0 ** 32
    freq_error = freq_bins - true_bin
    if not expect.get("no_handoff"):
        fails.check(abs(lag_error) <= 1.5, f"{name}: peak lag {model.best_lag} vs true {true_lag:.1f}")
        fails.check(abs(freq_error) <= 0.15, f"{name}: Doppler {freq_bins:.3f} bins vs true {true_bin:.3f}")
        fails.check(abs(phase_error) <= 0.2, f"{name}: handoff phase off by {phase_error:.3f} chip")
        fails.check(model.attempt and bool(flags & 8), f"{name}: handoff not accepted")
    if expect.get("clean"):
        fails.check(model.clean, f"{name}: main peak not clean")
    if expect.get("echo"):
        # The second path sits on the zone edge, so the runner-up lies just outside it
        by_lag = np.empty(n, dtype=np.int64)
        by_lag[model.lags] = model.five[model.row_best]
        edge = int(by_lag[(3 * model.side + 1) % n])
        fails.check(chosen["runner"] == edge, f"{name}: runner-up {chosen['runner']} is not the value past the zone edge {edge}")
    if expect.get("zeros"):
        # Every value ties, so the first of the sweep is the peak
        fails.check(model.best_value == 0 and model.best_lag == 0 and model.best_dopp == entry["start"]
                    and model.best_pass == 0, f"{name}: tie rule did not keep the first value")
    if expect.get("flip"):
        # The sign flip must have moved the sweep peak off the true row for the case to count
        fails.check(abs(model.best_dopp + model.best_pass / 2 - true_bin) >= 0.75,
                    f"{name}: the sweep peak was not moved by the flip")

    # Frames back to back in the sweep, by the clock each enters the transform
    frame_len = 1 << model.n
    inverse = [event for event in log["entry"]
               if int(cap_done[1]) < int(event[1]) < record_cycle and event[2] == "1"]
    sweep = inverse[:len(model.surface) * model.ncoh]
    gaps = sum(int(second[1]) - int(first[1]) - frame_len for first, second in zip(sweep, sweep[1:]))
    fails.check(gaps == 0, f"{name}: {gaps} idle clocks between sweep frames")

    row_text = f"{model.best_dopp}{' +1/2' if model.best_pass else ''}"
    rows.append((name,
                 f"lag {model.best_lag} ({lag_error:+.1f}), row {row_text}, aligned row {(model.row_best - 2) / 2:+.1f}, "
                 f"f {freq_bins:+.3f} bin ({freq_error:+.3f}), phase {phase_error:+.3f} chip, "
                 f"carrier {carr_hz - entry['doppler_hz']:+.1f} Hz",
                 f"ratio {chosen['peak'] / max(chosen['runner'], 1):.1f}, clean {int(model.clean)}, "
                 f"retries {retries}, error/bound {worst:.2f}",
                 f"{search_ms:.3f} ms, {record_cycle - int(cap_done[1])} clocks"))


def check(run_dir):
    meta = json.loads((run_dir / "cases.json").read_text())
    events = parse_log(run_dir / "sim.log")
    runs = load_surface(run_dir / "sim.surface")
    fails = Failures()
    rows = []
    regs = RegisterLog(events, fails)
    log = {}
    for kind in ("capreq", "capdone", "start", "answer", "frame", "entry", "rec"):
        log[kind] = [event for event in events if event[0] == kind]
    fails.check(not any(event[0] == "timeout" for event in events), "the run timed out")
    fails.check(any(event[0] == "end" for event in events), "the run did not reach its end")

    if meta["set"] == "unit":
        for name, value in RESET.items():
            data, error = regs.next("rd", BASE + REG[name])
            fails.check(data == value and error == 0, f"reset value of {name}: {data:08x}")
        data, error = regs.next("rd", BASE + REG["refusals"])
        fails.check(data == 0 and error == 0, "refusal counters after reset")
        fails.check(regs.next("rd", BASE + 0x0FC)[1] == 1, "unmapped word answered OKAY")
        for name in READ_ONLY:
            fails.check(regs.next("wr", BASE + REG[name])[1] == 0, f"write to {name} answered SLVERR")
        for name in READ_ONLY:
            data, error = regs.next("rd", BASE + REG[name])
            fails.check(data == 0 and error == 0, f"{name} after a write {data:08x}")
        fails.check(regs.next("rd", BASE + 0x100)[1] == 1, "word past the map answered OKAY")
        illegal = 0
        for refusal in meta["refusals"][:-1]:
            _, error = regs.next("wr", BASE + REG["submit"])
            reason, _ = regs.next("rd", BASE + REG["reason"])
            fails.check(error == 1, f"refusal {refusal['label']}: submit answered OKAY")
            fails.check(reason == refusal["reasons"] and reason & (1 << refusal["bit"]),
                        f"refusal {refusal['label']}: reason {reason:04x}, expected {refusal['reasons']:04x}")
            illegal += 1
            rows.append((f"refused: {refusal['label']}", "SLVERR" if error else "OKAY", f"reason {reason:04x}", ""))
        data, _ = regs.next("rd", BASE + REG["refusals"])
        fails.check(data & 0xFFFF == illegal and data >> 16 == 0, f"refusal counters {data:08x}")

    # Tags and sequence numbers restart with a reset
    tag = 0
    sequence = 0
    run_index = 0
    records = iter(log["rec"])
    for entry in meta["searches"]:
        entry["tag"] = tag
        entry["sequence"] = sequence
        tag = (tag + 1) % 256
        if entry.get("lost"):
            _, error = regs.next("wr", BASE + REG["submit"])
            fails.check(error == 0, f"{entry['name']}: submit refused")
            status, error = regs.next("rd", BASE + REG["status"])
            fails.check(status == 0 and error == 0, f"status after a reset in mid-search {status:08x}")
            rows.append(("reset in mid-search", "search dropped", f"status {status:08x}", ""))
            tag = 0
            sequence = 0
            run_index += 1
            continue
        sequence += 1
        _, error = regs.next("wr", BASE + REG["submit"])
        fails.check(error == 0, f"{entry['name']}: submit refused")
        record = next(records, None)
        if not fails.check(record is not None, f"{entry['name']}: no record"):
            break
        check_search(entry, record, int(record[1]), runs[min(run_index, len(runs) - 1)], log, rows,
                     fails, run_dir)
        if entry["name"] == "filler4":
            # The sixth submit found the engine busy and the queue full
            _, error = regs.next("wr", BASE + REG["submit"])
            reason, _ = regs.next("rd", BASE + REG["reason"])
            status, _ = regs.next("rd", BASE + REG["status"])
            fails.check(error == 1 and reason == 0x8000, f"queue full: error {error}, reason {reason:04x}")
            fails.check(status & 7 == 4 and status & 0x100, f"queue full: status {status:08x}")
            rows.append(("refused: queue full", "SLVERR" if error else "OKAY", f"reason {reason:04x}",
                         f"level {status & 7}"))
            counters, _ = regs.next("rd", BASE + REG["refusals"])
            fails.check(counters >> 16 == 1, f"full-queue counter {counters >> 16}")
            count, _ = regs.next("rd", BASE + REG["records"])
            fails.check(count == sequence, f"records counter {count}, expected {sequence}")
    fails.check(next(records, None) is None, "more records than searches")
    if meta["set"] == "default":
        count, _ = regs.next("rd", BASE + REG["records"])
        fails.check(count == 1, f"records counter {count}")

    for row in rows:
        print(" | ".join(str(field) for field in row))
    if fails.items:
        print(f"FAILED: {len(fails.items)} checks")
        for item in fails.items:
            print("  " + item)
        return 1
    print("PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen_parser = sub.add_parser("gen")
    gen_parser.add_argument("run_dir", type=pathlib.Path)
    gen_parser.add_argument("--log2-max", type=int, default=13)
    gen_parser.add_argument("--set", default="unit", choices=["unit", "default"])
    gen_parser.add_argument("--seed", type=int, default=1)
    gen_parser.add_argument("--only", help="one search of the unit set")
    check_parser = sub.add_parser("check")
    check_parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    if args.command == "gen":
        gen(args.run_dir, args.log2_max, args.set, args.seed, args.only)
        return 0
    return check(args.run_dir)


if __name__ == "__main__":
    sys.exit(main())
