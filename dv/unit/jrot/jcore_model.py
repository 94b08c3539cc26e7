"""Model of the sweep core: the circle-method ordering, the lane arithmetic and the fused Gram sums.

The lane arithmetic follows the specification's arithmetic rules (every real product and sum
rounded to the wide format, nearest even, flushed below 2^-126). It runs on numpy float32, whose
operations round the same way, and refuses any result that lands in float32's denormal range,
where the two would part. The Gram sums follow the fused dot product of the microarchitecture:
exact products, aligned by truncation to the largest product of each group of 16 elements,
summed exactly, the groups combined by an arithmetic shift, and one rounding at the end.
"""

import math

import numpy as np

F32 = np.float32
TINY = 2.0**-126
SLICE = 32
LANES = 16
WIDE_SAT = 0x7F80_0000
PROD_W = 48
UNIT = 2.0**-24


class ModelRange(Exception):
    """A result fell where float32 and the wide format round differently."""


# wide values as float32 arrays

def canon(x):
    x = np.asarray(x, dtype=F32)
    small = (x != 0) & (np.abs(x) < F32(TINY))
    if np.any(small):
        raise ModelRange("denormal result in the lane model")
    return np.where(x == 0, F32(0), x).astype(F32)


def fmul(a, b):
    with np.errstate(over="raise", under="ignore"):
        return canon(np.asarray(a, dtype=F32) * np.asarray(b, dtype=F32))


def fadd(a, b):
    with np.errstate(over="raise"):
        return canon(np.asarray(a, dtype=F32) + np.asarray(b, dtype=F32))


def to_bits(x):
    return np.asarray(x, dtype=F32).view(np.uint32).astype(np.uint64)


def from_bits(bits):
    bits = np.asarray(bits, dtype=np.uint64).astype(np.uint32)
    exp = (bits >> 23) & 0xFF
    bits = np.where(exp == 0, np.uint32(0), bits)
    return bits.view(F32)


def wide_of(x):
    """Nearest wide value of a Python float, as bits."""
    bits = int(np.array([x], dtype=np.float64).astype(F32).view(np.uint32)[0])
    exp = (bits >> 23) & 0xFF
    if exp == 0:
        return 0
    if exp == 255:
        return (bits & 0x8000_0000) | WIDE_SAT
    return bits


def float_of(bits):
    exp = (bits >> 23) & 0xFF
    if exp == 0:
        return 0.0
    if exp == 255:
        return math.copysign(math.inf, -1.0 if bits >> 31 else 1.0)
    return float(np.array([bits], dtype=np.uint32).view(F32)[0])


# one rotation lane, on vectors of elements

def lane(p, q, cp, cq, s):
    """(c_p p - conj(s) q, s p + c_q q) with each product and sum rounded."""
    pr, pi = p
    qr, qi = q
    sr, si = s
    a_re = fmul(cp, pr)
    a_im = fmul(cp, pi)
    b_re = fadd(fmul(qr, sr), fmul(qi, si))
    b_im = fadd(fmul(qr, -si), fmul(qi, sr))
    p_re = fadd(a_re, -b_re)
    p_im = fadd(a_im, -b_im)
    c_re = fadd(fmul(pr, sr), -fmul(pi, si))
    c_im = fadd(fmul(pr, si), fmul(pi, sr))
    q_re = fadd(c_re, fmul(cq, qr))
    q_im = fadd(c_im, fmul(cq, qi))
    return (p_re, p_im), (q_re, q_im)


def identity(p):
    zero = F32(0)
    out, _ = lane(p, p, F32(1), F32(1), (zero, zero))
    return out


# fused Gram sums

def _fields(bits):
    return bits >> 31, (bits >> 23) & 0xFF, (bits & 0x7F_FFFF) | 0x80_0000


def dot_group(a_bits, b_bits, neg):
    """One group: (largest product exponent, exact sum of the truncated aligned products)."""
    terms = []
    for a, b, n in zip(a_bits, b_bits, neg):
        sa, ea, ma = _fields(int(a))
        sb, eb, mb = _fields(int(b))
        if ea == 0 or eb == 0:
            terms.append((0, 0, 0))
        else:
            terms.append((ea + eb, ma * mb, sa ^ sb ^ n))
    emax = max(t[0] for t in terms)
    total = 0
    for exp, mant, sign in terms:
        shift = emax - exp
        mag = mant >> shift if shift < PROD_W else 0
        total += -mag if sign else mag
    return emax, total


def combine(a, b):
    ea, sa = a
    eb, sb = b
    ea = 0 if sa == 0 else ea
    eb = 0 if sb == 0 else eb
    if ea >= eb:
        return ea, sa + (sb >> (ea - eb))
    return eb, sb + (sa >> (eb - ea))


def round_sum(exp, total):
    """The wide value of total 2^(exp - 300), rounded once to nearest even."""
    if total == 0:
        return 0
    sign = 1 if total < 0 else 0
    mag = -total if sign else total
    lead = mag.bit_length() - 1
    biased = lead + exp - 173
    if lead > 23:
        shift = lead - 23
        mant = mag >> shift
        rest = mag & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and mant & 1):
            mant += 1
        if mant == 1 << 24:
            mant >>= 1
            biased += 1
    else:
        mant = mag << (23 - lead)
    if biased < 1:
        return 0
    if biased > 254:
        return (sign << 31) | WIDE_SAT
    return (sign << 31) | (biased << 23) | (mant & 0x7F_FFFF)


def gram(x, y, m):
    """alpha, beta and gamma of two columns, as wide bits; elements at or above m are masked."""
    slices = 1 if m <= SLICE else 2
    xr, xi = (to_bits(v) for v in x)
    yr, yi = (to_bits(v) for v in y)
    keep = np.arange(len(xr)) < m
    xr, xi, yr, yi = (np.where(keep, v, 0) for v in (xr, xi, yr, yi))
    quants = []
    for kind in range(4):
        groups = []
        for slice_index in range(slices):
            halves = []
            for half in range(2):
                sel = slice(SLICE * slice_index + LANES * half, SLICE * slice_index + LANES * (half + 1))
                if kind == 0:
                    a = list(xr[sel]) + list(xi[sel])
                    b = a
                    neg = [0] * 32
                elif kind == 1:
                    a = list(yr[sel]) + list(yi[sel])
                    b = a
                    neg = [0] * 32
                elif kind == 2:
                    a = list(xr[sel]) + list(xi[sel])
                    b = list(yr[sel]) + list(yi[sel])
                    neg = [0] * 32
                else:
                    a = list(xr[sel]) + list(xi[sel])
                    b = list(yi[sel]) + list(yr[sel])
                    neg = [0] * 16 + [1] * 16
                halves.append(dot_group(a, b, neg))
            groups.append(combine(halves[0], halves[1]))
        total = groups[0] if slices == 1 else combine(groups[0], groups[1])
        quants.append(round_sum(*total))
    alpha, beta, g_re, g_im = quants
    return alpha, beta, (g_im << 32) | g_re


def max_part(x, m):
    xr, xi = (to_bits(v) for v in x)
    keep = np.arange(len(xr)) < m
    parts = np.concatenate([np.where(keep, xr, 0), np.where(keep, xi, 0)]) & 0x7FFF_FFFF
    return int(parts.max())


# the specification's rotation rule, as the testbench's stand-in for the rotation unit

def rotation(alpha_bits, beta_bits, gamma_bits, tau, pad):
    """(apply, c bits, s bits, ratio bits) from float64 arithmetic rounded to wide."""
    alpha = float_of(alpha_bits)
    beta = float_of(beta_bits)
    gamma = complex(float_of(gamma_bits & 0xFFFF_FFFF), float_of(gamma_bits >> 32))
    if pad:
        return 0, wide_of(1.0), 0, 0
    ratio = abs(gamma) / math.sqrt(alpha * beta) if alpha > 0 and beta > 0 else 0.0
    apply = abs(gamma) ** 2 > tau * tau * alpha * beta
    if not apply:
        return 0, wide_of(1.0), 0, wide_of(ratio)
    d = beta - alpha
    h = math.hypot(d, 2 * abs(gamma))
    q = 1.0 / math.sqrt(2 * h * (h + abs(d)))
    c = (h + abs(d)) * q
    s = (1.0 if d >= 0 else -1.0) * 2 * q * gamma
    if 4 * abs(gamma) ** 2 < UNIT * d * d:
        c = 1.0
    s_bits = (wide_of(s.imag) << 32) | wide_of(s.real)
    return 1, wide_of(c), s_bits, wide_of(ratio)


# ordering

def initial_arrangement(m):
    pairs = (m + 1) // 2
    return [2 * i for i in range(pairs)], [2 * i + 1 for i in range(pairs)]


def move(top, bottom):
    pairs = len(top)
    if pairs == 1:
        return list(top), list(bottom)
    new_top = [top[0], bottom[0]] + top[1:pairs - 1]
    new_bottom = bottom[1:] + [top[pairs - 1]]
    return new_top, new_bottom


class CoreModel:
    """Column store and pass sequence of one job, driven by the rotations the testbench returns."""

    def __init__(self, columns, m, sweeps, tau):
        self.m = m
        self.pairs = (m + 1) // 2
        self.steps = 2 * self.pairs - 1
        self.sweeps = sweeps
        self.tau = tau
        self.cols = []
        for col in range(64):
            re = np.zeros(64, dtype=F32)
            im = np.zeros(64, dtype=F32)
            if col < len(columns):
                re[:len(columns[col][0])] = columns[col][0]
                im[:len(columns[col][1])] = columns[col][1]
            self.cols.append((re, im))
        self.arrangement = initial_arrangement(m)
        self.pass_index = 0
        self.sweep_counts = []
        self.sweep_ratios = []
        self.stopped = False

    def masked(self, col):
        keep = np.arange(len(self.cols[col][0])) < self.m
        re, im = self.cols[col]
        return (np.where(keep, re, F32(0)).astype(F32), np.where(keep, im, F32(0)).astype(F32))

    def pad_pair(self, p, q):
        return self.m % 2 == 1 and (p == self.m or q == self.m)

    def first_requests(self):
        top, bottom = self.arrangement
        out = []
        for i, (p, q) in enumerate(zip(top, bottom)):
            x = identity(self.masked(p))
            y = identity(self.masked(q))
            out.append((i, int(self.pad_pair(p, q)), *gram(x, y, self.m)))
        return out

    def sweep_pass(self, rotations):
        """Rotate the pairs of the present step, move, and return the next step's requests."""
        top, bottom = self.arrangement
        for i, (p, q) in enumerate(zip(top, bottom)):
            _, c_bits, s_bits, _ = rotations[i]
            c = from_bits([c_bits])[0]
            s = (from_bits([s_bits & 0xFFFF_FFFF])[0], from_bits([s_bits >> 32])[0])
            new_p, new_q = lane(self.masked(p), self.masked(q), c, c, s)
            self.cols[p] = new_p
            self.cols[q] = new_q
        self.arrangement = move(top, bottom)
        top, bottom = self.arrangement
        out = []
        for i, (p, q) in enumerate(zip(top, bottom)):
            out.append((i, int(self.pad_pair(p, q)), *gram(self.masked(p), self.masked(q), self.m)))
        return out

    def norm_requests(self):
        out = []
        for col in range(self.m):
            x = identity(self.masked(col))
            alpha, _, _ = gram(x, x, self.m)
            out.append((col, alpha, max_part(x, self.m)))
        return out

    def scaled(self, col, inv_bits):
        inv = from_bits([inv_bits])[0]
        zero = F32(0)
        x = self.masked(col)
        out, _ = lane(x, x, inv, inv, (zero, zero))
        return out
