"""Bit-exact and double-precision delay-and-sum beamformer of the interface chapter's Arithmetic section."""

import numpy as np

CORDIC_ANGLES = np.array([2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215, 2608,
                          1304, 652, 326, 163, 81, 41, 20], dtype=np.int64)
GAIN_CORRECTION = 159188
CHANNELS = 64
ENTRIES = 512
FIELDS = ("x0", "z0", "t0", "psi0", "a0", "r0", "sx", "sz", "ts", "psis", "as", "rs")


def signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= (1 << (bits - 1)), value - (1 << bits), value)


class Config:
    """Register values of one firing."""

    def __init__(self, channels, samples, lines, depth, rho, alpha, hmin, shift, page=0, mask=(1 << 64) - 1):
        self.channels = channels
        self.samples = samples
        self.lines = lines
        self.depth = depth
        self.rho = rho
        self.alpha = alpha
        self.hmin = hmin
        self.shift = shift
        self.page = page
        self.mask = mask

    def legal(self):
        return (4 <= self.channels <= 64 and self.channels % 4 == 0 and 64 <= self.samples <= 2048
                and 1 <= self.lines <= 16 and 16 <= self.depth <= 2048 and self.rho <= 0x40000000
                and self.hmin >= 0x1000)

    def effective_mask(self):
        bits = np.array([(self.mask >> c) & 1 for c in range(CHANNELS)], dtype=bool)
        bits[self.channels:] = False
        return bits


class Page:
    """Positions (28-bit words), window (17-bit words) and line table words (entry, field)."""

    def __init__(self):
        self.x = np.zeros(CHANNELS, dtype=np.int64)
        self.z = np.zeros(CHANNELS, dtype=np.int64)
        self.s = np.zeros(CHANNELS, dtype=np.int64)
        self.window = np.zeros(33, dtype=np.int64)
        self.line = np.zeros((ENTRIES, 12), dtype=np.int64)


# bit-exact pieces

def stepped(base, step, k):
    acc = signed(base, 28) * 4096 + np.asarray(k, dtype=np.int64) * signed(step, 32)
    return signed((acc + 2048) >> 12, 28)


def reciprocal(r, alpha, hmin):
    h = (np.int64(alpha) * r) >> 14
    h = np.minimum(np.maximum(h, hmin), (1 << 27) - 1)
    lead = np.floor(np.log2(h.astype(np.float64))).astype(np.int64)
    # log2 of an integer near a power of two can round up
    lead = np.where((np.int64(1) << lead) > h, lead - 1, lead)
    lead = np.where((np.int64(1) << (lead + 1)) <= h, lead + 1, lead)
    normal = h << (26 - lead)
    return h, (np.int64(1) << 46) // normal, lead


def nearest_root(q):
    q = np.asarray(q, dtype=np.int64)
    r = np.floor(np.sqrt(q.astype(np.float64))).astype(np.int64)
    for _ in range(4):
        r = np.where(r * r > q, r - 1, r)
        r = np.where((r + 1) * (r + 1) <= q, r + 1, r)
    return np.where(q - r * r > r, r + 1, r)


def delay(x, z, t, xc, zc):
    dx = x - xc
    dz = z - zc
    return t + nearest_root(dx * dx + dz * dz)


def interpolate(first, second, frac):
    return (first * 65536 + (second - first) * frac + 512) >> 10


def phase(tau, rho, psi20):
    return (((tau * np.int64(rho)) >> 24) - psi20) & ((1 << 20) - 1)


def cordic(vi, vq, phi):
    quadrant = phi >> 18
    x = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [vi, -vq, -vi], vq) * 4
    y = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [vq, vi, -vq], -vi) * 4
    angle = (phi & ((1 << 18) - 1)) * 16
    for i, step in enumerate(CORDIC_ANGLES):
        up = angle >= 0
        dx = y >> i
        dy = x >> i
        x, y = np.where(up, x - dx, x + dx), np.where(up, y + dy, y - dy)
        angle = np.where(up, angle - step, angle + step)
    return x, y


def apodization(sc, a, h, gm, lead, window):
    distance = np.abs(sc - a)
    u = (distance * gm) >> (lead + 4)
    # D against H decides, because Gm is rounded down and D = H can give U = 2^16 - 1
    inside = distance < h
    index = np.where(inside, u >> 11, 0)
    frac = u & 2047
    lower = window[index]
    upper = window[index + 1]
    return inside, lower + (((upper - lower) * frac) >> 11), u


def focal_points(cfg, page, first_line):
    """Stepped values of every (depth, line), each an array [N_out, M]."""
    k = np.arange(cfg.depth, dtype=np.int64)[:, None]
    entries = page.line[first_line:first_line + cfg.lines]
    f = {name: entries[:, i][None, :] for i, name in enumerate(FIELDS)}
    point = {
        "x": stepped(f["x0"], f["sx"], k),
        "z": stepped(f["z0"], f["sz"], k),
        "t": stepped(f["t0"], f["ts"], k),
        "a": stepped(f["a0"], f["as"], k),
        "r": stepped(f["r0"], f["rs"], k),
        "psi20": ((f["psi0"] + k * f["psis"]) & 0xFFFFFFFF) >> 12,
    }
    point["h"], point["gm"], point["lead"] = reciprocal(point["r"], cfg.alpha, cfg.hmin)
    return point


def channels(cfg, page, record, first_line):
    """Every channel's intermediates, arrays [N_out, M, 64]; record is [64, N_in] complex int16 parts."""
    p = {key: value[:, :, None] for key, value in focal_points(cfg, page, first_line).items()}
    xc = signed(page.x, 28)[None, None, :]
    zc = signed(page.z, 28)[None, None, :]
    sc = signed(page.s, 28)[None, None, :]
    tau = delay(p["x"], p["z"], p["t"], xc, zc)
    base = tau >> 16
    frac = tau & 0xFFFF
    in_record = (tau >= 0) & (base <= cfg.samples - 2)
    in_aperture, w, u = apodization(sc, p["a"], p["h"], p["gm"], p["lead"], page.window)
    enabled = np.broadcast_to(cfg.effective_mask()[None, None, :], tau.shape)
    live = in_record & in_aperture & enabled
    n0 = np.where(live, base, 0)
    chan = np.broadcast_to(np.arange(CHANNELS)[None, None, :], tau.shape)
    ri = record.real.astype(np.int64)
    rq = record.imag.astype(np.int64)
    vi = interpolate(ri[chan, n0], ri[chan, n0 + 1], frac)
    vq = interpolate(rq[chan, n0], rq[chan, n0 + 1], frac)
    phi = phase(tau, cfg.rho, p["psi20"])
    x18, y18 = cordic(vi, vq, phi)
    oi = np.where(live, (x18 * w + 32768) >> 16, 0)
    oq = np.where(live, (y18 * w + 32768) >> 16, 0)
    return dict(tau=tau, in_record=in_record, in_aperture=in_aperture, enabled=enabled, live=live, u=u, w=w,
                phi=phi, vi=vi, vq=vq, x18=x18, y18=y18, oi=oi, oq=oq)


def output_scale(total, shift):
    value = (total * GAIN_CORRECTION + (np.int64(1) << (25 + shift))) >> (26 + shift)
    return np.clip(value, -32768, 32767), (value > 32767) | (value < -32768)


def beamform(cfg, page, record, first_line):
    """Bit-exact output [N_out, M] complex and the saturation flags [N_out, M]."""
    padded = np.zeros((CHANNELS, cfg.samples), dtype=np.complex128)
    padded[:record.shape[0]] = record
    ch = channels(cfg, page, padded, first_line)
    out_i, sat_i = output_scale(ch["oi"].sum(axis=2), cfg.shift)
    out_q, sat_q = output_scale(ch["oq"].sum(axis=2), cfg.shift)
    return out_i + 1j * out_q, sat_i | sat_q


def stream(out, group):
    """Output beats in port order: (tdata, tuser, tlast) for depth-major, line-minor samples."""
    depth, lines = out.shape
    i = out.real.astype(np.int64).reshape(-1) & 0xFFFF
    q = out.imag.astype(np.int64).reshape(-1) & 0xFFFF
    tdata = (q << 16) | i
    tuser = np.zeros(depth * lines, dtype=np.int64)
    tuser[0] = 1 | (group << 1)
    tlast = np.zeros(depth * lines, dtype=np.int64)
    tlast[-1] = 1
    return tdata, tuser, tlast


# double precision, the same algorithm without rounding

def reference(cfg, page, record, first_line):
    """Double-precision output [N_out, M] in output LSBs, and the count of live channels [N_out, M]."""
    k = np.arange(cfg.depth, dtype=np.float64)[:, None, None]
    entries = page.line[first_line:first_line + cfg.lines]

    def field(name, frac, width=28):
        return signed(entries[:, FIELDS.index(name)], width).astype(np.float64)[None, :, None] / 2.0 ** frac

    x = field("x0", 16) + k * field("sx", 28, 32)
    z = field("z0", 16) + k * field("sz", 28, 32)
    t = field("t0", 16) + k * field("ts", 28, 32)
    a = field("a0", 16) + k * field("as", 28, 32)
    r = field("r0", 16) + k * field("rs", 28, 32)
    psi0 = (entries[:, 3].astype(np.float64) / 2.0 ** 32)[None, :, None]
    psis = (entries[:, 9].astype(np.float64) / 2.0 ** 32)[None, :, None]
    psi = np.mod(psi0 + k * psis, 1.0)
    rho = cfg.rho / 2.0 ** 28
    h = np.maximum(cfg.alpha / 2.0 ** 14 * r, cfg.hmin / 2.0 ** 16)
    xc = signed(page.x, 28).astype(np.float64)[None, None, :] / 65536.0
    zc = signed(page.z, 28).astype(np.float64)[None, None, :] / 65536.0
    sc = signed(page.s, 28).astype(np.float64)[None, None, :] / 65536.0
    tau = t + np.sqrt((x - xc) ** 2 + (z - zc) ** 2)
    n0 = np.floor(tau)
    in_record = (tau >= 0) & (n0 + 1 <= cfg.samples - 1)
    distance = np.abs(sc - a)
    u = distance / h
    in_aperture = distance < h
    table = page.window.astype(np.float64) / 65536.0
    pos = np.clip(u, 0.0, 1.0) * 32.0
    index = np.minimum(np.floor(pos).astype(np.int64), 31)
    w = table[index] + (table[index + 1] - table[index]) * (pos - index)
    live = in_record & in_aperture & cfg.effective_mask()[None, None, :]
    n = np.where(live, n0, 0).astype(np.int64)
    frac = tau - n0
    padded = np.zeros((CHANNELS, cfg.samples), dtype=np.complex128)
    padded[:record.shape[0]] = record
    chan = np.broadcast_to(np.arange(CHANNELS)[None, None, :], n.shape)
    value = padded[chan, n] + (padded[chan, n + 1] - padded[chan, n]) * frac
    term = np.where(live, w * value * np.exp(2j * np.pi * (rho * tau - psi)), 0.0)
    return term.sum(axis=2) / 2.0 ** cfg.shift, live.sum(axis=2)


def reference_delay(cfg, page, first_line, stepped_exactly=True):
    """Double-precision read position [N_out, M, 64] in samples, from exact or from rounded stepped values."""
    entries = page.line[first_line:first_line + cfg.lines]
    if stepped_exactly:
        k = np.arange(cfg.depth, dtype=np.float64)[:, None, None]

        def value(base, step):
            b = signed(entries[:, FIELDS.index(base)], 28).astype(np.float64)[None, :, None] / 65536.0
            d = signed(entries[:, FIELDS.index(step)], 32).astype(np.float64)[None, :, None] / 2.0 ** 28
            return b + k * d
        x, z, t = value("x0", "sx"), value("z0", "sz"), value("t0", "ts")
    else:
        p = focal_points(cfg, page, first_line)
        x, z, t = (p[name][:, :, None].astype(np.float64) / 65536.0 for name in ("x", "z", "t"))
    xc = signed(page.x, 28).astype(np.float64)[None, None, :] / 65536.0
    zc = signed(page.z, 28).astype(np.float64)[None, None, :] / 65536.0
    return t + np.sqrt((x - xc) ** 2 + (z - zc) ** 2)


def error_db(exact, double):
    power = np.sum(np.abs(double) ** 2)
    error = np.sum(np.abs(exact - double) ** 2)
    if power == 0:
        return -np.inf if error == 0 else np.inf
    if error == 0:
        return -np.inf
    return 10.0 * np.log10(error / power)
