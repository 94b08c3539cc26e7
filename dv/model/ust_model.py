import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import struct
from dataclasses import dataclass, field, replace

import numpy as np
from scipy.linalg import solve_triangular

import bf

ST_OK = 0
ST_REJECTED = 1
ST_DESC_ERROR = 2
ST_READ_ERROR = 3
ST_WRITE_ERROR = 4

BIT_NUMERIC = 1 << 16
BIT_NONMONOTONE = 1 << 17
BIT_CONVERGED = 1 << 18
BIT_MU0_INFEASIBLE = 1 << 19
BIT_START_V = 1 << 20
BIT_SEARCH_FAIL = 1 << 21

RJ_M = 1
RJ_K = 2
RJ_NRX = 3
RJ_NSTR = 4
RJ_LAYERS = 5
RJ_ITERS = 7
RJ_ROUNDS = 8
RJ_POWER = 9
RJ_ALPHA = 10
RJ_SIGMA = 11
RJ_THRESH = 12
RJ_H_ADDR = 13
RJ_V_ADDR = 14
RJ_REC_ADDR = 15

DESC_WORDS = 80
DESC_BYTES = 4 * DESC_WORDS
REC_WORDS = 16
USER_BASE = 16
USER_WORDS = 4
USER_SLOTS = 16

PIVOT_FLOOR = 2.0**-14
SEARCH_LIMIT = 2.0**16
SECOND_RUN_BELOW = 2.0**-64
GUARD = 2.0**-10

# rounding margins of the open decisions
G_MARGIN = 2.0**-15
WSR_MARGIN = 0.01


@dataclass(frozen=True)
class Build:
    name: str
    m_max: int
    l_max: int
    k_max: int
    n_max: int
    lanes: int
    axi_bytes: int
    build_id: int

    @property
    def build_word(self):
        return self.m_max | (self.l_max << 8) | (self.k_max << 16) | (self.n_max << 24)

    @property
    def build2_word(self):
        return self.lanes | (self.axi_bytes << 8) | (self.build_id << 16)


LARGE = Build("large", 64, 16, 16, 64, 32, 32, 0x4C)
SMALL = Build("small", 32, 8, 8, 32, 8, 16, 0x53)


@dataclass
class Descriptor:
    words: list
    m: int
    k: int
    iters: int
    rounds: int
    warm: bool
    tag: int
    power_bits: int
    thresh_bits: int
    h_addr: int
    v_in_addr: int
    v_out_addr: int
    rec_addr: int
    n_rx: list
    d_str: list
    alpha_bits: list
    sigma_bits: list

    @classmethod
    def parse(cls, words):
        words = [int(w) & 0xFFFFFFFF for w in words]
        if len(words) < DESC_WORDS:
            words = words + [0] * (DESC_WORDS - len(words))
        w0 = words[0]
        users = [words[USER_BASE + USER_WORDS * k: USER_BASE + USER_WORDS * (k + 1)] for k in range(USER_SLOTS)]
        return cls(
            words=words,
            m=w0 & 0x7F,
            k=(w0 >> 8) & 0x1F,
            iters=(w0 >> 16) & 0xF,
            rounds=(w0 >> 20) & 0xF,
            warm=bool((w0 >> 24) & 1),
            tag=words[1] & 0xFFFF,
            power_bits=words[2],
            thresh_bits=words[3],
            h_addr=words[4],
            v_in_addr=words[5],
            v_out_addr=words[6],
            rec_addr=words[7],
            n_rx=[u[0] & 0x7 for u in users],
            d_str=[(u[0] >> 8) & 0x3 for u in users],
            alpha_bits=[u[1] for u in users],
            sigma_bits=[u[2] for u in users],
        )

    @property
    def users(self):
        return list(zip(self.n_rx[: self.k], self.d_str[: self.k]))

    @property
    def n_rows(self):
        return sum(self.n_rx[: self.k])

    @property
    def n_layers(self):
        return sum(self.d_str[: self.k])

    @property
    def power(self):
        return bf.wide_value(self.power_bits)

    @property
    def threshold(self):
        return bf.wide_value(self.thresh_bits)

    @property
    def alpha(self):
        return np.array([bf.wide_value(b) for b in self.alpha_bits[: self.k]])

    @property
    def sigma2(self):
        return np.array([bf.wide_value(b) for b in self.sigma_bits[: self.k]])


# lowest reject reason of a descriptor, 0 when it is accepted
def validate(desc, build):
    if not 4 <= desc.m <= build.m_max:
        return RJ_M
    if not 1 <= desc.k <= build.k_max:
        return RJ_K
    users = desc.users
    if any(not 1 <= n <= 4 for n, _ in users):
        return RJ_NRX
    if any(not 1 <= d <= min(2, n) for n, d in users):
        return RJ_NSTR
    if desc.n_layers > desc.m or desc.n_layers > build.l_max:
        return RJ_LAYERS
    if not 1 <= desc.iters <= 8:
        return RJ_ITERS
    if not 1 <= desc.rounds <= 10:
        return RJ_ROUNDS
    if not bf.wide_positive_finite(desc.power_bits):
        return RJ_POWER
    if not all(bf.wide_positive_finite(b) for b in desc.alpha_bits[: desc.k]):
        return RJ_ALPHA
    if not all(bf.wide_positive_finite(b) for b in desc.sigma_bits[: desc.k]):
        return RJ_SIGMA
    # a threshold with exponent 0 is zero whatever its sign and fraction
    if bf.wide_exponent(desc.thresh_bits) != 0 and not bf.wide_positive_finite(desc.thresh_bits):
        return RJ_THRESH
    if desc.h_addr & 63:
        return RJ_H_ADDR
    if desc.v_out_addr & 63 or (desc.warm and desc.v_in_addr & 63):
        return RJ_V_ADDR
    if desc.rec_addr & 63:
        return RJ_REC_ADDR
    return 0


# memory access

def _reader(memory):
    if hasattr(memory, "read"):
        return lambda addr, length: bytes(memory.read(addr, length))
    if isinstance(memory, dict):
        return lambda addr, length: bytes(memory.get(addr + i, 0) for i in range(length))
    return lambda addr, length: bytes(memory[addr: addr + length])


def read_words(read, addr, count):
    return list(struct.unpack(f"<{count}I", read(addr, 4 * count)))


def load_h(read, desc):
    rows, cols = desc.n_rows, desc.m
    image = read(desc.h_addr, 64 + 4 * rows * cols)
    return bf.to_fp24_exact(bf.image_matrix(image, rows, cols))


def load_v(read, addr, m, layers):
    image = read(addr, 64 + 4 * layers * m)
    return bf.to_fp24_exact(bf.image_matrix(image, layers, m).T)


# linear algebra in float64

def user_slices(users):
    rows, layers = [], []
    r0 = l0 = 0
    for n, d in users:
        rows.append(slice(r0, r0 + n))
        layers.append(slice(l0, l0 + d))
        r0 += n
        l0 += d
    return rows, layers


def power(v):
    return float(np.sum(np.abs(v) ** 2))


def unbiased_exponent(x):
    return int(np.frexp(x)[1]) - 1


# s_k = min(max(min(max(floor(e_k / 2), h_k + 4), floor((e_k + 100) / 2)), h_k - 60),
# floor((e_k + 126) / 2)), with h_k taken from user k's rows of HV rounded to the wide format, a
# saturated part at exponent 128, and both h_k terms left out for an all-zero user. The block takes
# h_k from the HV that it summed in wide arithmetic, so a part within an ulp of a power of two may
# give an h_k one apart. Both shifts give the same results bit for bit and differ only in the
# range of the values held.
def user_shift(hv_rows, sigma2):
    noise = unbiased_exponent(sigma2)
    rows = np.asarray(hv_rows, dtype=np.complex128)
    parts = np.abs(bf.wide(np.concatenate([rows.real.ravel(), rows.imag.ravel()])))
    parts = parts[parts > 0.0]
    shift = noise // 2
    if parts.size:
        largest = float(np.max(parts))
        top = 128 if np.isinf(largest) else unbiased_exponent(largest)
        shift = max(min(max(shift, top + 4), (noise + 100) // 2), top - 60)
    return min(shift, (noise + 126) // 2)


# Lower Cholesky factor of R'_k, a non-positive pivot replaced by sigma_k^2. A pivot, or the
# diagonal it starts from, above ceiling saturates in the block, so it is held as an infinity:
# its reciprocal square root is then zero, as is every later element of its column.
def chol_floor(a, sigma2, ceiling=np.inf):
    n = a.shape[0]
    low = np.zeros_like(a, dtype=np.complex128)
    replaced = saturated = False
    for j in range(n):
        piv = a[j, j].real - np.sum(np.abs(low[j, :j]) ** 2)
        if piv > ceiling or a[j, j].real > ceiling:
            piv = np.inf
            saturated = True
        elif piv <= 0.0:
            piv = sigma2
            replaced = True
        low[j, j] = np.sqrt(piv)
        low[j + 1:, j] = (a[j + 1:, j] - low[j + 1:, :j] @ np.conj(low[j, :j])) / low[j, j]
    return low, replaced, saturated


# upper-triangular C with C C^H = I + Z^H Z, the first pivot of d = 2 without cancellation
def upper_factor(z):
    d = z.shape[1]
    w = np.eye(d) + z.conj().T @ z
    if d == 1:
        c = np.array([[np.sqrt(w[0, 0].real)]], dtype=np.complex128)
        return c, w, w[0, 0].real
    w22 = w[1, 1].real
    coef = (z[:, 1].conj() @ z[:, 0]) / w22
    first = 1.0 + abs(coef) ** 2 + np.sum(np.abs(z[:, 0] - coef * z[:, 1]) ** 2)
    c = np.array([[np.sqrt(first), w[0, 1] / np.sqrt(w22)], [0.0, np.sqrt(w22)]], dtype=np.complex128)
    return c, w, first * w22


@dataclass
class Factors:
    wsr: float
    rates: np.ndarray
    numeric: bool
    g: np.ndarray
    b: np.ndarray
    d: np.ndarray
    t: list
    low: list
    z: list
    c: list
    w: list
    shifts: list


# steps 1 to 5 of an iteration on V_i: the rates, G, B = G G^H and D; stored rounds G to fp24
# and B to the wide format, as the block holds them
def user_factors(h, v, users, alpha, sigma2, stored=False):
    rows, layers = user_slices(users)
    hv = h @ v
    n_layers = v.shape[1]
    g = np.zeros((n_layers, h.shape[1]), dtype=np.complex128)
    d_mat = np.zeros((n_layers, n_layers), dtype=np.complex128)
    rates = np.zeros(len(users))
    numeric = False
    t_list, low_list, z_list, c_list, w_list, shifts = [], [], [], [], [], []
    for k, (rk, lk) in enumerate(zip(rows, layers)):
        hkv = hv[rk, :]
        interference = hkv.copy()
        interference[:, lk] = 0.0
        r_prime = interference @ interference.conj().T + sigma2[k] * np.eye(hkv.shape[0])
        # the block factors R'_k 2^-2s_k, so its pivots saturate above WIDE_MAX 2^2s_k
        shift = user_shift(hkv, sigma2[k])
        ceiling = bf.WIDE_MAX * 2.0 ** (2 * shift)
        low, replaced, saturated = chol_floor(r_prime, sigma2[k], ceiling)
        numeric |= replaced or saturated
        z = solve_triangular(low, hkv[:, lk], lower=True, check_finite=False)
        c, w, det = upper_factor(z)
        rates[k] = np.log2(det)
        low_inv = solve_triangular(low, np.eye(low.shape[0]), lower=True, check_finite=False)
        t = np.sqrt(alpha[k]) * solve_triangular(c, z.conj().T @ low_inv, lower=False)
        g[lk, :] = t @ h[rk, :]
        d_mat[lk, lk] = np.sqrt(alpha[k]) * c.conj().T
        t_list.append(t)
        low_list.append(low)
        z_list.append(z)
        c_list.append(c)
        w_list.append(w)
        shifts.append(shift)
    if stored:
        g = bf.fp24(g)
    b_mat = g @ g.conj().T
    if stored:
        b_mat = bf.wide(b_mat)
    wsr = float(np.dot(alpha, rates))
    return Factors(wsr, rates, numeric, g, b_mat, d_mat, t_list, low_list, z_list, c_list, w_list, shifts)


# A decision whose operand lies within a nonzero rounding margin of the threshold is open. Keys are
# (iteration, probe, kind, row), in the order the job meets them, and a key in flips makes the
# model take the other branch of that decision.
@dataclass(frozen=True)
class Decision:
    key: tuple
    operand: float
    threshold: float
    margin: float
    fired: bool

    def __str__(self):
        i, probe_no, kind, row = self.key
        where = f"iteration {i}" + (f" probe {probe_no}" if probe_no >= 0 else "")
        where += f" row {row}" if kind in ("pivot", "absent") else ""
        return (f"{kind} at {where}: {self.operand:.6g} against {self.threshold:.6g}, margin {self.margin:.3g}, "
                f"{DECISION_TEXT[kind]} {'true' if self.fired else 'false'}")


DECISION_TEXT = {
    "pivot": "pivot at or below the floor",
    "absent": "layer absent",
    "norm": "||Y||^2 above 2^16 P",
    "power": "p at or below P",
    "second run": "p(0) below 2^-64 P",
    "guard": "sum-rate fell",
    "convergence": "converged",
}


class Decisions:

    def __init__(self, flips=()):
        self.flips = frozenset(flips)
        self.open = []
        self.iteration = 0
        self.probe = -1

    def decide(self, kind, row, operand, threshold, margin, fires, probe=None):
        key = (self.iteration, self.probe if probe is None else probe, kind, row)
        if not margin > 0.0 or not abs(operand - threshold) <= margin:
            return fires
        if key in self.flips:
            fires = not fires
        self.open.append(Decision(key, float(operand), float(threshold), float(margin), fires))
        return fires


# p and its rounding margin at any mu, on the B, D and G of one iteration
def power_at(fac, mu, budget):
    return probe(fac.b, fac.d, mu, budget, g=fac.g, decisions=Decisions())


# bound on ||dG^H w|| when every element of G moves by G_MARGIN of its magnitude
def g_spread(g, w):
    return G_MARGIN * float(np.linalg.norm(np.abs(g).T @ np.abs(w)))


@dataclass
class Probe:
    mu: float
    feasible: bool
    p: float = np.inf
    y2: float = np.nan
    x2: float = np.nan
    x: np.ndarray = None
    fail_row: int = None
    cause: str = ""
    p_margin: float = np.inf
    low: np.ndarray = None
    y: np.ndarray = None


# A layer whose diagonal of B is below 2^-126 (zero in the wide format) is absent: its row and
# column of A are those of the identity and its row of D is zero, so its rows of Y and X are zero.
def absent_layers(b_mat):
    return np.real(np.diag(b_mat)) < bf.MIN_NORMAL


def saturates(*values):
    return any(np.any(np.abs(v) > bf.WIDE_MAX) for v in values)


# c = -floor(e_P / 2) for e_P the unbiased exponent of P, so that P 2^2c lies in [1, 4); the
# second run of probe 0 takes c_0 from p(0) the same way
def budget_shift(budget):
    return -((int(np.frexp(budget)[1]) - 1) // 2)


# a saturated value anywhere in the factor, Y, X or a norm, where Y and X are held times 2^shift
def held_saturates(low, y, x, y2, x2, p, shift):
    scale = 2.0**shift
    held = (y * scale, x * scale, y2 * scale**2, x2 * scale**2, p * scale**2)
    return saturates(low, *held) or not np.isfinite(p)


# Probe 0 run again with D times 2^c_0. It solves the same A as the first run, so its pivot and
# norm tests go the same way, its X is the first run's, and only the saturation rule, read at
# c_0, can decide differently.
def second_run(first, shift):
    if held_saturates(first.low, first.y, first.x, first.y2, first.x2, first.p, shift):
        return replace(first, feasible=False, p=np.inf, cause="saturation")
    return first


# one solve of (B + mu I) X = D with the infeasibility tests, on the present layers only; with
# decisions and G the pivot and norm tests report where they are open
def probe(b_mat, d_mat, mu, budget, g=None, decisions=None, absent=None):
    if absent is None:
        absent = absent_layers(b_mat)
    rows = np.flatnonzero(~absent)
    n = len(rows)
    a = b_mat[np.ix_(rows, rows)] + mu * np.eye(n)
    d_kept = d_mat[rows, :]
    g_kept = None if g is None else g[rows, :]
    low = np.zeros_like(a, dtype=np.complex128)
    tracked = decisions is not None and g is not None
    for j in range(n):
        piv = a[j, j].real - np.sum(np.abs(low[j, :j]) ** 2)
        floor = PIVOT_FLOOR * a[j, j].real
        fails = not piv > floor
        # a pivot at or below zero cannot be followed past the test, so it is never open
        if tracked and piv > 0.0:
            fails = decisions.decide("pivot", int(rows[j]), piv, floor,
                                     pivot_margin(g_kept, a, low, j, mu), fails)
        if fails:
            return Probe(mu, False, fail_row=int(rows[j]), cause="pivot")
        low[j, j] = np.sqrt(piv)
        low[j + 1:, j] = (a[j + 1:, j] - low[j + 1:, :j] @ np.conj(low[j, :j])) / low[j, j]
    with np.errstate(over="ignore", invalid="ignore"):
        y = solve_triangular(low, d_kept, lower=True) if n else np.zeros((0, d_mat.shape[1]))
        x_kept = solve_triangular(low.conj().T, y, lower=False) if n else y
        y2 = power(y)
        x2 = power(x_kept)
        p = y2 - mu * x2
    x = np.zeros(d_mat.shape, dtype=np.complex128)
    x[rows, :] = x_kept
    result = Probe(mu, True, p, y2, x2, x, low=low, y=y)
    if held_saturates(low, y, x_kept, y2, x2, p, budget_shift(budget)):
        result.feasible, result.p, result.cause = False, np.inf, "saturation"
        return result
    limit = SEARCH_LIMIT * budget
    fires = y2 > limit
    if tracked:
        v = g_kept.conj().T @ x_kept
        spread = g_spread(g_kept, x_kept)
        margin = 2.0 * np.sqrt(power(v)) * spread + spread**2
        fires = decisions.decide("norm", 0, y2, limit, margin, fires)
        result.p_margin = power_margin(b_mat[np.ix_(rows, rows)], g_kept, v, mu, spread) if n else 0.0
    if fires:
        result.feasible, result.p, result.cause = False, np.inf, "norm"
    return result


# bound on the change of p = ||V||^2, V = G^H X, when G moves by G_MARGIN: to first order
# dV = (I - G^H A^-1 G) dG^H X - G^H A^-1 dG V, and ||G^H A^-1|| is the largest
# sqrt(lambda) / (lambda + mu) over the eigenvalues lambda of B
def power_margin(b_mat, g, v, mu, spread):
    lam = np.clip(np.linalg.eigvalsh(b_mat), 0.0, None)
    with np.errstate(divide="ignore", invalid="ignore"):
        gain = np.where(lam + mu > 0.0, np.sqrt(lam) / (lam + mu), np.inf)
    if not np.all(np.isfinite(gain)):
        return np.inf
    moved = spread + float(np.max(gain)) * G_MARGIN * float(np.linalg.norm(np.abs(g) @ np.abs(v)))
    return 2.0 * np.sqrt(power(v)) * moved + moved**2


# bound on the change of pivot j when G moves by G_MARGIN: with w = [-A_j^-1 a_j; 1] over the
# leading rows, the pivot is w^H A w, so it moves by at most 2 ||G^H w|| e + e^2, e = ||dG^H w||
def pivot_margin(g, a, low, j, mu):
    w = np.ones(j + 1, dtype=np.complex128)
    if j:
        lead = low[:j, :j]
        z = solve_triangular(lead, a[:j, j], lower=True)
        w[:j] = -solve_triangular(lead.conj().T, z, lower=False)
    rows = g[: j + 1, :]
    spread = g_spread(rows, w)
    return 2.0 * np.sqrt(power(rows.conj().T @ w)) * spread + spread**2


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


# a pattern with exponent field 0 is zero in the wide format, not a float32 denormal
def f32_value(bits):
    if not (bits >> 23) & 0xFF:
        return 0.0
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


# The block's B_ll is zero when each of the 2M real products of its sum flushes, which may
# happen for a float64 sum up to 2M 2^-126, so the absent rule is open from 2^-126 up to there.
# Below 2^-126 every product flushes, so the rule is not open.
def absent_decisions(b_mat, g, decisions):
    absent = absent_layers(b_mat)
    margin = 2.0 * g.shape[1] * bf.MIN_NORMAL
    decisions.probe = -1
    for layer in range(len(absent)):
        total = power(g[layer, :])
        if total >= bf.MIN_NORMAL:
            absent[layer] = decisions.decide("absent", layer, total, bf.MIN_NORMAL, margin,
                                             bool(absent[layer]))
    return absent


@dataclass
class Search:
    mu: float
    x: np.ndarray
    fail: bool
    mu0_infeasible: bool
    mu_lo: float = 0.0
    mu_hi: float = 0.0
    probes: list = field(default_factory=list)
    shift: int = None
    second: Probe = None


def search(b_mat, d_mat, budget, rounds, probe_fn=probe, g=None, decisions=None):
    probes = []
    absent = absent_layers(b_mat)
    if decisions is not None and g is not None:
        absent = absent_decisions(b_mat, g, decisions)

    def run(mu):
        if decisions is None:
            pr = probe_fn(b_mat, d_mat, mu, budget)
        else:
            decisions.probe = len(probes)
            pr = probe_fn(b_mat, d_mat, mu, budget, g=g, decisions=decisions, absent=absent)
        probes.append(pr)
        return pr

    def within(index, pr):
        kept = pr.feasible and pr.p <= budget
        if decisions is not None and pr.feasible:
            kept = decisions.decide("power", 0, pr.p, budget, pr.p_margin, kept, probe=index)
        return kept

    first = run(0.0)
    if within(0, first):
        found = Search(0.0, first.x, False, False, 0.0, 0.0, probes, budget_shift(budget))
        below = 0.0 < first.p < SECOND_RUN_BELOW * budget
        if decisions is not None and first.p > 0.0:
            below = decisions.decide("second run", 0, first.p, SECOND_RUN_BELOW * budget, first.p_margin,
                                     below, probe=0)
        if below:
            found.shift = budget_shift(first.p)
            found.second = second_run(first, found.shift)
            found.fail = not found.second.feasible
        return found

    # bracket, from the present layers only
    diag = np.where(absent, 0.0, np.real(np.diag(b_mat)))
    trace_b = float(np.sum(diag))
    mu_hi = power(d_mat[~absent, :]) / (4.0 * budget)
    mu0_infeasible = not first.feasible
    if first.feasible:
        mu_hi = min(mu_hi, trace_b * (np.sqrt(first.p / budget) - 1.0))
        mu_lo = (first.p - budget) / (2.0 * first.x2)
    else:
        mu_hi = max(mu_hi, 2.0**-13 * float(np.max(diag)))
        if first.cause == "pivot":
            lead = diag[: first.fail_row + 1][~absent[: first.fail_row + 1]]
            mu_lo = 2.0**-14 * float(np.min(lead))
        else:
            mu_lo = 2.0**-24 * trace_b
    mu_hi = float(bf.wide(mu_hi))
    mu_lo = min(float(bf.wide(mu_lo)), mu_hi)

    # quarter rounds on the wide bit patterns
    hi_start = f32_bits(mu_hi)
    lo_bits, hi_bits = f32_bits(mu_lo), hi_start
    hi_probe = None
    for _ in range(rounds):
        a, b = lo_bits, hi_bits
        points = [a + (q * (b - a)) // 4 for q in (1, 2, 3)]
        start = len(probes)
        results = [run(f32_value(pt)) for pt in points]
        kept = None
        for q in range(3):
            if within(start + q, results[q]):
                kept = q
                break
        if kept is None:
            lo_bits = points[2]
        else:
            lo_bits = a if kept == 0 else points[kept - 1]
            hi_bits = points[kept]
            hi_probe = results[kept]
    if hi_bits == hi_start:
        hi_probe = run(f32_value(hi_bits))
    mu = f32_value(hi_bits)
    return Search(mu, hi_probe.x, not hi_probe.feasible, mu0_infeasible,
                  f32_value(f32_bits(mu_lo)), f32_value(hi_start), probes)


# The factor is rounded to 24 bits at the extended range. One outside the wide range is applied
# as 2^e, exactly but for parts that flush, and then as the wide value factor 2^-e.
def scale_to(v, budget):
    p = power(v)
    if p == 0.0:
        return v
    return apply_factor(v, float(bf.extended(np.sqrt(budget / p))))


def apply_factor(v, factor):
    if bf.MIN_NORMAL <= factor < 2.0**128:
        return bf.fp24(v * factor)
    half = int((int(np.frexp(factor)[1]) - 1) / 2)
    v = bf.to_fp24_exact(v * 2.0**half)
    return bf.fp24(v * (factor * 2.0**-half))


# V = G^H X leaves the array times 2^c, or 2^c_0 after a second run of probe 0. With mu > 0 it is
# scaled to P, and with mu = 0 by the smaller of 2^-c and sqrt(P / p), which leaves V unscaled
# unless its power exceeds P.
def update_v(g, found, budget):
    shift = budget_shift(budget) if found.shift is None else found.shift
    v = bf.fp24(g.conj().T @ (found.x * 2.0**shift))
    if found.mu > 0.0:
        return scale_to(v, budget)
    p = power(v)
    if p == 0.0:
        return v
    factor = min(2.0**-shift, float(bf.extended(np.sqrt(budget / p))))
    return v if factor == 1.0 else apply_factor(v, factor)


def matched_filter(h, users):
    rows, _ = user_slices(users)
    cols = []
    for (n, d), rk in zip(users, rows):
        for q in range(d):
            cols.append(np.conj(h[rk.start + q, :]))
    return np.array(cols).T


@dataclass
class Iteration:
    wsr: float
    numeric: bool
    search: Search = None
    margins: tuple = None
    factors: Factors = None


@dataclass
class Result:
    status: int
    tag: int
    mu: float = 0.0
    wsr: list = field(default_factory=list)
    v: np.ndarray = None
    record_written: bool = False
    v_written: bool = False
    desc: Descriptor = None
    reason: int = 0
    iterations: list = field(default_factory=list)
    v_history: list = field(default_factory=list)
    h: np.ndarray = None
    wsr_all: list = field(default_factory=list)
    mus: list = field(default_factory=list)
    emit: int = 0
    v_failed: bool = False
    rec_failed: bool = False
    flips: frozenset = frozenset()
    open_decisions: list = field(default_factory=list)
    rerun: object = None

    @property
    def code(self):
        return self.status & 0xF

    @property
    def n(self):
        return len(self.wsr)

    @property
    def completion(self):
        return (self.tag, self.status)

    @property
    def record_words(self):
        words = [0] * REC_WORDS
        words[0] = self.status
        words[1] = self.tag
        words[2] = bf.wide_bits(self.mu)
        words[3] = self.n
        for j, value in enumerate(self.wsr):
            words[4 + j] = bf.wide_bits(value)
        return words

    @property
    def record_bytes(self):
        return struct.pack(f"<{REC_WORDS}I", *self.record_words)

    # every (n, stop, emitted index) the block may report, where a guard or convergence
    # margin within rel of the sum-rate may go either way
    def outcomes(self, rel=WSR_MARGIN):
        found = set()
        iters = self.desc.iters

        # rates that are exactly zero leave no margin, so neither stop is open
        def near(margin, scale):
            return scale > 0.0 and abs(margin) <= rel * scale

        i = 1
        while True:
            if i > iters:
                found.add((iters, "limit", iters + 1))
                break
            if i > len(self.iterations):
                break
            it = self.iterations[i - 1]
            if i >= 2:
                guard, conv, scale = it.margins
                if guard < 0.0 or near(guard, scale):
                    found.add((i - 1, "nonmonotone", i - 1))
                if guard < 0.0 and not near(guard, scale):
                    break
                if conv is not None:
                    if conv >= 0.0 or near(conv, scale):
                        found.add((i, "converged", i))
                    if conv >= 0.0 and not near(conv, scale):
                        break
            if it.search is None or it.search.fail:
                found.add((i, "search_fail", i))
                break
            i += 1
        return found

    # expected bytes of the emitted V: {address: byte} over its exact footprint
    def v_image(self):
        if not self.v_written:
            return {}
        m, layers = self.v.shape
        base = self.desc.v_out_addr
        out = {}
        for col in range(layers):
            expo = bf.bf_exponent(self.v[:, col])
            out[base + col] = expo & 0xFF
            re, im = bf.bf_quantize(self.v[:, col], expo)
            for row in range(m):
                word = bf.element_word(re[row], im[row])
                addr = base + 64 + 4 * (col * m + row)
                for i in range(4):
                    out[addr + i] = (word >> (8 * i)) & 0xFF
        return out

    # V as the block-floating values the block is expected to write
    def v_emitted(self):
        image = self.v_image()
        m, layers = self.v.shape
        base = self.desc.v_out_addr
        data = bytes(image.get(base + i, 0) for i in range(64 + 4 * m * layers))
        return bf.image_matrix(data, layers, m).T

    def footprint(self):
        addrs = set(self.v_image())
        if self.record_written:
            addrs |= set(range(self.desc.rec_addr, self.desc.rec_addr + 64))
        return addrs


def _overlaps(ranges, lo, hi):
    return any(a < hi and lo < b for a, b in ranges)


# error_ranges are (low, high) byte ranges that answer SLVERR to reads and writes; flips are
# keys of open decisions to take the other way
def run_job(desc_words, memory, build=LARGE, error_ranges=(), desc_addr=None, flips=()):
    read = _reader(memory)
    if desc_addr is not None and _overlaps(error_ranges, desc_addr, desc_addr + DESC_BYTES):
        return Result(ST_DESC_ERROR, 0, desc=Descriptor.parse(desc_words))
    desc = Descriptor.parse(desc_words)
    reason = validate(desc, build)
    if reason:
        status = ST_REJECTED | (reason << 8)
        return Result(status, desc.tag, record_written=not desc.rec_addr & 63, desc=desc, reason=reason)

    users = desc.users
    alpha, sigma2, budget = desc.alpha, desc.sigma2, desc.power
    h_end = desc.h_addr + 64 + 4 * desc.n_rows * desc.m
    v_in_end = desc.v_in_addr + 64 + 4 * desc.n_layers * desc.m
    if _overlaps(error_ranges, desc.h_addr, h_end) or (
            desc.warm and _overlaps(error_ranges, desc.v_in_addr, v_in_end)):
        res = Result(ST_READ_ERROR, desc.tag, desc=desc, record_written=True)
        res.rec_failed = _overlaps(error_ranges, desc.rec_addr, desc.rec_addr + 64)
        return res
    h = load_h(read, desc)

    # start
    if desc.warm:
        v = load_v(read, desc.v_in_addr, desc.m, desc.n_layers)
        if power(v) > budget:
            v = scale_to(v, budget)
    else:
        v = scale_to(matched_filter(h, users), budget)

    res = Result(ST_OK, desc.tag, desc=desc, record_written=True, v_written=True, h=h)
    decisions = Decisions(flips)
    res.flips = decisions.flips
    res.open_decisions = decisions.open
    res.rerun = lambda keys: run_job(desc_words, memory, build, error_ranges, desc_addr, keys)
    flags = 0
    history = [None, v]
    mus = [None, 0.0]
    wsr_all = []
    emit = None
    n_reported = None

    # iterations past the stop still run, so that a neighbouring stop can be checked too
    for i in range(1, desc.iters + 1):
        decisions.iteration = i
        decisions.probe = -1
        fac = user_factors(h, history[i], users, alpha, sigma2, stored=True)
        it = Iteration(fac.wsr, fac.numeric, factors=fac)
        res.iterations.append(it)
        wsr_all.append(fac.wsr)
        live = emit is None
        if fac.numeric and live:
            flags |= BIT_NUMERIC

        # stopping rules
        if i >= 2:
            prev = wsr_all[-2]
            scale = max(abs(prev), abs(fac.wsr))
            guard = fac.wsr - prev * (1.0 - GUARD)
            conv = desc.threshold * prev - (fac.wsr - prev) if desc.threshold != 0.0 else None
            it.margins = (guard, conv, scale)
            # both stops of a near margin are read from the same run, see outcomes()
            decisions.decide("guard", 0, guard, 0.0, WSR_MARGIN * scale, guard < 0.0)
            if conv is not None:
                decisions.decide("convergence", 0, conv, 0.0, WSR_MARGIN * scale, conv >= 0.0)
            if live:
                if fac.wsr < prev * (1.0 - GUARD):
                    flags |= BIT_NONMONOTONE
                    emit, n_reported = i - 1, i - 1
                elif conv is not None:
                    if fac.wsr - prev <= desc.threshold * prev:
                        flags |= BIT_CONVERGED
                        emit, n_reported = i, i

        # multiplier and update
        found = search(fac.b, fac.d, budget, desc.rounds, g=fac.g, decisions=decisions)
        it.search = found
        if found.mu0_infeasible and emit is None:
            flags |= BIT_MU0_INFEASIBLE
        if found.fail:
            if emit is None:
                flags |= BIT_SEARCH_FAIL
                emit, n_reported = i, i
            break
        v_next = update_v(fac.g, found, budget)
        history.append(v_next)
        mus.append(found.mu)
    if emit is None:
        emit, n_reported = desc.iters + 1, desc.iters

    if emit == 1:
        flags |= BIT_START_V
    res.status = ST_OK | flags
    res.wsr = wsr_all[:n_reported]
    res.wsr_all = wsr_all
    res.emit = emit
    res.v = history[emit]
    res.mu = mus[emit]
    res.v_history = history[1:]
    res.mus = mus[1:]

    # write errors
    v_end = desc.v_out_addr + 64 + 4 * desc.n_layers * desc.m
    res.v_failed = _overlaps(error_ranges, desc.v_out_addr, desc.v_out_addr + desc.n_layers) or _overlaps(
        error_ranges, desc.v_out_addr + 64, v_end)
    res.rec_failed = _overlaps(error_ranges, desc.rec_addr, desc.rec_addr + 64)
    if res.v_failed or res.rec_failed:
        res.status = (res.status & ~0xF) | ST_WRITE_ERROR
    return res


def run_job_at(desc_addr, memory, build=LARGE, error_ranges=()):
    read = _reader(memory)
    return run_job(read_words(read, desc_addr, DESC_WORDS), memory, build, error_ranges, desc_addr)


# weighted sum-rate of any V in float64, from the MMSE covariance
def sum_rate(h, v, users, alpha, sigma2):
    rows, layers = user_slices(users)
    total = 0.0
    for k, (rk, lk) in enumerate(zip(rows, layers)):
        hkv = h[rk, :] @ v
        sig = hkv[:, lk]
        interference = hkv.copy()
        interference[:, lk] = 0.0
        r_prime = interference @ interference.conj().T + sigma2[k] * np.eye(hkv.shape[0])
        w = np.eye(sig.shape[1]) + sig.conj().T @ np.linalg.solve(r_prime, sig)
        total += alpha[k] * np.log2(np.linalg.det(w).real)
    return float(total)
