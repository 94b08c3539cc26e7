import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

from dataclasses import dataclass, field

import numpy as np
from scipy.linalg import solve_triangular

import bf
from ust_model import GUARD, PIVOT_FLOOR, SEARCH_LIMIT, f32_value, matched_filter, power, user_factors

# smallest normal of the wide format, below which its diagonal of B flushes to zero
ABSENT_FLOOR = 2.0**-126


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


@dataclass
class Search:
    mu: float
    x: np.ndarray
    fail: bool
    mu0_infeasible: bool
    absent: np.ndarray
    mu_lo: float = 0.0
    mu_hi: float = 0.0
    probes: list = field(default_factory=list)


@dataclass
class Run:
    v: np.ndarray
    stop: str
    emit: int
    wsr: list = field(default_factory=list)
    wsr_all: list = field(default_factory=list)
    mu: float = 0.0
    mus: list = field(default_factory=list)
    v_history: list = field(default_factory=list)
    searches: list = field(default_factory=list)

    @property
    def iterations(self):
        return self.emit - 1


def absent_layers(b_mat):
    return np.real(np.diag(b_mat)) < ABSENT_FLOOR


# an absent layer's row and column of A are those of the identity and its row of D is zero
def without_absent(b_mat, d_mat, absent):
    b_mat = np.array(b_mat, dtype=np.complex128)
    d_mat = np.array(d_mat, dtype=np.complex128)
    b_mat[absent, :] = 0.0
    b_mat[:, absent] = 0.0
    d_mat[absent, :] = 0.0
    return b_mat, d_mat


def probe(b_mat, d_mat, mu, budget, absent=None):
    n = b_mat.shape[0]
    if absent is None:
        absent = np.zeros(n, dtype=bool)
    b_mat, d_mat = without_absent(b_mat, d_mat, absent)
    a = b_mat + mu * np.eye(n)
    a[absent, absent] = 1.0
    low = np.zeros_like(a)
    for j in range(n):
        piv = a[j, j].real - np.sum(np.abs(low[j, :j]) ** 2)
        if not piv > PIVOT_FLOOR * a[j, j].real:
            return Probe(mu, False, fail_row=j, cause="pivot")
        low[j, j] = np.sqrt(piv)
        low[j + 1:, j] = (a[j + 1:, j] - low[j + 1:, :j] @ np.conj(low[j, :j])) / low[j, j]

    # float64 overflow stands in for the wide format's saturation
    with np.errstate(over="ignore", invalid="ignore"):
        y = solve_triangular(low, d_mat, lower=True)
        x = solve_triangular(low.conj().T, y, lower=False)
        y2 = power(y)
        x2 = power(x)
        p = y2 - mu * x2
    result = Probe(mu, True, p, y2, x2, x)
    if not (np.isfinite(y2) and np.isfinite(x2) and np.isfinite(p)):
        result.feasible, result.p, result.cause = False, np.inf, "overflow"
    elif y2 > SEARCH_LIMIT * budget:
        result.feasible, result.p, result.cause = False, np.inf, "norm"
    return result


def search(b_mat, d_mat, budget, rounds):
    absent = absent_layers(b_mat)
    b_mat, d_mat = without_absent(b_mat, d_mat, absent)
    probes = []

    def run(mu):
        probes.append(probe(b_mat, d_mat, mu, budget, absent))
        return probes[-1]

    def within(pr):
        return pr.feasible and pr.p <= budget

    first = run(0.0)
    if within(first):
        return Search(0.0, first.x, False, False, absent, 0.0, 0.0, probes)

    # bracket
    diag = np.real(np.diag(b_mat))
    trace_b = float(np.sum(diag))
    mu_hi = power(d_mat) / (4.0 * budget)
    if first.feasible:
        mu_hi = min(mu_hi, trace_b * (np.sqrt(first.p / budget) - 1.0))
        mu_lo = (first.p - budget) / (2.0 * first.x2)
    else:
        mu_hi = max(mu_hi, 2.0**-13 * float(np.max(diag)))
        if first.cause == "pivot":
            rows = np.flatnonzero(~absent[: first.fail_row + 1])
            mu_lo = 2.0**-14 * float(np.min(diag[rows]))
        else:
            mu_lo = 2.0**-24 * trace_b
    mu_lo = min(mu_lo, mu_hi)

    # rounds of three probes at the quarter points of the wide patterns
    hi_start = bf.wide_bits(mu_hi)
    lo_bits, hi_bits = bf.wide_bits(mu_lo), hi_start
    hi_probe = None
    for _ in range(rounds):
        a, b = lo_bits, hi_bits
        points = [a + (q * (b - a)) // 4 for q in (1, 2, 3)]
        results = [run(f32_value(pt)) for pt in points]
        kept = next((q for q in range(3) if within(results[q])), None)
        if kept is None:
            lo_bits = points[2]
        else:
            lo_bits = a if kept == 0 else points[kept - 1]
            hi_bits = points[kept]
            hi_probe = results[kept]

    # the answer is the upper end, in float64 while it is still the initial bound
    if hi_bits == hi_start:
        mu = mu_hi
        hi_probe = run(mu)
    else:
        mu = f32_value(hi_bits)
    return Search(mu, hi_probe.x, not hi_probe.feasible, not first.feasible, absent, mu_lo, mu_hi, probes)


def scaled(v, budget):
    p = power(v)
    return v if p == 0.0 else v * np.sqrt(budget / p)


def start(h, users, budget, v_warm=None):
    if v_warm is None:
        return scaled(matched_filter(h, users), budget)
    v = np.array(v_warm, dtype=np.complex128)
    return scaled(v, budget) if power(v) > budget else v


# The job in float64 from v_start for at most iterations iterations. With stop_rules the guard
# and then the convergence test run at each iteration from the second, as in the block; without,
# exactly iterations iterations run, as the accuracy campaign needs to follow a block that
# stopped early.
def wmmse(h, users, alpha, sigma2, budget, v_start, iterations, rounds, threshold=0.0, stop_rules=True):
    alpha = np.asarray(alpha, dtype=np.float64)
    sigma2 = np.asarray(sigma2, dtype=np.float64)
    history = [np.array(v_start, dtype=np.complex128)]
    mus = [0.0]
    wsr_all = []
    searches = []
    stop, emit, reported = "limit", iterations + 1, iterations

    for i in range(1, iterations + 1):
        fac = user_factors(h, history[-1], users, alpha, sigma2)
        wsr_all.append(fac.wsr)

        # guard, then convergence
        if stop_rules and i >= 2:
            prev = wsr_all[-2]
            if fac.wsr < prev * (1.0 - GUARD):
                stop, emit, reported = "nonmonotone", i - 1, i - 1
                break
            if threshold != 0.0 and fac.wsr - prev <= threshold * prev:
                stop, emit, reported = "converged", i, i
                break

        found = search(fac.b, fac.d, budget, rounds)
        searches.append(found)
        if found.fail:
            stop, emit, reported = "search_fail", i, i
            break

        # update and scale pass
        v = fac.g.conj().T @ found.x
        if found.mu > 0.0 or power(v) > budget:
            v = scaled(v, budget)
        history.append(v)
        mus.append(found.mu)

    return Run(history[emit - 1], stop, emit, wsr_all[:reported], wsr_all, mus[emit - 1], mus, history,
               searches)


# iterations that produced the emitted V, from the record's count n and status
def record_iterations(status, count, stop_bits):
    return count - 1 if status & stop_bits else count
