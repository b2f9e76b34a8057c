#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
NOTES = ROOT / "doc" / "interface" / "rsmp.rst"

# Figures of the unit notes
LEAD = 20
GROUP_DELAY = 8
TAPS = 16
PHASES = 32
STORE_MAX = 7
RAIL_SHIFT = 11
RATIO = {0: 1074791425, 1: 2149582850, 2: 4198404, 3: 4198404}
DELAY_LIMIT = 1.0 / 16.0  # input samples
FIRST_BEAT = 6  # clocks from a request taken on an idle unit to its first sample
MIN_CORRELATED = 4000  # outputs needed for a delay measurement
BASE_SAMPLE = 0x00AB_FFFF_F000  # crosses a carry of the 48-bit counter early on


# UNIT NOTES

def read_notes():
    text = NOTES.read_text()
    lines = text.splitlines()
    prototypes = []
    for rate in range(3):
        head = next(i for i, line in enumerate(lines) if line.strip() == f"rate {rate}, l = 0 to 256")
        values = []
        for line in lines[head + 1 :]:
            if not line.strip():
                break
            values.extend(int(word) for word in line.split())
        if len(values) != 257:
            raise SystemExit(f"tap table of rate {rate} in the notes has {len(values)} values")
        half = np.array(values, dtype=np.int64)
        full = np.concatenate([half, half[-2:0:-1]])
        prototypes.append(full)
    quarter_line = next(line for line in lines if line.startswith("Q[i]"))
    quarter = np.array([int(word) for word in quarter_line.split()[1:]], dtype=np.int64)
    if len(quarter) != 17:
        raise SystemExit("quarter table of the notes does not have 17 entries")
    return prototypes, quarter


# MODEL

class Model:
    def __init__(self, log2max, prototypes, quarter):
        self.size = 2 << log2max
        self.prototypes = prototypes
        self.quarter = quarter
        self.buffer = np.zeros((self.size, 2), dtype=np.int64)
        self.known = np.zeros(self.size, dtype=bool)

    @staticmethod
    def step(rate, ratio):
        rho = ratio + (1 << 32) if rate >= 2 else ratio
        rho = max(rho, 1 << 30)
        return (1 << 64) // rho

    def capture(self, levels, rate, ratio, count, accept_sample):
        """Stored values (count x 2) and T_cap of one capture, levels indexed from BASE_SAMPLE."""
        count = min(count, self.size)
        rate = min(rate, 2)
        reset = accept_sample + LEAD
        step = self.step(rate, ratio)
        m = np.arange(count, dtype=object)
        u = (1 << 26) + m * step
        newest = np.array([reset + int(value >> 32) for value in u], dtype=np.int64) - BASE_SAMPLE
        branch = np.array([int(value >> 27) & (PHASES - 1) for value in u], dtype=np.int64)
        h = self.prototypes[rate]
        taps = h[np.arange(TAPS)[None, :] * PHASES + branch[:, None]]
        history = newest[:, None] - np.arange(TAPS)[None, :]
        if count and (history.min() < 0 or history.max() >= len(levels)):
            raise SystemExit("capture model needs samples outside the input file")
        values = np.zeros((count, 2), dtype=np.int64)
        for part in range(2):
            y = np.sum(taps * levels[history, part], axis=1)
            values[:, part] = np.clip((y + 512) >> 10, -STORE_MAX, STORE_MAX)
        self.buffer[:count] = values
        self.known[:count] = True
        if count % 4:
            tail = np.arange(count, (count + 3) // 4 * 4)
            self.buffer[tail] = 0
            self.known[tail] = True
        return values, reset - GROUP_DELAY, step

    def words(self, count):
        count = min(count, self.size)
        result = []
        for word in range((count + 3) // 4):
            value = 0
            for lane in range(4):
                re_v, im_v = self.buffer[4 * word + lane]
                value |= (((int(re_v) & 15) << 4) | (int(im_v) & 15)) << (8 * lane)
            result.append(value)
        return result

    def play(self, start, count, inc):
        k = np.arange(count, dtype=np.int64)
        address = (start + k) % self.size
        if not self.known[address].all():
            raise SystemExit("a play request reads samples no capture wrote")
        phase = (k * inc) & 0xFFFF_FFFF
        turn = ((phase >> 26) + ((phase >> 25) & 1)) & 63
        quadrant = turn >> 4
        index = turn & 15
        near = self.quarter[index]
        far = self.quarter[16 - index]
        cos_v = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [near, -far, -near], far)
        sin_v = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [far, near, -far], -near)
        re_v = self.buffer[address, 0]
        im_v = self.buffer[address, 1]
        rail_re = re_v * cos_v + im_v * sin_v
        rail_im = im_v * cos_v - re_v * sin_v
        last = (k == count - 1).astype(np.int64)
        return np.stack([rail_re, rail_im, last], axis=1)


# INPUT SIGNAL
# The BPSK chips have Gaussian edges of one input sample, so the sampled code
# barely aliases and its delay can be read to a small fraction of a sample.

EDGE_SIGMA = 1.0


def erf(value):
    """Abramowitz and Stegun 7.1.26, within 1.5e-7."""
    sign = np.sign(value)
    value = np.abs(value)
    t = 1.0 / (1.0 + 0.3275911 * value)
    poly = ((((1.061405429 * t - 1.453152027) * t + 1.421413741) * t - 0.284496736) * t + 0.254829592) * t
    return sign * (1.0 - poly * np.exp(-value * value))


def code_wave(times, info):
    """BPSK code with smoothed edges at continuous input times."""
    chips = np.asarray(info["chips"])
    length = len(chips)
    spacing = info["samples_per_chip"]
    chip = np.floor((times - info["delay"]) / spacing).astype(np.int64)
    wave = chips[(chip - 2) % length].astype(float)
    for edge in range(-1, 3):
        at = info["delay"] + (chip + edge) * spacing
        jump = chips[(chip + edge) % length] - chips[(chip + edge - 1) % length]
        wave += jump * 0.5 * (1.0 + erf((times - at) / (EDGE_SIGMA * np.sqrt(2.0))))
    return wave


def band_signal(rng, length, band):
    """Raw bytes and code parameters of one band: BPSK code, tone, noise and blanked bursts."""
    info = {
        "delay": float(rng.uniform(100.0, 900.0)),
        "samples_per_chip": [4.3, 5.9][band % 2],
        "carrier": [0.0091, -0.0173][band % 2],  # cycles per input sample
        "chips": rng.choice([-1, 1], size=65536).tolist(),
    }
    tone = [0.0402, -0.0215][band % 2]
    n = np.arange(length, dtype=float)
    signal = 4.0 * code_wave(n, info) * np.exp(2j * np.pi * info["carrier"] * n)
    signal += np.exp(2j * np.pi * tone * n + 1j * rng.uniform(0, 2 * np.pi))
    signal += rng.normal(0.0, 1.0, length) + 1j * rng.normal(0.0, 1.0, length)
    code_i = np.clip(np.floor(signal.real / 2.0), -4, 3).astype(np.int64)
    code_q = np.clip(np.floor(signal.imag / 2.0), -4, 3).astype(np.int64)
    blank = np.zeros(length, dtype=bool)
    for start in range(5000 + 977 * band, length, 19000):
        blank[start : start + 40] = True
    raw = (blank.astype(np.int64) << 6) | ((code_i & 7) << 3) | (code_q & 7)
    return raw, info


def decode_levels(raw):
    blank = (raw >> 6) & 1
    code_i = ((raw >> 3) & 7)
    code_q = raw & 7
    code_i = np.where(code_i >= 4, code_i - 8, code_i)
    code_q = np.where(code_q >= 4, code_q - 8, code_q)
    levels = np.stack([2 * code_i + 1, 2 * code_q + 1], axis=-1)
    levels[blank == 1] = 0
    return levels


# SCENARIOS

def scenario(name, log2max, rng):
    n_max = 1 << log2max
    size = 2 * n_max
    half = (1 << 32) // (2 * n_max)  # half-bin offset of an N_max block
    ops = []

    def capture(band, rate, count):
        ops.append(("capture", band, rate, RATIO[rate], count, int(rng.integers(0, 7))))

    def play(percent, requests):
        ops.append(("play", percent, requests))

    if name == "main":
        capture(1, 0, size)
        play(100, [(0, n_max, 0), (n_max, n_max, 0)])
        ops.append(("drain",))
        play(70, [(5, n_max, half)])
        ops.append(("drain",))
        play(100, [(size - 4, 100, 0x0123_4567), (3, 1, 0), (77, 40, (1 << 32) - (1 << 18)), (9, 0, 0)])
        ops.append(("drain",))
        play(50, [(100, 3000, 0x8000_0000)])
        capture(0, 1, 12001)
        ops.append(("drain",))
        play(100, [(0, 12001, 0)])
        ops.append(("drain",))
        play(30, [(3, 4000, (1 << 32) - (1 << 18))])
        ops.append(("drain",))
        capture(1, 2, size - 1)
        play(100, [(0, size - 1, 0)])
        ops.append(("drain",))
        play(80, [(1000, 4096, half)])
        ops.append(("drain",))
        capture(0, 3, 2002)
        play(100, [(1, 2001, 0)])
        ops.append(("drain",))
        capture(0, 0, 0)
        capture(1, 1, size + 3000)
        play(100, [(size - 1000, 2000, half), (0, size, 0)])
        ops.append(("drain",))
    elif name == "full":
        capture(0, 0, size)
        play(100, [(k * (size // 4), size // 4, 0) for k in range(4)])
        ops.append(("drain",))
        play(100, [(0, n_max, half), (n_max, n_max, half)])
        ops.append(("drain",))
        play(60, [(size - 25000, n_max, (1 << 32) - half)])
        ops.append(("drain",))
        capture(1, 2, size)
        play(100, [(0, size, 0)])
        ops.append(("drain",))
    elif name == "small":
        capture(1, 1, size)
        play(100, [(0, n_max, 0), (n_max, n_max, half), (17, 300, 0)])
        ops.append(("drain",))
        capture(0, 0, 3000)
        play(40, [(0, 3000, 0)])
        ops.append(("drain",))
    else:
        raise SystemExit(f"unknown scenario {name}")
    return ops


def input_length(ops):
    samples = 2000
    for op in ops:
        if op[0] == "capture":
            samples += int(min(op[4], 1 << 17) * 4.01) + LEAD + 100
        elif op[0] == "play":
            samples += sum(req[1] for req in op[2]) * 100 // max(op[1], 1) // 3 + 100
    return samples


def generate(args):
    run = pathlib.Path(args.run)
    run.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    ops = scenario(args.scenario, args.log2max, rng)
    length = input_length(ops)
    raws = []
    params = []
    for band in range(args.bands):
        raw, info = band_signal(rng, length, band)
        raws.append(raw)
        params.append(info)
    lines = [" ".join(f"{raws[band][n]:02x}" for band in range(args.bands)) for n in range(length)]
    (run / "input.txt").write_text("\n".join(lines) + "\n")
    commands = [f"samples {length} {BASE_SAMPLE}"]
    for op in ops:
        if op[0] == "capture":
            commands.append("capture " + " ".join(str(value) for value in op[1:]))
        elif op[0] == "play":
            commands.append(f"play {op[1]} {len(op[2])}")
            commands.extend(f"{start} {count} {inc}" for start, count, inc in op[2])
        else:
            commands.append(op[0])
    commands.append("end")
    (run / "commands.txt").write_text("\n".join(commands) + "\n")
    setup = {"scenario": args.scenario, "bands": args.bands, "log2max": args.log2max,
             "seed": args.seed, "signals": params}
    (run / "setup.json").write_text(json.dumps(setup))


# DELAY MEASUREMENT

def measure_delay(values, t_cap_rel, step, info):
    """Offset in input samples of the code in the stored samples from where T_cap puts it."""
    stored = values[:, 0] + 1j * values[:, 1]
    times = t_cap_rel + np.arange(len(stored)) * (step / 2.0**32)

    def correlation(offset):
        t = times + offset
        reference = code_wave(t, info) * np.exp(2j * np.pi * info["carrier"] * t)
        return abs(np.sum(stored * np.conj(reference)))

    centre = 0.0
    for spacing in (1.0 / 2.0, 1.0 / 16.0):
        span = 48 if spacing == 0.5 else 16
        grid = centre + np.arange(-span, span + 1) * spacing
        centre = grid[int(np.argmax([correlation(offset) for offset in grid]))]
    fine = centre + np.arange(-16, 17) / 128.0
    power = np.array([correlation(offset) for offset in fine])
    best = int(np.argmax(power))
    if best in (0, len(fine) - 1):
        return float(fine[best])
    left, middle, right = power[best - 1 : best + 2]
    return float(fine[best] + 0.5 * (left - right) / (left - 2.0 * middle + right) / 128.0)


# CHECK

def check(args):
    run = pathlib.Path(args.run)
    setup = json.loads((run / "setup.json").read_text())
    log_path = run / "sim.txt"
    if not log_path.exists():
        print("FAIL no simulation log")
        return 1
    prototypes, quarter = read_notes()
    model = Model(setup["log2max"], prototypes, quarter)
    size = model.size
    raw = np.loadtxt(run / "input.txt", dtype=str, ndmin=2)
    raws = np.vectorize(lambda text: int(text, 16))(raw).astype(np.int64)
    levels_by_band = [decode_levels(raws[:, band]) for band in range(setup["bands"])]

    failures = []
    notes = []
    lines = log_path.read_text().splitlines()
    beats = {}
    bubbles = {}
    first_beat = {}
    for line in lines:
        words = line.split()
        if words and words[0] == "beat":
            beats.setdefault(int(words[1]), []).append([int(words[2]), int(words[3]), int(words[4])])
            first_beat.setdefault(int(words[1]), int(words[5]))
        elif words and words[0] == "group":
            bubbles[int(words[1])] = int(words[3])
    if not lines or not lines[-1].startswith("end "):
        failures.append("simulation log has no end line")

    group = 0
    captures = 0
    full_captures = 0
    rates = set()
    index = 0
    while index < len(lines):
        words = lines[index].split()
        index += 1
        if not words:
            continue
        kind = words[0]
        if kind == "error":
            failures.append("testbench: " + " ".join(words[1:]))
        elif kind == "capture":
            band, rate, ratio, count, accept, slot, t_cap, frac, clocks = (int(word) for word in words[1:])
            band_used = band if setup["bands"] > 1 else 0
            values, t_cap_model, step = model.capture(levels_by_band[band_used], rate, ratio, count,
                                                      accept)
            expected = model.words(count)
            stored = []
            while index < len(lines) and lines[index].startswith("word "):
                stored.append(int(lines[index].split()[2], 16))
                index += 1
            label = f"capture {captures} (band {band}, rate {rate}, count {count})"
            if stored != expected:
                bad = [w for w in range(min(len(stored), len(expected))) if stored[w] != expected[w]]
                failures.append(f"{label}: {len(bad)} of {len(expected)} words differ"
                                f" (stored {len(stored)}), first at word {bad[0] if bad else '-'}")
            if t_cap != t_cap_model or frac != 0:
                failures.append(f"{label}: T_cap {t_cap}.{frac} against {t_cap_model}.0")
            kept = min(count, size)
            if kept >= MIN_CORRELATED:
                offset = measure_delay(values, t_cap - BASE_SAMPLE, step, setup["signals"][band_used])
                verdict = "ok" if abs(offset) <= DELAY_LIMIT else "FAIL"
                notes.append(f"{label}: code found {offset:+.4f} input samples from T_cap ({verdict})")
                if abs(offset) > DELAY_LIMIT:
                    failures.append(f"{label}: T_cap is {offset:+.4f} input samples off")
            else:
                notes.append(f"{label}: too short for a delay measurement")
            notes.append(f"{label}: accepted in slot {slot}, done after {clocks} clocks,"
                         f" {len(expected)} words compared")
            captures += 1
            rates.add(min(rate, 2))
            full_captures += kept == size
        elif kind == "play":
            percent, count_requests = int(words[1]), int(words[2])
            requests = []
            taken = None
            look = index
            while (len(requests) < count_requests or taken is None) and look < len(lines):
                request = lines[look].split()
                look += 1
                if request and request[0] == "request":
                    requests.append((int(request[1]), int(request[2]), int(request[3])))
                if request and request[0] == "taken" and taken is None:
                    taken = int(request[1])
            total = sum(request[1] for request in requests)
            if total == 0:
                continue
            expected = np.concatenate([model.play(*request) for request in requests if request[1]])
            got = np.array(beats.get(group, []), dtype=np.int64).reshape(-1, 3)
            label = f"play group {group} ({len(requests)} requests, ready {percent}%)"
            if got.shape != expected.shape:
                failures.append(f"{label}: {len(got)} beats against {len(expected)}")
            else:
                bad = np.nonzero(np.any(got != expected, axis=1))[0]
                if len(bad):
                    failures.append(f"{label}: {len(bad)} beats differ, first at {bad[0]}")
            if bubbles.get(group, -1) != 0:
                failures.append(f"{label}: {bubbles.get(group, 'no')} bubbles with ready high")
            latency = first_beat.get(group, 0) - taken if taken is not None else None
            if percent == 100 and latency != FIRST_BEAT:
                failures.append(f"{label}: first beat {latency} clocks after its request was taken")
            notes.append(f"{label}: {len(expected)} beats compared, bubbles {bubbles.get(group)},"
                         f" first beat after {latency} clocks")
            group += 1

    if setup["scenario"] == "main" and rates != {0, 1, 2}:
        failures.append(f"rates covered {sorted(rates)}, all three needed")
    if setup["scenario"] in ("main", "full") and full_captures == 0:
        failures.append("no capture of 2 x N_max samples")

    for note in notes:
        print(note)
    for failure in failures:
        print("FAIL", failure)
    name = f"{setup['scenario']} (bands {setup['bands']}, log2 N_max {setup['log2max']}, seed {setup['seed']})"
    if failures:
        print(f"FAIL {name}")
        return 1
    print(f"PASS {name}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Stimulus and bit-exact check of the svr_rsmp testbench.")
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("run")
    gen.add_argument("--scenario", default="main")
    gen.add_argument("--bands", type=int, default=2)
    gen.add_argument("--log2max", type=int, default=13)
    gen.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("run")
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
