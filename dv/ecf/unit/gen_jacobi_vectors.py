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
TRACE_LOW = 1 << 28
TRACE_HIGH = (1 << 29) - 1
RITZ_MAX = (1 << 24) - 1
KINDS = ["full", "spread", "deficient", "diagonal", "zero"]

# an 8 x 8 matrix whose off-diagonal error after five sweeps is far above the rest, in units of 2^-6 of Cn
# (upper triangle by rows), drawn by the testbench's random path with seed 11
KNOWN_HARD = [
    (5745516755, 0), (2186622373, 136524012), (-784350763, -558215822),
    (-433264958, 1928044297), (1920461257, -420423368), (-514501958, 527495619),
    (1284786096, 1580445754), (3169498645, 762240791), (1306092042, 0),
    (-99625015, 207719296), (224790724, 283577333), (1410428694, -147553779),
    (-581600809, 1336442492), (1017676135, 782541833), (1022648504, 338426090),
    (1062398527, 0), (-341228692, -1354104726), (119707146, -316374920),
    (894618348, -10225992), (-169028737, -578895178), (-243677114, 840841897),
    (2309072189, 0), (67934200, 335164864), (-404844482, 204632988),
    (722477795, -175934057), (-731532677, -696642314), (2171765138, 0),
    (-1140604221, 2198358631), (1275020091, 944458323), (1111508467, 566477771),
    (5476009053, 0), (217766788, -2259472665), (-864875755, 657874218),
    (1657970504, 0), (601583540, -722204204), (3120401807, 0),
]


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


def rank_settings(rng, vectors):
    high = int(rng.integers(0, vectors - 1))
    tau = int(rng.integers(0, 1 << 16)) if rng.integers(4) == 0 else 1 << int(rng.integers(0, 16))
    return dict(adaptive=int(rng.integers(2)), rank=int(rng.integers(0, vectors - 1)), rank_min=int(rng.integers(0, high + 1)),
                rank_max=high, tau=tau)


def write_case(out, index, vectors, kind, h, zero, trace_n, case, xfail):
    q, order, ritz, zeroed, rank = study.jacobi(h, vectors, zero, trace_n, case, FORMATS)
    out.write(f"case {index} {vectors} {kind} {int(xfail)}\n")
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=12, help="full-rank and spread matrices for each K")
    parser.add_argument("--out", default="dv/ecf/tests/cases/jacobi_vectors.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    index = 0
    with open(args.out, "w") as out:
        out.write(f"# generated by python3 dv/ecf/unit/gen_jacobi_vectors.py --seed {args.seed} --random {args.random}"
                  f" --out {args.out}, do not edit\n")
        out.write("# H in units of 2^-6 of Cn, Q s1.26, RITZ in units of 2^6 of Cn, results of the bit-exact study\n")
        for vectors in range(2, VECTORS_MAX + 1):
            kinds = ["zero", "diagonal", "deficient"] + ["full", "spread"] * (args.random // 2)
            for kind in kinds:
                h, zero, trace_n = hermitian(rng, vectors, kind)
                write_case(out, index, vectors, kind, h, zero, trace_n, rank_settings(rng, vectors), False)
                index += 1
        if KNOWN_HARD is not None:
            h = [[(0, 0)] * 8 for _ in range(8)]
            entries = iter(KNOWN_HARD)
            for i in range(8):
                for j in range(i, 8):
                    h[i][j] = next(entries)
            trace_n = min(max(study.rnd(sum(h[i][i][0] for i in range(8)), 6), TRACE_LOW), TRACE_HIGH)
            case = dict(adaptive=0, rank=6, rank_min=0, rank_max=6, tau=256)
            write_case(out, index, 8, "full", h, [False] * VECTORS_MAX, trace_n, case, True)
            index += 1
    print(f"{index} cases written to {args.out}")


if __name__ == "__main__":
    main()
