import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import struct
from dataclasses import dataclass, field

import numpy as np
import scipy.linalg

import bf
import ust_fp as fp

M_MAX = 64
LANES = 16
AXI_BYTES = 32
QUEUE_DEPTH = 16
COMP_DEPTH = 16
SWEEPS_MAX = 15
BUILD_ID = 0x4A

ID_VALUE = 0x55534A45
BUILD_VALUE = 0x10201040
BUILD2_VALUE = 0x00004A10

TAU_DEFAULT = 0x37800000
SWEEPS_DEFAULT = 8
C_ONE_LIMIT = 2.0**-24
FLUSH = 2.0**-126

# status codes and bits
ST_OK = 0
ST_REJECTED = 1
ST_DESC_ERROR = 2
ST_READ_ERROR = 3
ST_WRITE_ERROR = 4
BIT_CONVERGED = 1 << 16
BIT_NOT_CONVERGED = 1 << 17
BIT_NOT_PSD = 1 << 18
BIT_RANK_DEFICIENT = 1 << 19

# reject reasons
RJ_M = 1
RJ_BMAX = 2
RJ_SWEEPS = 3
RJ_FRAC = 4
RJ_TAU = 5
RJ_R_ADDR = 6
RJ_VEC_ADDR = 7
RJ_VAL_ADDR = 8
RJ_REC_ADDR = 9

DESC_BYTES = 64
RECORD_BYTES = 64


def status_word(code, reason=0, bits=0):
    return (code & 0xF) | ((reason & 0xFF) << 8) | bits


def r_read_bytes(m):
    return 64 + AXI_BYTES * -(-4 * m * m // AXI_BYTES)


def padded(m):
    return m + (m & 1)


# descriptor

@dataclass
class Desc:

    m: int
    b_max: int
    sweeps: int
    tag: int = 0
    frac: int = 0
    tau: int = 0
    r_addr: int = 0
    vec_addr: int = 0
    val_addr: int = 0
    rec_addr: int = 0
    extra: dict = field(default_factory=dict)

    def words(self):
        words = [0] * 16
        words[0] = (self.m & 0x7F) | ((self.b_max & 0x7F) << 8) | ((self.sweeps & 0xF) << 16)
        words[1] = self.tag & 0xFFFF
        words[2] = self.frac & 0xFFFFFFFF
        words[3] = self.tau & 0xFFFFFFFF
        words[4] = self.r_addr & 0xFFFFFFFF
        words[5] = self.vec_addr & 0xFFFFFFFF
        words[6] = self.val_addr & 0xFFFFFFFF
        words[7] = self.rec_addr & 0xFFFFFFFF
        for idx, value in self.extra.items():
            words[idx] = value & 0xFFFFFFFF
        return words

    def image(self):
        return struct.pack("<16I", *self.words())

    @classmethod
    def from_image(cls, data):
        words = struct.unpack("<16I", bytes(data[:DESC_BYTES]))
        return cls(m=words[0] & 0x7F, b_max=(words[0] >> 8) & 0x7F, sweeps=(words[0] >> 16) & 0xF,
                   tag=words[1] & 0xFFFF, frac=words[2], tau=words[3], r_addr=words[4],
                   vec_addr=words[5], val_addr=words[6], rec_addr=words[7])


def frac_valid(bits):
    sign, expo, _ = fp.fields(bits)
    if expo == 0:
        return True
    return sign == 0 and 1 <= expo <= 254 and bits <= 0x3F800000


def tau_valid(bits):
    sign, expo, _ = fp.fields(bits)
    return expo == 0 or (sign == 0 and expo <= 254)


def reject_reason(desc):
    rules = [
        (RJ_M, 2 <= desc.m <= M_MAX),
        (RJ_BMAX, 1 <= desc.b_max <= desc.m),
        (RJ_SWEEPS, 1 <= desc.sweeps <= SWEEPS_MAX),
        (RJ_FRAC, frac_valid(desc.frac)),
        (RJ_TAU, tau_valid(desc.tau)),
        (RJ_R_ADDR, desc.r_addr % 64 == 0),
        (RJ_VEC_ADDR, desc.vec_addr % 64 == 0),
        (RJ_VAL_ADDR, desc.val_addr % 64 == 0),
        (RJ_REC_ADDR, desc.rec_addr % 64 == 0),
    ]
    for reason, holds in rules:
        if not holds:
            return reason
    return 0


# covariance images

def r_image(exponents, mantissas):
    """Memory image of R from row exponents (signed) and complex integer mantissas (M x M)."""
    m = len(exponents)
    head = bytearray(64)
    for r, e in enumerate(exponents):
        head[r] = e & 0xFF
    body = bytearray()
    for r in range(m):
        for c in range(m):
            body += struct.pack("<I", bf.element_word(int(mantissas[r, c].real), int(mantissas[r, c].imag)))
    return bytes(head) + bytes(body)


def quantize_hermitian(matrix):
    """Row exponents and mantissas of a Hermitian matrix such that the stored R is exactly Hermitian.

    Every element sits on the grid of the coarser of its two rows, which both rows can hold, because
    a row's exponent already covers its largest element."""
    matrix = np.asarray(matrix, dtype=np.complex128)
    m = matrix.shape[0]
    matrix = (matrix + matrix.conj().T) / 2
    exps = np.array([bf.bf_exponent(matrix[r]) for r in range(m)], dtype=np.int64)
    grid = np.maximum.outer(exps, exps)
    scale = 2.0 ** (grid - 15)
    re = np.clip(np.rint(matrix.real / scale), -32768, 32767)
    im = np.clip(np.rint(matrix.imag / scale), -32768, 32767)
    im[np.diag_indices(m)] = 0
    # carried to the row's own exponent, exact because the grid is coarser or equal
    shift = 2.0 ** (grid - exps[:, None])
    mant = re * shift + 1j * im * shift
    assert np.all(np.abs(mant.real) <= 32767) and np.all(np.abs(mant.imag) <= 32767)
    return [int(e) for e in exps], mant


def quantize_rows(matrix):
    """Row exponents and mantissas with every row quantized on its own, as a plain encoder would."""
    matrix = np.asarray(matrix, dtype=np.complex128)
    exps = [bf.bf_exponent(row) for row in matrix]
    mant = np.zeros(matrix.shape, dtype=np.complex128)
    for r, e in enumerate(exps):
        re, im = bf.bf_quantize(matrix[r], e)
        mant[r] = re + 1j * im
    return exps, mant


# load

def load(image, m):
    """Working matrix A (M x M', exact), e_max and NOT_PSD from an R image."""
    exps = np.array([bf.signed_byte(b) for b in image[:m]], dtype=np.int64)
    words = np.frombuffer(bytes(image[64:64 + 4 * m * m]), dtype="<u4").astype(np.int64).reshape(m, m)
    re = words & 0xFFFF
    im = (words >> 16) & 0xFFFF
    re = np.where(re & 0x8000, re - 0x10000, re).astype(np.float64)
    im = np.where(im & 0x8000, im - 0x10000, im).astype(np.float64)
    e_max = int(exps.max())
    not_psd = bool(np.any(np.diag(re) < 0))
    scale = 2.0 ** (exps - e_max - 15).astype(np.float64)
    # row j of R, conjugated, is column j of A
    col_re = (re * scale[:, None]).T
    col_im = (-im * scale[:, None]).T
    col_re = np.where(np.abs(col_re) < FLUSH, 0.0, col_re)
    col_im = np.where(np.abs(col_im) < FLUSH, 0.0, col_im)
    col_im[np.diag_indices(m)] = 0.0
    a = np.zeros((m, padded(m)), dtype=np.complex128)
    a[:, :m] = col_re + 1j * col_im
    return a, e_max, not_psd


# ordering

def arrangement_moves(top, bottom):
    count = len(top)
    if count < 2:
        return list(top), list(bottom)
    new_top = [top[0], bottom[0]] + top[1:count - 1]
    new_bottom = bottom[1:] + [top[count - 1]]
    return new_top, new_bottom


def sweep_steps(m_padded, start=None):
    """Pair lists of the M' - 1 steps of one sweep, and the arrangement after it."""
    count = m_padded // 2
    top, bottom = start or ([2 * i for i in range(count)], [2 * i + 1 for i in range(count)])
    steps = []
    for _ in range(m_padded - 1):
        steps.append(list(zip(top, bottom)))
        top, bottom = arrangement_moves(top, bottom)
    return steps, (top, bottom)


# rounding

def wide(x):
    return bf.round_sig(x, 24)


def cwide(z):
    return bf.round_cplx(z, 24)


def extended(x):
    """24 significant bits, nearest even, with no flush or saturation."""
    mant, expo = np.frexp(np.asarray(x, dtype=np.float64))
    return np.ldexp(np.rint(mant * 2.0**24) / 2.0**24, expo)


class Arith:
    """float64, or the wide format's rounding at each step where the engine rounds."""

    def __init__(self, rounded):
        self.rounded = rounded

    def r(self, x):
        return wide(x) if self.rounded else x

    def c(self, z):
        return cwide(z) if self.rounded else z

    def cmul(self, a, b):
        if not self.rounded:
            return a * b
        real = wide(wide(a.real * b.real) - wide(a.imag * b.imag))
        imag = wide(wide(a.real * b.imag) + wide(a.imag * b.real))
        return real + 1j * imag

    def rmul(self, c, a):
        if not self.rounded:
            return c * a
        return wide(c * a.real) + 1j * wide(c * a.imag)

    def add(self, a, b):
        return self.c(a + b)


def test_values(alpha, beta, gamma, tau, rounded):
    """g, t p and d of the threshold test and the c = 1 rule, rounded once each at the extended
    range when the engine's rounding is modelled."""
    r = extended if rounded else (lambda x: x)
    g = r(r(gamma.real**2) + r(gamma.imag**2))
    tp = r(tau * tau) * r(alpha * beta)
    d = r(beta - alpha)
    return g, tp, d


def rotation(alpha, beta, gamma, rounded=False):
    """Exact c and s of the rotation rule for arrays of alpha, beta, gamma (gamma nonzero)."""
    d = beta - alpha
    g2 = np.abs(gamma) ** 2
    h = np.sqrt(d * d + 4 * g2)
    q = 1.0 / np.sqrt(2 * h * (h + np.abs(d)))
    c = (h + np.abs(d)) * q
    s = np.where(d >= 0, 1.0, -1.0) * 2 * q * gamma
    g, _, d_test = test_values(alpha, beta, gamma, 0.0, rounded)
    c = np.where(4 * g < C_ONE_LIMIT * d_test * d_test, 1.0, c)
    return c, s


def gram(a_p, a_q, arith):
    alpha = arith.r(np.sum(np.abs(a_p) ** 2, axis=0))
    beta = arith.r(np.sum(np.abs(a_q) ** 2, axis=0))
    gamma = arith.c(np.sum(a_p.conj() * a_q, axis=0))
    return alpha, beta, gamma


def rotate(a_p, a_q, c, s, arith):
    new_p = arith.add(arith.rmul(c, a_p), -arith.cmul(np.conj(s), a_q))
    new_q = arith.add(arith.cmul(s, a_p), arith.rmul(c, a_q))
    return new_p, new_q


# result of one job

@dataclass
class Result:

    desc: Desc
    code: int
    reason: int = 0
    bits: int = 0
    e_max: int = 0
    sweeps_run: int = 0
    rotations: int = 0
    ratio: float = 0.0
    b_out: int = 0
    fraction: float = 0.0
    eigenvalues: np.ndarray = None
    vectors: np.ndarray = None
    columns: np.ndarray = None
    vec_image: bytes = b""
    a_loaded: np.ndarray = None
    open_sweeps: list = field(default_factory=list)
    margin_pairs: int = 0
    record_written: bool = False
    stores_written: bool = False
    comp_tag: int = 0
    comp_status: int = 0
    history: list = field(default_factory=list)
    desc_addr: int = 0
    emitted: int = None

    @property
    def status(self):
        return status_word(self.code, self.reason, self.bits)

    def record_words(self):
        words = [0] * 16
        words[0] = self.status
        words[1] = self.desc.tag & 0xFFFF
        if self.code in (ST_OK, ST_WRITE_ERROR):
            words[2] = self.e_max & 0xFFFFFFFF
            words[3] = self.sweeps_run
            words[4] = self.rotations
            words[5] = bf.wide_bits(self.ratio)
            words[6] = self.b_out
            words[7] = bf.wide_bits(self.fraction)
        return words

    def eigenvalue_words(self):
        return [bf.wide_bits(x) for x in self.eigenvalues]

    def footprint(self):
        """Byte addresses the job writes, as (low, high) ranges."""
        d = self.desc
        spans = []
        b_out = self.emitted or self.b_out
        if self.stores_written:
            spans.append((d.vec_addr, d.vec_addr + b_out))
            spans.append((d.vec_addr + 64, d.vec_addr + 64 + 4 * b_out * d.m))
            spans.append((d.val_addr, d.val_addr + 4 * d.m))
        if self.record_written:
            spans.append((d.rec_addr, d.rec_addr + RECORD_BYTES))
        return [(lo, hi) for lo, hi in spans if hi > lo]


def sweeps(a, m, desc, arith, tau):
    """Cyclic sweeps on A in place; returns sweeps run, rotations and largest ratio of the last
    sweep, and a list of sweeps whose rotation count had a pair near the threshold."""
    mp = padded(m)
    arrangement = None
    history = []
    near = []
    for sweep in range(1, desc.sweeps + 1):
        steps, arrangement = sweep_steps(mp, arrangement)
        rotated = 0
        ratio = 0.0
        close = 0
        for pairs in steps:
            pairs = [(p, q) for p, q in pairs if p < m and q < m]
            if not pairs:
                continue
            tops = np.array([p for p, _ in pairs])
            bottoms = np.array([q for _, q in pairs])
            a_p = a[:, tops]
            a_q = a[:, bottoms]
            alpha, beta, gamma = gram(a_p, a_q, arith)
            g2 = np.abs(gamma) ** 2
            ab = alpha * beta
            with np.errstate(divide="ignore", invalid="ignore"):
                pair_ratio = np.where(ab > 0, np.sqrt(g2) / np.sqrt(np.where(ab > 0, ab, 1.0)), 0.0)
            ratio = max(ratio, float(pair_ratio.max()))
            g, tp, _ = test_values(alpha, beta, gamma, tau, arith.rounded)
            rotate_now = g > tp
            # the engine's c and s may each be 2^-21 off, which moves the ratio of a pair by up to
            # about 2^-20 times the ratio of the largest column norm to the pair's smaller one
            amax = float(max(alpha.max(), beta.max()))
            with np.errstate(divide="ignore", invalid="ignore"):
                grade = np.where(np.minimum(alpha, beta) > 0, np.sqrt(amax / np.minimum(alpha, beta)), np.inf)
            margin = 2.0**-18 + 2.0**-12 * tau + 2.0**-18 * grade
            close += int(np.sum(np.abs(pair_ratio - tau) <= margin))
            if not np.any(rotate_now):
                continue
            rotated += int(rotate_now.sum())
            idx = np.nonzero(rotate_now)[0]
            c, s = rotation(alpha[idx], beta[idx], gamma[idx], arith.rounded)
            c = arith.r(c)
            s = arith.c(s)
            new_p, new_q = rotate(a_p[:, idx], a_q[:, idx], c, s, arith)
            a[:, tops[idx]] = new_p
            a[:, bottoms[idx]] = new_q
        history.append((rotated, ratio))
        if close:
            near.append(sweep)
        if rotated == 0:
            break
    return history, near


def rank_columns(a, m, arith):
    alpha = arith.r(np.sum(np.abs(a[:, :m]) ** 2, axis=0))
    sigma = arith.r(np.sqrt(alpha))
    order = sorted(range(m), key=lambda col: (-sigma[col], col))
    return sigma, order


def beam_rule(eigenvalues, b_max, frac, arith):
    partial = []
    total = 0.0
    for value in eigenvalues:
        total = float(arith.r(total + value))
        partial.append(total)
    if fp.fields(frac)[1] == 0:
        b_out = b_max
    else:
        target = float(arith.r(bf.wide_value(frac) * total))
        b_out = next((b for b in range(1, b_max + 1) if partial[b - 1] >= target), b_max)
    fraction = 0.0 if total == 0 else float(arith.r(partial[b_out - 1] / total))
    return b_out, fraction


def beam_rule_exact(eigenvalue_words, b_max, frac):
    """The beam rule bit for bit from eigenvalue patterns: sums in rank order and f S_M each rounded
    once in the wide format. Returns B_out and the exact fraction S_(B_out) / S_M."""
    from fractions import Fraction
    partial = []
    total = fp.WIDE_ZERO
    for word in eigenvalue_words:
        total = fp.wide_add(total, word)
        partial.append(total)
    if fp.fields(frac)[1] == 0:
        b_out = b_max
    else:
        target = fp.wide_mul(frac, total)
        b_out = next((b for b in range(1, b_max + 1)
                      if fp.value(partial[b - 1]) >= fp.value(target)), b_max)
    if fp.is_zero(total):
        return b_out, Fraction(0)
    return b_out, fp.value(partial[b_out - 1]) / fp.value(total)


def bf_column(values):
    """Exponent and mantissas of one emitted column by the precoder's rule for V."""
    expo = bf.bf_exponent(values)
    re, im = bf.bf_quantize(values, expo)
    return expo, re, im


def emit_vectors(a, m, order, sigma, b_out, arith):
    vectors = np.zeros((m, b_out), dtype=np.complex128)
    head = bytearray(b_out)
    body = bytearray()
    rank_deficient = False
    for rank in range(b_out):
        col = order[rank]
        if sigma[col] == 0:
            rank_deficient = True
            expo, re, im = 0, np.zeros(m), np.zeros(m)
        else:
            inv = arith.r(1.0 / sigma[col])
            scaled = arith.rmul(inv, a[:m, col])
            expo, re, im = bf_column(scaled)
        head[rank] = expo & 0xFF
        vectors[:, rank] = bf.bf_value(re, im, expo)
        for x, y in zip(re, im):
            body += struct.pack("<I", bf.element_word(x, y))
    return vectors, bytes(head), bytes(body), rank_deficient


def compute(desc, image, rounded=True):
    """Everything a computing job produces, from its descriptor and R image."""
    arith = Arith(rounded)
    m = desc.m
    a, e_max, not_psd = load(image, m)
    result = Result(desc=desc, code=ST_OK, e_max=e_max, a_loaded=a[:, :m].copy())
    tau = bf.wide_value(desc.tau)
    history, near = sweeps(a, m, desc, arith, tau)
    result.history = history
    result.sweeps_run = len(history)
    result.rotations, result.ratio = history[-1]
    result.open_sweeps = near
    bits = BIT_CONVERGED if result.rotations == 0 else BIT_NOT_CONVERGED
    if not_psd:
        bits |= BIT_NOT_PSD
    sigma, order = rank_columns(a, m, arith)
    result.eigenvalues = np.array([sigma[c] for c in order])
    with np.errstate(divide="ignore", invalid="ignore"):
        result.columns = np.where(sigma[order] > 0, a[:m, order] / np.where(sigma[order] > 0, sigma[order], 1), 0)
    result.b_out, result.fraction = beam_rule(result.eigenvalues, desc.b_max, desc.frac, arith)
    vectors, head, body, deficient = emit_vectors(a, m, order, sigma, result.b_out, arith)
    result.vectors = vectors
    result.vec_image = (head, body)
    if deficient:
        bits |= BIT_RANK_DEFICIENT
    result.bits = bits
    result.stores_written = True
    result.record_written = True
    return result


# whole job against a memory, with AXI error ranges given in bytes

def beats_fail(addr, length, error_ranges):
    first = addr - addr % AXI_BYTES
    last = addr + length
    return any(lo < last and first < hi for lo, hi in error_ranges)


def writes_fail(spans, error_ranges):
    return any(lo < e_hi and e_lo < hi for lo, hi in spans for e_lo, e_hi in error_ranges)


def run_job(read, desc_addr, error_ranges=(), rounded=True):
    """Expected outcome of the job whose descriptor is at desc_addr; read(addr, n) gives bytes."""
    if beats_fail(desc_addr, DESC_BYTES, error_ranges):
        result = Result(desc=Desc(m=0, b_max=0, sweeps=0), code=ST_DESC_ERROR)
        result.comp_tag = 0
        result.comp_status = result.status
        result.desc_addr = desc_addr
        return result
    desc = Desc.from_image(read(desc_addr, DESC_BYTES))
    reason = reject_reason(desc)
    if reason:
        # a misaligned record address stops the record even when a lower reason is reported
        result = Result(desc=desc, code=ST_REJECTED, reason=reason)
        result.record_written = desc.rec_addr % 64 == 0
    elif beats_fail(desc.r_addr, r_read_bytes(desc.m), error_ranges):
        result = Result(desc=desc, code=ST_READ_ERROR, record_written=True)
    else:
        result = compute(desc, read(desc.r_addr, 64 + 4 * desc.m * desc.m), rounded)
        store_spans = [s for s in result.footprint() if s[0] != desc.rec_addr]
        if writes_fail(store_spans, error_ranges):
            result.code = ST_WRITE_ERROR
    result.desc_addr = desc_addr
    result.comp_tag = desc.tag & 0xFFFF
    result.comp_status = result.status
    if result.record_written and writes_fail([(desc.rec_addr, desc.rec_addr + RECORD_BYTES)], error_ranges):
        result.comp_status = status_word(ST_WRITE_ERROR, 0, result.bits)
    return result


# float64 truth

def truth(a):
    """|lambda| of eigh of the loaded A in descending order, with the eigenvectors in that order."""
    lam, vec = scipy.linalg.eigh(a)
    order = np.argsort(-np.abs(lam), kind="stable")
    return np.abs(lam[order]), vec[:, order], lam[order]


def accuracy_misses(result, tol_value=2.0**-14, tol_orth=2.0**-11, tol_energy=2.0**-12):
    """The specification's accuracy bounds for a job at S = 8 and tau = 2^-16, as a list of misses.

    The zero columns of a RANK_DEFICIENT job are left out of the orthonormality test."""
    misses = []
    a = result.a_loaded
    values, _, lam = truth(a)
    got = np.asarray(result.eigenvalues, dtype=np.float64)
    lam_max = values[0] if len(values) else 0.0
    worst = float(np.max(np.abs(got - values))) if len(got) else 0.0
    if worst > tol_value * lam_max:
        misses.append(f"eigenvalue off by {worst / max(lam_max, 1e-300):.3g} lambda_max")
    if np.any(np.diff(got) > 0):
        misses.append("eigenvalues increase")
    e = np.asarray(result.vectors)
    keep = np.array([np.any(e[:, l] != 0) for l in range(e.shape[1])], dtype=bool)
    if not (result.bits & BIT_RANK_DEFICIENT):
        keep[:] = True
    ek = e[:, keep]
    if ek.shape[1]:
        gram_err = float(np.max(np.abs(ek.conj().T @ ek - np.eye(ek.shape[1]))))
        if gram_err > tol_orth:
            misses.append(f"E^H E - I reaches {gram_err:.3g}")
    energy = float(np.real(np.trace(e.conj().T @ a @ e)))
    want = float(np.sum(np.sort(lam)[::-1][:result.b_out]))
    if energy < (1 - tol_energy) * want - 1e-300:
        misses.append(f"energy {energy:.9g} below {want:.9g} (1 - 2^-12)")
    if not (result.bits & BIT_CONVERGED):
        misses.append(f"not converged after {result.sweeps_run} sweeps")
    return misses
