#!/usr/bin/env python3
"""Bit-exact arithmetic of the eigenvector clutter filter against the accuracy targets, and other formats."""

import argparse
import math
import multiprocessing
import sys

import numpy as np

import ecf_cases as cases

VECTORS_MAX = 8


def rnd(x, s):
    """R(x, s): shift right by s rounding half up, or left by -s."""
    if s >= 1:
        return (x + (1 << (s - 1))) >> s
    return x << -s


def rnd_array(x, s):
    if s >= 1:
        return (x + (1 << (s - 1))) >> s
    return x * (1 << -s)


def sat(x, bits):
    return min(max(x, -(1 << (bits - 1))), (1 << (bits - 1)) - 1)


def sat_array(x, bits):
    return np.clip(x, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def wrap(x, bits):
    x &= (1 << bits) - 1
    return x - (1 << bits) if x >> (bits - 1) else x


def slen(*parts):
    """Largest slen over the parts of a column, -2^slen <= x < 2^slen."""
    top = 0
    for part in parts:
        if part.size:
            top = max(top, int(np.max(np.where(part >= 0, part, -part - 1))))
    return top.bit_length()


# reciprocal square root
RSQRT_TABLE = [math.floor(2 ** 24 / math.sqrt((i + 64) / 64) + 0.5) for i in range(193)]


def rsqrt(x):
    """(m, e) with x^(-1/2) close to m * 2^e, 2^25 <= m < 2^26, and (0, 0) for x = 0."""
    if x == 0:
        return 0, 0
    k = (x.bit_length() - 1) // 2
    big = x << (30 - 2 * k) if 30 - 2 * k >= 0 else x >> (2 * k - 30)
    i = (big >> 24) - 64
    f = (big >> 8) & 0xFFFF
    y0 = RSQRT_TABLE[i] - rnd((RSQRT_TABLE[i] - RSQRT_TABLE[i + 1]) * f, 16)
    square = rnd(y0 * y0, 20)
    product = rnd(big * square, 30)
    m = min(max(rnd(y0 * (3 * 2 ** 28 - product), 27), 2 ** 25), 2 ** 26 - 1)
    return m, -26 - k


# Rayleigh-Ritz unit
PERMUTATION = {2: [0, 1], 4: [0, 3, 1, 2], 6: [0, 3, 1, 5, 2, 4], 8: [0, 3, 1, 5, 2, 7, 4, 6]}


def jacobi(h_upper, vectors, zero, trace_n, case, formats):
    """Q (index order, 2^-VF), sorted order, sorted Ritz values, Z and the rank.

    h_upper[i][j] for i <= j < K are (re, im) Python integers in units of 2^-6 of Cn.
    """
    cs, qf, extra = formats.rotation_frac, formats.q_frac, formats.wide
    even = vectors + vectors % 2
    pairs = even // 2
    active = [j < vectors and not zero[j] for j in range(even)]
    upper = [[(0, 0)] * even for _ in range(even)]
    for i in range(vectors):
        for j in range(i, vectors):
            if active[i] and active[j]:
                re, im = h_upper[i][j]
                upper[i][j] = (re, 0 if i == j else im)
    q = [[(1 << qf if r == x else 0, 0) for x in range(even)] for r in range(vectors)]
    idx = list(range(even))

    def full(a, b):
        if a <= b:
            return upper[a][b]
        re, im = upper[b][a]
        return re, -im

    for _ in range(formats.sweep_count(even) * (even - 1)):
        rotations = []
        for i in range(pairs):
            p, r = 2 * i, 2 * i + 1
            hr, hi = upper[p][r]
            if not active[idx[p]] or not active[idx[r]] or (hr == 0 and hi == 0):
                rotations.append((1 << cs, 0, 0))
                continue
            delta = upper[r][r][0] - upper[p][p][0]
            sign = 1 if delta >= 0 else -1
            u, eu = rsqrt(delta * delta + 4 * (hr * hr + hi * hi))
            k = -26 - eu
            c2 = rnd(abs(delta) * u, k)
            gr = rnd(2 * sign * hr * u, k)
            gi = rnd(2 * sign * hi * u, k)
            w, ew = rsqrt(2 ** 27 + 2 * c2)
            shift = 16 + (-26 - ew) - (cs - 23)
            rotations.append((rnd((2 ** 26 + c2) * w, shift), rnd(gr * w, shift), rnd(gi * w, shift)))

        # right step on H and Q, then the left step on H
        t = [[None] * even for _ in range(even)]
        for row in range(even):
            for i, (c, sr, si) in enumerate(rotations):
                p, r = 2 * i, 2 * i + 1
                (xr, xi), (yr, yi) = full(row, p), full(row, r)
                t[row][p] = (rnd(c * xr - sr * yr - si * yi, cs), rnd(c * xi - sr * yi + si * yr, cs))
                t[row][r] = (rnd(sr * xr - si * xi + c * yr, cs), rnd(sr * xi + si * xr + c * yi, cs))
        new_q = [[None] * even for _ in range(vectors)]
        for row in range(vectors):
            for i, (c, sr, si) in enumerate(rotations):
                p, r = 2 * i, 2 * i + 1
                (xr, xi), (yr, yi) = q[row][p], q[row][r]
                new_q[row][p] = (wrap(rnd(c * xr - sr * yr - si * yi, cs), qf + 2),
                                 wrap(rnd(c * xi - sr * yi + si * yr, cs), qf + 2))
                new_q[row][r] = (wrap(rnd(sr * xr - si * xi + c * yr, cs), qf + 2),
                                 wrap(rnd(sr * xi + si * xr + c * yi, cs), qf + 2))
        new_h = [[(0, 0)] * even for _ in range(even)]
        for column in range(even):
            for i, (c, sr, si) in enumerate(rotations):
                p, r = 2 * i, 2 * i + 1
                (xr, xi), (yr, yi) = t[p][column], t[r][column]
                new_h[p][column] = (wrap(rnd(c * xr - sr * yr + si * yi, cs), 32 + extra),
                                    wrap(rnd(c * xi - sr * yi - si * yr, cs), 32 + extra))
                new_h[r][column] = (wrap(rnd(sr * xr + si * xi + c * yr, cs), 32 + extra),
                                    wrap(rnd(sr * xi - si * xr + c * yi, cs), 32 + extra))
        for i in range(pairs):
            p, r = 2 * i, 2 * i + 1
            new_h[p][r] = (0, 0)
            new_h[p][p] = (new_h[p][p][0], 0)
            new_h[r][r] = (new_h[r][r][0], 0)
        upper = [[new_h[a][b] if a <= b else (0, 0) for b in range(even)] for a in range(even)]

        # permutation of the round
        perm = PERMUTATION[even]
        upper = [[full(perm[a], perm[b]) if a <= b else (0, 0) for b in range(even)] for a in range(even)]
        q = [[new_q[row][perm[x]] for x in range(even)] for row in range(vectors)]
        idx = [idx[perm[x]] for x in range(even)]

    assert idx == list(range(even))
    vf = formats.vector_frac
    q_out = [[(rnd(q[i][j][0], qf - vf), rnd(q[i][j][1], qf - vf)) for j in range(vectors)]
             for i in range(vectors)]
    ritz = [min(max(rnd(upper[j][j][0], 6), 0), 2 ** (24 + extra) - 1) if j < vectors and not zero[j] else 0
            for j in range(VECTORS_MAX)]
    alive = [1 if j < vectors and not zero[j] else 0 for j in range(VECTORS_MAX)]
    order = sorted(range(VECTORS_MAX), key=lambda j: (-alive[j], -ritz[j], j))
    zeroed = sum(1 for j in range(vectors) if zero[j])
    if trace_n == 0:
        rank = 0
    elif not case["adaptive"]:
        rank = case["rank"]
    else:
        count = 0
        while count < VECTORS_MAX and alive[order[count]] and ritz[order[count]] * 2 ** 16 >= case["tau"] * trace_n:
            count += 1
        rank = min(max(count, case["rank_min"]), case["rank_max"])
    return q_out, order, [ritz[j] for j in order], zeroed, rank


class Formats:
    """The block's formats, as specified by default, or changed for the study."""

    def __init__(self, label="specified", wide=6, vector_frac=26, rotation_frac=27, q_frac=28, sweeps=None,
                 conjugate=True, work_bits=27, sweeps_above_pairs=3):
        self.label = label
        self.work_bits = work_bits
        self.wide = wide
        self.vector_frac = vector_frac
        self.rotation_frac = rotation_frac
        self.q_frac = q_frac
        self.sweeps = sweeps
        self.sweeps_above_pairs = sweeps_above_pairs
        self.conjugate = conjugate

    def sweep_count(self, even):
        """Sweeps for K' = even: K'/2 + 3 as specified, or one count for every K'."""
        return even // 2 + self.sweeps_above_pairs if self.sweeps is None else self.sweeps

    def schedule(self):
        return f"m + {self.sweeps_above_pairs} sweeps" if self.sweeps is None else f"{self.sweeps} sweeps"


# the formats first specified, which miss the same-algorithm target
FIRST = dict(wide=0, work_bits=21, vector_frac=22, q_frac=24, rotation_frac=23)


def first(label, **changes):
    return Formats(label, **dict(FIRST, **changes))


def solve(c_re, c_im, trace, start_re, start_im, case, warm, formats):
    """Published basis (N x K parts in 2^-VF), rank, Z, exponent and the warm result of one block."""
    frames, vectors = case["frames"], case["vectors"]
    vf, extra = formats.vector_frac, formats.wide
    c_re = c_re.astype(object)
    c_im = (-c_im if formats.conjugate else c_im).astype(object)

    # normalization
    exponent = trace.bit_length() - 23 - extra if trace > 0 else 0
    cn_re = np.zeros((frames, frames), dtype=object)
    cn_im = np.zeros((frames, frames), dtype=object)
    for n in range(frames):
        for m in range(n, frames):
            cn_re[n, m] = rnd(int(c_re[n, m]), exponent)
            cn_im[n, m] = 0 if n == m else rnd(int(c_im[n, m]), exponent)
            cn_re[m, n] = cn_re[n, m]
            cn_im[m, n] = -cn_im[n, m]
    trace_n = rnd(trace, exponent)

    # start columns
    v_re = start_re.astype(object) * (1 << (vf - 14))
    v_im = start_im.astype(object) * (1 << (vf - 14))
    if warm is not None:
        (w_re, w_im), zeroed = warm
        v_re[:, :vectors - zeroed] = w_re[:, :vectors - zeroed]
        v_im[:, :vectors - zeroed] = w_im[:, :vectors - zeroed]

    zero = [False] * vectors
    for _ in range(case["iters"]):
        prod_re = cn_re.dot(v_re) - cn_im.dot(v_im)
        prod_im = cn_re.dot(v_im) + cn_im.dot(v_re)
        q_re = np.zeros((frames, vectors), dtype=object)
        q_im = np.zeros((frames, vectors), dtype=object)
        for j in range(vectors):
            big_re, big_im = prod_re[:, j], prod_im[:, j]
            g = slen(big_re, big_im) - formats.work_bits
            w_re, w_im = rnd_array(big_re, g), rnd_array(big_im, g)
            scale = g
            if j >= 1:
                for _ in range(2):
                    # conj(q_i) w for every i < j, then one subtraction
                    r_re = q_re[:, :j].T.dot(w_re) + q_im[:, :j].T.dot(w_im)
                    r_im = q_re[:, :j].T.dot(w_im) - q_im[:, :j].T.dot(w_re)
                    r_re = np.array([sat(rnd(int(v), vf), formats.work_bits + 5) for v in r_re], dtype=object)
                    r_im = np.array([sat(rnd(int(v), vf), formats.work_bits + 5) for v in r_im], dtype=object)
                    a_re = w_re * (1 << vf) - (q_re[:, :j].dot(r_re) - q_im[:, :j].dot(r_im))
                    a_im = w_im * (1 << vf) - (q_re[:, :j].dot(r_im) + q_im[:, :j].dot(r_re))
                    g = slen(a_re, a_im) - formats.work_bits
                    w_re, w_im = rnd_array(a_re, g), rnd_array(a_im, g)
                    scale += g - vf
            norm = int(np.sum(w_re * w_re + w_im * w_im))
            zero[j] = norm < 2 ** max(10 + 2 * extra + 2 * vf - 2 * scale, 0)
            if zero[j]:
                continue
            m, x = rsqrt(norm)
            q_re[:, j] = [sat(rnd(int(v) * m, -(x + vf)), vf + 2) for v in w_re]
            q_im[:, j] = [sat(rnd(int(v) * m, -(x + vf)), vf + 2) for v in w_im]
        v_re, v_im = q_re, q_im

    # products for H
    prod_re = cn_re.dot(v_re) - cn_im.dot(v_im)
    prod_im = cn_re.dot(v_im) + cn_im.dot(v_re)
    u_re = np.array([[sat(rnd(int(v), vf - 2), 27 + extra) for v in row] for row in prod_re], dtype=object)
    u_im = np.array([[sat(rnd(int(v), vf - 2), 27 + extra) for v in row] for row in prod_im], dtype=object)
    h_re = v_re.T.dot(u_re) + v_im.T.dot(u_im)
    h_im = v_re.T.dot(u_im) - v_im.T.dot(u_re)
    h = [[(0, 0)] * vectors for _ in range(vectors)]
    for i in range(vectors):
        for j in range(i, vectors):
            re = sat(rnd(int(h_re[i, j]), vf - 4), 32 + extra)
            im = 0 if i == j else sat(rnd(int(h_im[i, j]), vf - 4), 32 + extra)
            h[i][j] = (re, im)

    q_out, order, ritz, zeroed, rank = jacobi(h, vectors, zero, trace_n, case, formats)

    # rotation into sorted order
    qr = np.array([[q_out[i][j][0] for j in range(vectors)] for i in range(vectors)], dtype=object)
    qi = np.array([[q_out[i][j][1] for j in range(vectors)] for i in range(vectors)], dtype=object)
    out_re = np.zeros((frames, vectors), dtype=object)
    out_im = np.zeros((frames, vectors), dtype=object)
    for p in range(vectors - zeroed):
        o = order[p]
        out_re[:, p] = [sat(rnd(int(v), vf), vf + 2) for v in v_re.dot(qr[:, o]) - v_im.dot(qi[:, o])]
        out_im[:, p] = [sat(rnd(int(v), vf), vf + 2) for v in v_re.dot(qi[:, o]) + v_im.dot(qr[:, o])]
    return dict(basis=(out_re, out_im), rank=rank, zeroed=zeroed, exponent=exponent, ritz=ritz,
                warm=((out_re, out_im), zeroed))


def project(i, q, basis, rank, gain, vector_frac=26):
    """Filter and output stage: 16-bit I and Q of every pixel, shape (P, N)."""
    vf = vector_frac
    v_re = basis[0][:, :rank].astype(np.int64)
    v_im = basis[1][:, :rank].astype(np.int64)
    p_re = i @ v_re + q @ v_im
    p_im = q @ v_re - i @ v_im
    c_re = sat_array(rnd_array(p_re, vf - 16), 36)
    c_im = sat_array(rnd_array(p_im, vf - 16), 36)

    # S = X 2^(VF+16) + 2^(VF+3) - V C, split at 2^18 so that every sum fits 64 bits
    def output(x, c_a, c_b, v_a, v_b, sign):
        high = (c_a >> 18) @ v_a.T - sign * ((c_b >> 18) @ v_b.T)
        low = (c_a & 0x3FFFF) @ v_a.T - sign * ((c_b & 0x3FFFF) @ v_b.T)
        top = x * (1 << (vf - 2)) - high
        rest = (1 << (vf + 3)) - low
        return sat_array((top + (rest >> 18)) >> (vf + 4 - 18), 32)

    y_re = output(i, c_re, c_im, v_re, v_im, 1)
    y_im = output(q, c_im, c_re, v_re, v_im, -1)
    out_re = sat_array((y_re * (1 << gain) + (1 << 11)) >> 12, 16)
    out_im = sat_array((y_im * (1 << gain) + (1 << 11)) >> 12, 16)
    return out_re, out_im


def measure(out_re, out_im):
    power = np.mean(out_re.astype(np.float64) ** 2 + out_im.astype(np.float64) ** 2, axis=1)
    lag_re = np.sum(out_re[:, 1:] * out_re[:, :-1] + out_im[:, 1:] * out_im[:, :-1], axis=1).astype(np.float64)
    lag_im = np.sum(out_im[:, 1:] * out_re[:, :-1] - out_re[:, 1:] * out_im[:, :-1], axis=1).astype(np.float64)
    return power, np.arctan2(lag_im, lag_re) * cases.PHASE_SCALE


def run_case(data, formats):
    """Per-pixel errors of the bit-exact chain against chain a and the exact filter."""
    case = data["case"]
    warm = None
    power_errors, phase_errors, exact_errors = [], [], []
    rank_misses = 0
    saturated = 0
    for b, ((i, q), reference) in enumerate(zip(data["samples"], data["results"])):
        c_re, c_im, trace = cases.correlation(i, q)
        warm_start = warm if case["warm"] and b > 0 else None
        result = solve(c_re, c_im, trace, data["start_re"], data["start_im"], case, warm_start, formats)
        warm = result["warm"]
        rank_misses += result["rank"] != reference["rank"]
        out_re, out_im = project(i, q, result["basis"], result["rank"], case["gain"], formats.vector_frac)
        saturated += int(np.count_nonzero((np.abs(out_re) >= 32767) | (np.abs(out_im) >= 32767)))
        power, phase = measure(out_re, out_im)
        with np.errstate(divide="ignore"):
            level = 10.0 * np.log10(power)
        power_errors.append(np.abs(level - cases.decibels(reference["power_a"])))
        phase_errors.append(np.abs((phase - reference["phase_a"] + 2048.0) % 4096.0 - 2048.0))
        exact_errors.append(np.abs(level - cases.decibels(reference["power_b"])))
    power_errors = np.concatenate(power_errors)
    phase_errors = np.concatenate(phase_errors)
    exact_errors = np.concatenate(exact_errors)
    within = (power_errors <= cases.POWER_LIMIT_DB) & (phase_errors <= cases.PHASE_LIMIT)
    margin = (power_errors <= cases.POWER_LIMIT_DB / 2) & (phase_errors <= cases.PHASE_LIMIT / 2)
    return dict(within=100.0 * within.mean(), margin=100.0 * margin.mean(), worst_power=float(power_errors.max()),
                worst_phase=float(phase_errors.max()), exact=100.0 * np.mean(exact_errors <= cases.EXACT_LIMIT_DB),
                worst_exact=float(exact_errors.max()), rank_misses=rank_misses, saturated=saturated,
                misses=int((~within).sum()), pixels=within.size)


VARIANTS = [
    Formats("specified: Cn 6 bits wider, working column 27 bits, vectors s1.26, Q s1.28, c and sigma s1.27"),
    Formats("specified, 4 Jacobi sweeps", sweeps=4),
    first("first formats: trace_n at bit 22, working column 21 bits, vectors s1.22, Q s1.24, c and sigma "
          "s1.23"),
    first("first formats, C conjugated as first specified", conjugate=False),
    first("first formats, Cn 4 bits wider", wide=4),
    first("first formats, working column 25 bits", work_bits=25),
    first("first formats, vectors s1.26, Q s1.28, c and sigma s1.27", vector_frac=26, q_frac=28,
          rotation_frac=27),
    first("first formats, Cn 4 bits wider, working column 25 bits, vectors s1.26, Q s1.28, c and sigma s1.27",
          wide=4, work_bits=25, vector_frac=26, q_frac=28, rotation_frac=27),
    first("first formats, 4 Jacobi sweeps", sweeps=4),
    Formats("Cn 8 bits wider, working column 29 bits, vectors s1.28, Q s1.30, c and sigma s1.29", wide=8,
            work_bits=29, vector_frac=28, q_frac=30, rotation_frac=29),
]


# Rayleigh-Ritz convergence on random Hermitian matrices, against the rounding-level bound of the chapter
MATRIX_KINDS = ["full", "spread", "deficient", "geometric", "clustered", "clustered spread", "near diagonal"]
TRACE_LOW = 1 << 28

# the 8 x 8 matrix of the Rayleigh-Ritz bench's seed 11, upper triangle by rows, 2^-6 of Cn
SEED_11 = [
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


def random_unitary(rng, size, spread=None):
    """Haar unitary, or one within about spread of the identity."""
    a = rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size))
    if spread is not None:
        a = np.eye(size) + spread * a
    q, r = np.linalg.qr(a)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def random_hermitian(rng, vectors, kind):
    """Upper triangle of a positive semidefinite H in 2^-6 of Cn, scaled as the solver scales it, and trace_n."""
    if kind in ("full", "spread", "deficient"):
        a = rng.standard_normal((vectors, vectors)) + 1j * rng.standard_normal((vectors, vectors))
        weight = np.ones(vectors)
        if kind == "spread":
            weight = 10.0 ** (-rng.integers(0, 61, vectors) / 10.0)
        if kind == "deficient":
            weight[rng.integers(1, vectors):] = 0.0
        m = (a * weight) @ a.conj().T
    else:
        u = random_unitary(rng, vectors, 10.0 ** -rng.uniform(0.5, 5.0) if kind == "near diagonal" else None)
        if kind == "clustered":
            # one or two clusters, each of relative width 10^-2 to 10^-7
            level = 10.0 ** (-6.0 * rng.random(2))
            values = level[rng.integers(0, 2, vectors)] * (1.0 + 10.0 ** -rng.uniform(2, 7) *
                                                           rng.standard_normal(vectors))
        else:
            # spread over 60 dB, for "clustered spread" with a cluster of two or more at the top
            values = 10.0 ** (-6.0 * np.sort(rng.random(vectors)))
            if kind == "clustered spread":
                size = rng.integers(2, vectors + 1)
                values[:size] = values[0] * (1.0 + 10.0 ** -rng.uniform(1, 6) * rng.standard_normal(size))
        m = (u * values) @ u.conj().T
    scale = TRACE_LOW * 64.0 * (1.0 + rng.integers(0, 100) / 100.0) / np.trace(m).real
    h = [[(0, 0)] * vectors for _ in range(vectors)]
    for i in range(vectors):
        for j in range(i, vectors):
            h[i][j] = (sat(int(round(m[i, j].real * scale)), 38),
                       0 if i == j else sat(int(round(m[i, j].imag * scale)), 38))
    return h, min(max(rnd(sum(h[j][j][0] for j in range(vectors)), 6), TRACE_LOW), 2 * TRACE_LOW - 1)


def diagonal_error(h, vectors, formats):
    """Largest |(Q^H H Q)[a][b] - d(a, b) 64 RITZ_a| over the rounding level 2^-18 ||H||_F + 64, in Cn."""
    case = dict(adaptive=0, rank=0, rank_min=0, rank_max=0, tau=0)
    q_out, order, ritz, _, _ = jacobi(h, vectors, [False] * VECTORS_MAX, TRACE_LOW, case, formats)
    full = np.zeros((vectors, vectors), dtype=complex)
    for i in range(vectors):
        for j in range(i, vectors):
            full[i, j] = complex(*h[i][j]) / 64.0
            full[j, i] = np.conj(full[i, j])
    q = np.array([[complex(*q_out[i][j]) for j in range(vectors)] for i in range(vectors)]) / 2.0 ** formats.vector_frac
    error = q.conj().T @ full @ q
    for p in range(vectors):
        error[order[p], order[p]] -= 64.0 * min(rnd(ritz[p], 6), 2 ** 24 - 1)
    return float(np.abs(error).max()) / (2.0 ** -18 * np.linalg.norm(full) + 64.0)


def matrix_errors(test):
    vectors, matrices, formats = test
    return [diagonal_error(h, vectors, formats) for h in matrices]


def jacobi_study(count, seed, jobs):
    """Worst diagonalization error by K and kind, as specified, with one sweep fewer and with five sweeps."""
    schedules = [Formats(), Formats(sweeps_above_pairs=Formats().sweeps_above_pairs - 1), Formats(sweeps=5)]
    rng = np.random.default_rng(seed)
    values = iter(SEED_11)
    tests = [(8, "seed 11", [[[next(values) if j >= i else (0, 0) for j in range(8)] for i in range(8)]])]
    for vectors in range(2, VECTORS_MAX + 1):
        for kind in MATRIX_KINDS:
            tests.append((vectors, kind, [random_hermitian(rng, vectors, kind)[0] for _ in range(count)]))
    with multiprocessing.Pool(jobs) as pool:
        errors = pool.map(matrix_errors, [(v, m, f) for v, _, m in tests for f in schedules], chunksize=1)

    print(f"Rayleigh-Ritz step, {count} matrices of each kind and K: largest error as a share of the rounding "
          f"level, and how many are above it")
    print(f"{'K':>2} {'kind':<17}" + "".join(f"{f.schedule():>16}" for f in schedules))
    worst = [0.0] * len(schedules)
    for t, (vectors, kind, _) in enumerate(tests):
        line = f"{vectors:>2} {kind:<17}"
        for n in range(len(schedules)):
            group = errors[t * len(schedules) + n]
            worst[n] = max(worst[n], max(group))
            line += f"{max(group):>10.3f} ({sum(e > 1.0 for e in group):>3})"
        print(line)
    print("largest error: " + ", ".join(f"{w:.3f} with {f.schedule()}" for w, f in zip(worst, schedules)))
    return worst[0] <= 1.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=20261221)
    parser.add_argument("--random", type=int, default=4)
    parser.add_argument("--quick", action="store_true", help="the specified formats only")
    parser.add_argument("--jacobi", type=int, metavar="COUNT",
                        help="only the Rayleigh-Ritz step on COUNT random matrices of each kind and K")
    parser.add_argument("--jobs", type=int, default=2, help="processes for --jacobi")
    args = parser.parse_args()

    if args.jacobi:
        if not jacobi_study(args.jacobi, args.seed, args.jobs):
            print("the specified sweeps leave a matrix above the rounding level")
            sys.exit(1)
        return

    built = cases.build_cases(args.seed, args.random)
    print(f"{len(built)} cases, {sum(d['case']['pixels'] * d['case']['blocks'] for d in built)} pixels; "
          f"a pixel has margin within {cases.POWER_LIMIT_DB / 2} dB and {cases.PHASE_LIMIT / 2} LSB")
    failed = False
    for formats in VARIANTS[:1] if args.quick else VARIANTS:
        print(f"\n{formats.label}")
        print(f"{'case':<26} {'within':>8} {'margin':>8} {'worst dB':>9} {'worst LSB':>10} {'exact':>8} "
              f"{'exact dB':>9} {'ranks':>6} {'sat':>5}")
        lowest = 101.0
        for data in built:
            case = data["case"]
            figures = run_case(data, formats)
            lowest = min(lowest, figures["within"])
            exact = f"{figures['exact']:>7.2f}%" if case["exact"] else f"{'':>8}"
            worst_exact = f"{figures['worst_exact']:>9.3f}" if case["exact"] else f"{'':>9}"
            print(f"ecf_{case['name']:<22} {figures['within']:>7.2f}% {figures['margin']:>7.2f}% "
                  f"{figures['worst_power']:>9.3f} {figures['worst_phase']:>10.2f} {exact} {worst_exact} "
                  f"{figures['rank_misses']:>6} {figures['saturated']:>5}")
            if formats is VARIANTS[0] and (figures["within"] < cases.TARGET_PERCENT or
                                           (case["exact"] and figures["exact"] < cases.TARGET_PERCENT)):
                failed = True
            sys.stdout.flush()
        print(f"lowest share within: {lowest:.2f}%")
    if failed:
        print("the specified formats miss a target")
        sys.exit(1)


if __name__ == "__main__":
    main()
