#!/usr/bin/env python3
"""Fraction bits of the basis, the projection coefficients and the filter output against the clutter target."""

import argparse

import clutter_cases as cases

# (basis fraction bits, c fraction bits, y fraction bits)
WIDTHS = [(18, 16, 12), (22, 16, 12), (24, 16, 12), (26, 16, 12), (28, 16, 12), (30, 16, 12), (32, 16, 12),
          (30, 9, 5), (30, 12, 8), (30, 14, 10), (30, 18, 14), (30, 16, 5), (30, 16, 8), (30, 16, 10),
          (30, 9, 12), (30, 12, 12), (30, 14, 12)]

# the estimator adds up to 1 LSB of phase and 1 code of power to the rounding of the closed form
PHASE_MARGIN = cases.PHASE_LIMIT - 1.5
POWER_MARGIN_DB = cases.POWER_LIMIT_DB - 1.5 * cases.DB_PER_CODE
LOWEST_CODE_POWER = 2.0 ** ((1 - 160) / 16)


def margin(errors):
    """Gates that stay within the target for any estimator error inside its stated bound."""
    return (errors["atan"] <= PHASE_MARGIN) & (errors["fixed_power"] <= POWER_MARGIN_DB)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--random", type=int, default=3)
    parser.add_argument("--random-full", type=int, default=4)
    parser.add_argument("--all", action="store_true", help="include the passband cases")
    args = parser.parse_args()

    chosen = (cases.COEF_FRAC, cases.PROJ_FRAC, cases.FILT_FRAC)
    old = (22, cases.PROJ_FRAC, cases.FILT_FRAC)
    selected = [case for case in cases.build_cases(args.seed, args.random, args.random_full)
                if args.all or case[0].get("band") == "full"]
    print(f"{len(selected)} configurations, {sum(case[2][0].size for case in selected)} gates, "
          f"phase margin {PHASE_MARGIN} LSB, power margin {POWER_MARGIN_DB:.3f} dB")

    per_case = {}
    print(f"{'b frac':>6} {'c frac':>6} {'y frac':>6} {'lowest within':>13} {'lowest margin':>13} "
          f"{'beyond margin':>13} {'worst phase':>11} {'worst power':>11}  lowest case")
    for widths in WIDTHS:
        coef_frac, proj_frac, filt_frac = widths
        lowest = (101.0, "")
        lowest_margin = 101.0
        beyond = 0
        worst_phase = 0.0
        worst_power = 0.0
        for cfg, basis, i, q in selected:
            errors = cases.judge(cfg, basis, i, q, proj_frac, filt_frac, coef_frac)
            hits = cases.within(errors)
            kept = margin(errors)
            per_case[(cfg["name"],) + widths] = (100.0 * hits.mean(), int((~hits).sum()), int((~kept).sum()),
                                                 errors["phase"].max())
            lowest = min(lowest, (100.0 * hits.mean(), cfg["name"]))
            lowest_margin = min(lowest_margin, 100.0 * kept.mean())
            beyond += int((~kept).sum())
            worst_phase = max(worst_phase, float(errors["phase"].max()))
            # below the power of code 1 the error is set by the clamp or by zero residues, not by the widths
            visible = errors["expected_power"] >= LOWEST_CODE_POWER
            worst_power = max(worst_power, float(errors["fixed_power"][visible].max()))
        print(f"{coef_frac:>6} {proj_frac:>6} {filt_frac:>6} {lowest[0]:>12.2f}% {lowest_margin:>12.2f}% "
              f"{beyond:>13} {worst_phase:>11.3f} {worst_power:>11.4f}  {lowest[1]}")

    print()
    print(f"{'case':<26} {'within at ' + str(old):>22} {'within at ' + str(chosen):>22} "
          f"{'beyond margin':>13} {'worst phase':>11}")
    for cfg, _, _, _ in selected:
        share_old, misses_old, _, _ = per_case[(cfg["name"],) + old]
        share, misses, outside, phase = per_case[(cfg["name"],) + chosen]
        print(f"{cfg['name']:<26} {share_old:>15.2f}% ({misses_old:>3}) {share:>15.2f}% ({misses:>3}) "
              f"{outside:>13} {phase:>11.3f}")


if __name__ == "__main__":
    main()
