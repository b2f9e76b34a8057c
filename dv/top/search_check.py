#!/usr/bin/env python3
import sys

import numpy as np

RHO = np.sqrt(2) / 2
EPS = 1.78 * 2.0**-16
VMAX = 32767 * np.sqrt(2)


def load(path):
    values = {}
    with open(path) as dump:
        for line in dump:
            name, *fields = line.split()
            values[name] = np.array(fields, dtype=np.int64)
    return values


def bound(frame, m, mask):
    """Per-bin error bound A of an m-point frame, in output LSB."""
    s = np.sqrt(np.mean(np.abs(frame) ** 2))
    v = np.max(np.abs(frame))
    r = a = 0.0
    for k in range(m):
        b = m - 1 - k
        scale = (mask >> k) & 1
        g = 0.5 if scale else 1.0
        s = np.sqrt(2) * g * s
        r = np.sqrt(2) * g * r + scale * RHO
        a = 2 * g * a + scale * RHO
        v = min(VMAX, 2 * g * v + scale * RHO)
        if b % 2 == 0 and b >= 2:
            r = (1 + EPS) * r + RHO + EPS * (s + r)
            a = (1 + EPS) * a + RHO + EPS * v
            v = min(VMAX, (1 + EPS) * v + RHO)
    return a


def exponent(m, mask):
    return bin(mask & ((1 << m) - 1)).count("1")


def compare(name, seen, exact, limit, failures):
    error = np.abs(seen - exact)
    worst = float(np.max(error))
    print(f"{name}: worst error {worst:.3f}, bound {limit:.3f}, rms {np.sqrt(np.mean(error**2)):.3f}")
    if worst > limit:
        failures.append(f"{name} off by {worst:.3f}, bound {limit:.3f}")


def main(path, sig_mask=0x03FF, store_shift=6, inv_mask=0x7F80):
    d = load(path)
    m, n, ncoh, passes, e, length, tau, dp, pp, r_star, count = (int(x) for x in d["params"])
    failures = []
    if len(d["replica_rail"]) == 0:
        print("search check PASS", path, "(abandoned, nothing to recompute)")
        return 0

    # Replica spectrum, stored at 2^-7 after the frame's own mask
    rail = d["replica_rail"].astype(float)
    replica_mask = (1 << (n // 2 + 2)) - 1
    exact = np.fft.fft(rail) / 2.0 ** exponent(n, replica_mask) / 128.0
    stored = d["replica_rr"] - 1j * d["replica_ri"]
    inside = (np.abs(stored.real) < 127) & (np.abs(stored.imag) < 127)
    limit = bound(rail, n, replica_mask) / 128.0 + 0.5 * np.sqrt(2)
    compare("replica spectrum", stored[inside], exact[inside], limit, failures)

    # Block 0 of pass 0, whose offset turn is the identity
    samples = (d["stored_i"][: 1 << m] + 1j * d["stored_q"][: 1 << m]) * 2048.0
    exact = np.fft.fft(samples) / 2.0 ** exponent(m, sig_mask) / 2.0**store_shift
    stored = d["spectrum_r"] + 1j * d["spectrum_i"]
    inside = (np.abs(stored.real) < 127) & (np.abs(stored.imag) < 127)
    limit = bound(samples, m, sig_mask) / 2.0**store_shift + 0.5 * np.sqrt(2)
    compare("signal spectrum", stored[inside], exact[inside], limit, failures)

    # The sweep row of the peak, when it is that block alone
    if ncoh == 1 and pp == 0:
        k = 1 << (m - n)
        q = np.arange(1 << n)
        product = stored[(k * q + dp) % (1 << m)] * (d["replica_rr"] + 1j * d["replica_ri"])
        inverse = np.fft.ifft(product) * (1 << n) / 2.0 ** exponent(n, inv_mask)
        a = bound(product, n, inv_mask)
        power = np.abs(inverse) ** 2 / 2.0 ** (7 + e)
        limit = (2 * np.max(np.abs(inverse)) + a) * a / 2.0 ** (7 + e) + 1
        compare("peak row", d["peak_row"].astype(float), power, limit, failures)
        record = d["record"]
        if int(np.argmax(d["peak_row"])) != tau or int(np.max(d["peak_row"])) != int(record[0]):
            failures.append("the record's peak is not the largest value of its row")
        # Noise rows hold near-equal maxima, so the record's lag is held to the largest value.
        if np.max(power) - power[tau] > limit:
            failures.append(f"NumPy's largest value {np.max(power):.1f} at lag {int(np.argmax(power))} is above "
                            f"{power[tau]:.1f} at the record's lag {tau} by more than the bound")

    for text in failures:
        print("SEARCH CHECK FAILED:", text)
    print("search check", "FAIL" if failures else "PASS", path)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
