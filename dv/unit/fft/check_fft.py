#!/usr/bin/env python3
import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import gen_fft_twiddle as twiddle_tables  # noqa: E402

CIRCLE_BITS = twiddle_tables.CIRCLE_BITS
UNITY_BITS = twiddle_tables.UNITY_BITS
LIMIT = (1 << 15) - 1  # symmetric saturation of every rail
GREEDY_LIMIT = 1 << 14  # greedy masks shift before a rail reaches this
RHO = math.sqrt(0.5)  # largest rounding error of one complex value
VALUE_CAP = LIMIT * math.sqrt(2.0)


# ARITHMETIC

def twiddle_arrays():
    table = np.array([twiddle_tables.twiddle(index) for index in range(1 << CIRCLE_BITS)], dtype=np.int64)
    return table[:, 0], table[:, 1]


TWIDDLE_RE, TWIDDLE_IM = twiddle_arrays()
EXACT = np.exp(-2j * np.pi * np.arange(1 << CIRCLE_BITS) / (1 << CIRCLE_BITS))
EPS_TWIDDLE = float(np.max(np.abs((TWIDDLE_RE + 1j * TWIDDLE_IM) / (1 << UNITY_BITS) - EXACT)))


def saturate(value):
    clipped = (value > LIMIT) | (value < -LIMIT)
    return np.clip(value, -LIMIT, LIMIT), clipped


def has_rotator(span_log2):
    return span_log2 >= 2 and span_log2 % 2 == 0


def twiddle_index(pos, span_log2, headed):
    step = pos & ((1 << span_log2) - 1)
    upper = (pos >> span_log2) & 1
    lower = ((pos >> (span_log2 + 1)) & 1) if headed else 0
    exponent = step * (2 * upper + lower)
    shift = CIRCLE_BITS - (span_log2 + 2)
    return exponent << shift if shift >= 0 else exponent >> 1


def rotate(re, im, index):
    w_re = TWIDDLE_RE[index]
    w_im = TWIDDLE_IM[index]
    half = 1 << (UNITY_BITS - 1)
    out_re, clip_re = saturate((re * w_re - im * w_im + half) >> UNITY_BITS)
    out_im, clip_im = saturate((re * w_im + im * w_re + half) >> UNITY_BITS)
    return out_re, out_im, int(np.count_nonzero(clip_re | clip_im))


def model(re, im, size_log2, scale, inverse, greedy=False):
    """Bit-exact svr_fft: output rails in output order, clip count and the mask applied."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if inverse:
        re, im = im, re
    n = 1 << size_log2
    pos = np.arange(n)
    clips = 0
    applied = 0
    for stage in range(size_log2):
        span_log2 = size_log2 - 1 - stage
        span = 1 << span_log2
        a_re, b_re = re.reshape(-1, 2, span)[:, 0], re.reshape(-1, 2, span)[:, 1]
        a_im, b_im = im.reshape(-1, 2, span)[:, 0], im.reshape(-1, 2, span)[:, 1]
        headed = span_log2 + 1 < size_log2
        if span_log2 % 2 == 0 and headed:
            turn = (np.arange(n // (2 * span)) & 1).astype(bool)[:, None]
            b_re, b_im = np.where(turn, b_im, b_re), np.where(turn, -b_re, b_im)
        raw = [(a_re + b_re, a_im + b_im), (a_re - b_re, a_im - b_im)]
        if greedy:
            shift = max(int(np.max(np.abs(part))) for pair in raw for part in pair) >= GREEDY_LIMIT
        else:
            shift = bool((scale >> stage) & 1)
        applied |= int(shift) << stage
        done = []
        for value_re, value_im in raw:
            if shift:
                value_re = (value_re + 1) >> 1
                value_im = (value_im + 1) >> 1
            value_re, clip_re = saturate(value_re)
            value_im, clip_im = saturate(value_im)
            clips += int(np.count_nonzero(clip_re | clip_im))
            done.append((value_re, value_im))
        re = np.stack([done[0][0], done[1][0]], axis=1).reshape(n)
        im = np.stack([done[0][1], done[1][1]], axis=1).reshape(n)
        if has_rotator(span_log2):
            re, im, rotated_clips = rotate(re, im, twiddle_index(pos, span_log2, headed))
            clips += rotated_clips
    if inverse:
        re, im = im, re
    return re, im, clips, applied


def bit_reverse(size_log2):
    pos = np.arange(1 << size_log2)
    result = np.zeros_like(pos)
    for bit in range(size_log2):
        result |= ((pos >> bit) & 1) << (size_log2 - 1 - bit)
    return result


def exact(re, im, size_log2, scale, inverse):
    """Exact transform scaled by the block exponent, in output order."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    n = 1 << size_log2
    spectrum = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
    exponent = bin(scale & (n - 1)).count("1")
    return spectrum[bit_reverse(size_log2)] / float(1 << exponent)


def error_bounds(re, im, size_log2, scale):
    """RMS and per-bin bounds of the output error against the exact scaled transform."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    signal = math.sqrt(float(np.mean(np.abs(x) ** 2)))
    peak = min(float(np.max(np.abs(x))), VALUE_CAP)
    rms = 0.0
    worst = 0.0
    eps = EPS_TWIDDLE
    for stage in range(size_log2):
        span_log2 = size_log2 - 1 - stage
        shift = (scale >> stage) & 1
        gain = 0.5 if shift else 1.0
        signal *= math.sqrt(2.0) * gain
        rms = math.sqrt(2.0) * gain * rms + shift * RHO
        worst = 2.0 * gain * worst + shift * RHO
        peak = min(VALUE_CAP, 2.0 * gain * peak + shift * RHO)
        if has_rotator(span_log2):
            rms = (1.0 + eps) * rms + RHO + eps * (signal + rms)
            worst = (1.0 + eps) * worst + RHO + eps * peak
            peak = min(VALUE_CAP, (1.0 + eps) * peak + RHO)
    return rms, worst


def latency(size_log2):
    total = 3
    for span_log2 in range(size_log2):
        total += (1 << span_log2) + 2
        if has_rotator(span_log2):
            total += 3
    return total


# FRAMES

def rails(rng, kind, n):
    if kind == "noise12":
        return rng.integers(-2048, 2048, n), rng.integers(-2048, 2048, n)
    if kind == "noise4":
        return rng.integers(-8, 8, n), rng.integers(-8, 8, n)
    if kind == "full":
        return rng.choice([-(1 << 15), LIMIT], n), rng.choice([-(1 << 15), LIMIT], n)
    if kind == "tone_last":
        # bin n-1 comes out last and is the only value that overflows
        wave = 15000.0 * np.exp(1j * (2 * math.pi * (n - 1) * np.arange(n) / n + math.pi / 4))
        return np.floor(wave.real + 0.5).astype(np.int64), np.floor(wave.imag + 0.5).astype(np.int64)
    if kind.startswith("tone"):
        amplitude = 2000.0 if kind == "tone" else 30000.0
        freq = rng.integers(0, n) + rng.choice([0.0, rng.uniform(0.1, 0.9)])
        phase = rng.uniform(0, 2 * math.pi)
        wave = amplitude * np.exp(1j * (2 * math.pi * freq * np.arange(n) / n + phase))
        return np.floor(wave.real + 0.5).astype(np.int64), np.floor(wave.imag + 0.5).astype(np.int64)
    if kind.startswith("impulse"):
        re = np.zeros(n, dtype=np.int64)
        im = np.zeros(n, dtype=np.int64)
        where = 0 if kind == "impulse" else int(rng.integers(1, n))
        re[where] = 12345
        im[where] = -(1 << 15)
        return re, im
    raise ValueError(kind)


def frame(rng, kind, size_log2, inverse, mask="greedy"):
    re, im = rails(rng, kind, 1 << size_log2)
    if mask == "greedy":
        _, _, _, scale = model(re, im, size_log2, 0, inverse, greedy=True)
    elif mask == "random":
        scale = int(rng.integers(0, 1 << 15))
    else:
        scale = int(mask)
    if mask != "random":
        scale |= int(rng.integers(0, 1 << 15)) & ~((1 << size_log2) - 1)  # ignored high bits
    return {"kind": kind, "log2": size_log2, "inverse": int(inverse), "scale": scale, "re": re, "im": im}


def plan(rng, log2_max, long_set):
    sizes = [size for size in (15, 14, 13) if size <= log2_max]
    top = sizes[0]
    steps = []
    forward = ["noise12", "noise4", "tone", "impulse"]
    backward = ["noise12", "tone"]
    if long_set:
        forward += ["tone_loud", "impulse_any", "noise12", "tone"]
        backward += ["noise4", "impulse_any", "noise12"]
    for size_log2 in sizes:
        for kind in forward:
            steps.append(frame(rng, kind, size_log2, False))
        if size_log2 == top:
            steps.append({"gap": 97})
            steps.append(frame(rng, "noise12", size_log2, False))
        for kind in backward:
            steps.append(frame(rng, kind, size_log2, True))
    if long_set:
        for size_log2 in sizes:
            for inverse in (False, True):
                for _ in range(3):
                    steps.append(frame(rng, "noise4", size_log2, inverse, mask="random"))
                steps.append({"gap": int(rng.integers(1, 400))})
    # saturation, full-scale rails and all shifts
    steps.append(frame(rng, "noise12", top, False, mask=0))
    steps.append(frame(rng, "full", top, False, mask=(1 << 15) - 1))
    steps.append(frame(rng, "tone_loud", top, False, mask=0x5555))
    steps.append(frame(rng, "tone_last", top, False, mask=(1 << (top - 2)) - 1))
    # reset in the middle of a frame, then a frame offered in the first clock after reset
    steps.append({"gap": 2 << top})
    partial = frame(rng, "noise12", sizes[-1] if len(sizes) > 1 else top, False)
    partial["count"] = int(rng.integers(100, (1 << partial["log2"]) - 100))
    steps.append(partial)
    steps.append({"reset": 5})
    for kind in ("noise12", "tone"):
        steps.append(frame(rng, kind, sizes[-1], False))
    return steps


def write_frames(run_dir, steps):
    run_dir.mkdir(parents=True, exist_ok=True)
    arrays = {}
    manifest = []
    with open(run_dir / "frames.txt", "w") as text:
        for step in steps:
            if "gap" in step:
                text.write(f"G {step['gap']}\n")
                manifest.append({"gap": step["gap"]})
                continue
            if "reset" in step:
                text.write(f"R {step['reset']}\n")
                manifest.append({"reset": step["reset"]})
                continue
            number = len(arrays) // 2
            count = step.get("count", 1 << step["log2"])
            text.write(f"F {step['log2']} {step['inverse']} {step['scale']:x} {count}\n")
            lines = np.column_stack([step["re"][:count], step["im"][:count]])
            np.savetxt(text, lines, fmt="%d")
            arrays[f"re{number}"] = step["re"]
            arrays[f"im{number}"] = step["im"]
            manifest.append({key: step[key] for key in ("kind", "log2", "inverse", "scale")} | {"count": count})
        text.write("E\n")
    np.savez_compressed(run_dir / "frames.npz", **arrays)
    (run_dir / "manifest.json").write_text(json.dumps(manifest, indent=1))


# OUTPUT PARSING

def read_output(path):
    accepted = []  # (clock, frame number) per input frame, in order
    epochs = [[]]  # complete output frames between resets
    current = []
    done = None
    for line in open(path):
        fields = line.split()
        if fields[0] == "O":
            current.append([int(value) for value in fields[1:]])
            if int(fields[3]):
                epochs[-1].append(np.array(current, dtype=np.int64))
                current = []
        elif fields[0] == "I":
            accepted.append((int(fields[1]), int(fields[2]), len(epochs) - 1))
        elif fields[0] == "R":
            epochs.append([])
            current = []
        elif fields[0] == "D":
            done = [int(value) for value in fields[1:]]
        else:
            raise SystemExit(f"unparsed line in {path}: {line.strip()}")
    if done is None:
        raise SystemExit(f"{path} has no end record, the simulation did not finish")
    return accepted, epochs, done


# CHECKS

def check(run_dir):
    manifest = json.loads((run_dir / "manifest.json").read_text())
    arrays = np.load(run_dir / "frames.npz")
    accepted, epochs, done = read_output(run_dir / "out.txt")
    frames = [step for step in manifest if "log2" in step]
    failures = []
    rows = []

    if len(accepted) != len(frames):
        failures.append(f"{len(frames)} frames offered, {len(accepted)} accepted")

    # pair complete output frames with accepted input frames, epoch by epoch
    pairs = []
    for epoch, outputs in enumerate(epochs):
        inputs = [number - 1 for _, number, where in accepted if where == epoch]
        complete = [number for number in inputs if frames[number]["count"] == 1 << frames[number]["log2"]]
        if len(outputs) > len(complete):
            failures.append(f"epoch {epoch}: {len(outputs)} output frames for {len(complete)} inputs")
        lost = complete[len(outputs):]
        if epoch == len(epochs) - 1 and lost:
            failures.append(f"frames {lost} never came out")
        pairs += list(zip(complete, outputs))
    clock_of = {number - 1: clock for clock, number, _ in accepted}

    for number, out in pairs:
        step = frames[number]
        size_log2 = step["log2"]
        n = 1 << size_log2
        re = arrays[f"re{number}"]
        im = arrays[f"im{number}"]
        scale = step["scale"]
        exponent = bin(scale & (n - 1)).count("1")
        clock, first, last, index, out_re, out_im, out_exp, out_sat = out.T
        name = f"frame {number} ({step['kind']}, 2^{size_log2}, {'inverse' if step['inverse'] else 'forward'})"

        # framing and timing
        if len(out) != n or first[0] != 1 or np.any(first[1:]) or last[-1] != 1 or np.any(last[:-1]):
            failures.append(f"{name}: framing flags wrong")
            continue
        if np.any(np.diff(clock) != 1):
            failures.append(f"{name}: output not on consecutive clocks")
        measured = int(clock[0]) - clock_of[number]
        if measured != latency(size_log2):
            failures.append(f"{name}: latency {measured}, expected {latency(size_log2)}")
        if np.any(index != bit_reverse(size_log2)):
            failures.append(f"{name}: index is not the bit-reversed position")

        # bit-exact against the model
        model_re, model_im, clips, _ = model(re, im, size_log2, scale, step["inverse"])
        exact_match = np.array_equal(model_re, out_re) and np.array_equal(model_im, out_im)
        if not exact_match:
            wrong = int(np.count_nonzero((model_re != out_re) | (model_im != out_im)))
            failures.append(f"{name}: {wrong} samples differ from the bit-exact model")
        if np.any(out_exp != exponent):
            failures.append(f"{name}: exponent {out_exp[0]}, expected {exponent}")
        if out_sat[-1] != min(clips, 0xFFFF) or np.any(out_sat[:-1]):
            failures.append(f"{name}: saturations {out_sat[-1]}, model {clips}")

        # against the exact transform
        error = (out_re + 1j * out_im) - exact(re, im, size_log2, scale, step["inverse"])
        rms = float(np.sqrt(np.mean(np.abs(error) ** 2)))
        worst = float(np.max(np.abs(error)))
        bound_rms, bound_max = error_bounds(re, im, size_log2, scale)
        if clips == 0 and (rms > bound_rms or worst > bound_max):
            failures.append(f"{name}: error {rms:.3f} RMS / {worst:.3f} max over bound "
                            f"{bound_rms:.3f} / {bound_max:.3f}")
        rows.append((number, step["kind"], size_log2, step["inverse"], scale & (n - 1), exponent,
                     int(out_sat[-1]), rms, bound_rms, worst, bound_max, measured,
                     "exact" if exact_match else "DIFF"))

    # back to back: frames of one mode with nothing between them enter n clocks apart
    previous = None
    for position, step in enumerate(manifest):
        if "log2" not in step:
            previous = None
            continue
        number = sum(1 for earlier in manifest[:position] if "log2" in earlier)
        if previous is not None and number in clock_of and previous in clock_of:
            before = frames[previous]
            same = (before["log2"], before["inverse"]) == (step["log2"], step["inverse"])
            gap = clock_of[number] - clock_of[previous]
            if same and gap != 1 << before["log2"]:
                failures.append(f"frame {number} entered {gap} clocks after frame {previous}")
        previous = number

    print(f"{'frame':>5} {'input':<11} {'log2':>4} {'inv':>3} {'mask':>6} {'exp':>3} {'sat':>6} "
          f"{'rms':>7} {'bound':>7} {'max':>8} {'bound':>8} {'latency':>7} model")
    for row in rows:
        print(f"{row[0]:>5} {row[1]:<11} {row[2]:>4} {row[3]:>3} {row[4]:>6x} {row[5]:>3} {row[6]:>6} "
              f"{row[7]:>7.3f} {row[8]:>7.3f} {row[9]:>8.3f} {row[10]:>8.3f} {row[11]:>7} {row[12]}")
    print(f"{len(rows)} frames checked, {done[0]} clocks, {done[2]} stall clocks, "
          f"{done[1]} testbench errors, twiddle error {EPS_TWIDDLE * (1 << UNITY_BITS):.4f} LSB of 2^-16")
    if done[1]:
        failures.append(f"{done[1]} testbench errors")
    if len(rows) == 0:
        failures.append("no frame was checked")
    for failure in failures:
        print("FAIL:", failure)
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Frames and checks of the svr_fft unit testbench.")
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen", help="write frames.txt, frames.npz and manifest.json")
    gen.add_argument("run_dir", type=pathlib.Path)
    gen.add_argument("--log2-max", type=int, default=15)
    gen.add_argument("--set", choices=("default", "long"), default="default")
    gen.add_argument("--seed", type=int, default=1)
    chk = commands.add_parser("check", help="check out.txt against the model and numpy.fft")
    chk.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    if args.command == "gen":
        rng = np.random.default_rng(args.seed)
        write_frames(args.run_dir, plan(rng, args.log2_max, args.set == "long"))
        return 0
    return 0 if check(args.run_dir) else 1


if __name__ == "__main__":
    sys.exit(main())
