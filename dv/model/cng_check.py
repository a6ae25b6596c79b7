#!/usr/bin/env python3
"""Comfort-noise refit check against an independent implementation."""

import argparse
import sys

import numpy as np
from scipy.linalg import solve_toeplitz
from scipy.signal import lfilter

ORDER = 6
LAGS = ORDER + 1
OUTCOMES = ("skipped", "zero", "rejected", "accepted")

# Tolerances of the floating-point comparison
COEF_TOLERANCE = 0.005
RHO_TOLERANCE_DB = 0.1
LEVEL_TOLERANCE_DB = 0.5
WELL_CONDITIONED_RHO = 1.0 / 16.0
# Each fold floors the normalized block and the step towards it, one unit each at most, and the
# average forgets 1/8 of its error per fold, so the fixed average stays within 9 units of the float.
SMOOTHED_TOLERANCE = 9.0
LEVEL_MIN_GAIN = 64
LEVEL_SHIFT = 2
IMPULSE_LENGTH = 16384


def msb(value):
    return value.bit_length() - 1 if value > 0 else 0


def recip(value):
    value &= (1 << 48) - 1
    if value == 0:
        value = 1
    k = msb(value)
    m = ((value << (47 - k)) >> 32) & 0xFFFF
    i = (m >> 9) & 0x3F
    r0 = (1 << 31) // ((1 << 15) + 512 * i + 256)
    r1 = min((r0 * ((1 << 32) - m * r0)) >> 31, 65535)
    r2 = min((r1 * ((1 << 32) - m * r1)) >> 31, 65535)
    return r2, k


def sat21(value):
    return max(-(1 << 20), min((1 << 20) - 1, value))


def isqrt(value):
    root = 0
    for bit in range(31, -1, -1):
        trial = root | (1 << bit)
        if trial * trial <= value:
            root = trial
    return root


def gain(level, rho):
    return isqrt((3 * level * rho) >> 14)


def normalize(block):
    j = msb(block[0])
    return [(x >> (j - 22)) if j >= 22 else (x << (22 - j)) for x in block]


def fold(shaped, smoothed, block):
    """Smoothed autocorrelation after a block with enough qualifying samples."""
    if block[0] <= 0:
        return shaped, list(smoothed)
    r = normalize(block)
    if not shaped:
        return 1, r
    return 1, [s + ((x - s) >> 3) for s, x in zip(smoothed, r)]


def refit(block, count, bg, min_qualify, shaped, smoothed, level):
    """Fixed-point refit, written again from the specification's pseudo-code."""
    flat = [0] * ORDER
    if count < max(min_qualify, 1):
        return "skipped", None, 0, 0, 0, shaped, list(smoothed), level
    level = level + ((bg - level) >> LEVEL_SHIFT) if shaped else bg
    shaped, smoothed = fold(shaped, smoothed, block)
    if not shaped:
        return "zero", flat, gain(level, 65536), 65536, 0, shaped, smoothed, level
    r = list(smoothed)
    r[0] += r[0] >> 9
    energy = r[0]
    rho = 65536
    a = [0] * (ORDER + 1)
    for m in range(1, ORDER + 1):
        total = sum(a[i] * r[m - i] for i in range(1, m))
        acc = r[m] + ((total + (1 << 14)) >> 15)
        rr, kk = recip(energy)
        kq = -((acc * rr + (1 << kk)) >> (kk + 1))
        if kq <= -32768 or kq >= 32768:
            return "rejected", flat, gain(level, 65536), 65536, m, shaped, smoothed, level
        old = list(a)
        for i in range(1, m):
            a[i] = sat21(old[i] + ((kq * old[m - i] + (1 << 14)) >> 15))
        a[m] = kq
        f = ((1 << 30) - kq * kq) >> 14
        energy = (energy * f) >> 16
        rho = (rho * f) >> 16
    return "accepted", a[1:], gain(level, rho), rho, 0, shaped, smoothed, level


def float_fold(average, block):
    """The same average in floating point, on the blocks scaled by the same powers of two."""
    if block[0] <= 0:
        return average
    scaled = np.array(block, dtype=float) * 2.0 ** (22 - msb(block[0]))
    if average is None:
        return scaled
    return average + (scaled - average) / 8.0


def float_fit(average):
    """Levinson-Durbin in floating point on the same average and lag window."""
    r = np.array(average, dtype=float) / float(average[0])
    r[0] *= 1.0 + 2.0 ** -9
    a = solve_toeplitz((r[:ORDER], r[:ORDER]), -r[1:ORDER + 1])
    error = r[0] + float(np.dot(a, r[1:ORDER + 1]))
    return a, error / r[0]


def comfort_power(a_fixed, g):
    """Power of the comfort noise that the fixed-point fit produces, in squared sample units."""
    denominator = np.concatenate(([1.0], np.array(a_fixed, dtype=float) / 32768.0))
    impulse = np.zeros(IMPULSE_LENGTH)
    impulse[0] = 1.0
    response = lfilter([1.0], denominator, impulse)
    excitation = (g * g) * (65536.0 ** 2 - 1.0) / 12.0 / 2.0 ** 44
    return excitation * float(np.sum(response * response))


def db(value):
    return 10.0 * np.log10(value)


def check_file(path, stats):
    failures = 0
    chains = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = [int(x) for x in line.split()]
            if len(fields) != 5 + LAGS + 1 + LAGS + 1 + 2 + ORDER + 2 + 1 + LAGS + 1:
                print(f"{path}:{number}: malformed line")
                failures += 1
                continue
            channel, frame, count, bg, min_qualify = fields[0:5]
            block = fields[5:12]
            shaped_before = fields[12]
            smoothed_before = fields[13:20]
            level_before = fields[20]
            outcome = OUTCOMES[fields[21]]
            step = fields[22]
            a_model = fields[23:29]
            g_model, rho_model = fields[29:31]
            shaped_model = fields[31]
            smoothed_model = fields[32:39]
            level_model = fields[39]
            where = f"{path}:{number} channel {channel} frame {frame}"
            stats[outcome] += 1

            # The averages carry over from the channel's last refit unless a restart cleared them
            fixed_chain, float_chain, level_chain = chains.get(channel, (None, None, None))
            if not shaped_before:
                fixed_chain, float_chain, level_chain = None, None, None
            elif fixed_chain is not None and fixed_chain != smoothed_before:
                print(f"{where}: average before the refit {smoothed_before}, "
                      f"after the last refit {fixed_chain}")
                failures += 1
            elif level_chain is not None and level_chain != level_before:
                print(f"{where}: level before the refit {level_before}, "
                      f"after the last refit {level_chain}")
                failures += 1
            elif fixed_chain is None:
                print(f"{where}: average marked shaped with no refit before it")
                failures += 1
                float_chain = np.array(smoothed_before, dtype=float)

            # Bit-exact agreement with the second implementation
            result, a_fixed, g_fixed, rho_fixed, fail_step, shaped, smoothed, level = refit(
                block, count, bg, min_qualify, shaped_before, smoothed_before, level_before)
            if result != "skipped":
                float_chain = float_fold(float_chain, block)
            chains[channel] = (smoothed if shaped else None, float_chain, level if shaped else None)
            if result != outcome or fail_step != step:
                print(f"{where}: model says {outcome} at step {step}, check says {result} at {fail_step}")
                failures += 1
                continue
            if shaped != shaped_model or smoothed != smoothed_model or level != level_model:
                print(f"{where}: model average {shaped_model} {smoothed_model} level {level_model}, "
                      f"check {shaped} {smoothed} level {level}")
                failures += 1
                continue
            if result == "skipped":
                continue
            if a_fixed != a_model or g_fixed != g_model or rho_fixed != rho_model:
                print(f"{where}: model fit {a_model} g {g_model} rho {rho_model}, "
                      f"check {a_fixed} g {g_fixed} rho {rho_fixed}")
                failures += 1
                continue

            # Fixed average against the float one
            if float_chain is not None:
                drift = float(np.max(np.abs(np.array(smoothed, dtype=float) - float_chain)))
                stats["worst_smoothed"] = max(stats["worst_smoothed"], drift)
                if drift > SMOOTHED_TOLERANCE:
                    print(f"{where}: fixed average differs from floating point by {drift:.1f}")
                    failures += 1
            if result != "accepted":
                continue

            # Stability of the accepted filter
            roots = np.roots(np.concatenate(([1.0], np.array(a_fixed) / 32768.0)))
            if roots.size and np.max(np.abs(roots)) >= 1.0:
                print(f"{where}: accepted fit has a pole at radius {np.max(np.abs(roots)):.6f}")
                failures += 1

            # Floating-point Levinson-Durbin on the float average
            a_float, rho_float = float_fit(float_chain)
            coef_error = float(np.max(np.abs(np.array(a_fixed) / 32768.0 - a_float)))
            rho_error = abs(db(max(rho_fixed, 1) / 65536.0) - db(rho_float))
            if rho_float >= WELL_CONDITIONED_RHO:
                stats["compared"] += 1
                stats["worst_coef"] = max(stats["worst_coef"], coef_error)
                stats["worst_rho"] = max(stats["worst_rho"], rho_error)
                if coef_error > COEF_TOLERANCE or rho_error > RHO_TOLERANCE_DB:
                    print(f"{where}: fixed point differs from floating point by {coef_error:.4f} "
                          f"in a coefficient and {rho_error:.3f} dB in rho")
                    failures += 1
            else:
                stats["ill_conditioned"] += 1

            # Comfort-noise level against B / 4096
            if g_fixed >= LEVEL_MIN_GAIN and rho_float >= WELL_CONDITIONED_RHO:
                level_error = db(comfort_power(a_fixed, g_fixed)) - db(level / 4096.0)
                stats["levels"] += 1
                stats["worst_level"] = max(stats["worst_level"], abs(level_error))
                if abs(level_error) > LEVEL_TOLERANCE_DB:
                    print(f"{where}: comfort noise {level_error:+.2f} dB from B / 4096")
                    failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+", help="refit dumps written by the NLP testbenches")
    parser.add_argument("--expect", type=int, default=0,
                        help="number of refit dumps that must be present")
    args = parser.parse_args()

    stats = {name: 0 for name in OUTCOMES}
    stats.update(compared=0, ill_conditioned=0, levels=0, worst_coef=0.0, worst_rho=0.0,
                 worst_level=0.0, worst_smoothed=0.0)

    failures = 0
    for path in args.dumps:
        print(f"cng_check: {path}")
        failures += check_file(path, stats)

    print("cng_check: refits " + ", ".join(f"{name} {stats[name]}" for name in OUTCOMES))
    print(f"cng_check: {stats['compared']} well-conditioned fits against floating point, "
          f"largest coefficient difference {stats['worst_coef']:.4f} (limit {COEF_TOLERANCE}), "
          f"largest rho difference {stats['worst_rho']:.3f} dB (limit {RHO_TOLERANCE_DB})")
    print(f"cng_check: fixed average within {stats['worst_smoothed']:.2f} of floating point "
          f"(limit {SMOOTHED_TOLERANCE:.0f})")
    print(f"cng_check: {stats['ill_conditioned']} ill-conditioned fits checked for stability only")
    print(f"cng_check: {stats['levels']} comfort-noise levels, largest error "
          f"{stats['worst_level']:.3f} dB (limit {LEVEL_TOLERANCE_DB})")
    if args.expect and len(args.dumps) != args.expect:
        print(f"cng_check: FAILED, {len(args.dumps)} dumps where {args.expect} are expected")
        return 1
    if stats["accepted"] == 0 or stats["compared"] == 0 or stats["levels"] == 0:
        print("cng_check: FAILED, no accepted refit, floating-point comparison or level to check")
        return 1
    if failures:
        print(f"cng_check: FAILED, {failures} disagreements")
        return 1
    print("TEST cng_check PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
