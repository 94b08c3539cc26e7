from fractions import Fraction

import numpy as np
import pytest

import bf
import ust_job as uj
import ust_model as um
import wmmse_float as wf
import wmmse_ref as wr

SHAPES = [
    (4, [(1, 1)] * 4),
    (8, [(2, 2), (1, 1), (4, 1)]),
    (16, [(4, 2)] * 4),
    (12, [(3, 2), (2, 2), (1, 1)]),
    (6, [(2, 2), (2, 2), (2, 2)]),
    (32, [(4, 1)] * 8),
]


def model_of(job):
    mem = uj.DictMemory()
    mem.load(job)
    return um.run_job(job.desc_words(), mem)


def factors_of(job, v):
    return um.user_factors(job.h, v, job.users, np.array(job.alpha), np.array(job.sigma2))


def start_v(job):
    return um.scale_to(um.matched_filter(job.h, job.users), job.power)


# number formats

# nearest-even rounding to bits significant bits, in exact arithmetic
def rne_fraction(x, bits):
    if x == 0:
        return 0.0
    f = Fraction(x)
    expo = 0
    mag = abs(f)
    while mag >= 2:
        mag /= 2
        expo += 1
    while mag < 1:
        mag *= 2
        expo -= 1
    scaled = mag * 2 ** (bits - 1)
    whole = int(scaled)
    frac = scaled - whole
    if frac > Fraction(1, 2) or (frac == Fraction(1, 2) and whole & 1):
        whole += 1
    value = Fraction(whole, 2 ** (bits - 1)) * Fraction(2) ** expo
    return float(value if f > 0 else -value)


def test_fp24_rounding_matches_exact():
    rng = np.random.default_rng(11)
    xs = rng.standard_normal(400) * 2.0 ** rng.integers(-40, 40, 400)
    # halfway cases: 17 significant bits with the last one set
    halves = (rng.integers(2**16, 2**17, 100) | 1).astype(np.float64) * 2.0**-16
    for x in np.concatenate([xs, halves, -halves]):
        assert bf.round_sig(x, 16) == rne_fraction(float(x), 16)


def test_wide_rounding_matches_float32():
    rng = np.random.default_rng(12)
    xs = rng.standard_normal(2000) * 2.0 ** rng.integers(-100, 100, 2000)
    assert np.array_equal(bf.wide(xs), xs.astype(np.float32).astype(np.float64))


def test_format_limits():
    assert bf.round_sig(2.0**-127, 16) == 0.0
    assert bf.round_sig((2.0 - 2.0**-17) * 2.0**-127, 16) == 2.0**-126
    assert np.isinf(bf.round_sig((2.0 - 2.0**-17) * 2.0**127, 16))
    assert bf.wide_value(0x80000001) == 0.0
    assert np.isinf(bf.wide_value(0x7F800000))
    assert bf.wide_bits(1.0) == 0x3F800000
    assert bf.wide_bits(1e-40) == 0


def test_block_floating_round_trip():
    rng = np.random.default_rng(13)
    for scale in (1e-3, 1.0, 3e4):
        mat = uj.cgauss(rng, (5, 9)) * scale
        img = bf.matrix_image(mat)
        back = bf.image_matrix(img, 5, 9)
        assert np.allclose(back, mat, rtol=0, atol=np.max(np.abs(mat)) * 2.0**-14)
        assert bf.matrix_image(back) == img


def test_output_conversion_rule():
    col = np.array([0.75 + 0.0j, -0.1 + 0.2j, 0.0])
    assert bf.bf_exponent(col) == 0
    re, im = bf.bf_quantize(col, 0)
    assert re[0] == 24576 and re[1] == -3277 and im[1] == 6554
    assert bf.bf_exponent(np.zeros(4)) == 0
    assert bf.bf_exponent(np.array([2.0**120])) == 121
    assert bf.bf_exponent(np.array([2.0**-126])) == -125
    # a part that rounds up to 2^15 saturates
    re, _ = bf.bf_quantize(np.array([(1.0 - 2.0**-17) + 0j]), 0)
    assert re[0] == 32767


# algebra

@pytest.mark.parametrize("m,users", SHAPES)
def test_push_through_equals_textbook(m, users):
    rng = np.random.default_rng(21 + m)
    job = uj.random_job(rng, m, users, snr_db=10.0, spread_db=20.0)
    v = start_v(job)
    fac = factors_of(job, v)
    u_list, w_list = wr.receivers(job.h, v, job.users, np.array(job.sigma2))
    phi, rhs = wr.normal_matrix(job.h, job.users, np.array(job.alpha), u_list, w_list)
    trace_b = np.trace(fac.b).real / fac.b.shape[0]
    for mu in (1e-3 * trace_b, 0.1 * trace_b, 10.0 * trace_b):
        x = np.linalg.solve(fac.b + mu * np.eye(fac.b.shape[0]), fac.d)
        v_push = fac.g.conj().T @ x
        v_text = wr.update(phi, rhs, mu)
        assert np.linalg.norm(v_push - v_text) <= 1e-9 * np.linalg.norm(v_text)
    assert abs(fac.wsr - np.dot(job.alpha, wr.rates(w_list))) <= 1e-9 * abs(fac.wsr)


@pytest.mark.parametrize("m,users", SHAPES)
def test_factor_identities(m, users):
    rng = np.random.default_rng(31 + m)
    job = uj.random_job(rng, m, users, snr_db=5.0, spread_db=10.0)
    v = start_v(job)
    fac = factors_of(job, v)
    for low, z, c, w in zip(fac.low, fac.z, fac.c, fac.w):
        assert np.allclose(c @ c.conj().T, w, rtol=1e-12, atol=1e-12 * np.abs(w).max())
        assert np.allclose(np.tril(c, -1), 0.0)
    assert np.allclose(fac.b, fac.b.conj().T)


@pytest.mark.parametrize("m,users", SHAPES)
def test_probe_power_equals_norm_of_v(m, users):
    rng = np.random.default_rng(41 + m)
    job = uj.random_job(rng, m, users, snr_db=15.0)
    fac = factors_of(job, start_v(job))
    trace_b = np.trace(fac.b).real / fac.b.shape[0]
    for mu in (1e-4 * trace_b, 1e-2 * trace_b, trace_b):
        pr = um.probe(fac.b, fac.d, mu, job.power * 1e6)
        assert pr.feasible
        want = um.power(fac.g.conj().T @ pr.x)
        assert abs(pr.p - want) <= 1e-9 * want


def test_probe_pivot_rule():
    b_mat = np.diag([4.0, 1.0]).astype(np.complex128)
    b_mat[0, 1] = b_mat[1, 0] = 2.0 * (1.0 - 2.0**-20)
    d_mat = np.eye(2, dtype=np.complex128)
    pr = um.probe(b_mat, d_mat, 0.0, 1.0)
    assert not pr.feasible and pr.cause == "pivot" and pr.fail_row == 1
    assert um.probe(b_mat, d_mat, 1e-3, 1e6).feasible
    # pivot exactly at 2^-14 of the row's diagonal is infeasible
    b_mat = np.array([[1.0, 1.0], [1.0, 1.0 + 2.0**-14 / (1.0 - 2.0**-14)]], dtype=np.complex128)
    pr = um.probe(b_mat, d_mat, 0.0, 1e12)
    assert not pr.feasible and pr.fail_row == 1


def test_probe_norm_and_saturation_rules():
    d_mat = np.eye(2, dtype=np.complex128)
    b_mat = np.eye(2, dtype=np.complex128) * 2.0**-10
    # ||Y||^2 = 2048 against 2^16 P
    assert um.probe(b_mat, d_mat, 0.0, 2.0**-5).feasible
    pr = um.probe(b_mat, d_mat, 0.0, 2.0**-5 * (1.0 - 2.0**-20))
    assert not pr.feasible and pr.cause == "norm"
    # P = 1 leaves the norms unscaled
    pr = um.probe(np.eye(2) * 2e-38, d_mat, 0.0, 1.0)
    assert not pr.feasible and pr.cause == "saturation"
    # below 2^-126 both layers are absent, and p = 0
    pr = um.probe(np.eye(2) * 1e-38, d_mat, 0.0, 1.0)
    assert pr.feasible and pr.p == 0.0 and not np.any(pr.x)


def test_probe_absent_layer():
    rng = np.random.default_rng(5)
    g = rng.standard_normal((4, 6)) + 1j * rng.standard_normal((4, 6))
    g[2] *= 2.0**-70
    b_mat = bf.wide(g @ g.conj().T)
    assert b_mat[2, 2] == 0.0 and np.all(b_mat[2, [0, 1, 3]] != 0.0)
    d_mat = np.diag([1.0, 2.0, 3.0, 4.0]).astype(np.complex128)
    d_mat[3, 2] = 0.5
    keep = [0, 1, 3]
    for mu in (0.0, 0.1):
        pr = um.probe(b_mat, d_mat, mu, 1e6)
        assert pr.feasible and not np.any(pr.x[2])
        # the same as the system with row and column 2 of A the identity and row 2 of D zero
        a = b_mat + mu * np.eye(4)
        a[2, :] = a[:, 2] = 0.0
        a[2, 2] = 1.0
        d_zero = d_mat.copy()
        d_zero[2] = 0.0
        x = np.linalg.solve(a, d_zero)
        assert np.allclose(pr.x, x, rtol=1e-10, atol=1e-12)
        y2 = float(np.real(np.trace(d_zero.conj().T @ np.linalg.solve(a, d_zero))))
        assert abs(pr.y2 - y2) <= 1e-10 * y2
        assert np.allclose(pr.x[keep], np.linalg.solve(a[np.ix_(keep, keep)], d_mat[keep]))


def test_search_absent_layers():
    # a zero diagonal does not fail probe 0, and every layer absent gives mu = 0 with no rounds
    b_mat = np.diag([1.0, 0.0]).astype(np.complex128)
    d_mat = np.eye(2, dtype=np.complex128) * 2.0
    found = um.search(b_mat, d_mat, 1.0, 3)
    assert not found.mu0_infeasible and found.probes[0].feasible
    # bounds from layer 0 alone: ||D||^2 = 4 and p(0) = 4
    assert found.mu_hi == um.f32_value(um.f32_bits(min(4.0 / 4.0, 1.0 * (2.0 - 1.0))))
    found = um.search(np.zeros((3, 3), dtype=np.complex128), np.eye(3, dtype=np.complex128), 1e-3, 4)
    assert found.mu == 0.0 and len(found.probes) == 1 and found.probes[0].p == 0.0
    # a failing pivot after an absent layer takes the fallback from the present rows only
    b_mat = np.array([[0.0, 0.0, 0.0], [0.0, 4.0, 2.0], [0.0, 2.0, 1.0]], dtype=np.complex128)
    found = um.search(b_mat, np.eye(3, dtype=np.complex128), 1.0, 1)
    assert found.probes[0].fail_row == 2
    assert found.mu_lo == um.f32_value(um.f32_bits(2.0**-14 * 1.0))


def test_search_quarter_points_on_bit_patterns():
    # with p(mu) = c / (1 + mu)^2 every probe is traceable
    b_mat = np.eye(1, dtype=np.complex128)
    d_mat = np.eye(1, dtype=np.complex128) * 2.0
    found = um.search(b_mat, d_mat, 1.0, 3)
    # p(0) = 4 > P, so mu_hi = min(4 / 4, 1 (2 - 1)) = 1 and mu_lo = 3 / (2 * 4)
    assert found.mu_hi == 1.0 and found.mu_lo == 0.375
    a, b = um.f32_bits(0.375), um.f32_bits(1.0)
    first_round = [um.f32_value(a + q * (b - a) // 4) for q in (1, 2, 3)]
    assert [pr.mu for pr in found.probes[1:4]] == first_round
    assert found.mu == 1.0 and not found.fail
    # exact root at 1: the bracket never leaves mu_hi, so one more probe runs there
    assert found.probes[-1].mu == 1.0 and len(found.probes) == 1 + 3 * 3 + 1


# near the bottom of the range a quarter point can fall below the smallest exponent field
def test_search_points_below_the_range_are_zero():
    assert um.f32_value(0x00600000) == 0.0 and um.f32_value(0x80000001) == 0.0
    assert um.f32_value(0x00800000) == 2.0**-126
    # p(0) = 4 P, mu_hi = 2^-125 and mu_lo flushes, so the first quarter point has exponent 0
    b_mat = np.eye(1, dtype=np.complex128) * 2.0**-125
    d_mat = np.eye(1, dtype=np.complex128) * 2.0**-61.5
    found = um.search(b_mat, d_mat, 1.0, 1)
    assert found.probes[0].feasible and found.mu_hi == 2.0**-125 and found.mu_lo == 0.0
    assert [pr.mu for pr in found.probes[1:4]] == [0.0, 2.0**-126, 1.5 * 2.0**-126]


def test_search_fail_when_final_probe_infeasible():
    b_mat = np.eye(2, dtype=np.complex128)
    d_mat = np.eye(2, dtype=np.complex128)

    def never(b, d, mu, budget):
        return um.Probe(mu, False, cause="norm")

    found = um.search(b_mat, d_mat, 0.1, 4, probe_fn=never)
    assert found.fail and found.mu0_infeasible
    # mu_lo from the fallback 2^-24 tr(B), mu_hi raised to at least 2^-13 max diag
    assert found.mu_lo == um.f32_value(um.f32_bits(2.0**-23))
    assert found.mu_hi == um.f32_value(um.f32_bits(max(2.0 / 0.4, 2.0**-13)))



# Scaling B by 2^80 and P by 2^-80 scales mu_lo, mu_hi, mu and every probe's p by 2^80 and
# ||X||_F^2 by 2^-160, far below the wide range, so the bracket must not change shape.
def test_search_norms_below_the_wide_range():
    rng = np.random.default_rng(23)
    job = uj.random_job(rng, 8, [(2, 1), (2, 2)], snr_db=12.0)
    fac = factors_of(job, start_v(job))
    low = um.search(fac.b, fac.d, job.power, 3)
    high = um.search(fac.b * 2.0**80, fac.d, job.power * 2.0**-80, 3)
    assert low.probes[0].feasible and low.mu_lo > 0.0 and low.mu_lo < low.mu_hi
    assert high.probes[0].x2 < 2.0**-126
    assert high.mu_lo == low.mu_lo * 2.0**80 and high.mu_hi == low.mu_hi * 2.0**80
    assert high.mu == low.mu * 2.0**80 and len(high.probes) == len(low.probes)
    for a, b in zip(low.probes, high.probes):
        assert a.feasible == b.feasible and abs(b.p * 2.0**80 - a.p) <= 1e-12 * a.p
    assert np.allclose(high.x * 2.0**80, low.x, rtol=1e-12, atol=0.0)




@pytest.mark.parametrize("budget", [2.0**-126, 1.5 * 2.0**-101, 1.0, 3.0, 2.0**100, 1.9 * 2.0**127])
def test_budget_shift(budget):
    shift = um.budget_shift(budget)
    assert 1.0 <= budget * 2.0 ** (2 * shift) < 4.0
    assert -63 <= shift <= 63


# The saturation rule reads ||Y||^2, ||X||^2 and p times 2^2c. B = b and D = delta give
# ||X||^2 = delta^2 / b^2, set here to 0.99 and 1.01 of the largest wide value after scaling,
# with b = 2^-120 so that ||Y||^2 2^2c stays near 2^8, below 2^16 P 2^2c.
@pytest.mark.parametrize("budget", [2.0**-126, 1.5 * 2.0**-101, 1.0, 3.0, 2.0**100, 1.9 * 2.0**127])
def test_probe_norm_at_the_top_of_the_wide_range(budget):
    shift = um.budget_shift(budget)
    b_mat = np.eye(1, dtype=np.complex128) * 2.0**-120
    for ratio, feasible in ((0.99, True), (1.01, False)):
        delta = np.sqrt(ratio * bf.WIDE_MAX) * 2.0 ** (-120 - shift)
        pr = um.probe(b_mat, np.eye(1, dtype=np.complex128) * delta, 0.0, budget)
        assert pr.feasible == feasible and (feasible or pr.cause == "saturation")
        assert abs(pr.x2 * 2.0 ** (2 * shift) / (ratio * bf.WIDE_MAX) - 1.0) < 1e-12


# ||X||^2 = 2^8 saturates against P = 2^-126, where c = 63, and ||X||^2 = 2^190 does not
# against P = 2^100, where c = -50
def test_saturation_rule_follows_the_budget():
    b_mat = np.eye(1, dtype=np.complex128) * 2.0**-120
    pr = um.probe(b_mat, np.eye(1, dtype=np.complex128) * 2.0**-116, 0.0, 2.0**-126)
    assert pr.x2 == 2.0**8 and pr.y2 <= um.SEARCH_LIMIT * 2.0**-126
    assert not pr.feasible and pr.cause == "saturation"
    b_mat = np.eye(1, dtype=np.complex128) * 2.0**-80
    pr = um.probe(b_mat, np.eye(1, dtype=np.complex128) * 2.0**15, 0.0, 2.0**100)
    assert pr.x2 == 2.0**190 and pr.feasible and pr.p == 2.0**110


# With mu = 0 the V that leaves the array times 2^c is scaled back by 2^-c when its power is
# within P, which gives fp24(G^H X) itself, and to P when its power exceeds P.
@pytest.mark.parametrize("budget", [2.0**-126, 2.0**-100, 1.0, 2.0**100, 1.9 * 2.0**127])
def test_update_removes_the_shift(budget):
    rng = np.random.default_rng(31)
    g = uj.cgauss(rng, (3, 8))
    x = uj.cgauss(rng, (3, 3))
    v = bf.fp24(g.conj().T @ x)
    for ratio in (0.5, 1.0):
        x_at = x * np.sqrt(ratio * budget / um.power(v))
        found = um.Search(0.0, x_at, False, False)
        assert np.array_equal(um.update_v(g, found, budget), bf.fp24(g.conj().T @ x_at))
    found = um.Search(0.0, x * np.sqrt(3.0 * budget / um.power(v)), False, False)
    assert abs(um.power(um.update_v(g, found, budget)) / budget - 1.0) <= 2.0**-14
    found = um.Search(0.5, x * np.sqrt(0.2 * budget / um.power(v)), False, False)
    assert abs(um.power(um.update_v(g, found, budget)) / budget - 1.0) <= 2.0**-14


# B = 2^120 and D = 2^-10 give X = 2^-130 and p(0) = 2^-140, below 2^-64 P for P = 2^120. At
# c = -60 the V that leaves the array, 2^-130, flushes in fp24, and at c_0 = 70 it is exact.
def test_second_run_of_probe_zero():
    g = np.eye(1, dtype=np.complex128) * 2.0**60
    d_mat = np.eye(1, dtype=np.complex128) * 2.0**-10
    budget = 2.0**120
    found = um.search(g @ g.conj().T, d_mat, budget, 3)
    first = found.probes[0]
    assert found.mu == 0.0 and not found.fail and len(found.probes) == 1 and first.p == 2.0**-140
    assert found.second is not None and found.second.feasible and found.shift == 70
    assert np.array_equal(found.x, first.x) and first.x[0, 0] == 2.0**-130
    assert um.update_v(g, found, budget)[0, 0] == 2.0**-70
    assert um.update_v(g, um.Search(0.0, first.x, False, False), budget)[0, 0] == 0.0


# the run is taken only for 0 < p(0) < 2^-64 P, and c_0 puts p(0) 2^2c_0 in [1, 4)
@pytest.mark.parametrize("budget", [2.0**-126, 1.0, 2.25, 2.0**100])
def test_second_run_threshold(budget):
    b_mat = np.eye(1, dtype=np.complex128)
    at = um.search(b_mat, np.eye(1, dtype=np.complex128) * np.sqrt(2.0**-64 * budget), budget, 3)
    assert at.probes[0].p == 2.0**-64 * budget and at.second is None
    assert at.shift == um.budget_shift(budget)
    below = um.search(b_mat, np.eye(1, dtype=np.complex128) * np.sqrt(0.75 * 2.0**-64 * budget), budget, 3)
    p0 = below.probes[0].p
    assert below.second is not None and below.mu == 0.0 and not below.fail
    assert below.shift == um.budget_shift(p0) and 1.0 <= p0 * 2.0 ** (2 * below.shift) < 4.0
    assert below.shift - um.budget_shift(budget) in (32, 33)
    absent = um.search(np.zeros((2, 2), dtype=np.complex128), np.eye(2, dtype=np.complex128), budget, 3)
    assert absent.probes[0].p == 0.0 and absent.second is None


# the saturation rule of the second run reads X at c_0, and a saturated X fails the search
def test_second_run_saturates():
    first = um.probe(np.eye(1, dtype=np.complex128), np.eye(1, dtype=np.complex128), 0.0, 1.0)
    assert first.feasible and um.second_run(first, 63).feasible
    failed = um.second_run(first, 64)
    assert not failed.feasible and failed.cause == "saturation"

    def tall_x(b, d, mu, budget, **kwargs):
        x = np.eye(1, dtype=np.complex128) * 2.0**80
        y = np.eye(1, dtype=np.complex128) * 2.0**-50
        return um.Probe(mu, True, 2.0**-100, 2.0**-100, 2.0**160, x, low=np.eye(1), y=y)

    found = um.search(np.eye(1, dtype=np.complex128), np.eye(1, dtype=np.complex128), 1.0, 3, probe_fn=tall_x)
    assert found.shift == 50 and found.mu == 0.0 and found.fail
    assert not found.second.feasible and found.second.cause == "saturation"


# jobs

def check_invariants(res):
    assert res.code == um.ST_OK
    budget = res.desc.power
    p = um.power(res.v_emitted())
    assert p <= budget * (1.0 + 2.0**-8)
    if res.mu > 0.0:
        assert p >= 0.97 * budget
    for a, b in zip(res.wsr, res.wsr[1:]):
        assert b >= a * (1.0 - 1e-3)
    stops = [bit for bit in (um.BIT_NONMONOTONE, um.BIT_CONVERGED, um.BIT_SEARCH_FAIL) if res.status & bit]
    assert len(stops) <= 1
    kind = {um.BIT_NONMONOTONE: "nonmonotone", um.BIT_CONVERGED: "converged",
            um.BIT_SEARCH_FAIL: "search_fail"}.get(stops[0] if stops else None, "limit")
    assert (res.n, kind, res.emit) in res.outcomes()
    assert bool(res.status & um.BIT_START_V) == (res.emit == 1)
    assert (res.mu == 0.0) if res.emit == 1 else True


RANDOM_JOBS = [
    (4, [(1, 1)] * 4, -5.0, 0.0, False),
    (8, [(2, 2), (2, 1), (1, 1)], 10.0, 20.0, True),
    (16, [(4, 2)] * 4, 30.0, 0.0, False),
    (16, [(4, 1)] * 4, 20.0, 40.0, True),
    (12, [(3, 2), (1, 1), (4, 2), (2, 1)], 0.0, 40.0, False),
    (4, [(2, 2), (2, 2)], 30.0, 0.0, False),
    (24, [(4, 2)] * 6 + [(1, 1)] * 4, 15.0, 30.0, True),
    (64, [(4, 1)] * 16, -5.0, 40.0, False),
]


@pytest.mark.parametrize("case", range(len(RANDOM_JOBS)))
def test_random_job_invariants(case):
    m, users, snr, spread, warm = RANDOM_JOBS[case]
    rng = np.random.default_rng(100 + case)
    job = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, warm=warm, iters=5, rounds=6,
                        power=float(2.0 ** rng.integers(-4, 5)))
    res = model_of(job)
    check_invariants(res)
    assert res.record_words[3] == res.n
    assert um.power(res.v_history[0]) <= job.power * (1.0 + 2.0**-7)
    # every reported WSR rates the V it is said to rate
    for j, value in enumerate(res.wsr):
        want = um.sum_rate(job.h, res.v_history[j], job.users, np.array(job.alpha), np.array(job.sigma2))
        assert abs(value - want) <= 1e-9 * abs(want)


def test_model_close_to_float_run():
    rng = np.random.default_rng(7)
    job = uj.random_job(rng, 16, [(2, 2), (2, 1), (4, 2), (1, 1)], snr_db=10.0, spread_db=10.0, iters=4)
    res = model_of(job)
    ref = wf.wmmse(job.h, job.users, np.array(job.alpha), np.array(job.sigma2), job.power,
                   res.v_history[0], 4, job.rounds, stop_rules=False)
    assert np.allclose(ref.wsr_all, res.wsr_all, rtol=1e-3)


def test_warm_start_scaled_down_only():
    rng = np.random.default_rng(8)
    job = uj.random_job(rng, 8, [(2, 1), (2, 1)], warm=True)
    job.v_warm = bf.image_matrix(bf.matrix_image((job.v_warm * 0.1).T), 2, 8).T
    res = model_of(job)
    assert np.array_equal(res.v_history[0], job.v_warm)
    job.v_warm = bf.image_matrix(bf.matrix_image((job.v_warm * 100.0).T), 2, 8).T
    res = model_of(job)
    assert abs(um.power(res.v_history[0]) - job.power) <= 1e-3 * job.power


def test_matched_filter_start():
    rng = np.random.default_rng(9)
    job = uj.random_job(rng, 8, [(2, 2), (3, 1)], iters=1)
    res = model_of(job)
    v1 = res.v_history[0]
    mf = np.stack([job.h[0].conj(), job.h[1].conj(), job.h[2].conj()], axis=1)
    assert np.allclose(v1, mf * np.sqrt(job.power / um.power(mf)), rtol=2.0**-15)
    assert np.array_equal(v1, bf.fp24(v1))
    assert res.n == 1 and res.emit == 2



# seed 27 has a part whose fp24 rounding differs between the rounded factor and the float64 one
def test_scale_factor_rounded_to_wide():
    rng = np.random.default_rng(27)
    v = bf.fp24(uj.cgauss(rng, (16, 4)))
    exact = np.sqrt(3.0 / um.power(v))
    factor = float(bf.wide(exact))
    assert np.array_equal(um.scale_to(v, 3.0), bf.fp24(v * factor))
    assert not np.array_equal(bf.fp24(v * factor), bf.fp24(v * exact))


# 2^-171 and 2^159 lie outside the wide range and are applied as 2^-85 then 2^-86, and as 2^79
# then 2^80
@pytest.mark.parametrize("part,budget,result", [(2.0**120, 2.0**-100, 2.0**-51), (2.0**-110, 2.0**100, 2.0**49)])
def test_scale_factor_outside_the_wide_range(part, budget, result):
    v = np.full((4, 1), part, dtype=np.complex128)
    assert np.array_equal(um.scale_to(v, budget), np.full((4, 1), result))
    rng = np.random.default_rng(25)
    v = bf.fp24(uj.cgauss(rng, (6, 2)) * part)
    scaled = um.scale_to(v, budget)
    assert np.array_equal(scaled, bf.fp24(scaled))
    assert np.allclose(scaled, v * np.sqrt(budget / um.power(v)), rtol=2.0**-15, atol=0.0)
    assert abs(um.power(scaled) / budget - 1.0) <= 2.0**-14


# a warm V of power near 2^244 against P = 2^-100, and a matched filter of power near 2^-217
# against P = 2^100
def test_start_scaled_outside_the_wide_range():
    rng = np.random.default_rng(26)
    job = uj.random_job(rng, 6, [(2, 1), (1, 1)], power=2.0**-100, iters=1, warm=True)
    job.v_warm = bf.image_matrix(bf.matrix_image(uj.cgauss(rng, (2, 6)) * 2.0**120), 2, 6).T
    res = model_of(job)
    assert um.power(job.v_warm) > 2.0**240
    assert abs(um.power(res.v_history[0]) / job.power - 1.0) <= 2.0**-14
    job = uj.random_job(rng, 6, [(2, 1), (1, 1)], power=2.0**100, iters=1)
    job.h = bf.image_matrix(bf.matrix_image(job.h * 2.0**-110), 3, 6)
    res = model_of(job)
    v1 = res.v_history[0]
    mf = um.matched_filter(job.h, job.users)
    assert um.power(mf) < 2.0**-200
    assert np.allclose(v1, mf * np.sqrt(job.power / um.power(mf)), rtol=2.0**-15, atol=0.0)


# stopping rules

def guard_job(seed):
    rng = np.random.default_rng(seed)
    return uj.random_job(rng, 8, [(2, 2), (1, 1), (4, 2)], snr_db=30.0, spread_db=20.0, iters=8, rounds=1)


@pytest.mark.parametrize("seed,stop", [(10, 3), (2, 4)])
def test_guard_emits_earlier_v(seed, stop):
    # one search round leaves mu coarse, and the sum-rate falls clearly at iteration stop
    res = model_of(guard_job(seed))
    assert res.status & um.BIT_NONMONOTONE and not res.status & um.BIT_CONVERGED
    assert res.n == stop - 1 and res.emit == stop - 1
    assert res.wsr == res.wsr_all[: stop - 1]
    assert res.wsr_all[stop - 1] < res.wsr_all[stop - 2] * (1.0 - 2.0**-10)
    assert np.array_equal(res.v, res.v_history[stop - 2]) and res.mu == res.mus[stop - 2]
    assert res.outcomes() == {(stop - 1, "nonmonotone", stop - 1)}


def test_convergence_threshold_stops():
    rng = np.random.default_rng(10)
    job = uj.random_job(rng, 8, [(2, 1), (2, 1), (2, 1)], snr_db=10.0, iters=8, threshold=0.5)
    res = model_of(job)
    assert res.status & um.BIT_CONVERGED and res.n == 2 and res.emit == 2
    assert res.mu == res.mus[1]
    job = uj.random_job(rng, 8, [(2, 1), (2, 1), (2, 1)], snr_db=10.0, iters=8, threshold=0.0)
    res = model_of(job)
    assert not res.status & um.BIT_CONVERGED



# A channel that flushes whole on load gives W_k = I and rates of exactly zero, so no margin is
# left: the guard passes, the convergence test stops the job at iteration 2, and neither is open.
def test_zero_rates_open_no_stop():
    rng = np.random.default_rng(27)
    job = uj.random_job(rng, 6, [(3, 1), (2, 2)], iters=3, rounds=3, threshold=0.5)
    job.h = job.h * 2.0**-140
    res = model_of(job)
    assert res.wsr_all == [0.0, 0.0, 0.0] and res.status == um.BIT_CONVERGED
    assert res.n == 2 and res.emit == 2 and res.mu == 0.0 and not np.any(res.v)
    assert res.outcomes() == {(2, "converged", 2)} and not res.open_decisions


# rows of HV as (part, ...) per row, sigma^2 and the s_k of the rule
SHIFT_CASES = {
    "zero rows, sigma^2 1": ([[0j, 0j]], 1.0, 0),
    "zero rows, sigma^2 3.99": ([[0j]], 3.99, 0),
    "zero rows, sigma^2 4": ([[0j]], 4.0, 1),
    "zero rows, sigma^2 0.5": ([[0j]], 0.5, -1),
    "zero rows, sigma^2 2^-120": ([[0j], [0j]], 2.0**-120, -60),
    "zero rows, top of the range": ([[0j]], 1.344e38, 63),
    "zero rows, bottom of the range": ([[0j]], 2.0**-126, -63),
    "parts that flush": ([[2.0**-127, 2.0**-130 * 1j]], 2.0**-126, -63),
    "noise term": ([[2.0**-6, 0.03j]], 1.0, 0),
    "noise term at 2^40": ([[2.0**10, -2.0**10 * 1j]], 2.0**40, 20),
    "row term": ([[0.3 + 0.2j]], 1.0, 2),
    "row term at 2^-120": ([[2.0**-62, 0j]], 2.0**-120, -58),
    "row term, largest part imaginary in row 2": ([[0.1, 0.1j], [0.2, -0.75j]], 1.0, 3),
    "third term": ([[2.0**70]], 1.0, 50),
    "third term, odd exponent": ([[9.2376, 9.2376j]], bf.wide_value(0x022AAAAB), -12),
    "third term at the bottom of the range": ([[0.25]], 2.0**-126, -13),
    "row and third terms equal": ([[2.0**46 * 1.99]], 1.0, 50),
    "row term one above the third term": ([[2.0**47]], 1.0, 50),
    "row term one below the third term": ([[2.0**45 * 1.5]], 1.0, 49),
    "third and fourth terms equal": ([[2.0**110 * 1.5]], 1.0, 50),
    "fourth term one above the third term": ([[2.0**111]], 1.0, 51),
    "fourth term": ([[2.0**120, 0.5j]], 1.0, 60),
    "fourth term, user 0 of two rows at 2^60": ([[2.0**60 / np.sqrt(3.0), 0j]], bf.wide_value(0x052AAAAB), -1),
    "fourth term at the bottom of the range": ([[2.0**53 * 1.5]], 2.0**-126, -7),
    "fourth and last terms equal": ([[2.0**123 * 1.9]], 1.0, 63),
    "last term": ([[2.0**124]], 1.0, 63),
    "last term at the bottom of the range": ([[2.0**61]], 2.0**-126, 0),
    "last term, odd exponent": ([[2.0**70]], 2.0**-123, 1),
    "saturated part": ([[np.inf]], 1.0, 63),
    "part that saturates when held": ([[0.5, -(2.0**130) * 1j]], 1.0, 63),
    "saturated part, top of the range": ([[-np.inf * 1j]], 1.5 * 2.0**127, 113),
    "saturated part, bottom of the range": ([[np.inf]], 2.0**-126, 0),
    "saturated part, fourth term": ([[np.inf]], 2.0**20, 68),
    "noise and row terms equal": ([[2.0**-4]], 1.0, 0),
    "row term one above the noise term": ([[2.0**-3]], 1.0, 1),
    "part that rounds up to 2": ([[2.0 - 2.0**-30]], 1.0, 5),
    "largest part below 2 when held": ([[2.0 - 2.0**-23]], 1.0, 4),
}


@pytest.mark.parametrize("case", SHIFT_CASES)
def test_user_shift(case):
    rows, sigma2, shift = SHIFT_CASES[case]
    assert um.user_shift(np.array(rows, dtype=np.complex128), sigma2) == shift
    assert 2.0**-126 <= sigma2 * 2.0 ** (-2 * shift) < 4.0


# The five terms of s_k in turn, and the one that sets it: the first two (noise or row), the third,
# the fourth or the last. A term sets s_k only where it changes the value before it.
def shift_stages(sigma2, top):
    noise = um.unbiased_exponent(sigma2)
    value = noise // 2
    setter = "noise"
    if top is not None and top + 4 > value:
        value, setter = top + 4, "row"
    if (noise + 100) // 2 < value:
        value, setter = (noise + 100) // 2, "third"
    if top is not None and top - 60 > value:
        value, setter = top - 60, "fourth"
    if (noise + 126) // 2 < value:
        value, setter = (noise + 126) // 2, "last"
    return value, setter


# A draw spreads the largest part from far below the noise to far above it, and an extreme one
# takes the noise or a part to an end of the wide range, to 2^128 or to below 2^-126.
def drawn_rows(rng, noise):
    rows = uj.cgauss(rng, (int(rng.integers(1, 5)), int(rng.integers(1, 17))))
    top = noise / 2 + rng.uniform(-80.0, 140.0)
    rows *= 2.0 ** (np.clip(top, -150.0, 140.0) - rng.integers(0, 40, rows.shape))
    rows[rng.random(rows.shape) < 0.2] = 0.0
    return rows


def extreme_rows(rng, noise):
    rows = drawn_rows(rng, noise)
    pick = int(rng.integers(6))
    if pick == 0:
        rows[:] = 0.0
    elif pick == 1:
        rows.flat[0] = bf.WIDE_MAX
    elif pick == 2:
        rows.flat[0] = np.inf * (1j if rng.random() < 0.5 else 1.0)
    elif pick == 3:
        rows *= 2.0**-160
        rows.flat[0] = bf.MIN_NORMAL
    elif pick == 4:
        rows *= 2.0**-160
    else:
        rows.flat[0] = complex(2.0**64, -(2.0**64))
    return rows


def extreme_noise(rng):
    pick = int(rng.integers(4))
    if pick == 0:
        return bf.MIN_NORMAL
    if pick == 1:
        return bf.WIDE_MAX
    return float(bf.wide(rng.uniform(1.0, 2.0 - 2.0**-20) * 2.0 ** (-126 if pick == 2 else 127)))


# the properties that the rule promises, on drawn rows and on rows at the ends of the range
def test_user_shift_properties():
    rng = np.random.default_rng(41)
    seen = dict.fromkeys(("noise", "row", "third", "fourth", "last", "zero rows", "saturated part",
                          "flushed product"), 0)
    for trial in range(12000):
        extreme = trial % 3 == 0
        noise = int(rng.integers(-126, 128))
        sigma2 = float(bf.wide(rng.uniform(1.0, 2.0 - 2.0**-20) * 2.0**noise))
        if extreme and rng.random() < 0.5:
            sigma2 = extreme_noise(rng)
            noise = um.unbiased_exponent(sigma2)
        rows = extreme_rows(rng, noise) if extreme else drawn_rows(rng, noise)
        shift = um.user_shift(rows, sigma2)
        scale = 2.0**-shift
        scaled_noise = sigma2 * scale**2

        real, imag = bf.wide(rows.real), bf.wide(rows.imag)
        parts = np.abs(np.concatenate([real.ravel(), imag.ravel()]))
        parts = parts[parts > 0.0]
        saturated = bool(np.any(np.isinf(parts)))
        top = None
        if parts.size:
            top = 128 if saturated else um.unbiased_exponent(float(np.max(parts)))
        value, setter = shift_stages(sigma2, top)
        assert shift == value
        seen[setter] += 1
        seen["zero rows"] += top is None
        seen["saturated part"] += saturated

        # every job
        assert 2.0**-126 <= scaled_noise < 4.0

        # scaled parts and the scaled diagonal, finite parts only
        held = parts[np.isfinite(parts)] * scale
        diagonal = np.sum(np.where(np.isfinite(real), real, 0.0) ** 2 + np.where(np.isfinite(imag), imag, 0.0) ** 2,
                          axis=1) * scale**2 + scaled_noise
        if setter in ("noise", "row"):
            assert np.all(held < 2.0**-3) and np.all(diagonal < 5.0)
        if setter == "third":
            assert scaled_noise >= 2.0**-100
            assert float(np.max(parts)) ** 2 > 2.0**90 * sigma2
        if setter in ("fourth", "last"):
            assert scaled_noise < 2.0**-100
        if setter != "last":
            assert np.all(held < 2.0**61) and np.all(diagonal < 2.0**127)
        else:
            assert shift >= 0 and np.all(held <= parts[np.isfinite(parts)])

        # products of scaled parts that flush
        held = held[(held >= bf.MIN_NORMAL) & (held <= bf.WIDE_MAX)]
        products = np.outer(held, held)
        flushed = products[products < bf.MIN_NORMAL]
        if setter not in ("fourth", "last"):
            assert np.all(flushed < 2.0**-26 * scaled_noise)
        seen["flushed product"] += flushed.size > 0
    assert min(seen.values()) > 100, seen


# user 0 of two receives user 1's two layers near 2^(expo + 8) against its noise power
def strong_interference_job(noise, expo=0):
    rng = np.random.default_rng(3)
    parts = rng.uniform(0.5, 1.0, (2, 4, 6)) * rng.choice([-1.0, 1.0], (2, 4, 6))
    h = bf.image_matrix(bf.matrix_image((parts[0] + 1j * parts[1]) * 2.0 ** (expo + 8)), 4, 6)
    sigma2 = [noise, float(bf.wide(np.mean(np.abs(h) ** 2) / 100.0))]
    return uj.Job(m=6, users=[(2, 1), (2, 2)], alpha=[1.0, 1.5], sigma2=sigma2, power=1.0, h=h, iters=2,
                  rounds=3)


# With the noise at 2^-90 the third term sets s_0 = 5, and at 2^-70 the row term sets s_0 = 12.
# The scaled R'_0 stays in range either way, and a noise power this far below the interference
# leaves every rate as it is.
def test_strong_interference_held_in_range():
    runs = [model_of(strong_interference_job(noise)) for noise in (2.0**-90, 2.0**-70)]
    assert [res.iterations[0].factors.shifts[0] for res in runs] == [5, 12]
    for res in runs:
        assert res.status == 0 and res.n == 2
        for it in res.iterations:
            fac = it.factors
            assert not it.numeric and fac.rates[0] > 1.0
            assert np.max(np.abs(fac.low[0])) ** 2 * 2.0 ** (-2 * fac.shifts[0]) < 2.0**-100 * bf.WIDE_MAX
    assert runs[0].wsr_all == runs[1].wsr_all and np.array_equal(runs[0].v, runs[1].v)


# largest diagonal entry of R'_0 on V_1
def first_diagonal(job, res):
    interference = job.h[:2] @ res.v_history[0][:, 1:]
    return float(np.max(np.sum(np.abs(interference) ** 2, axis=1))) + job.sigma2[0]


# At the smallest noise power R'_0 lies far above 2^226 sigma_0^2. With the rows raised by 2^46
# the fourth term sets s_0 = -6 and R'_0 lies near 2^108, and with 2^52 the last term sets s_0 = 0
# and R'_0 lies near 2^120. The scaled R'_0 stays below 2^127, so no pivot saturates and the jobs
# differ by powers of two only.
def test_smallest_noise_held_in_range():
    runs = [model_of(strong_interference_job(2.0**-126, expo)) for expo in (46, 52)]
    for res, shift in zip(runs, (-6, 0)):
        assert res.status == 0 and res.n == 2
        for it in res.iterations:
            fac = it.factors
            assert not it.numeric and fac.rates[0] > 1.0 and fac.shifts[0] == shift
            assert np.max(np.abs(fac.low[0])) ** 2 * 2.0 ** (-2 * shift) < 2.0**127
    jobs = [strong_interference_job(2.0**-126, expo) for expo in (46, 52)]
    assert [np.log2(first_diagonal(job, res)) // 1 for job, res in zip(jobs, runs)] == [107, 119]
    assert runs[0].wsr_all == pytest.approx(runs[1].wsr_all, rel=1e-12)


# With the rows raised by 2^58 R'_0 itself lies above the wide range, and the last term sets
# s_0 = 0, so the pivots of the scaled R'_0 saturate. The reciprocal square roots of the saturated
# pivots are zero, so Z_0 = 0, the rate is exactly zero and layer 0 is absent (in iteration 2
# because its column of V_2 is zero).
def test_saturated_scaled_pivot_sets_numeric():
    job = strong_interference_job(2.0**-126, 58)
    res = model_of(job)
    assert res.status == um.BIT_NUMERIC and res.n == 2
    for it in res.iterations:
        fac = it.factors
        assert it.numeric and fac.rates[0] == 0.0 and fac.rates[1] > 1.0
        assert fac.shifts[0] == 0 and fac.shifts[1] > 50
        assert not np.any(fac.z[0]) and not np.any(fac.g[0]) and fac.b[0, 0] == 0.0
        assert np.any(np.isinf(np.diag(fac.low[0])))
    assert first_diagonal(job, res) > bf.WIDE_MAX
    assert not np.any(res.v[:, 0])


def test_single_iteration_reports_start_rate():
    rng = np.random.default_rng(14)
    job = uj.random_job(rng, 8, [(2, 2), (2, 2)], iters=1)
    res = model_of(job)
    assert res.n == 1 and res.emit == 2 and not res.status & um.BIT_START_V


# corner cases of the search

def test_budget_met_at_mu_zero():
    rng = np.random.default_rng(5)
    job = uj.random_job(rng, 16, [(4, 1)], snr_db=20.0, iters=3, rounds=4)
    res = model_of(job)
    check_invariants(res)
    assert all(it.search.mu == 0.0 and len(it.search.probes) == 1 for it in res.iterations)
    assert res.mu == 0.0 and not res.status & um.BIT_START_V
    assert um.power(res.v_emitted()) <= job.power * (1.0 + 2.0**-8)


def test_identical_channels():
    rng = np.random.default_rng(15)
    h = uj.cgauss(rng, (1, 8))
    h = np.vstack([h, h, uj.cgauss(rng, (2, 8))])
    job = uj.random_job(rng, 8, [(1, 1), (1, 1), (2, 2)], snr_db=15.0, h=h, iters=4)
    res = model_of(job)
    check_invariants(res)
    first = res.iterations[0].search
    assert first.probes[0].cause == "pivot" and first.probes[0].fail_row == 1
    assert res.status & um.BIT_MU0_INFEASIBLE
    assert not res.status & um.BIT_SEARCH_FAIL
    diag = np.real(np.diag(um.user_factors(job.h, res.v_history[0], job.users, np.array(job.alpha),
                                           np.array(job.sigma2), stored=True).b))
    assert first.mu_lo == um.f32_value(um.f32_bits(2.0**-14 * min(diag[:2])))


@pytest.mark.parametrize("snr", [-5.0, 10.0, 30.0])
def test_weak_user_40db_down(snr):
    rng = np.random.default_rng(16)
    job = uj.random_job(rng, 16, [(4, 1)] * 3 + [(2, 2)], snr_db=snr, spread_db=0.0, iters=6)
    job.h[-2:, :] *= 0.01
    res = model_of(job)
    check_invariants(res)
    assert all(np.isfinite(res.wsr))


def test_review_case_wide_spread_low_snr():
    rng = np.random.default_rng(17)
    job = uj.random_job(rng, 64, [(4, 1)] * 16, snr_db=-5.0, spread_db=40.0, iters=8, rounds=6)
    res = model_of(job)
    check_invariants(res)
    for v in res.v_history[1:]:
        assert um.power(v) <= job.power * (1.0 + 2.0**-8)


# validation

def good_job():
    rng = np.random.default_rng(18)
    return uj.random_job(rng, 8, [(2, 2), (1, 1)], base=0x10000)


def set_field(words, idx, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    words[idx] = (words[idx] & ~mask) | ((value << lsb) & mask)


REJECTS = {
    um.RJ_M: [("w", 0, 0, 7, 3), ("w", 0, 0, 7, 65)],
    um.RJ_K: [("w", 0, 8, 5, 0), ("w", 0, 8, 5, 17)],
    um.RJ_NRX: [("w", 16, 0, 3, 0), ("w", 20, 0, 3, 5)],
    um.RJ_NSTR: [("w", 16, 8, 2, 0), ("w", 16, 8, 2, 3), ("w", 20, 8, 2, 2)],
    um.RJ_ITERS: [("w", 0, 16, 4, 0), ("w", 0, 16, 4, 9)],
    um.RJ_ROUNDS: [("w", 0, 20, 4, 0), ("w", 0, 20, 4, 11)],
    um.RJ_POWER: [("f", 2, 0x00000000), ("f", 2, 0xBF800000), ("f", 2, 0x7F800000), ("f", 2, 0x00400000)],
    um.RJ_ALPHA: [("f", 21, 0x80000000 | 0x3F800000), ("f", 17, 0x7FC00000)],
    um.RJ_SIGMA: [("f", 18, 0x0), ("f", 22, 0xFF800000)],
    um.RJ_THRESH: [("f", 3, 0xBC000000), ("f", 3, 0x7F800000)],
    um.RJ_H_ADDR: [("f", 4, 0x10420)],
    um.RJ_V_ADDR: [("f", 6, 0x16004)],
    um.RJ_REC_ADDR: [("f", 7, 0x17401)],
}


@pytest.mark.parametrize("reason,edit", [(r, e) for r, edits in REJECTS.items() for e in edits])
def test_reject_reason(reason, edit):
    job = good_job()
    words = job.desc_words()
    if edit[0] == "w":
        set_field(words, *edit[1:])
    else:
        words[edit[1]] = edit[2]
    res = um.run_job(words, {})
    assert res.code == um.ST_REJECTED and res.reason == reason
    assert res.status == um.ST_REJECTED | (reason << 8)
    assert res.record_written == (reason != um.RJ_REC_ADDR)
    if res.record_written:
        assert res.record_words == [res.status, job.tag] + [0] * 14
        assert res.footprint() == set(range(job.rec_addr, job.rec_addr + 64))
    else:
        assert res.footprint() == set()


def test_reject_layers():
    rng = np.random.default_rng(19)
    job = uj.random_job(rng, 4, [(2, 2), (2, 2), (1, 1)])
    assert um.run_job(job.desc_words(), {}).reason == um.RJ_LAYERS
    job = uj.random_job(rng, 32, [(2, 2)] * 9)
    assert um.run_job(job.desc_words(), {}).reason == um.RJ_LAYERS
    assert um.run_job(job.desc_words(), {}, um.SMALL).reason == um.RJ_K
    job = uj.random_job(rng, 32, [(2, 2)] * 5)
    assert um.run_job(job.desc_words(), {}, um.SMALL).reason == um.RJ_LAYERS
    assert um.run_job(job.desc_words(), {}, um.LARGE).reason == 0


def test_reject_lowest_reason_first():
    job = good_job()
    words = job.desc_words()
    set_field(words, 0, 16, 4, 0)
    words[7] |= 4
    words[2] = 0
    assert um.run_job(words, {}).reason == um.RJ_ITERS
    set_field(words, 0, 0, 7, 2)
    assert um.run_job(words, {}).reason == um.RJ_M


def test_reject_warm_address_only_for_warm_start():
    job = good_job()
    words = job.desc_words()
    words[5] = 0x12345
    assert um.run_job(words, {}).reason != um.RJ_V_ADDR
    words[0] |= 1 << 24
    assert um.run_job(words, {}).reason == um.RJ_V_ADDR


def test_ignored_fields():
    job = good_job()
    words = job.desc_words()
    words[0] |= 0xFE008080
    words[8:16] = [0xFFFFFFFF] * 8
    words[16 + 4 * 5: 80] = [0xFFFFFFFF] * (80 - 16 - 4 * 5)
    words[16] |= 0xFFFFFCF8
    words[19] = 0xDEADBEEF
    mem = uj.DictMemory()
    mem.load(job)
    ref = model_of(job)
    res = um.run_job(words, mem)
    assert res.status == ref.status and res.wsr == ref.wsr and np.array_equal(res.v, ref.v)


def test_negative_zero_threshold_is_zero():
    job = good_job()
    words = job.desc_words()
    words[3] = 0x80000000
    mem = uj.DictMemory()
    mem.load(job)
    res = um.run_job(words, mem)
    assert res.code == um.ST_OK and not res.status & um.BIT_CONVERGED


def test_footprint_and_image():
    rng = np.random.default_rng(22)
    job = uj.random_job(rng, 5, [(1, 1), (2, 2)], base=0x20000)
    res = model_of(job)
    want = set(range(job.v_out_addr, job.v_out_addr + 3))
    want |= set(range(job.v_out_addr + 64, job.v_out_addr + 64 + 4 * 3 * 5))
    want |= set(range(job.rec_addr, job.rec_addr + 64))
    assert res.footprint() == want
    assert np.linalg.norm(res.v_emitted() - res.v) <= 2.0**-14 * np.linalg.norm(res.v) * 4


def test_review_case_large_budget():
    rng = np.random.default_rng(23)
    job = uj.random_job(rng, 64, [(4, 1)] * 16, snr_db=-5.0, spread_db=40.0, power=1024.0, iters=8, rounds=6)
    res = model_of(job)
    check_invariants(res)


@pytest.mark.parametrize("seed", [24, 25, 26])
def test_review_case_mixed_users(seed):
    rng = np.random.default_rng(seed)
    job = uj.random_job(rng, 8, [(1, 1), (2, 2), (2, 2)], snr_db=0.0, spread_db=40.0, iters=8, rounds=6)
    res = model_of(job)
    check_invariants(res)
    for v, mu in zip(res.v_history[1:], res.mus[1:]):
        if mu > 0.0:
            assert um.power(v) >= 0.97 * job.power


# bus errors

def error_case(ranges_of, warm=False):
    rng = np.random.default_rng(27)
    job = uj.random_job(rng, 8, [(2, 1), (2, 1)], warm=warm, iters=2, rounds=3, tag=0x55, base=0x50000)
    mem = uj.DictMemory()
    mem.load(job)
    return job, um.run_job_at(job.desc_addr, mem, um.LARGE, ranges_of(job))


def test_descriptor_read_error():
    job, res = error_case(lambda j: [(j.desc_addr + 316, j.desc_addr + 320)])
    assert res.completion == (0, um.ST_DESC_ERROR) and res.footprint() == set()


@pytest.mark.parametrize("warm", [False, True])
def test_channel_read_error(warm):
    if warm:
        job, res = error_case(lambda j: [(j.v_in_addr + 64, j.v_in_addr + 65)], warm=True)
    else:
        job, res = error_case(lambda j: [(j.h_addr + 64 + 4 * 4 * 8 - 4, j.h_addr + 64 + 4 * 4 * 8)])
    assert res.status == um.ST_READ_ERROR and res.tag == 0x55
    assert res.record_words == [um.ST_READ_ERROR, 0x55] + [0] * 14
    assert res.footprint() == set(range(job.rec_addr, job.rec_addr + 64))


def test_no_error_next_to_the_channel():
    job, res = error_case(lambda j: [(j.h_addr + 64 + 4 * 4 * 8, j.h_addr + 64 + 4 * 4 * 8 + 4),
                                     (j.v_in_addr, j.v_in_addr + 64)])
    assert res.code == um.ST_OK


def test_write_errors():
    job, res = error_case(lambda j: [(j.v_out_addr + 64 + 4 * 8 * 2 - 1, j.v_out_addr + 64 + 4 * 8 * 2)])
    assert res.code == um.ST_WRITE_ERROR and res.v_failed and res.n == 2
    assert res.record_words[0] == res.status
    job, res = error_case(lambda j: [(j.v_out_addr + 2, j.v_out_addr + 64)])
    assert res.code == um.ST_OK
    job, res = error_case(lambda j: [(j.rec_addr + 63, j.rec_addr + 64)])
    assert res.code == um.ST_WRITE_ERROR and res.rec_failed and not res.v_failed
