#!/usr/bin/env python3
"""Bit-exact beamformer against the double-precision one over the accuracy sweep, and the margin of each format."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import das_cases as dc  # noqa: E402
import das_model as dm  # noqa: E402

SEED = 61
TARGET_DB = -60.0
GEOMETRIES = [
    ("linear", "linear", 0.0),
    ("steered", "linear", 15.0),
    ("phased45", "phased", 45.0),
    ("convex30", "convex", 30.0),
]
CHANNELS = [16, 32, 64]
LINES = [1, 4, 16]
RHOS = [0.25, 0.5, 1.0, 2.0, 4.0]
DEPTH = 64
TARGET_DEPTHS = [4, 20, 36, 52]


def record_length(spec):
    """Smallest multiple of 64 that holds every read position of the firing."""
    samples = 2048
    scene = dc.Scene(spec["geometry"], spec["channels"], spec["rho"], spec["lines"], spec["depth"], samples,
                     spec.get("angle", 0.0))
    far = 0.0
    for m in range(spec["lines"]):
        p = scene.point_on_line(m, spec["depth"] - 1)
        far = max(far, scene.transmit_time(*p) + np.hypot(p[0] - scene.ex, p[1] - scene.ez).max())
    return int(min(2048, 64 * np.ceil((far + 8.0) / 64.0)))


def sweep():
    for label, geometry, angle in GEOMETRIES:
        for channels in CHANNELS:
            for lines in LINES:
                for rho in RHOS:
                    for kind in ("point", "speckle"):
                        spec = dict(name=f"{label}_c{channels}_m{lines}_rho{rho:g}_{kind}", geometry=geometry,
                                    channels=channels, lines=lines, depth=DEPTH, rho=rho, angle=angle,
                                    alpha=0.5 if channels < 64 else 0.35)
                        if kind == "point":
                            spec["points"] = [(lines - 1, k) for k in TARGET_DEPTHS]
                        else:
                            spec["speckle"] = 300
                        spec["samples"] = record_length(spec)
                        yield label, kind, spec


# narrower formats than the chapter's, to show the margin each chosen width leaves
EXACT_ROOT = dm.nearest_root
EXACT_PHASE = dm.phase
EXACT_APODIZATION = dm.apodization


def root_to_2_10(q):
    return (EXACT_ROOT(q) >> 6) << 6


def phase_to_2_12(tau, rho, psi20):
    return (EXACT_PHASE(tau, rho, psi20) >> 8) << 8


def weight_to_2_8(sc, a, h, gm, lead, window):
    inside, w, u = EXACT_APODIZATION(sc, a, h, gm, lead, window)
    return inside, (w >> 8) << 8, u


VARIANTS = [
    ("chapter's formats", None, None),
    ("root truncated to 2^-10 sample", "nearest_root", root_to_2_10),
    ("phase kept to 2^-12 cycle", "phase", phase_to_2_12),
    ("weight kept to 2^-8", "apodization", weight_to_2_8),
]


def run_variant(attribute, replacement, specs):
    original = getattr(dm, attribute) if attribute else None
    if attribute:
        setattr(dm, attribute, replacement)
    worst = -np.inf
    try:
        rng = np.random.default_rng(SEED)
        for spec in specs:
            case = dc.build(spec, rng)
            worst = max(worst, dm.error_db(case["exact"], case["double"]))
    finally:
        if attribute:
            setattr(dm, attribute, original)
    return worst


def main():
    rng = np.random.default_rng(SEED)
    misses = 0
    worst = {}
    delay_worst = {False: 0.0, True: 0.0}
    rows = 0
    print(f"{'firing':40s} {'N_in':>5s} {'shift':>5s} {'error dB':>9s} {'live min':>8s}")
    for label, kind, spec in sweep():
        case = dc.build(spec, rng)
        err = dm.error_db(case["exact"], case["double"])
        live_min = int(case["live"].min())
        sat = int(case["saturated"].sum())
        rows += 1
        print(f"{spec['name']:40s} {spec['samples']:5d} {case['cfg'].shift:5d} {err:9.1f} {live_min:8d}")
        key = (label, kind)
        worst[key] = max(worst.get(key, -np.inf), err)
        if err > TARGET_DB or sat:
            print(f"  MISS {spec['name']}: error {err:.1f} dB against {TARGET_DB:.0f} dB, {sat} saturated")
            misses += 1
        tau = dm.channels(case["cfg"], case["page"], np.zeros((dm.CHANNELS, case["cfg"].samples), complex),
                          case["first_line"])["tau"] / 65536.0
        for exact_steps in (False, True):
            delay = np.abs(tau - dm.reference_delay(case["cfg"], case["page"], case["first_line"], exact_steps))
            used = delay[:, :, :case["cfg"].channels].max()
            delay_worst[exact_steps] = max(delay_worst[exact_steps], used)
        for text in dc.target_misses(case):
            print(f"  MISS {spec['name']}: {text}")
            misses += 1

    print()
    print("worst error per geometry and scene (dB below the double-precision output power)")
    for (label, kind), value in sorted(worst.items()):
        print(f"  {label:10s} {kind:8s} {value:7.1f}")
    overall = max(worst.values())
    print(f"worst of {rows} firings: {overall:.1f} dB, target {TARGET_DB:.0f} dB, margin {TARGET_DB - overall:.1f} dB")

    # the chapter bounds the first against 2^-17; the second adds the rounding of the stepped values
    print(f"read position error, worst over every channel below C: {delay_worst[False] * 65536:.3f} x 2^-16 samples "
          f"against the root of the stepped values, {delay_worst[True] * 65536:.3f} x 2^-16 against exact stepping")
    if delay_worst[False] > 2.0 ** -17:
        print("  MISS read position beyond 2^-17 samples of the root of the stepped values")
        misses += 1

    # narrower formats on the hardest corner, for the margin of the chosen ones
    hard = [spec for label, kind, spec in sweep() if spec["rho"] == 4.0 and spec["lines"] == 4
            and kind == "speckle"]
    print()
    print(f"narrower formats, worst over {len(hard)} speckle firings at rho 4")
    for name, attribute, replacement in VARIANTS:
        value = run_variant(attribute, replacement, hard)
        verdict = "meets" if value <= TARGET_DB else "misses"
        print(f"  {name:34s} {value:7.1f} dB ({verdict} the target)")

    # the flat array's aperture rule (a = X, r = Z) on the steered lines must show up as blanked focal points
    print()
    print("flat-array aperture rule on the 45 and 30 degree lines, C 64, M 1, 128 depth samples")
    rng = np.random.default_rng(SEED)
    for label, geometry, angle in GEOMETRIES[2:]:
        for rho in (1.0, 2.0):
            spec = dict(name=f"{label}_flat_rule", geometry=geometry, channels=64, lines=1, depth=128, rho=rho,
                        angle=angle, samples=512, points=[(0, 16), (0, 64), (0, 112)])
            case = dc.build(spec, rng)
            case["page"].line = case["scene"].entries(0, flat_rule=True)
            _, live = dm.reference(case["cfg"], case["page"], case["record"], 0)
            blank = int((live == 0).sum())
            print(f"  {label:10s} rho {rho:3.1f}: {blank} of {live.size} focal points blanked")
            if blank == 0:
                print(f"  MISS {label}: the blanking check does not see the flat-array rule")
                misses += 1

    print()
    print(f"{misses} misses")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
