#!/usr/bin/env python3
"""Clutter-rejection cases for the top-level test, with their double-precision estimates."""

import argparse
import os

import numpy as np

FULL_SCALE = 32767
CLUTTER_PEAK = 32000.0
CLUTTER_TO_BLOOD_DB = 60.0
BLOOD_SNR_DB = 20.0
COEF_FRAC = 22
PHASE_SCALE = 2048.0 / np.pi

FIXED = [
    dict(name="e4_o1", ensemble=4, order=1, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e5_o3", ensemble=5, order=3, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e6_o4", ensemble=6, order=4, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e32_o0", ensemble=32, order=0, gates=64, beams=4, groups=1, axial=1, lateral=1),
]

# tone anywhere in the band, so some gates keep only the filtered noise
FULL_BAND = [
    dict(name="e4_o1_fullband", ensemble=4, order=1, gates=64, beams=4, groups=1, axial=1, lateral=1, band="full"),
]


def random_configs(rng, count):
    configs = []
    for index in range(count):
        ensemble = int(rng.integers(4, 33))
        order = int(rng.integers(0, min(4, ensemble - 2) + 1))
        beams = int(rng.integers(1, 5))
        groups = int(rng.integers(1, 4))
        gates = int(rng.integers(16, 512 // (beams * groups) + 1))
        configs.append(dict(name=f"random{index}", ensemble=ensemble, order=order, gates=gates,
                            beams=beams, groups=groups, axial=int(rng.integers(1, 16)),
                            lateral=int(rng.integers(1, 4))))
    return configs


def orthonormal_basis(ensemble, order):
    """Orthonormal polynomial basis over n = 0..E-1, one row per degree."""
    n = np.arange(ensemble, dtype=np.float64)
    centred = (n - n.mean()) / max(n.max(), 1.0)
    vander = np.vander(centred, order + 1, increasing=True)
    q, r = np.linalg.qr(vander)
    q = q * np.sign(np.diag(r))
    return q.T


def quantise_basis(basis):
    limit = 2 ** 23 - 1
    return np.clip(np.round(basis * 2 ** COEF_FRAC), -limit - 1, limit).astype(np.int64)


def passband(basis, points=4096):
    """Frequencies (cycles per firing) at which the exact filter keeps at least half of its peak tone power."""
    ensemble = basis.shape[1]
    frequency = np.arange(points) / points - 0.5
    tone = np.exp(2j * np.pi * np.outer(frequency, np.arange(ensemble)))
    residue = tone - (tone @ basis.T) @ basis
    gain = np.sum(np.abs(residue) ** 2, axis=1)
    return frequency[gain >= 0.5 * gain.max()]


def make_ensembles(rng, cfg, basis):
    """Samples as integer I and Q, shape (groups, ensemble, gates, beams)."""
    ensemble, order = cfg["ensemble"], cfg["order"]
    shape = (cfg["groups"], cfg["gates"], cfg["beams"])
    n = np.arange(ensemble, dtype=np.float64)
    t = (n - n.mean()) / max(ensemble - 1, 1)

    # polynomial clutter up to the filter order, peak near full scale
    coeffs = rng.normal(size=shape + (order + 1,)) + 1j * rng.normal(size=shape + (order + 1,))
    clutter = np.einsum("...k,nk->...n", coeffs, np.vander(t, order + 1, increasing=True))
    peak = np.maximum(np.abs(clutter.real), np.abs(clutter.imag)).max(axis=-1, keepdims=True)
    clutter *= CLUTTER_PEAK / peak
    clutter_peak = np.abs(clutter).max(axis=-1, keepdims=True)

    # blood tone in the filter passband unless asked otherwise, noise at the stated snr
    amplitude = clutter_peak * 10 ** (-CLUTTER_TO_BLOOD_DB / 20)
    band = passband(basis) if cfg.get("band", "pass") == "pass" else np.arange(4096) / 4096 - 0.5
    frequency = rng.choice(band, size=shape + (1,))
    start = rng.uniform(0, 2 * np.pi, size=shape + (1,))
    blood = amplitude * np.exp(1j * (2 * np.pi * frequency * n + start))
    noise_sigma = amplitude * 10 ** (-BLOOD_SNR_DB / 20) / np.sqrt(2)
    noise = noise_sigma * (rng.normal(size=shape + (ensemble,)) + 1j * rng.normal(size=shape + (ensemble,)))

    signal = clutter + blood + noise
    i = np.clip(np.round(signal.real), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    q = np.clip(np.round(signal.imag), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    # (groups, gates, beams, ensemble) to (groups, ensemble, gates, beams)
    return np.moveaxis(i, -1, 1), np.moveaxis(q, -1, 1)


def window(kernel):
    return range(-(kernel // 2), (kernel - 1) // 2 + 1)


def chain(cfg, basis, i, q):
    """Double-precision filter, lag-0 and lag-1 sums, box averaging, phase and power per line and gate."""
    x = (i + 1j * q).astype(np.complex128)
    # (groups, ensemble, gates, beams) to lines (groups*beams, gates, ensemble)
    x = np.moveaxis(x, 1, -1)
    x = np.moveaxis(x, 2, 1).reshape(cfg["groups"] * cfg["beams"], cfg["gates"], cfg["ensemble"])
    projection = np.einsum("kn,lgn->lgk", basis, x)
    y = x - np.einsum("lgk,kn->lgn", projection, basis)
    r0 = np.sum(np.abs(y) ** 2, axis=-1)
    r1 = np.sum(y[..., 1:] * np.conj(y[..., :-1]), axis=-1)

    lines, gates = r0.shape
    sum0 = np.zeros_like(r0)
    sum1 = np.zeros_like(r1)
    taps = np.zeros(r0.shape, dtype=np.int64)
    for dl in window(cfg["lateral"]):
        for dg in window(cfg["axial"]):
            dst_l = slice(max(0, -dl), min(lines, lines - dl))
            src_l = slice(max(0, dl), min(lines, lines + dl))
            dst_g = slice(max(0, -dg), min(gates, gates - dg))
            src_g = slice(max(0, dg), min(gates, gates + dg))
            sum0[dst_l, dst_g] += r0[src_l, src_g]
            sum1[dst_l, dst_g] += r1[src_l, src_g]
            taps[dst_l, dst_g] += 1

    phase = np.angle(sum1) * PHASE_SCALE
    power = sum0 / (cfg["ensemble"] * taps)
    return phase, power


def write_case(path, cfg, coef, i, q, phase, power):
    with open(path, "w") as out:
        out.write("# generated by dv/numpy/clutter_cases.py, do not edit\n")
        out.write("# config: ensemble order gates beams groups axial lateral\n")
        out.write("# coef: degree k, sample n, s1.22 basis value\n")
        out.write("# samples: I Q per beat in stream order (group, firing, gate, beam)\n")
        out.write("# expected: line gate phase (LSB, pi = 2048) mean power (LSB^2)\n")
        out.write("config {ensemble} {order} {gates} {beams} {groups} {axial} {lateral}\n".format(**cfg))
        for k, row in enumerate(coef):
            for n, value in enumerate(row):
                out.write(f"coef {k} {n} {int(value)}\n")
        out.write("samples\n")
        flat_i = i.reshape(-1)
        flat_q = q.reshape(-1)
        for a, b in zip(flat_i, flat_q):
            out.write(f"{a} {b}\n")
        out.write("expected\n")
        for line in range(phase.shape[0]):
            for gate in range(phase.shape[1]):
                out.write(f"{line} {gate} {phase[line, gate]:.6f} {power[line, gate]:.9e}\n")
        out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--random", type=int, default=3, help="number of random configurations")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    for cfg in FIXED + random_configs(rng, args.random) + FULL_BAND:
        basis = orthonormal_basis(cfg["ensemble"], cfg["order"])
        coef = quantise_basis(basis)
        i, q = make_ensembles(rng, cfg, basis)
        phase, power = chain(cfg, basis, i, q)
        write_case(os.path.join(args.out, f"clutter_{cfg['name']}.txt"), cfg, coef, i, q, phase, power)
        print(f"clutter_{cfg['name']}: E={cfg['ensemble']} order={cfg['order']} G={cfg['gates']} "
              f"B={cfg['beams']} F={cfg['groups']} Ka={cfg['axial']} Kl={cfg['lateral']}")


if __name__ == "__main__":
    main()
