import os

# the matrices here are at most 64 x 64, and a threaded BLAS only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

from ust_model import user_slices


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
