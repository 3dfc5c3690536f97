#!/usr/bin/env python3
"""Channel-data cases for the delay-and-sum beamformer, with their bit-exact and double-precision outputs."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import das_model as dm  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
SEED = 2029
FULL_SCALE = 32767


def coord_word(value):
    return int(np.round(value * 65536.0)) & 0x0FFFFFFF


def step_word(value):
    word = int(np.round(value * 2.0 ** 28))
    assert -(1 << 31) <= word < (1 << 31), "step out of the s3.28 range"
    return word & 0xFFFFFFFF


def phase_word(cycles):
    return int(np.round((cycles % 1.0) * 2.0 ** 32)) & 0xFFFFFFFF


def hann_window():
    u = np.arange(33) / 32.0
    return np.round(65536.0 * 0.5 * (1.0 + np.cos(np.pi * u))).astype(np.int64)


def tukey_window(ratio=0.5):
    u = np.arange(33) / 32.0
    taper = np.where(u < 1.0 - ratio, 1.0, 0.5 * (1.0 + np.cos(np.pi * (u - 1.0 + ratio) / ratio)))
    return np.round(65536.0 * taper).astype(np.int64)


def rect_window():
    return np.full(33, 65536, dtype=np.int64)


def hamming_window():
    u = np.arange(33) / 32.0
    return np.round(65536.0 * (0.54 + 0.46 * np.cos(np.pi * u))).astype(np.int64)


class Scene:
    """An array, a transmit wave and M lines, all in samples (the distance sound travels in one sample period)."""

    def __init__(self, kind, channels, rho, lines, depth, samples, angle_deg=0.0, start=8.0, snap=False):
        self.kind = kind
        self.snap = snap
        self.channels = channels
        self.rho = rho
        self.lines = lines
        self.depth = depth
        self.samples = samples
        self.angle = np.deg2rad(angle_deg)
        wavelength = 1.0 / rho
        c = np.arange(channels) - (channels - 1) / 2.0
        if kind == "phased":
            self.pitch = 0.5 * wavelength
            self.ex = c * self.pitch
            self.ez = np.zeros(channels)
            self.es = self.ex.copy()
        elif kind == "convex":
            self.pitch = wavelength
            span = np.deg2rad(70.0)
            self.radius = channels * self.pitch / span
            beta = c * self.pitch / self.radius
            self.ex = self.radius * np.sin(beta)
            self.ez = self.radius * np.cos(beta) - self.radius
            self.es = self.radius * beta
        else:
            self.pitch = wavelength
            self.ex = c * self.pitch
            self.ez = np.zeros(channels)
            self.es = self.ex.copy()
        # output depth step of half a sample: one record sample of round trip per output sample
        self.step = 0.5
        self.start = start
        self.line_params = self._lines()
        far = max(self.transmit_time(*self.point_on_line(m, depth - 1))
                  + np.hypot(*(self.point_on_line(m, depth - 1)[:, None] - np.array([self.ex, self.ez]))).max()
                  for m in range(lines))
        assert far + 6.0 < samples, f"record of {samples} samples too short for a read position of {far:.1f}"

    def _lines(self):
        """Origin, direction and arc position (convex arrays only) of each line."""
        m = np.arange(self.lines) - (self.lines - 1) / 2.0
        result = []
        for j in m:
            if self.kind == "phased":
                theta = self.angle + np.deg2rad(0.75) * (j - m[-1])
                origin = np.zeros(2)
                direction = np.array([np.sin(theta), np.cos(theta)])
                result.append((origin, direction, 0.0))
            elif self.kind == "convex":
                theta = self.angle + (j - m[-1]) * 0.5 * self.pitch / self.radius
                if self.snap:
                    # arc position on the half-pitch grid, so that aperture edges can fall exactly on elements
                    grid = 0.5 * self.pitch
                    theta = np.round(self.radius * theta / grid) * grid / self.radius
                origin = np.array([self.radius * np.sin(theta), self.radius * np.cos(theta) - self.radius])
                direction = np.array([np.sin(theta), np.cos(theta)])
                result.append((origin, direction, self.radius * theta))
            else:
                span = 0.25 * self.channels * self.pitch
                x0 = j * 0.5 * self.pitch
                if self.angle != 0.0:
                    x0 -= 0.5 * span
                direction = np.array([np.sin(self.angle), np.cos(self.angle)])
                result.append((np.array([x0, 0.0]), direction, None))
        return result

    def transmit_time(self, px, pz):
        """Arrival time of the transmit wave at a point, samples after record sample 0."""
        if self.kind == "phased":
            return np.hypot(px, pz)
        if self.kind == "convex":
            return np.hypot(px, pz + self.radius) - self.radius
        return px * np.sin(self.angle) + pz * np.cos(self.angle)

    def point_on_line(self, m, k):
        origin, direction, _ = self.line_params[m]
        d = self.start + k * self.step
        return origin + d * direction

    def page(self, window):
        page = dm.Page()
        for c in range(dm.CHANNELS):
            if c < self.channels:
                page.x[c] = coord_word(self.ex[c])
                page.z[c] = coord_word(self.ez[c])
                page.s[c] = coord_word(self.es[c])
            else:
                page.x[c] = coord_word(500.0)
                page.z[c] = coord_word(0.0)
                page.s[c] = coord_word(500.0)
        page.window[:] = window
        return page

    def entries(self, first_line, flat_rule=False):
        """Line table words of lines first_line .. first_line + M - 1; flat_rule sets a = X and r = Z on any line."""
        words = np.zeros((dm.ENTRIES, 12), dtype=np.int64)
        for m, (origin, direction, arc) in enumerate(self.line_params):
            p0 = origin + self.start * direction
            dp = self.step * direction
            t0 = self.transmit_time(p0[0], p0[1])
            ts = self.transmit_time(*(p0 + dp)) - t0
            if self.kind in ("phased", "convex") and not flat_rule:
                a0, a_step = arc, 0.0
                r0, r_step = self.start, self.step
            else:
                a0, a_step = p0[0], dp[0]
                r0, r_step = p0[1], dp[1]
            # reference phase of the on-axis round trip, so the output is near baseband along depth
            psi0 = self.rho * 2.0 * t0
            psis = self.rho * 2.0 * ts
            row = words[first_line + m]
            row[0], row[1], row[2] = coord_word(p0[0]), coord_word(p0[1]), coord_word(t0)
            row[3], row[4], row[5] = phase_word(psi0), coord_word(a0), coord_word(r0)
            row[6], row[7], row[8] = step_word(dp[0]), step_word(dp[1]), step_word(ts)
            row[9], row[10], row[11] = phase_word(psis), step_word(a_step), step_word(r_step)
        return words


def channel_data(scene, points, speckle, rng):
    """Record [C, N_in] complex: pulse echoes synthesized at L times the baseband rate, demodulated and decimated."""
    over = int(max(8, np.ceil(8 * scene.rho) + 8))
    sigma = max(1.0, 0.8 / scene.rho)
    px, pz, amp = [], [], []
    for x, z, a in points:
        px.append(x)
        pz.append(z)
        amp.append(a)
    if speckle:
        count, lo, hi, width = speckle
        xs = rng.uniform(-width, width, count)
        zs = rng.uniform(lo, hi, count)
        for x, z, a in zip(xs, zs, rng.standard_normal(count)):
            px.append(x)
            pz.append(z)
            amp.append(a)
    px, pz, amp = np.array(px), np.array(pz), np.array(amp)
    length = scene.samples * over
    t = np.arange(length) / over
    half = int(np.ceil(5.0 * sigma * over))
    taps = np.arange(-half, half + 1)
    record = np.zeros((scene.channels, scene.samples), dtype=np.complex128)
    # low-pass filter for the demodulated signal: windowed sinc at half the baseband rate
    flen = 16 * over
    n = np.arange(-flen, flen + 1)
    lowpass = np.sinc(n / over) * np.hanning(2 * flen + 3)[1:-1] / over
    lowpass *= 2.0 / lowpass.sum()
    tx = scene.transmit_time(px, pz)
    for c in range(scene.channels):
        rf = np.zeros(length)
        delays = tx + np.hypot(px - scene.ex[c], pz - scene.ez[c])
        centre = np.round(delays * over).astype(np.int64)
        idx = centre[:, None] + taps[None, :]
        ok = (idx >= 0) & (idx < length)
        tt = idx / over - delays[:, None]
        pulse = np.exp(-0.5 * (tt / sigma) ** 2) * np.cos(2 * np.pi * scene.rho * tt) * amp[:, None]
        np.add.at(rf, idx[ok], pulse[ok])
        base = np.concatenate([np.zeros(flen), rf * np.exp(-2j * np.pi * scene.rho * t), np.zeros(flen)])
        # filter only at the decimated instants
        windows = np.lib.stride_tricks.sliding_window_view(base, 2 * flen + 1)[::over]
        record[c] = windows[:scene.samples] @ lowpass[::-1]
    return record


def quantize(record):
    peak = max(np.abs(record.real).max(), np.abs(record.imag).max())
    scale = 0.7 * FULL_SCALE / peak if peak > 0 else 1.0
    return np.round(record.real * scale) + 1j * np.round(record.imag * scale)


def choose_shift(cfg, page, record, first_line):
    probe = dm.Config(cfg.channels, cfg.samples, cfg.lines, cfg.depth, cfg.rho, cfg.alpha, cfg.hmin, 0, cfg.page,
                      cfg.mask)
    double, _ = dm.reference(probe, page, record, first_line)
    peak = max(np.abs(double.real).max(), np.abs(double.imag).max(), 1.0)
    return int(np.clip(np.ceil(np.log2(peak / (0.5 * FULL_SCALE))), 0, 15))


def build(spec, rng):
    """One firing: configuration, page, first line, record and both outputs."""
    scene = Scene(spec["geometry"], spec["channels"], spec["rho"], spec["lines"], spec["depth"], spec["samples"],
                  spec.get("angle", 0.0), spec.get("start", 8.0), spec.get("snap", False))
    first_line = spec.get("first_line", 0)
    page = scene.page(spec.get("window", hann_window()))
    page.line = scene.entries(first_line)
    points = []
    targets = []
    if spec.get("points"):
        for m, k in spec["points"]:
            x, z = scene.point_on_line(m, k)
            points.append((x, z, 1.0))
            targets.append((m, k))
    speckle = None
    if spec.get("speckle"):
        top = scene.point_on_line(0, 0)
        far = scene.point_on_line(scene.lines - 1, scene.depth - 1)
        lo = min(top[1], far[1]) - 4.0
        hi = max(np.hypot(*top), np.hypot(*far)) + 4.0
        width = max(abs(top[0]), abs(far[0])) + 0.5 * scene.channels * scene.pitch
        speckle = (spec["speckle"], max(lo, 1.0), hi, width)
    record = quantize(channel_data(scene, points, speckle, rng))
    mask = spec.get("mask", (1 << 64) - 1)
    cfg = dm.Config(spec["channels"], spec["samples"], spec["lines"], spec["depth"],
                    int(round(spec["rho"] * 2 ** 28)), int(round(spec.get("alpha", 0.5) * 2 ** 14)),
                    int(round(spec.get("hmin", scene.pitch) * 65536)), 0, spec.get("page", 0), mask)
    assert cfg.legal(), spec["name"]
    cfg.shift = choose_shift(cfg, page, record, first_line)
    exact, saturated = dm.beamform(cfg, page, record, first_line)
    double, live = dm.reference(cfg, page, record, first_line)
    return dict(spec=spec, scene=scene, cfg=cfg, page=page, first_line=first_line, record=record, exact=exact,
                saturated=saturated, double=double, live=live, targets=targets)


def envelope_peak(image, k, half):
    """Position (line, depth) of the largest |y| over depths k - half .. k + half of every line."""
    lo, hi = max(0, k - half), min(image.shape[0], k + half + 1)
    window = np.abs(image[lo:hi])
    depth, line = np.unravel_index(np.argmax(window), window.shape)
    return line, lo + depth


def target_misses(case):
    """Point targets whose bit-exact peak is not where the double-precision one is, or that are not imaged."""
    misses = []
    for m, k in case["targets"]:
        level = abs(case["double"][k, m])
        peak_double = tuple(map(int, envelope_peak(case["double"], k, PEAK_HALF)))
        peak_exact = tuple(map(int, envelope_peak(case["exact"], k, PEAK_HALF)))
        if peak_exact != peak_double:
            misses.append(f"target at line {m} depth {k} peaks at {peak_exact} bit-exact, {peak_double} double")
        # imaged: its own focal point within 6 dB of the peak around it
        around = abs(case["double"][peak_double[1], peak_double[0]])
        if level < 0.5 * around:
            misses.append(f"target at line {m} depth {k} not imaged (peak at {peak_double}, own focal point "
                          f"{20 * np.log10(max(level, 1e-9) / around):.1f} dB below it)")
    if case["live"].min() == 0:
        misses.append(f"{int((case['live'] == 0).sum())} focal points with an empty aperture (blanked)")
    return misses


def beats(cfg, record):
    """Input TDATA words in stream order."""
    words = []
    ri = record.real.astype(np.int64) & 0xFFFF
    rq = record.imag.astype(np.int64) & 0xFFFF
    for n in range(cfg.samples):
        for g in range(cfg.channels // 4):
            word = 0
            for j in range(4):
                c = 4 * g + j
                word |= ((int(rq[c, n]) << 16) | int(ri[c, n])) << (32 * j)
            words.append(word)
    return words


PEAK_HALF = 6

CASES = [
    dict(name="linear_c16_m1_rho025_speckle", geometry="linear", channels=16, samples=256, lines=1, depth=96,
         rho=0.25, speckle=300),
    dict(name="linear_c32_m4_rho1_speckle", geometry="linear", channels=32, samples=256, lines=4, depth=64,
         rho=1.0, speckle=300, first_line=100, group=1),
    dict(name="linear_steered_c64_m4_rho2_speckle", geometry="linear", channels=64, samples=256, lines=4, depth=48,
         rho=2.0, angle=15.0, speckle=300, first_line=508),
    dict(name="phased45_c32_m16_rho4_speckle", geometry="phased", channels=32, samples=256, lines=16, depth=32,
         rho=4.0, angle=45.0, speckle=300, page=1, first_line=3),
    dict(name="convex30_c64_m1_rho3_speckle", geometry="convex", channels=64, samples=384, lines=1, depth=128,
         rho=3.0, angle=30.0, speckle=300),
    dict(name="convex30_c16_m16_rho05_speckle", geometry="convex", channels=16, samples=128, lines=16, depth=32,
         rho=0.5, angle=30.0, speckle=200, window=tukey_window()),
    dict(name="phased45_c64_m1_rho1_mask", geometry="phased", channels=64, samples=256, lines=1, depth=128,
         rho=1.0, angle=45.0, speckle=300, mask=0xFFFF_FFFF_F0F0_FFFF, hmin=0.25),
    dict(name="linear_c64_m16_rho4_rect", geometry="linear", channels=64, samples=192, lines=16, depth=32,
         rho=4.0, speckle=300, window=rect_window(), alpha=0.75),
    dict(name="linear_steered_c32_m1_points", geometry="linear", channels=32, samples=384, lines=1, depth=128,
         rho=1.5, angle=15.0, points=[(0, 16), (0, 48), (0, 80), (0, 112)]),
    dict(name="phased45_c32_m4_points", geometry="phased", channels=32, samples=384, lines=4, depth=128,
         rho=2.0, angle=45.0, points=[(3, 16), (3, 48), (3, 80), (3, 112)]),
    dict(name="convex30_c32_m4_points", geometry="convex", channels=32, samples=384, lines=4, depth=128,
         rho=1.0, angle=30.0, points=[(3, 16), (3, 48), (3, 80), (3, 112)]),
    dict(name="convex30_c32_m4_rho1_edge_ties", geometry="convex", channels=32, samples=256, lines=4, depth=112,
         rho=1.0, angle=30.0, speckle=300, window=hamming_window(), snap=True),
]


def edge_misses():
    """Both NumPy models at the aperture edge: one channel at D = H, H - 1 and H + 1 LSB, windows with a nonzero
    last entry, H of 3, 5 and 4 samples."""
    misses = []
    record = np.zeros((4, 64), dtype=np.complex128)
    record[0] = 8000.0
    for hmin in (0x30000, 0x50000, 0x40000):
        for name, window in (("rectangular", rect_window()), ("Hamming", hamming_window())):
            for offset in (-1, 0, 1):
                cfg = dm.Config(4, 64, 1, 16, 0, 0, hmin, 0, mask=0x1)
                page = dm.Page()
                page.s[0] = hmin + offset
                page.window[:] = window
                page.line[0, dm.FIELDS.index("t0")] = 10 << 16
                exact, _ = dm.beamform(cfg, page, record, 0)
                double, _ = dm.reference(cfg, page, record, 0)
                inside = offset < 0
                expected = round(8000 * window[32] / 65536) if inside else 0
                for label, out in (("bit-exact", exact), ("double", double)):
                    if np.any(np.abs(out - expected) > (1.0 if inside else 0.0)):
                        misses.append(f"{label} model at H {hmin:#x}, D = H {offset:+d}, {name} window: "
                                      f"{out[0, 0]:.1f}, expected {expected}")
    return misses


def write_case(path, case):
    cfg, page = case["cfg"], case["page"]
    spec = case["spec"]
    group = spec.get("group", 0)
    tdata, tuser, tlast = dm.stream(case["exact"], group)
    double = case["double"].reshape(-1)
    lines = ["das_case 1", "generated das-cases", f"name {spec['name']}",
             f"config {cfg.channels} {cfg.samples} {cfg.lines} {cfg.depth} {cfg.rho:08x} {cfg.alpha:04x} "
             f"{cfg.hmin:07x} {cfg.shift} {cfg.page} {cfg.mask & 0xFFFFFFFF:08x} {cfg.mask >> 32:08x}",
             f"firing {case['first_line']} {group}"]
    for c in range(dm.CHANNELS):
        lines.append(f"position {c} {page.x[c]:07x} {page.z[c]:07x} {page.s[c]:07x}")
    for i in range(33):
        lines.append(f"window {i} {page.window[i]:05x}")
    for e in range(case["first_line"], case["first_line"] + cfg.lines):
        lines.append(f"line {e} " + " ".join(f"{int(w):08x}" for w in page.line[e]))
    words = beats(cfg, case["record"])
    lines.append(f"beats {len(words)}")
    lines.extend(f"{w:032x}" for w in words)
    lines.append(f"outputs {len(tdata)}")
    for d, u, l, y in zip(tdata, tuser, tlast, double):
        lines.append(f"{int(d):08x} {int(u)} {int(l)} {y.real:.6e} {y.imag:.6e}")
    lines.append(f"points {len(case['targets'])}")
    for m, k in case["targets"]:
        lines.append(f"point {m} {k} {PEAK_HALF}")
    lines.append("end")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    rng = np.random.default_rng(SEED)
    os.makedirs(CASE_DIR, exist_ok=True)
    failures = 0
    for text in edge_misses():
        print(f"  MISS aperture edge: {text}")
        failures += 1
    names = []
    for spec in CASES:
        case = build(spec, rng)
        names.append(f"das_{spec['name']}.dat")
        write_case(os.path.join(CASE_DIR, names[-1]), case)
        err = dm.error_db(case["exact"], case["double"])
        blank = int((case["live"] == 0).sum())
        sat = int(case["saturated"].sum())
        text = (f"{spec['name']:38s} C {case['cfg'].channels:2d} M {case['cfg'].lines:2d} "
                f"rho {spec['rho']:4.2f} shift {case['cfg'].shift:2d} error {err:7.1f} dB "
                f"blank {blank} saturated {sat}")
        print(text)
        if err > -60.0 or sat:
            print(f"  MISS {spec['name']}: error {err:.1f} dB, saturated {sat}")
            failures += 1
        for text in target_misses(case):
            print(f"  MISS {spec['name']}: {text}")
            failures += 1
    with open(os.path.join(CASE_DIR, "das_cases.list"), "w") as f:
        f.write(f"generated das-cases\n{len(names)}\n" + "".join(f"{name}\n" for name in names))
    print(f"{len(CASES)} cases written, {failures} misses")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
