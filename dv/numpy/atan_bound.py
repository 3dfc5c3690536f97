#!/usr/bin/env python3
"""One-LSB arctangent bound of the estimator's phase steps over every normalised 16-bit mantissa pair."""

import argparse
import math
import sys

import numpy as np

PHASE_SCALE = 2048.0 / math.pi


def table(formula, count):
    return np.array([math.floor(formula(i) + 0.5) for i in range(count)], dtype=np.int64)


RECIP = table(lambda i: 2 ** 17 / (1 + i / 128), 129)
ATAN = table(lambda j: 64 * PHASE_SCALE * math.atan(j / 128), 129)


def recip(m):
    i = (m >> 8) - 128
    f = m & 255
    return RECIP[i] - (((RECIP[i] - RECIP[i + 1]) * f + 128) >> 8)


def first_octant(xm, ym):
    """Angle before its final rounding (units of 2^-6 LSB) and the rounded angle a, for arrays of mantissas."""
    q = np.minimum((ym * recip(xm) + (1 << 15)) >> 16, 65535)
    j = q >> 9
    g = q & 511
    w = ATAN[j] + (((ATAN[j + 1] - ATAN[j]) * g + 256) >> 9)
    return w, (w + 32) >> 6


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--step", type=int, default=1, help="take every step-th X mantissa (1 = all)")
    args = parser.parse_args()

    worst = 0
    worst_pre = 0.0
    count = 0
    failures = 0
    for xm in range(1 << 15, 1 << 16, args.step):
        ym = np.arange(0, xm + 1, dtype=np.int64)
        x = np.full_like(ym, xm)
        w, angle = first_octant(x, ym)

        # exact ratio when X has at most 16 significant bits
        exact = np.arctan(ym / xm) * PHASE_SCALE
        worst_pre = max(worst_pre, float(np.max(np.abs(w / 64.0 - exact))))

        # with dropped low bits the true ratio lies between these two
        low = np.arctan(ym / (xm + 1.0)) * PHASE_SCALE
        high = np.arctan(np.minimum((ym + 1.0) / xm, 1.0)) * PHASE_SCALE
        error = np.maximum(np.floor(high + 0.5) - angle, angle - np.floor(low + 0.5))
        worst = max(worst, int(np.max(error)))
        failures += int(np.count_nonzero(error > 1))
        count += ym.size

    print(f"arctangent: worst error {worst} LSB over {count} mantissa pairs, dropped bits included")
    print(f"arctangent: worst error before the final rounding {worst_pre:.4f} LSB on exact 16-bit pairs")
    if failures:
        print(f"arctangent: {failures} pairs outside one LSB")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
