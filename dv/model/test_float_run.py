import struct

import numpy as np
import pytest

import ust_job as uj
import ust_model as um
import wmmse_float as wf
import wmmse_ref as wr

STOP_BITS = um.BIT_NONMONOTONE | um.BIT_CONVERGED | um.BIT_SEARCH_FAIL


def wide_pattern_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def float_run(job, iterations=None, stop_rules=True, v_start=None):
    alpha, sigma2 = np.array(job.alpha), np.array(job.sigma2)
    if v_start is None:
        v_start = wf.start(job.h, job.users, job.power)
    return wf.wmmse(job.h, job.users, alpha, sigma2, job.power, v_start, iterations or job.iters, job.rounds,
                    threshold=job.threshold, stop_rules=stop_rules)


def rate(job, v):
    return um.sum_rate(job.h, v, job.users, np.array(job.alpha), np.array(job.sigma2))


# textbook against push-through

TEXTBOOK_JOBS = {
    "weak users": (16, [(4, 1)] * 3 + [(2, 2)], 10.0, 40.0),
    "mixed weak users": (12, [(3, 2), (1, 1), (4, 2), (2, 1)], 0.0, 40.0),
    "layers equal to M": (4, [(2, 2), (2, 2)], 30.0, 0.0),
    "single-stream layers equal to M": (6, [(1, 1)] * 6, 20.0, 20.0),
    "identical channels": (8, [(1, 1), (1, 1), (2, 2)], 15.0, 0.0),
    "sixteen users at -5 dB": (64, [(4, 1)] * 16, -5.0, 40.0),
}


# every feasible probe of four iterations, the mu = 0 probe included, solved both ways
@pytest.mark.parametrize("name", list(TEXTBOOK_JOBS))
def test_textbook_equals_push_through(name):
    m, users, snr, spread = TEXTBOOK_JOBS[name]
    rng = np.random.default_rng(list(TEXTBOOK_JOBS).index(name) + 60)
    h = None
    if name == "identical channels":
        row = uj.cgauss(rng, (1, m))
        h = np.vstack([row, row, uj.cgauss(rng, (2, m))])
    job = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, h=h, iters=4, rounds=6)
    alpha, sigma2 = np.array(job.alpha), np.array(job.sigma2)
    run = float_run(job, stop_rules=False)
    compared = 0
    for v, found in zip(run.v_history, run.searches):
        fac = um.user_factors(job.h, v, job.users, alpha, sigma2)
        u_list, w_list = wr.receivers(job.h, v, job.users, sigma2)
        phi, rhs = wr.normal_matrix(job.h, job.users, alpha, u_list, w_list)
        for pr in found.probes:
            if not pr.feasible:
                continue
            v_push = fac.g.conj().T @ pr.x
            v_text = wr.update(phi, rhs, pr.mu)
            assert np.linalg.norm(v_push - v_text) <= 1e-8 * np.linalg.norm(v_text)
            compared += 1
        assert abs(fac.wsr - np.dot(alpha, wr.rates(w_list))) <= 1e-9 * abs(fac.wsr)
    assert compared >= 4 * 6
    mu0_infeasible = [found.mu0_infeasible for found in run.searches]
    if name == "identical channels":
        assert all(mu0_infeasible)
    if name.startswith("layers equal"):
        assert not all(mu0_infeasible)


# probe 0 and the bounds

# B = 2^-10 I and D = I give p = 2b / (b + mu)^2 and ||Y||^2 = 2 / (b + mu), so below mu = 2^-10
# every probe fails the 2^16 P rule at P = 2^-6
def test_probe_zero_fails_norm_rule():
    b_mat = np.eye(2, dtype=np.complex128) * 2.0**-10
    d_mat = np.eye(2, dtype=np.complex128)
    found = wf.search(b_mat, d_mat, 2.0**-6, 3)
    first = found.probes[0]
    assert not first.feasible and first.cause == "norm" and found.mu0_infeasible
    assert found.mu_lo == 2.0**-33 and found.mu_hi == 32.0

    # patterns 94 and 132 times 2^23; round 1 keeps the top quarter, round 2 the second, round 3
    # the first, and the root lies at 2^-1.5 - 2^-10 = 0.3526
    mus = [pr.mu for pr in found.probes]
    assert mus == [0.0, 1.5 * 2.0**-24, 2.0**-14, 0.046875, 0.234375, 1.25, 6.5, 0.3671875, 0.53125, 0.828125]
    assert [pr.cause for pr in found.probes[:3]] == ["norm"] * 3
    assert all(pr.feasible for pr in found.probes[3:])
    assert found.mu == 0.3671875 and not found.fail
    for pr in found.probes[3:]:
        assert pr.p == pytest.approx(2.0 * 2.0**-10 / (2.0**-10 + pr.mu) ** 2, rel=1e-12)


def test_probe_zero_fails_pivot():
    b_mat = np.array([[4.0, 2.0 * (1.0 - 2.0**-20)], [2.0 * (1.0 - 2.0**-20), 1.0]], dtype=np.complex128)
    d_mat = np.eye(2, dtype=np.complex128)
    found = wf.search(b_mat, d_mat, 1.0, 3)
    first = found.probes[0]
    assert not first.feasible and first.cause == "pivot" and first.fail_row == 1
    # 2^-14 of the smaller diagonal up to the failing row, and ||D||^2 / 4P above 2^-13 max diag
    assert found.mu_lo == 2.0**-14 and found.mu_hi == 0.5


def test_probe_zero_pivot_bound_at_or_below_floor():
    # second pivot 1 - 1 / (1 + 2^-14 / (1 - 2^-14)) is exactly 2^-14 of its diagonal
    b_mat = np.array([[1.0, 1.0], [1.0, 1.0 + 2.0**-14 / (1.0 - 2.0**-14)]], dtype=np.complex128)
    pr = wf.probe(b_mat, np.eye(2, dtype=np.complex128), 0.0, 1e12)
    assert not pr.feasible and pr.fail_row == 1
    pr = wf.probe(b_mat, np.eye(2, dtype=np.complex128), 2.0**-10, 1e12)
    assert pr.feasible


# B = diag(1, 4), D = diag(2, 4): p(0) = 8, ||X_0||^2 = 5, tangent root (8 - 1) / 10, and
# ||D||^2 / 4P = 5 below tr(B) (sqrt(8) - 1)
def test_tangent_lower_bound():
    b_mat = np.diag([1.0, 4.0]).astype(np.complex128)
    d_mat = np.diag([2.0, 4.0]).astype(np.complex128)
    found = wf.search(b_mat, d_mat, 1.0, 6)
    first = found.probes[0]
    assert first.feasible and first.p == pytest.approx(8.0, rel=1e-15)
    assert not found.mu0_infeasible
    assert found.mu_lo == pytest.approx(0.7, rel=1e-15) and found.mu_hi == pytest.approx(5.0, rel=1e-15)

    # p(mu) = 4 / (1 + mu)^2 + 64 / (4 + mu)^2 crosses 1 where this bisection finds it
    lo, hi = 0.7, 5.0
    for _ in range(200):
        mid = 0.5 * (lo + hi)
        lo, hi = (mid, hi) if 4.0 / (1 + mid) ** 2 + 64.0 / (4 + mid) ** 2 > 1.0 else (lo, mid)
    assert hi <= found.mu <= hi * 1.01
    assert found.probes[-1].p <= 1.0 or found.mu == found.mu_hi


def test_upper_bound_from_trace_when_smaller():
    # p(0) = 2 with P = 1.5: tr(B) (sqrt(4/3) - 1) = 0.309 lies below ||D||^2 / 4P = 1/3
    b_mat = np.eye(2, dtype=np.complex128)
    d_mat = np.eye(2, dtype=np.complex128)
    found = wf.search(b_mat, d_mat, 1.5, 6)
    assert found.mu_hi == pytest.approx(2.0 * (np.sqrt(4.0 / 3.0) - 1.0), rel=1e-15)
    assert found.mu_lo == pytest.approx(0.5 / (2.0 * 2.0), rel=1e-15)
    root = np.sqrt(4.0 / 3.0) - 1.0
    assert root <= found.mu <= root * 1.01


def test_final_probe_at_the_initial_upper_bound():
    # p(mu) = 4 / (1 + mu)^2 meets P = 1 exactly at mu_hi = 1, so no round moves the upper end
    found = wf.search(np.eye(1, dtype=np.complex128), 2.0 * np.eye(1, dtype=np.complex128), 1.0, 3)
    assert found.mu_hi == 1.0 and found.mu_lo == 0.375
    a, b = 0x3EC00000, 0x3F800000
    assert [pr.mu for pr in found.probes[1:4]] == [wide_pattern_value(a + q * (b - a) // 4) for q in (1, 2, 3)]
    assert len(found.probes) == 1 + 3 * 3 + 1 and found.probes[-1].mu == 1.0
    assert found.mu == 1.0 and not found.fail


def test_final_probe_keeps_the_float64_bound():
    # one layer: tr(B) (sqrt(p(0) / P) - 1) = sqrt(8) - 1 is the root of 4 / (1 + mu)^2 = 1/2
    found = wf.search(np.eye(1, dtype=np.complex128), 2.0 * np.eye(1, dtype=np.complex128), 0.5, 2)
    assert found.mu_hi == np.sqrt(8.0) - 1.0 and found.probes[-1].mu == found.mu_hi
    assert found.mu == np.sqrt(8.0) - 1.0 and not found.fail
    assert all(pr.p > 0.5 for pr in found.probes[:-1])


def test_budget_met_at_mu_zero():
    found = wf.search(np.eye(2, dtype=np.complex128), np.eye(2, dtype=np.complex128), 2.0, 6)
    assert found.mu == 0.0 and len(found.probes) == 1


# absent layers

def test_absent_layer_threshold():
    d_mat = np.eye(2, dtype=np.complex128)
    absent = wf.search(np.diag([1.0, 2.0**-127]).astype(np.complex128), d_mat, 10.0, 4)
    assert list(absent.absent) == [False, True]
    assert absent.mu == 0.0 and len(absent.probes) == 1
    assert absent.probes[0].p == pytest.approx(1.0, rel=1e-15)
    assert np.array_equal(absent.x, np.diag([1.0, 0.0]))
    # just above the threshold the layer is present, and ||Y||^2 = 1 + 2^125 fails the 2^16 P rule
    present = wf.search(np.diag([1.0, 2.0**-125]).astype(np.complex128), d_mat, 10.0, 4)
    assert not present.absent.any()
    assert present.probes[0].cause == "norm" and present.mu0_infeasible


def test_every_layer_absent():
    found = wf.search(np.zeros((3, 3), dtype=np.complex128), np.eye(3, dtype=np.complex128), 1.0, 6)
    assert found.absent.all() and found.mu == 0.0 and len(found.probes) == 1
    assert found.probes[0].p == 0.0 and not found.x.any()


def test_absent_layer_does_not_steer_the_search():
    b_two = np.array([[4.0, 2.0 * (1.0 - 2.0**-20)], [2.0 * (1.0 - 2.0**-20), 1.0]], dtype=np.complex128)
    b_three = np.zeros((3, 3), dtype=np.complex128)
    b_three[1:, 1:] = b_two
    # without the rule the zero diagonal fails the pivot test at row 0
    assert wf.probe(b_three, np.eye(3), 0.0, 1.0).fail_row == 0
    found = wf.search(b_three, np.eye(3, dtype=np.complex128), 1.0, 3)
    alone = wf.search(b_two, np.eye(2, dtype=np.complex128), 1.0, 3)
    assert found.probes[0].fail_row == 2 and found.mu0_infeasible
    assert found.mu_lo == 2.0**-14 and found.mu_hi == 0.5
    assert found.mu == alone.mu
    assert [pr.mu for pr in found.probes] == [pr.mu for pr in alone.probes]
    assert not found.x[0, :].any() and not found.x[:, 0].any()
    assert np.allclose(found.x[1:, 1:], alone.x, rtol=1e-14, atol=0.0)


def test_zero_channel_user():
    rng = np.random.default_rng(71)
    users = [(2, 1), (1, 1), (2, 2), (3, 1)]
    job = uj.random_job(rng, 12, users, snr_db=10.0, spread_db=20.0, iters=4, rounds=3)
    job.h[2, :] = 0.0
    run = float_run(job, stop_rules=False)
    assert all(found.absent.tolist() == [False, True, False, False, False] for found in run.searches)
    assert not run.v[:, 1].any()

    # the other users alone, with the same weights and noise, give the same run
    keep = [0, 2, 3]
    rows = [0, 1, 3, 4, 5, 6, 7]
    other = uj.Job(m=job.m, users=[users[k] for k in keep], alpha=[job.alpha[k] for k in keep],
                   sigma2=[job.sigma2[k] for k in keep], power=job.power, h=job.h[rows, :], iters=4, rounds=3)
    alone = float_run(other, stop_rules=False)
    assert [found.mu for found in run.searches] == pytest.approx([found.mu for found in alone.searches],
                                                                 rel=1e-12)
    assert np.allclose(run.v[:, [0, 2, 3, 4]], alone.v, rtol=0.0, atol=1e-12 * np.abs(alone.v).max())
    assert rate(job, run.v) == pytest.approx(rate(other, alone.v), rel=1e-12)


# stopping rules

def stop_job(seed, threshold=0.0):
    rng = np.random.default_rng(seed)
    return uj.random_job(rng, 8, [(2, 2), (1, 1), (4, 2)], snr_db=30.0, spread_db=20.0, iters=8, rounds=1,
                         threshold=threshold)


def test_stopped_by_the_guard():
    job = stop_job(2)
    run = float_run(job)
    rates = [rate(job, v) for v in run.v_history]
    assert run.wsr_all == pytest.approx(rates, rel=1e-9)
    # one round leaves mu coarse, and the rate of V_4 falls below that of V_3
    assert all(b >= a * (1.0 - 2.0**-10) for a, b in zip(rates[:2], rates[1:3]))
    assert rates[3] < rates[2] * (1.0 - 2.0**-10)
    assert run.stop == "nonmonotone" and run.emit == 3 and run.iterations == 2
    assert run.wsr == run.wsr_all[:3]
    assert np.array_equal(run.v, run.v_history[2]) and run.mu == run.mus[2]
    # the campaign's fixed count reaches the same V
    fixed = float_run(job, iterations=2, stop_rules=False)
    assert fixed.stop == "limit" and np.array_equal(fixed.v, run.v)


def test_guard_before_convergence():
    # V_3 rates below V_2 by more than 2^-10, which the threshold of one half would also call converged
    job = stop_job(0, threshold=0.5)
    run = float_run(job)
    rates = [rate(job, v) for v in run.v_history]
    assert rates[1] - rates[0] > 0.5 * rates[0]
    assert rates[2] < rates[1] * (1.0 - 2.0**-10)
    assert run.stop == "nonmonotone" and run.emit == 2


def test_stopped_by_convergence():
    job = stop_job(2, threshold=0.5)
    run = float_run(job)
    rates = [rate(job, v) for v in run.v_history]
    assert rates[1] - rates[0] > 0.5 * rates[0]
    assert rates[1] * (1.0 - 2.0**-10) <= rates[2] and rates[2] - rates[1] <= 0.5 * rates[1]
    assert run.stop == "converged" and run.emit == 3 and run.iterations == 2
    assert len(run.wsr) == 3 and np.array_equal(run.v, run.v_history[2])
    unlimited = float_run(stop_job(2, threshold=0.0))
    assert unlimited.stop == "nonmonotone" and unlimited.emit == 3 and len(unlimited.wsr) == 3


# the count that produced the emitted V, read back from the record as the campaign does
@pytest.mark.parametrize("seed,threshold", [(10, 0.0), (2, 0.0), (2, 0.5), (3, 0.0)])
def test_iterations_from_the_record(seed, threshold):
    job = stop_job(seed, threshold)
    job.iters = 4
    mem = uj.DictMemory()
    mem.load(job)
    res = um.run_job(job.desc_words(), mem)
    words = res.record_words
    assert wf.record_iterations(words[0], words[3], STOP_BITS) == res.emit - 1


def test_scale_pass_holds_power():
    rng = np.random.default_rng(72)
    job = uj.random_job(rng, 16, [(4, 1)] * 4, snr_db=20.0, spread_db=40.0, iters=4, rounds=2)
    run = float_run(job, stop_rules=False)
    for v, mu in zip(run.v_history[1:], run.mus[1:]):
        if mu > 0.0:
            assert um.power(v) == pytest.approx(job.power, rel=1e-12)
        else:
            assert um.power(v) <= job.power * (1.0 + 1e-12)
