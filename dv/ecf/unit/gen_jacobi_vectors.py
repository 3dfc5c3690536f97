#!/usr/bin/env python3
"""Rayleigh-Ritz vectors for the unit testbench, with results from the bit-exact study's jacobi()."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "numpy"))
import precision_study as study  # noqa: E402

FORMATS = study.Formats("widened", wide=6, work_bits=27, vector_frac=26, q_frac=28, rotation_frac=27)
VECTORS_MAX = study.VECTORS_MAX
H_BITS = 38
TRACE_LOW = study.TRACE_LOW
TRACE_HIGH = (1 << 29) - 1
RITZ_MAX = (1 << 24) - 1
KINDS = ["full", "spread", "deficient", "diagonal", "zero"]
ROUNDING_LEVEL = 2.0 ** -18
ROUNDING_FLOOR = 64.0

# an 8 x 8 matrix that five sweeps left 5.4 times above the rounding level, drawn by the testbench's random
# path with seed 11, kept in the study
KNOWN_HARD = study.SEED_11


def hermitian(rng, vectors, kind):
    """Upper triangle of H in units of 2^-6 of Cn, the zeroed flags and trace_n."""
    zero = [False] * VECTORS_MAX
    if kind != "zero" and rng.integers(4) == 0:
        for _ in range(rng.integers(1, vectors)):
            zero[rng.integers(vectors)] = True
    columns = rng.integers(1, vectors) if kind == "deficient" else vectors
    a = rng.standard_normal((vectors, vectors)) + 1j * rng.standard_normal((vectors, vectors))
    weight = np.ones(vectors)
    if kind == "spread":
        weight = 10.0 ** (-rng.integers(0, 61, vectors) / 10.0)
    weight[columns:] = 0.0
    if kind == "diagonal":
        m = np.diag(weight[rng.integers(0, vectors, vectors)] * (0.5 + rng.integers(0, 101, vectors) / 100.0))
        m = m.astype(complex)
    else:
        m = (a * weight) @ a.conj().T
    if kind == "zero":
        m[:] = 0.0
    total = sum(m[i, i].real for i in range(vectors) if not zero[i])
    scale = float(TRACE_LOW) * 64.0 * (1.0 + rng.integers(0, 100) / 100.0) / total if total > 0 else 0.0
    h = [[(0, 0)] * vectors for _ in range(vectors)]
    for i in range(vectors):
        for j in range(i, vectors):
            if zero[i] or zero[j]:
                continue
            re = int(round(m[i, j].real * scale))
            im = 0 if i == j else int(round(m[i, j].imag * scale))
            h[i][j] = (study.sat(re, H_BITS), study.sat(im, H_BITS))
    if kind == "zero":
        trace_n = 0 if rng.integers(2) == 0 else int(rng.integers(TRACE_LOW, TRACE_HIGH + 1))
    else:
        diagonal = sum(h[i][i][0] for i in range(vectors) if not zero[i])
        trace_n = min(max(study.rnd(diagonal, 6), TRACE_LOW), TRACE_HIGH)
    return h, zero, trace_n


def from_eigenvalues(rng, vectors, eigenvalues):
    """Upper triangle of U diag(eigenvalues) U^H for a random unitary U, trace_n as in hermitian()."""
    a = rng.standard_normal((vectors, vectors)) + 1j * rng.standard_normal((vectors, vectors))
    u, r = np.linalg.qr(a)
    u = u * (np.diag(r) / np.abs(np.diag(r)))
    m = (u * eigenvalues) @ u.conj().T
    scale = float(TRACE_LOW) * 64.0 * (1.0 + rng.integers(0, 100) / 100.0) / float(np.sum(eigenvalues))
    h = [[(0, 0)] * vectors for _ in range(vectors)]
    for i in range(vectors):
        for j in range(i, vectors):
            re = int(round(m[i, j].real * scale))
            im = 0 if i == j else int(round(m[i, j].imag * scale))
            h[i][j] = (study.sat(re, H_BITS), study.sat(im, H_BITS))
    diagonal = sum(h[i][i][0] for i in range(vectors))
    return h, [False] * VECTORS_MAX, min(max(study.rnd(diagonal, 6), TRACE_LOW), TRACE_HIGH)


def clustered(rng, vectors):
    """Two or three clusters of eigenvalues, each within 10^-3 of its centre."""
    centres = 10.0 ** (-rng.uniform(0, 3, int(rng.integers(2, 4))))
    eigenvalues = centres[rng.integers(0, len(centres), vectors)]
    eigenvalues[:len(centres)] = centres
    return eigenvalues * (1.0 + 1e-3 * rng.uniform(-1, 1, vectors))


def spread60(rng, vectors):
    """Eigenvalues from 1 down to 10^-6 (60 dB), the ends included and the rest log-uniform."""
    levels = rng.uniform(0, 1, vectors)
    levels[0], levels[1] = 0.0, 1.0
    return 10.0 ** (-6.0 * rng.permutation(levels))


def off_diagonal(h, vectors, zero, q, order, ritz):
    """Largest |(Q^H H Q)[a][b] - delta(a, b) 64 RITZ_a| in units of Cn, and ||H||_F, as the testbench forms them."""
    active = [j < vectors and not zero[j] for j in range(vectors)]
    full = np.zeros((vectors, vectors), dtype=complex)
    for i in range(vectors):
        for j in range(i, vectors):
            if active[i] and active[j]:
                full[i, j] = complex(h[i][j][0], 0 if i == j else h[i][j][1]) / 64.0
                full[j, i] = full[i, j].conjugate()
    qm = np.array([[complex(*q[i][j]) for j in range(vectors)] for i in range(vectors)]) * 2.0 ** -26
    error = qm.conj().T @ full @ qm
    for p, j in enumerate(order):
        if j < vectors and active[j]:
            error[j, j] -= 64.0 * min(study.rnd(ritz[p], 6), RITZ_MAX)
    return float(np.max(np.abs(error))), float(np.linalg.norm(full))


def rank_settings(rng, vectors):
    high = int(rng.integers(0, vectors - 1))
    tau = int(rng.integers(0, 1 << 16)) if rng.integers(4) == 0 else 1 << int(rng.integers(0, 16))
    return dict(adaptive=int(rng.integers(2)), rank=int(rng.integers(0, vectors - 1)), rank_min=int(rng.integers(0, high + 1)),
                rank_max=high, tau=tau)


def write_case(out, index, vectors, kind, h, zero, trace_n, case):
    """Writes one case, flagged when the study's result misses the rounding level, and returns the flag."""
    q, order, ritz, zeroed, rank = study.jacobi(h, vectors, zero, trace_n, case, FORMATS)
    error, norm = off_diagonal(h, vectors, zero, q, order, ritz)
    above = error > ROUNDING_LEVEL * norm + ROUNDING_FLOOR
    if above:
        print(f"case {index} K = {vectors} {kind}: off-diagonal error {error / (ROUNDING_LEVEL * norm + ROUNDING_FLOOR):.3g}"
              " of the rounding level")
    out.write(f"case {index} {vectors} {kind} {int(above)}\n")
    out.write(f"cfg {case['adaptive']} {case['rank']} {case['rank_min']} {case['rank_max']} {case['tau']} {trace_n}\n")
    out.write("zero " + " ".join(str(int(z)) for z in zero) + "\n")
    for i in range(vectors):
        for j in range(i, vectors):
            out.write(f"h {i} {j} {h[i][j][0]} {h[i][j][1]}\n")
    for i in range(vectors):
        for j in range(vectors):
            out.write(f"q {i} {j} {q[i][j][0]} {q[i][j][1]}\n")
    out.write("order " + " ".join(str(o) for o in order) + "\n")
    out.write("ritz " + " ".join(str(min(study.rnd(r, 6), RITZ_MAX)) for r in ritz) + "\n")
    out.write(f"result {zeroed} {rank}\nend\n")
    return above


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=12, help="full-rank and spread matrices for each K")
    parser.add_argument("--hard-seeds", type=int, nargs="*", default=[2, 3, 4, 5, 6],
                        help="seeds of the clustered and 60 dB matrices")
    parser.add_argument("--hard", type=int, default=3, help="clustered and 60 dB matrices of each seed at K = 8")
    parser.add_argument("--out", default="dv/ecf/tests/cases/jacobi_vectors.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    index = 0
    above = 0
    command = (f"python3 dv/ecf/unit/gen_jacobi_vectors.py --seed {args.seed} --random {args.random} --hard-seeds "
               + " ".join(str(seed) for seed in args.hard_seeds) + f" --hard {args.hard} --out {args.out}")
    with open(args.out, "w") as out:
        out.write(f"# generated by {command}, do not edit\n")
        out.write("# H in units of 2^-6 of Cn, Q s1.26, RITZ in units of 2^6 of Cn, results of the bit-exact study\n")
        out.write("# case index K kind flag, the flag set where the study's result misses the rounding level\n")
        for vectors in range(2, VECTORS_MAX + 1):
            kinds = ["zero", "diagonal", "deficient"] + ["full", "spread"] * (args.random // 2)
            for kind in kinds:
                h, zero, trace_n = hermitian(rng, vectors, kind)
                above += write_case(out, index, vectors, kind, h, zero, trace_n, rank_settings(rng, vectors))
                index += 1
        if KNOWN_HARD is not None:
            h = [[(0, 0)] * 8 for _ in range(8)]
            entries = iter(KNOWN_HARD)
            for i in range(8):
                for j in range(i, 8):
                    h[i][j] = next(entries)
            trace_n = min(max(study.rnd(sum(h[i][i][0] for i in range(8)), 6), TRACE_LOW), TRACE_HIGH)
            case = dict(adaptive=0, rank=6, rank_min=0, rank_max=6, tau=256)
            above += write_case(out, index, 8, "full", h, [False] * VECTORS_MAX, trace_n, case)
            index += 1

        # clustered and 60 dB eigenvalues, each seed its own stream
        for seed in args.hard_seeds:
            hard_rng = np.random.default_rng(seed)
            out.write(f"# seed {seed}\n")
            for vectors in [8] * args.hard + [6, 7]:
                for kind, eigenvalues in (("clustered", clustered), ("spread60", spread60)):
                    h, zero, trace_n = from_eigenvalues(hard_rng, vectors, eigenvalues(hard_rng, vectors))
                    above += write_case(out, index, vectors, kind, h, zero, trace_n, rank_settings(hard_rng, vectors))
                    index += 1

        # a diagonal entry at the top of its range, whose Ritz value takes the clamp of RITZ
        out.write("# Ritz value at the clamp\n")
        for vectors, top in ((8, 3), (2, 0)):
            h = [[(0, 0)] * vectors for _ in range(vectors)]
            for j in range(vectors):
                h[j][j] = ((1 << 36) - 1 if j == top else (j + 1) << 30, 0)
            trace_n = min(max(study.rnd(sum(h[j][j][0] for j in range(vectors)), 6), TRACE_LOW), TRACE_HIGH)
            case = dict(adaptive=1, rank=0, rank_min=0, rank_max=vectors - 2, tau=1 << 15)
            above += write_case(out, index, vectors, "clamp", h, [False] * VECTORS_MAX, trace_n, case)
            index += 1
    print(f"{index} cases written to {args.out}, {above} of them above the rounding level")


if __name__ == "__main__":
    main()
