#!/usr/bin/env python3
"""Eigen solver vectors for the unit testbench, with results from the bit-exact study's solve()."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "numpy"))
import precision_study as study  # noqa: E402

FORMATS = study.Formats("widened", wide=6, work_bits=27, vector_frac=26, q_frac=28, rotation_frac=27)
VECTORS_MAX = study.VECTORS_MAX
FRAMES_MAX = 32
BASIS_BITS = 28
START_BITS = 16
EXPONENT_OFFSET = 6
COMMAND = "python3 dv/ecf/unit/gen_solver_vectors.py --seed {seed} > dv/ecf/tests/cases/solver_vectors.txt"

# the study's Rayleigh-Ritz inputs of the last solve, kept for the testbench's check of H
captured = {}
jacobi_study = study.jacobi


def jacobi_capture(h_upper, vectors, zero, trace_n, case, formats):
    captured["h"] = [row[:] for row in h_upper]
    captured["zero"] = list(zero)
    return jacobi_study(h_upper, vectors, zero, trace_n, case, formats)


study.jacobi = jacobi_capture


def samples(rng, frames, pixels, kind, data_rank):
    """I and Q of one block, shape (P, N)."""
    if kind == "random":
        return rng.integers(-4095, 4096, (pixels, frames)), rng.integers(-4095, 4096, (pixels, frames))
    if kind == "full":
        return (rng.integers(0, 2, (pixels, frames)) * 65535 - 32768,
                rng.integers(0, 2, (pixels, frames)) * 65535 - 32768)
    if kind == "clutter":
        # a few slow modes spread over 60 dB, and noise
        t = np.arange(frames)
        x = rng.normal(0, 8, (pixels, frames)) + 1j * rng.normal(0, 8, (pixels, frames))
        for mode in range(4):
            freq = rng.uniform(-0.1, 0.1) + 0.05 * mode
            amp = 20000.0 * 10.0 ** (-mode)
            x += np.outer(amp * (rng.normal(0, 0.3, pixels) + 1j * rng.normal(0, 0.3, pixels)),
                          np.exp(2j * math.pi * freq * t))
        return (np.clip(np.round(x.real), -32768, 32767).astype(np.int64),
                np.clip(np.round(x.imag), -32768, 32767).astype(np.int64))
    if kind == "rank":
        modes = rng.integers(-255, 256, (data_rank, frames)) + 1j * rng.integers(-255, 256, (data_rank, frames))
        weights = rng.integers(-15, 16, (pixels, data_rank)) + 1j * rng.integers(-15, 16, (pixels, data_rank))
        x = weights @ modes
        return x.real.astype(np.int64), x.imag.astype(np.int64)
    i = np.zeros((pixels, frames), dtype=np.int64)
    q = np.zeros((pixels, frames), dtype=np.int64)
    if kind == "single":
        i[pixels // 2, frames // 3] = 1234
        q[pixels // 2, frames // 3] = -321
    return i, q


def start_page(rng, kind):
    """32 x 8 start values, s1.14 parts."""
    n = np.arange(FRAMES_MAX)[:, None]
    j = np.arange(VECTORS_MAX)[None, :]
    if kind == "cosine":
        re = np.trunc(4096.0 * np.cos(math.pi * j * (2 * n + 1) / 16.0)).astype(np.int64)
        im = rng.integers(-511, 512, (FRAMES_MAX, VECTORS_MAX))
    elif kind == "random":
        re = rng.integers(-8191, 8192, (FRAMES_MAX, VECTORS_MAX))
        im = rng.integers(-8191, 8192, (FRAMES_MAX, VECTORS_MAX))
    elif kind == "full":
        re = rng.integers(0, 2, (FRAMES_MAX, VECTORS_MAX)) * 65535 - 32768
        im = rng.integers(0, 2, (FRAMES_MAX, VECTORS_MAX)) * 65535 - 32768
    else:
        # vectors of only two independent directions
        re = (n - 16) * (j % 2 + 1) * 64 + 2048 + 0 * j
        im = (n % 5) * 100 * (j % 2) + 0 * j
    return re.astype(np.int64), im.astype(np.int64)


def word(value, bits):
    return int(value) & ((1 << bits) - 1)


def start_rows(page):
    re, im = page
    rows = []
    for n in range(FRAMES_MAX):
        row = 0
        for j in range(VECTORS_MAX):
            row |= (word(re[n, j], START_BITS) | word(im[n, j], START_BITS) << START_BITS) << (2 * START_BITS * j)
        rows.append(row)
    return rows


def basis_rows(basis, frames, vectors):
    re, im = basis
    rows = []
    for n in range(frames):
        row = 0
        for j in range(vectors):
            row |= (word(re[n, j], BASIS_BITS) | word(im[n, j], BASIS_BITS) << BASIS_BITS) << (2 * BASIS_BITS * j)
        rows.append(row)
    return rows


# frames, vectors, iters, rank mode, rank, start mode, page, page kind, data, data rank, pixels, and flags:
# timed (solve from idle, T and hold measured), enable_low (ENABLE low for a cycle before the block),
# abort (reset while the block is solved, no result), stall (random grant, ready and page release)
BLOCKS = [
    (8, 2, 1, "fixed", 0, "loaded", 0, "cosine", "random", 0, 96, ""),
    (8, 2, 1, "fixed", 0, "loaded", 1, "random", "random", 0, 96, "timed"),
    (32, 8, 1, "fixed", 6, "loaded", 0, "cosine", "random", 0, 96, ""),
    (32, 8, 8, "fixed", 6, "loaded", 0, "cosine", "random", 0, 96, "timed"),
    (8, 6, 4, "adaptive", 2, "loaded", 1, "random", "random", 0, 64, ""),
    (32, 2, 16, "fixed", 0, "loaded", 0, "cosine", "full", 0, 512, ""),
    (8, 6, 16, "fixed", 4, "loaded", 0, "cosine", "full", 0, 2048, ""),
    (32, 8, 3, "adaptive", 3, "loaded", 1, "random", "clutter", 0, 512, ""),
    (24, 7, 1, "adaptive", 2, "loaded", 0, "full", "clutter", 0, 300, ""),
    (16, 8, 4, "fixed", 3, "loaded", 0, "cosine", "rank", 3, 200, ""),
    (16, 8, 4, "adaptive", 3, "loaded", 0, "cosine", "rank", 1, 200, ""),
    (24, 5, 2, "fixed", 2, "loaded", 1, "random", "zero", 0, 64, ""),
    (24, 5, 2, "adaptive", 2, "loaded", 1, "random", "zero", 0, 64, ""),
    (12, 4, 3, "fixed", 1, "loaded", 0, "cosine", "single", 0, 64, ""),
    (12, 4, 3, "adaptive", 1, "loaded", 0, "cosine", "single", 0, 64, ""),
    (32, 8, 2, "adaptive", 2, "loaded", 1, "dependent", "random", 0, 128, ""),
    (16, 6, 2, "fixed", 2, "warm", 0, "cosine", "random", 0, 128, ""),
    (16, 6, 2, "fixed", 2, "warm", 0, "cosine", "clutter", 0, 128, ""),
    (16, 6, 2, "fixed", 2, "warm", 1, "random", "random", 0, 128, ""),
    (20, 6, 2, "fixed", 2, "warm", 1, "random", "random", 0, 128, ""),
    (20, 6, 2, "fixed", 2, "warm", 1, "random", "random", 0, 128, ""),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "rank", 2, 128, ""),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "random", 0, 128, ""),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "random", 0, 128, "enable_low"),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "random", 0, 128, ""),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "random", 0, 128, "abort"),
    (20, 6, 3, "adaptive", 2, "warm", 0, "cosine", "random", 0, 128, ""),
]


def random_blocks(rng, count):
    blocks = []
    for _ in range(count):
        frames = int(rng.integers(8, 33))
        vectors = int(rng.integers(2, min(frames - 2, 8) + 1))
        data = ["rank", "full", "single", "clutter", "random", "random"][int(rng.integers(0, 6))]
        blocks.append((frames, vectors, int(rng.integers(1, 7)), ["fixed", "adaptive"][int(rng.integers(0, 2))],
                       int(rng.integers(0, vectors - 1)), "warm" if rng.integers(0, 3) else "loaded",
                       int(rng.integers(0, 2)), ["cosine", "random"][int(rng.integers(0, 2))], data,
                       int(rng.integers(1, vectors + 1)), int(rng.integers(64, 301)), "stall"))
    return blocks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=12, help="random blocks with stalls at the end")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    out = sys.stdout
    out.write("# generated by " + COMMAND.format(seed=args.seed) + ", do not edit\n")
    out.write("# eigen solver unit testbench vectors, results from solve() of the bit-exact precision study\n")
    out.write("# formats: Cn 6 bits wider, working column 27 bits, vectors s1.26, Q s1.28, c and sigma s1.27\n")
    out.write("# block id frames vectors iters rank_mode rank rank_min rank_max tau start_mode start_page pixels "
              "timed enable_low abort stall trace\n")
    out.write("# start n row, c n m re im, h i j re im, zero mask, result rank zeroed exponent warm, ritz x8, "
              "basis n row, end\n")

    # warm-valid flag and warm result as the solver keeps them
    flag = False
    warm = None
    for b, (frames, vectors, iters, rank_mode, rank, start_mode, page, page_kind, data, data_rank, pixels,
            flags) in enumerate(BLOCKS + random_blocks(rng, args.random)):
        tau = int(rng.integers(16, 4097))
        case = dict(frames=frames, vectors=vectors, iters=iters, adaptive=rank_mode == "adaptive", rank=rank,
                    rank_min=1 if rank > 0 else 0, rank_max=vectors - 2, tau=tau)
        i, q = samples(rng, frames, pixels, data, data_rank)
        c_re, c_im, trace = study.cases.correlation(i, q)
        # the study takes the conjugate of C as the correlator writes it
        port_im = -c_im
        start_re, start_im = start_page(rng, page_kind)
        if "enable_low" in flags:
            flag = False
        warm_start = None
        if start_mode == "warm" and flag and warm is not None and warm[0] == (frames, vectors, "warm"):
            warm_start = warm[1]
        result = study.solve(c_re, c_im, trace, start_re[:frames, :vectors], start_im[:frames, :vectors], case,
                             warm_start, FORMATS)
        if "abort" in flags:
            flag = False
            warm = None
        else:
            flag = True
            warm = ((frames, vectors, start_mode), result["warm"])
        exponent = result["exponent"] + EXPONENT_OFFSET if trace > 0 else 0

        out.write("block %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %x\n" % (
            b, frames, vectors, iters, rank_mode == "adaptive", rank, case["rank_min"], case["rank_max"], tau,
            start_mode == "warm", page, pixels, "timed" in flags, "enable_low" in flags, "abort" in flags,
            "stall" in flags, trace))
        for n, row in enumerate(start_rows((start_re, start_im))):
            out.write("start %d %064x\n" % (n, row))
        for m in range(frames):
            for n in range(m + 1):
                out.write("c %d %d %d %d\n" % (n, m, c_re[n, m], port_im[n, m]))
        for row in range(vectors):
            for col in range(row, vectors):
                re, im = captured["h"][row][col]
                out.write("h %d %d %d %d\n" % (row, col, re, im))
        out.write("zero %x\n" % sum(1 << j for j, z in enumerate(captured["zero"]) if z))
        out.write("result %d %d %d %d\n" % (result["rank"], result["zeroed"], exponent, warm_start is not None))
        out.write("ritz %s\n" % " ".join("%d" % min(study.rnd(r, 6), (1 << 24) - 1) for r in result["ritz"]))
        for n, row in enumerate(basis_rows(result["basis"], frames, vectors)):
            out.write("basis %d %0112x\n" % (n, row))
        out.write("end\n")


if __name__ == "__main__":
    main()
