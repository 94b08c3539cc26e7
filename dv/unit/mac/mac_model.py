"""Expected results of the lane array ops.

Every result follows ust_fp: each dot product starts from +0 and adds one rounded complex product
and one rounded complex add per term, in ascending order of the summation index. The wide format
has the layout of IEEE single precision, so while every value stays zero or normal, float32
arithmetic with zeros forced to +0 rounds exactly as ust_fp does. The fast path below uses that,
checks the range of every intermediate, and falls back to ust_fp term by term when a value leaves
it. check_sample() recomputes chosen elements through ust_fp alone.
"""

import numpy as np

import ust_fp

MASK32 = 0xFFFF_FFFF
TINY = np.float32(2.0 ** -126)


class RangeError(Exception):
    pass


def split(patterns):
    p = np.asarray(patterns, dtype=np.uint64)
    re = (p & np.uint64(MASK32)).astype(np.uint32)
    im = (p >> np.uint64(32)).astype(np.uint32)
    return re, im


def join(re, im):
    return (im.astype(np.uint64) << np.uint64(32)) | re.astype(np.uint64)


def to_f32(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    exp = (bits >> np.uint32(23)) & np.uint32(0xFF)
    if np.any(exp == 255):
        raise RangeError("saturated operand")
    bits = np.where(exp == 0, np.uint32(0), bits)
    return bits.view(np.float32)


def norm(x):
    """Force zeros to +0 and insist on a normal, finite value."""
    x = np.where(x == 0, np.float32(0.0), x).astype(np.float32)
    bad = ~np.isfinite(x) | ((x != 0) & (np.abs(x) < TINY))
    if np.any(bad):
        raise RangeError("value outside the normal range")
    return x


def to_bits(x):
    return np.ascontiguousarray(norm(x)).view(np.uint32)


def cmul_fast(ar, ai, br, bi, conj):
    if conj:
        bi = -bi
    rr = norm(ar * br)
    ii = norm(ai * bi)
    ri = norm(ar * bi)
    ir = norm(ai * br)
    return norm(rr - ii), norm(ri + ir)


def dot_fast(terms, shape):
    """terms: list of (a, b, conj), a and b complex pattern arrays broadcastable to shape."""
    acc_r = np.zeros(shape, dtype=np.float32)
    acc_i = np.zeros(shape, dtype=np.float32)
    for a, b, conj in terms:
        ar, ai = split(a)
        br, bi = split(b)
        pr, pi = cmul_fast(to_f32(ar), to_f32(ai), to_f32(br), to_f32(bi), conj)
        acc_r = norm(acc_r + np.broadcast_to(pr, shape))
        acc_i = norm(acc_i + np.broadcast_to(pi, shape))
    return join(to_bits(acc_r), to_bits(acc_i))


def dot_exact(terms, shape):
    out = np.zeros(shape, dtype=np.uint64)
    bt = [(np.broadcast_to(np.asarray(a, dtype=np.uint64), shape),
           np.broadcast_to(np.asarray(b, dtype=np.uint64), shape), conj) for a, b, conj in terms]
    for idx in np.ndindex(*shape):
        acc = 0
        for a, b, conj in bt:
            acc = ust_fp.cadd(acc, ust_fp.cmul(int(a[idx]), int(b[idx]), conj))
        out[idx] = acc
    return out


def dot(terms, shape):
    try:
        return dot_fast(terms, shape)
    except RangeError:
        return dot_exact(terms, shape)


def as_u64(values):
    return np.array(values, dtype=np.uint64)


# op results, wide complex patterns before any narrowing

def hv(h, v):
    """h: N x M, v: M x L -> N x L."""
    n, m = h.shape
    terms = [(h[:, k][:, None], v[k, :][None, :], False) for k in range(m)]
    return dot(terms, (n, v.shape[1]))


def gram(g):
    """g: L x M -> L x L, B[i, j] = sum G[i, m] conj(G[j, m])."""
    l, m = g.shape
    terms = [(g[:, k][:, None], g[:, k][None, :], True) for k in range(m)]
    return dot(terms, (l, l))


def g_op(t, h, users, m):
    """t: L x 4, h: N x M (rows of the job) -> L x M."""
    rows = []
    for k, (nrx, nstr, row0, layer0) in enumerate(users):
        for q in range(nstr):
            l = layer0 + q
            terms = [(t[l, p], h[row0 + p, :m], False) for p in range(nrx)]
            rows.append(dot(terms, (m,)))
    return np.stack(rows)


def vx(g, x):
    """g: L x M, x: L x L -> M x L, V[m, l] = sum_j X[j, l] conj(G[j, m])."""
    l, m = g.shape
    terms = [(x[j, :][None, :], g[j, :][:, None], True) for j in range(l)]
    return dot(terms, (m, l))


def mf(h, users, m):
    """V[m, l] = 1 * conj(H[row0 + q, m])."""
    one = ust_fp.cpack(ust_fp.WIDE_ONE, 0)
    cols = []
    for nrx, nstr, row0, layer0 in users:
        for q in range(nstr):
            cols.append(dot([(one, h[row0 + q, :m], True)], (m,)))
    return np.stack(cols, axis=1)


def scale(v, s):
    sc = ust_fp.cpack(s, 0)
    return dot([(sc, v, False)], v.shape)


def narrow_wide(c):
    """Round a complex wide pattern to fp24 and widen it again, as the memory stores it."""
    return ust_fp.cwiden(ust_fp.cnarrow(int(c)))


def narrow_all(arr):
    out = np.zeros(arr.shape, dtype=np.uint64)
    for idx in np.ndindex(*arr.shape):
        out[idx] = narrow_wide(arr[idx])
    return out


def power(v):
    """Independent float64 sum of |v|^2."""
    total = 0.0
    for c in np.asarray(v).flat:
        z = ust_fp.cwide_to_complex(int(c))
        total += z.real * z.real + z.imag * z.imag
    return total


def check_sample(result, terms_of, indices):
    """Recompute result[idx] through ust_fp for each idx; return the mismatches."""
    bad = []
    for idx in indices:
        acc = 0
        for a, b, conj in terms_of(idx):
            acc = ust_fp.cadd(acc, ust_fp.cmul(int(a), int(b), conj))
        if acc != int(result[idx]):
            bad.append((idx, acc, int(result[idx])))
    return bad
