#!/usr/bin/env python3
"""Fraction bits of the projection coefficients and the filter output against the clutter-rejection target."""

import argparse

import clutter_cases as cases

# (c fraction bits, y fraction bits)
WIDTHS = [(9, 5), (12, 8), (14, 10), (16, 12), (18, 14), (16, 5), (16, 8), (16, 10), (9, 12), (12, 12),
          (14, 12)]

# the estimator adds up to 1 LSB of phase and 1 code of power to the rounding of the closed form
PHASE_MARGIN = cases.PHASE_LIMIT - 1.5
POWER_MARGIN_DB = cases.POWER_LIMIT_DB - 1.5 * cases.DB_PER_CODE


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

    chosen = (cases.PROJ_FRAC, cases.FILT_FRAC)
    selected = [case for case in cases.build_cases(args.seed, args.random, args.random_full)
                if args.all or case[0].get("band") == "full"]
    print(f"{len(selected)} configurations, {sum(case[2][0].size for case in selected)} gates, "
          f"phase margin {PHASE_MARGIN} LSB, power margin {POWER_MARGIN_DB:.3f} dB")

    per_case = {}
    header = (f"{'c frac':>6} {'y frac':>6} {'lowest within':>13} {'lowest margin':>13} {'beyond margin':>13} "
              f"{'worst phase':>11} {'worst power':>11}  lowest case")
    print(header)
    for proj_frac, filt_frac in WIDTHS:
        lowest = (101.0, "")
        lowest_margin = 101.0
        beyond = 0
        worst_phase = 0.0
        worst_power = 0.0
        for cfg, coef, i, q in selected:
            errors = cases.judge(cfg, coef, i, q, proj_frac, filt_frac)
            share = 100.0 * cases.within(errors).mean()
            kept = margin(errors)
            per_case[(cfg["name"], proj_frac, filt_frac)] = (share, 100.0 * (~kept).mean(), errors["phase"].max())
            lowest = min(lowest, (share, cfg["name"]))
            lowest_margin = min(lowest_margin, 100.0 * kept.mean())
            beyond += int((~kept).sum())
            worst_phase = max(worst_phase, float(errors["phase"].max()))
            worst_power = max(worst_power, float(errors["fixed_power"].max()))
        print(f"{proj_frac:>6} {filt_frac:>6} {lowest[0]:>12.2f}% {lowest_margin:>12.2f}% {beyond:>13} "
              f"{worst_phase:>11.3f} {worst_power:>11.4f}  {lowest[1]}")

    print()
    old = WIDTHS[0]
    print(f"{'case':<26} {'within at ' + str(old):>18} {'within at ' + str(chosen):>19} "
          f"{'beyond margin':>13} {'worst phase':>11}")
    for cfg, _, _, _ in selected:
        share_old = per_case[(cfg["name"],) + old][0]
        share, outside, phase = per_case[(cfg["name"],) + chosen]
        print(f"{cfg['name']:<26} {share_old:>17.2f}% {share:>18.2f}% {outside:>12.2f}% {phase:>11.3f}")


if __name__ == "__main__":
    main()
