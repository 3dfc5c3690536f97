#!/usr/bin/env python3
"""Clutter-rejection cases for the top-level test, with their double-precision estimates."""

import argparse
import math
import os

import numpy as np

FULL_SCALE = 32767
CLUTTER_PEAK = 32000.0
CLUTTER_TO_BLOOD_DB = 60.0
BLOOD_SNR_DB = 20.0
COEF_FRAC = 30
PROJ_FRAC = 16
FILT_FRAC = 12
PHASE_SCALE = 2048.0 / np.pi
PHASE_LIMIT = 2.0
POWER_LIMIT_DB = 0.5
TARGET_PERCENT = 99.0
DB_PER_CODE = 10.0 * math.log10(2.0) / 16.0
MIN_GATES = 4096
LOW_TONE_MAX = 20.0

# tone in the filter passband
PASSBAND = [
    dict(name="e4_o1", ensemble=4, order=1, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e5_o3", ensemble=5, order=3, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e6_o4", ensemble=6, order=4, gates=64, beams=4, groups=1, axial=1, lateral=1),
    dict(name="e32_o0", ensemble=32, order=0, gates=64, beams=4, groups=1, axial=1, lateral=1),
]


def full_band_configs():
    """Every order at its shortest ensemble, at E = 16 and at E = 32, without averaging."""
    configs = []
    for order in range(5):
        for ensemble in (max(order + 2, 4), 16, 32):
            # 4,096 gates in groups of at most 32,768 samples
            per_group = min(32768 // ensemble, 4096)
            gates = min(per_group // 4, 1024)
            configs.append(dict(name=f"e{ensemble}_o{order}_fullband", ensemble=ensemble, order=order,
                                gates=gates, beams=4, groups=MIN_GATES // (gates * 4), axial=1, lateral=1,
                                band="full"))
    return configs


# one full group each, drawn from its own seed
LOW_TONE = [
    dict(name=f"e{ensemble}_o{order}_lowtone_s{seed}", ensemble=ensemble, order=order, gates=gates, beams=4,
         groups=1, axial=1, lateral=1, band="full", seed=seed)
    for ensemble, order, gates in ((8, 1, 1024), (6, 4, 1024), (32, 4, 256))
    for seed in (1, 2)
]


def random_configs(rng, count):
    """Small legal configurations at random, tone in the passband."""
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


def random_full_band_configs(rng, count, first):
    """Legal configurations at random with at least 4,096 gates, tone anywhere in the band."""
    configs = []
    for index in range(first, first + count):
        ensemble = int(rng.integers(4, 33))
        order = int(rng.integers(0, min(4, ensemble - 2) + 1))
        beams = int(rng.integers(1, 17))
        # at least 32 gates keeps F within 128
        gates = int(rng.integers(32, min(1024, 32768 // (ensemble * beams)) + 1))
        configs.append(dict(name=f"random{index}_fullband", ensemble=ensemble, order=order, gates=gates,
                            beams=beams, groups=-(-MIN_GATES // (gates * beams)),
                            axial=int(rng.integers(1, 16)), lateral=int(rng.integers(1, 4)), band="full"))
    return configs


def orthonormal_basis(ensemble, order):
    """Orthonormal polynomial basis over n = 0..E-1, one row per degree."""
    n = np.arange(ensemble, dtype=np.float64)
    centred = (n - n.mean()) / max(n.max(), 1.0)
    vander = np.vander(centred, order + 1, increasing=True)
    q, r = np.linalg.qr(vander)
    q = q * np.sign(np.diag(r))
    return q.T


def quantise_basis(basis, coef_frac=COEF_FRAC):
    """Basis rounded to s1.f words."""
    limit = 2 ** (coef_frac + 1) - 1
    return np.clip(np.round(basis * 2 ** coef_frac), -limit - 1, limit).astype(np.int64)


def passband(basis, points=4096):
    """Frequencies (cycles per firing) at which the exact filter keeps at least half of its peak tone power."""
    ensemble = basis.shape[1]
    frequency = np.arange(points) / points - 0.5
    tone = np.exp(2j * np.pi * np.outer(frequency, np.arange(ensemble)))
    residue = tone - (tone @ basis.T) @ basis
    gain = np.sum(np.abs(residue) ** 2, axis=1)
    return frequency[gain >= 0.5 * gain.max()]


def polynomial_clutter(rng, cfg):
    """Complex polynomial of degree up to the filter order with random coefficients, one per gate and beam."""
    ensemble, order = cfg["ensemble"], cfg["order"]
    shape = (cfg["groups"], cfg["gates"], cfg["beams"])
    n = np.arange(ensemble, dtype=np.float64)
    t = (n - n.mean()) / max(ensemble - 1, 1)
    coeffs = rng.normal(size=shape + (order + 1,)) + 1j * rng.normal(size=shape + (order + 1,))
    return np.einsum("...k,nk->...n", coeffs, np.vander(t, order + 1, increasing=True))


def make_ensembles(rng, cfg, basis):
    """Samples as integer I and Q, shape (groups, ensemble, gates, beams)."""
    shape = (cfg["groups"], cfg["gates"], cfg["beams"])

    # polynomial clutter up to the filter order, peak near full scale
    clutter = polynomial_clutter(rng, cfg)
    peak = np.maximum(np.abs(clutter.real), np.abs(clutter.imag)).max(axis=-1, keepdims=True)
    clutter *= CLUTTER_PEAK / peak
    clutter_peak = np.abs(clutter).max(axis=-1, keepdims=True)

    # blood tone 60 dB down and noise at the stated snr
    amplitude = clutter_peak * 10 ** (-CLUTTER_TO_BLOOD_DB / 20)
    if cfg.get("band", "pass") == "pass":
        frequency = rng.choice(passband(basis), size=shape + (1,))
    else:
        frequency = rng.uniform(-0.5, 0.5, size=shape + (1,))
    return add_tone_and_noise(rng, clutter, amplitude, frequency)


def add_tone_and_noise(rng, clutter, amplitude, frequency):
    """Tone of a random start phase and noise at the stated snr on the clutter, rounded to 16-bit I and Q."""
    shape, ensemble = clutter.shape[:-1], clutter.shape[-1]
    n = np.arange(ensemble, dtype=np.float64)
    start = rng.uniform(0, 2 * np.pi, size=shape + (1,))
    blood = amplitude * np.exp(1j * (2 * np.pi * frequency * n + start))
    noise_sigma = amplitude * 10 ** (-BLOOD_SNR_DB / 20) / np.sqrt(2)
    noise = noise_sigma * (rng.normal(size=shape + (ensemble,)) + 1j * rng.normal(size=shape + (ensemble,)))

    signal = clutter + blood + noise
    i = np.clip(np.round(signal.real), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    q = np.clip(np.round(signal.imag), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    # (groups, gates, beams, ensemble) to (groups, ensemble, gates, beams)
    return np.moveaxis(i, -1, 1), np.moveaxis(q, -1, 1)


def make_low_tone_ensembles(rng, cfg):
    """Clutter of unit mean power 60 dB above a tone of amplitude up to LOW_TONE_MAX LSB, as make_ensembles."""
    shape = (cfg["groups"], cfg["gates"], cfg["beams"])
    clutter = polynomial_clutter(rng, cfg)
    clutter /= np.sqrt(np.mean(np.abs(clutter) ** 2, axis=-1, keepdims=True))

    amplitude = rng.uniform(0.0, LOW_TONE_MAX, size=shape + (1,))
    clutter *= amplitude * 10 ** (CLUTTER_TO_BLOOD_DB / 20)
    frequency = rng.uniform(-0.5, 0.5, size=shape + (1,))
    return add_tone_and_noise(rng, clutter, amplitude, frequency)


def build_cases(seed, random_count, full_random_count):
    """Every case as (cfg, double basis, I, Q), the low-tone cases each from its own seed, the rest from one."""
    rng = np.random.default_rng(seed)
    configs = PASSBAND + random_configs(rng, random_count)
    cases = []
    for cfg in configs:
        basis = orthonormal_basis(cfg["ensemble"], cfg["order"])
        i, q = make_ensembles(rng, cfg, basis)
        cases.append((cfg, basis, i, q))
    configs = full_band_configs() + random_full_band_configs(rng, full_random_count, random_count)
    for cfg in configs:
        basis = orthonormal_basis(cfg["ensemble"], cfg["order"])
        i, q = make_ensembles(rng, cfg, basis)
        cases.append((cfg, basis, i, q))
    for cfg in LOW_TONE:
        basis = orthonormal_basis(cfg["ensemble"], cfg["order"])
        i, q = make_low_tone_ensembles(np.random.default_rng(cfg["seed"]), cfg)
        cases.append((cfg, basis, i, q))
    return cases


def lines_of(cfg, samples):
    """(groups, ensemble, gates, beams) to lines (groups*beams, gates, ensemble)."""
    x = np.moveaxis(samples, 1, -1)
    return np.moveaxis(x, 2, 1).reshape(cfg["groups"] * cfg["beams"], cfg["gates"], cfg["ensemble"])


def window(kernel):
    return range(-(kernel // 2), (kernel - 1) // 2 + 1)


def box_sums(cfg, values):
    """Sums over the axial and lateral window with taps outside the box left out, and the tap counts."""
    lines, gates = values[0].shape
    sums = [np.zeros_like(v) for v in values]
    taps = np.zeros((lines, gates), dtype=np.int64)
    for dl in window(cfg["lateral"]):
        for dg in window(cfg["axial"]):
            dst_l = slice(max(0, -dl), min(lines, lines - dl))
            src_l = slice(max(0, dl), min(lines, lines + dl))
            dst_g = slice(max(0, -dg), min(gates, gates - dg))
            src_g = slice(max(0, dg), min(gates, gates + dg))
            for total, v in zip(sums, values):
                total[dst_l, dst_g] += v[src_l, src_g]
            taps[dst_l, dst_g] += 1
    return sums, taps


def double_chain(cfg, basis, i, q):
    """Filter on the orthonormal basis, lag-0 and lag-1 sums, box sums, phase and power, in double precision."""
    x = lines_of(cfg, i + 1j * q)
    projection = np.einsum("kn,lgn->lgk", basis, x)
    y = x - np.einsum("lgk,kn->lgn", projection, basis)
    r0 = np.sum(np.abs(y) ** 2, axis=-1)
    r1 = np.sum(y[..., 1:] * np.conj(y[..., :-1]), axis=-1)
    (sum0, sum1), taps = box_sums(cfg, [r0, r1])
    phase = np.angle(sum1) * PHASE_SCALE
    power = sum0 / (cfg["ensemble"] * taps)
    return phase, power


def round_shift(value, shift):
    """floor((value + 2^(shift-1)) / 2^shift)."""
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def fixed_filter(coef, x, coef_frac, proj_frac, filt_frac):
    """Filter of one component on s1.coef_frac words, c rounded to proj_frac and y to filt_frac fraction bits."""
    shift = coef_frac + proj_frac - filt_frac
    low_bits = min(16, shift - 1)
    # int64 holds every product and sum below
    assert 1 <= coef_frac - proj_frac and proj_frac <= 19 and low_bits >= 1 and coef_frac <= 32
    assert coef_frac + proj_frac - low_bits <= 46 and proj_frac + coef_frac - low_bits <= 40
    products = x @ coef.T
    c = saturate(round_shift(products, coef_frac - proj_frac), 19 + proj_frac)

    # S = high * 2^low_bits + low, each part exact in int64
    high = x * (1 << (coef_frac + proj_frac - low_bits)) - c @ (coef >> low_bits)
    low = -(c @ (coef & ((1 << low_bits) - 1)))
    high += low >> low_bits

    # the remaining low bits of S lie below the rounding point, so they do not change the rounded result
    return saturate(round_shift(high, shift - low_bits), 19 + filt_frac)


def exact(values, bound):
    """int64 while every sum stays below 2^62, Python integers otherwise."""
    return values if bound < 2 ** 62 else values.astype(object)


def fixed_sums(cfg, coef, i, q, coef_frac, proj_frac, filt_frac):
    """Averaged R0, R1_re, R1_im (units of 2^-2f LSB^2) and tap counts of the bit-exact chain."""
    yi = fixed_filter(coef, lines_of(cfg, i), coef_frac, proj_frac, filt_frac)
    yq = fixed_filter(coef, lines_of(cfg, q), coef_frac, proj_frac, filt_frac)
    peak = int(max(np.abs(yi).max(), np.abs(yq).max()))
    yi = exact(yi, 2 * cfg["ensemble"] * 45 * peak * peak)
    yq = exact(yq, 2 * cfg["ensemble"] * 45 * peak * peak)
    r0 = np.sum(yi * yi + yq * yq, axis=-1)
    r1_re = np.sum(yi[..., 1:] * yi[..., :-1] + yq[..., 1:] * yq[..., :-1], axis=-1)
    r1_im = np.sum(yq[..., 1:] * yi[..., :-1] - yi[..., 1:] * yq[..., :-1], axis=-1)
    return box_sums(cfg, [r0, r1_re, r1_im])


def table(formula, count):
    return [math.floor(formula(k) + 0.5) for k in range(count)]


RECIP = table(lambda k: 2 ** 17 / (1 + k / 128), 129)
LOG2 = table(lambda k: 4096 * math.log2(1 + k / 64), 65)
LOGN = [0] + table(lambda k: 4096 * math.log2(k + 1), 63)
ATAN = table(lambda k: 64 * PHASE_SCALE * math.atan(k / 128), 129)


def mantissa(value):
    """Highest 16 bits of a positive value."""
    shift = value.bit_length() - 16
    return value >> shift if shift >= 0 else value << -shift


def estimator_phase(re, im):
    """Phase code by the estimator's table algorithm."""
    a, b = abs(re), abs(im)
    swap = b > a
    x, y = max(a, b), min(a, b)
    if x == 0:
        return 0
    shift = x.bit_length() - 16
    xm = mantissa(x)
    ym = y >> shift if shift >= 0 else y << -shift
    m = (xm >> 8) - 128
    reciprocal = RECIP[m] - (((RECIP[m] - RECIP[m + 1]) * (xm & 255) + 128) >> 8)
    ratio = min((ym * reciprocal + (1 << 15)) >> 16, 65535)
    j, g = ratio >> 9, ratio & 511
    w = ATAN[j] + (((ATAN[j + 1] - ATAN[j]) * g + 256) >> 9)
    angle = (w + 32) >> 6
    angle = 1024 - angle if swap else angle
    angle = 2048 - angle if re < 0 else angle
    angle = -angle if im < 0 else angle
    return angle - 4096 if angle >= 2048 else angle


def estimator_power(r0, ensemble, taps, filt_frac):
    """Power code by the estimator's table algorithm, with R0 in units of 2^-2f LSB^2."""
    if r0 == 0:
        return 0
    r = mantissa(r0)
    k = (r >> 9) - 64
    f = r & 511
    log = LOG2[k] + (((LOG2[k + 1] - LOG2[k]) * f + 256) >> 9)
    code = 4096 * (r0.bit_length() - 1) + log - LOGN[ensemble] - LOGN[taps] - 256 * (32 * filt_frac - 160)
    return min(max((code + 128) >> 8, 1), 1023)


def wrap(phase):
    return (phase + 2048.0) % 4096.0 - 2048.0


def as_written(phase, power):
    """Expected values as the case file holds them."""
    return np.round(phase, 4), np.vectorize(lambda value: float(f"{value:.6e}"))(power)


def judge(cfg, basis, i, q, proj_frac=PROJ_FRAC, filt_frac=FILT_FRAC, coef_frac=COEF_FRAC):
    """Errors of the bit-exact chain on the rounded basis against the double chain, per line and gate."""
    # judged on the written values, as the test does, so that a phase error of exactly 2 LSB counts the same
    phase, power = as_written(*double_chain(cfg, basis, i, q))
    coef = quantise_basis(basis, coef_frac)
    (r0, r1_re, r1_im), taps = fixed_sums(cfg, coef, i, q, coef_frac, proj_frac, filt_frac)
    lines, gates = phase.shape
    code_phase = np.zeros((lines, gates))
    code_power = np.zeros((lines, gates))
    atan_phase = np.zeros((lines, gates))
    fixed_power = np.zeros((lines, gates))
    for line in range(lines):
        for gate in range(gates):
            re, im, zero = int(r1_re[line, gate]), int(r1_im[line, gate]), int(r0[line, gate])
            t = int(taps[line, gate])
            code_phase[line, gate] = estimator_phase(re, im)
            code_power[line, gate] = estimator_power(zero, cfg["ensemble"], t, filt_frac)
            atan_phase[line, gate] = math.atan2(im, re) * PHASE_SCALE
            fixed_power[line, gate] = zero / 4.0 ** filt_frac / (cfg["ensemble"] * t)
    with np.errstate(divide="ignore"):
        log_power = np.log2(power)
        return dict(
            phase=np.abs(wrap(code_phase - phase)),
            power=np.abs((code_power - 160) / 16 - log_power) * 16 * DB_PER_CODE,
            atan=np.abs(wrap(atan_phase - phase)),
            fixed_power=np.abs(np.log2(fixed_power) - log_power) * 16 * DB_PER_CODE,
            expected_phase=phase, expected_power=power)


def within(errors):
    return (errors["phase"] <= PHASE_LIMIT) & (errors["power"] <= POWER_LIMIT_DB)


def write_case(path, cfg, coef, i, q, phase, power):
    with open(path, "w") as out:
        out.write("# generated by dv/numpy/clutter_cases.py, do not edit\n")
        out.write("# config: ensemble order gates beams groups axial lateral\n")
        out.write("# coef: degree k, sample n, s1.30 basis word in hexadecimal\n")
        out.write("# samples: TDATA per beat in stream order (group, firing, gate, beam), Q in [31:16], I in [15:0]\n")
        out.write("# expected: line gate phase (LSB, pi = 2048) mean power (LSB^2)\n")
        out.write("config {ensemble} {order} {gates} {beams} {groups} {axial} {lateral}\n".format(**cfg))
        for k, row in enumerate(coef):
            for n, value in enumerate(row):
                out.write(f"coef {k} {n} {int(value) & 0xFFFFFFFF:08x}\n")
        out.write("samples\n")
        words = ((q.reshape(-1) & 0xFFFF) << 16) | (i.reshape(-1) & 0xFFFF)
        out.write("".join(f"{word:08x}\n" for word in words))
        out.write("expected\n")
        for line in range(phase.shape[0]):
            for gate in range(phase.shape[1]):
                out.write(f"{line} {gate} {phase[line, gate]:.4f} {power[line, gate]:.6e}\n")
        out.write("end\n")


def describe(cfg):
    return (f"E={cfg['ensemble']} order={cfg['order']} G={cfg['gates']} B={cfg['beams']} F={cfg['groups']} "
            f"Ka={cfg['axial']} Kl={cfg['lateral']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--random", type=int, default=3, help="random configurations, tone in the passband")
    parser.add_argument("--random-full", type=int, default=4, help="random configurations, tone anywhere")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    for cfg, basis, i, q in build_cases(args.seed, args.random, args.random_full):
        errors = judge(cfg, basis, i, q)
        write_case(os.path.join(args.out, f"clutter_{cfg['name']}.txt"), cfg, quantise_basis(basis), i, q,
                   errors["expected_phase"], errors["expected_power"])

        # figures of the bit-exact chain at the package widths
        hits = within(errors)
        verdict = "" if 100.0 * hits.mean() >= TARGET_PERCENT else ", target missed"
        print(f"clutter_{cfg['name']}: {describe(cfg)}: {100.0 * hits.mean():.2f}% of {hits.size} gates within, "
              f"worst phase {errors['phase'].max():.3f} LSB, worst power {errors['power'].max():.3f} dB{verdict}")
        for line, gate in zip(*np.nonzero(~hits)):
            print(f"  miss: line {line} gate {gate} phase error {errors['phase'][line, gate]:.3f} LSB "
                  f"power error {errors['power'][line, gate]:.3f} dB")


if __name__ == "__main__":
    main()
