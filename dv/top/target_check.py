#!/usr/bin/env python3
import sys
from collections import defaultdict

import numpy as np
from scipy import stats

FS = 32.736e6
NOISE_TOLERANCE = 0.30   # code noise against the formula
CN0_TOLERANCE = 1.0      # dB, C/N0 estimate against the RF model
CN0_FROM = 0.1           # s after the start, the C/N0 filters have settled
MAIN_PEAK = 0.25         # chip, a dump nearer the truth is on the main peak
SIDE_PASSES = 19 / 20


def load(path):
    params = {}
    dumps = defaultdict(list)
    trials = []
    kind = None
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "kind":
                kind = fields[1]
            elif fields[0] == "param":
                params[fields[1]] = float(fields[2])
            elif fields[0] == "dump":
                channel, sample, error, cn0, flags, jumped = fields[1:7]
                dumps[int(channel)].append((int(sample), float(error), int(cn0) / 256, int(flags), int(jumped)))
            elif fields[0] == "trial":
                trials.append((int(fields[1]), int(fields[2]), int(fields[3])))
            else:
                raise SystemExit(f"{path}:{number}: unknown line {line.strip()!r}")
    if kind is None:
        raise SystemExit(f"{path}: no kind line")
    return kind, params, {c: np.array(rows) for c, rows in dumps.items()}, trials


# Dot-product DLL, 1-sigma code error in chips. d is the early-minus-late spacing and T
# the coherent time. BOC(1,1) has three times the slope of BPSK(1) on its main peak.
def formula(boc, cn0_dbhz, bl, d, t):
    cn0 = 10 ** (cn0_dbhz / 10)
    variance = bl * d / (2 * cn0) * (1 + 1 / (cn0 * t))
    return np.sqrt(variance / 3 if boc else variance)


def check_cn0(params, dumps):
    first = params["start"] + CN0_FROM * FS
    worst = None
    for channel, rows in sorted(dumps.items()):
        values = rows[rows[:, 0] >= first, 2]
        if len(values) < 50:
            return None, f"channel {channel} has {len(values)} dumps for C/N0, 50 needed"
        error = values.mean() - params["cn0"]
        print(f"channel {channel}: C/N0 {values.mean():.2f} dB-Hz (sd {values.std():.2f}) over {len(values)} dumps, "
              f"set {params['cn0']:.1f}, error {error:+.2f} dB, tolerance {CN0_TOLERANCE} dB")
        if worst is None or abs(error) > abs(worst[2]):
            worst = (channel, values.mean(), error)
    if worst is None:
        return None, "no dumps recorded"
    channel, mean, error = worst
    reason = f"channel {channel} reads {mean:.2f} dB-Hz, {error:+.2f} dB from the set value, bound {CN0_TOLERANCE} dB"
    return abs(error) <= CN0_TOLERANCE, reason


def check_noise(params, dumps):
    boc = params["boc"] != 0
    bl = params["bl"]
    expected = formula(boc, params["cn0"], bl, params["spacing"], params["t"])
    residuals = []
    seconds = 0.0
    for channel, rows in sorted(dumps.items()):
        rows = rows[rows[:, 0] >= params["from"]]
        if len(rows) < 100:
            print(f"channel {channel}: {len(rows)} dumps after settling")
            return False
        errors = rows[:, 1]
        residuals.append(errors - errors.mean())
        seconds += (rows[-1, 0] - rows[0, 0]) / FS
        print(f"channel {channel}: {len(rows)} dumps, mean {errors.mean():+.5f} chip, sigma {errors.std():.5f} chip")
    sigma = np.sqrt(np.mean(np.concatenate(residuals) ** 2))

    # Interval from the loop's correlation time: the variance of a sample variance over
    # time S behind a loop of noise bandwidth B_L is sigma^4 / (2 B_L S).
    dof = 4 * bl * seconds
    low = sigma * np.sqrt(dof / stats.chi2.ppf(0.975, dof))
    high = sigma * np.sqrt(dof / stats.chi2.ppf(0.025, dof))
    ratio = sigma / expected
    name = "BOC(1,1)" if boc else "BPSK(1)"
    print(f"{name} at {params['cn0']:.0f} dB-Hz, B_L {bl:g} Hz, d {params['spacing']:g} chip: sigma {sigma:.5f} chip "
          f"(95 % {low:.5f} to {high:.5f}) over {seconds:.2f} channel-seconds, formula {expected:.5f} chip, "
          f"ratio {ratio:.3f}, tolerance {NOISE_TOLERANCE:.0%}")
    return abs(ratio - 1) <= NOISE_TOLERANCE


# Dumps of each trial, up to the next start of its channel or the time limit
def trial_rows(dumps, trials, limit):
    starts = defaultdict(list)
    for channel, side, start in trials:
        starts[channel].append(start)
    for channel, side, start in trials:
        rows = dumps.get(channel, np.zeros((0, 5)))
        later = [s for s in starts[channel] if s > start]
        end = min(start + limit, later[0] if later else start + limit)
        yield channel, side, start, rows[(rows[:, 0] > start) & (rows[:, 0] <= end)]


def check_side(params, dumps, trials):
    limit = params["limit"]
    passes = defaultdict(int)
    counts = defaultdict(int)
    for channel, side, start, rows in trial_rows(dumps, trials, limit):
        near = np.abs(rows[:, 1]) < MAIN_PEAK
        counts[side] += 1
        if len(rows) < 3 or not near[-3:].all():
            print(f"channel {channel} side {side:+d} start {start}: main peak not reached in {len(rows)} dumps")
            continue
        first = len(near) - np.argmin(near[::-1]) if not near.all() else 0
        took = (rows[first, 0] - start) / FS
        print(f"channel {channel} side {side:+d} start {start}: main peak from {took * 1e3:.1f} ms")
        passes[side] += took <= limit / FS
    ok = True
    for side in (-1, 1):
        print(f"side {side:+d}: {passes[side]} of {counts[side]} trials reached the main peak within "
              f"{limit / FS * 1e3:.0f} ms")
        ok &= counts[side] >= 20 and passes[side] >= SIDE_PASSES * counts[side]
    return ok


def check_main(params, dumps, trials):
    limit = params["limit"]
    false_jumps = 0
    for channel, side, start, rows in trial_rows(dumps, trials, limit):
        off = np.abs(rows[:, 1]) >= MAIN_PEAK
        jumps = int(rows[:, 4].sum())
        span = (rows[-1, 0] - start) / FS if len(rows) else 0.0
        print(f"channel {channel} start {start}: {len(rows)} dumps over {span * 1e3:.1f} ms, {off.sum()} off the "
              f"main peak, {jumps} jumps, worst {np.abs(rows[:, 1]).max():.4f} chip")
        if len(rows) < 0.9 * limit / FS * 1e3 or off.any() or jumps:
            false_jumps += 1
    print(f"{len(trials)} main-peak trials of {limit / FS * 1e3:.0f} ms, {false_jumps} with a jump or too few dumps")
    return false_jumps == 0 and len(trials) > 0


# target_check.py target DUMP decides the run's target and exits 1 when it is missed.
# target_check.py cn0 DUMP TEST prints the C/N0 verdict line of the test. It exits 0 once
# it has decided either way, and 1 when too few dumps leave the estimate undecided.
def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("target", "cn0"):
        print("usage: target_check.py target DUMP | target_check.py cn0 DUMP TEST")
        return 2
    part, path = sys.argv[1], sys.argv[2]
    kind, params, dumps, trials = load(path)
    if part == "cn0":
        name = sys.argv[3] if len(sys.argv) > 3 else kind
        if kind not in ("noise", "cn0"):
            print(f"CN0 {name} FAIL a {kind} run has no C/N0 check")
            return 1
        ok, reason = check_cn0(params, dumps)
        print(f"CN0 {name} PASS {reason}" if ok else f"CN0 {name} FAIL {reason}")
        return 1 if ok is None else 0
    if not dumps:
        print("no dumps recorded")
        return 1
    if kind == "noise":
        ok = check_noise(params, dumps)
    elif kind == "side":
        ok = check_side(params, dumps, trials)
    elif kind == "main":
        ok = check_main(params, dumps, trials)
    else:
        print(f"kind {kind} has no target part")
        return 1
    print("target " + ("met" if ok else "missed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
