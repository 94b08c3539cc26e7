import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

from dataclasses import dataclass, field

import numpy as np

from ust_model import f32_bits, f32_value, power, user_slices


# MMSE receivers U_k and weights W_k = (I - U_k^H H_k V_k)^-1 for every user
def receivers(h, v, users, sigma2):
    rows, layers = user_slices(users)
    u_list, w_list = [], []
    for k, (rk, lk) in enumerate(zip(rows, layers)):
        hkv = h[rk, :] @ v
        cov = hkv @ hkv.conj().T + sigma2[k] * np.eye(hkv.shape[0])
        u = np.linalg.solve(cov, hkv[:, lk])
        e = np.eye(u.shape[1]) - u.conj().T @ hkv[:, lk]
        w = np.linalg.inv(e)
        u_list.append(u)
        w_list.append(0.5 * (w + w.conj().T))
    return u_list, w_list


def rates(w_list):
    return np.array([np.log2(np.linalg.det(w).real) for w in w_list])


def normal_matrix(h, users, alpha, u_list, w_list):
    rows, layers = user_slices(users)
    m = h.shape[1]
    n_layers = sum(d for _, d in users)
    phi = np.zeros((m, m), dtype=np.complex128)
    rhs = np.zeros((m, n_layers), dtype=np.complex128)
    for k, (rk, lk) in enumerate(zip(rows, layers)):
        hu = h[rk, :].conj().T @ u_list[k]
        phi += alpha[k] * hu @ w_list[k] @ hu.conj().T
        rhs[:, lk] = alpha[k] * hu @ w_list[k]
    return phi, rhs


# V = (Phi + mu I)^-1 rhs, the minimum-norm solution at mu = 0
def update(phi, rhs, mu):
    if mu == 0.0:
        return np.linalg.lstsq(phi, rhs, rcond=1e-12)[0]
    return np.linalg.solve(phi + mu * np.eye(phi.shape[0]), rhs)


@dataclass
class Run:
    v: np.ndarray
    wsr: list = field(default_factory=list)
    mus: list = field(default_factory=list)


# quarter-point search on the wide bit patterns, as many rounds as the block runs
def find_mu(phi, rhs, w_list, alpha, budget, rounds):
    v0 = update(phi, rhs, 0.0)
    p0 = power(v0)
    if p0 <= budget:
        return 0.0, v0
    d2 = float(sum(a * np.trace(w).real for a, w in zip(alpha, w_list)))
    trace_phi = float(np.trace(phi).real)
    mu_hi = min(d2 / (4.0 * budget), trace_phi * (np.sqrt(p0 / budget) - 1.0))
    # tangent of p at zero, p'(0) = -2 tr(V0^H Phi^+ V0)
    slope = float(np.real(np.trace(v0.conj().T @ np.linalg.lstsq(phi, v0, rcond=1e-12)[0])))
    mu_lo = (p0 - budget) / (2.0 * slope) if slope > 0.0 else 2.0**-24 * trace_phi
    mu_lo = min(mu_lo, mu_hi)
    lo, hi = f32_bits(mu_lo), f32_bits(mu_hi)
    for _ in range(rounds):
        points = [lo + (q * (hi - lo)) // 4 for q in (1, 2, 3)]
        kept = None
        for q, pt in enumerate(points):
            if power(update(phi, rhs, f32_value(pt))) <= budget:
                kept = q
                break
        if kept is None:
            lo = points[2]
        else:
            lo = lo if kept == 0 else points[kept - 1]
            hi = points[kept]
    mu = f32_value(hi)
    return mu, update(phi, rhs, mu)


def scale(v, budget, mu):
    p = power(v)
    if p > 0.0 and (mu > 0.0 or p > budget):
        return v * np.sqrt(budget / p)
    return v


# textbook WMMSE from v_start for a fixed number of iterations, without stopping rules
def wmmse(h, users, alpha, sigma2, budget, v_start, iterations, rounds):
    v = np.array(v_start, dtype=np.complex128)
    run = Run(v)
    for _ in range(iterations):
        u_list, w_list = receivers(h, v, users, sigma2)
        run.wsr.append(float(np.dot(alpha, rates(w_list))))
        phi, rhs = normal_matrix(h, users, alpha, u_list, w_list)
        mu, v = find_mu(phi, rhs, w_list, alpha, budget, rounds)
        v = scale(v, budget, mu)
        run.mus.append(mu)
    run.v = v
    return run
