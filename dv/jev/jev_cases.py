import numpy as np
import scipy.stats

import jev_model as jm


def unitary(rng, m):
    if m == 1:
        return np.ones((1, 1), dtype=np.complex128)
    return scipy.stats.unitary_group.rvs(m, random_state=rng)


def spectrum(rng, m, rank, spread_db, repeats=0):
    """Eigenvalues from 1 down to 10^(-spread/10) over rank values, zero past rank; repeats copies
    the leading value into that many further places."""
    values = np.zeros(m)
    if rank == 1:
        values[0] = 1.0
    else:
        values[:rank] = 10.0 ** (-np.sort(rng.uniform(0, spread_db, rank)) / 10)
        values[0] = 1.0
        values[rank - 1] = 10.0 ** (-spread_db / 10)
    for k in range(1, min(repeats, rank - 1) + 1):
        values[k] = values[0]
    return np.sort(values)[::-1]


def covariance(rng, m, rank=None, spread_db=30.0, repeats=0, scale=None, values=None):
    rank = m if rank is None else rank
    if values is None:
        values = spectrum(rng, m, rank, spread_db, repeats)
    q = unitary(rng, m)
    if scale is None:
        scale = 2.0 ** int(rng.integers(-20, 20))
    r = (q * values) @ q.conj().T * scale
    return (r + r.conj().T) / 2


def hermitian_image(r):
    exps, mant = jm.quantize_hermitian(r)
    return jm.r_image(exps, mant)


def vector_covariance(u, top=1.0, rest=2.0**-6):
    """Real covariance whose leading eigenvector is the unit vector u and whose other eigenvalues
    are all rest."""
    u = np.asarray(u, dtype=np.float64)
    u = u / np.linalg.norm(u)
    m = len(u)
    return rest * np.eye(m) + (top - rest) * np.outer(u, u)


def leading_part_vector(m, largest, at=None):
    """A unit vector whose largest part is 'largest' at index 'at', the rest spread evenly."""
    at = m - 1 if at is None else at
    u = np.zeros(m)
    rest = np.sqrt((1 - largest**2) / (m - 1))
    assert rest < largest
    u[:] = rest
    u[::2] *= -1
    u[at] = largest
    return u


def campaign(seed):
    """One covariance of the accuracy campaign: (M, rank, spread, repeats, R)."""
    rng = np.random.default_rng(7000 + seed)
    m = int(rng.integers(2, 65))
    rank = int(rng.integers(1, m + 1))
    spread = float(rng.uniform(0, 60))
    repeats = int(rng.integers(1, 4)) if rng.random() < 0.2 else 0
    r = covariance(rng, m, rank, spread, repeats)
    b_max = int(rng.integers(1, m + 1))
    frac = float(rng.choice([0.0, 0.5, 0.9, 0.99]))
    return dict(m=m, rank=rank, spread=spread, repeats=repeats, r=r, b_max=b_max, frac=frac)
