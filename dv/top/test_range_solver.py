import numpy as np
import cocotb

import bf
import ust_job as uj
import ust_model as um
from ust_bench import Bench
from ust_check import MU_TOL, V_TOL, WSR_TOL, rel_err

STRICT_ALL = um.BIT_NUMERIC | um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL

# an ordinary job of two users, of one and of two streams
HIGH_USERS = [(2, 1), (2, 2)]
HIGH_ALPHA = (1.289, 3.193)
HIGH_SIGMA2 = (1.727e-5, 0.347)
HIGH_ROWS = (-5, -5, 0, -1)


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ:\n" + "\n".join(failures)


def tag_of(bench, case):
    return (0xD000 | (case << 8) | bench.next_slot) & 0xFFFF


def wide(x):
    return float(bf.wide(x))


def row_exponents(job):
    rows = sum(n for n, _ in job.users)
    return [bf.signed_byte(b) for b in bf.matrix_image(job.h)[:rows]]


# channel times 2^s and budget times 2^-2s, which leaves the rates, V 2^s and mu 2^-2s unchanged
def shifted(job, s, tag, base):
    rows = sum(n for n, _ in job.users)
    h = bf.image_matrix(bf.matrix_image(job.h * 2.0**s), rows, job.m)
    return uj.Job(**{**job.__dict__, "h": h, "power": wide(job.power * 2.0 ** (-2 * s)), "tag": tag, "base": base})


def rate(job, v):
    return um.sum_rate(job.h, v, job.users, np.array(job.alpha), np.array(job.sigma2))


def budget_shift(job):
    return um.budget_shift(job.power)


def largest_part(x):
    return float(np.max(np.abs(np.concatenate([x.real.ravel(), x.imag.ravel()]))))


def x_parts(expected):
    parts = [np.abs(np.concatenate([probe.x.real.ravel(), probe.x.imag.ravel()]))
             for it in expected.iterations for probe in it.search.probes if probe.x is not None]
    parts = np.concatenate(parts)
    return parts[parts > 0.0]


async def run_checked(bench, jobs, expected, strict_bits=None):
    bench.ram.written.clear()
    pushed = await bench.push_all(jobs)
    return await bench.finish(jobs, expected, pushed, strict_bits=strict_bits)


def emitted(bench, job, expected):
    image = bytes(bench.ram.read(job.v_out_addr, 64 + 4 * job.m * expected.v.shape[1]))
    return bf.image_matrix(image, expected.v.shape[1], job.m).T


def record(bench, job):
    words = [int.from_bytes(bench.ram.read(job.rec_addr + 4 * i, 4), "little") for i in range(16)]
    n = words[3] & 0xF
    return bf.wide_value(words[2]), [bf.wide_value(w) for w in words[4: 4 + min(n, 8)]]


# X of the solver near the bottom of the wide range

# Gaussian rows scaled by powers of two to the row exponents HIGH_ROWS, then raised by 2^s with P
# lowered by 2^-2s. B then lies near 2^(2s) and X near 2^-2s, where its smaller parts flush unless
# D is scaled.
def high_channel_job(seed, s, power, tag, base):
    rng = np.random.default_rng(seed)
    h = uj.cgauss(rng, (len(HIGH_ROWS), 8))
    for row, expo in enumerate(HIGH_ROWS):
        h[row] *= 2.0 ** (expo - 1 - np.floor(np.log2(largest_part(h[row]))))
    h = bf.image_matrix(bf.matrix_image(h * 2.0**s), len(HIGH_ROWS), 8)
    return uj.Job(m=8, users=HIGH_USERS, alpha=[wide(a) for a in HIGH_ALPHA],
                  sigma2=[wide(s2) for s2 in HIGH_SIGMA2], power=wide(power), h=h, iters=2, rounds=3,
                  threshold=2.0**-5, tag=tag, base=base)


def check_high_case(bench, job, expected, s):
    parts = x_parts(expected)
    shift = budget_shift(job)
    bench.log.info("tag %#06x: row exponents %s, P %.4g (c = %d), model status %#x, WSR %s, mu %.4g, rate of the "
                   "emitted V %.4g, largest part of X 2^%.1f (2^%.1f scaled)", job.tag, row_exponents(job),
                   job.power, shift, expected.status, ["%.4g" % w for w in expected.wsr_all], expected.mu,
                   rate(job, expected.v), np.log2(parts.max()), np.log2(parts.max()) + shift)
    assert row_exponents(job) == [e + s for e in HIGH_ROWS]
    assert expected.status == um.ST_OK and expected.n == 2 and expected.mu > 0.0, "the model stops early"
    # parts within 2^-24 of the largest fall below 2^-126 unscaled and stay above it scaled
    assert parts.max() < 2.0**-112, "X not near the bottom of the wide range"
    assert parts.max() * 2.0 ** (shift - 24) > 2.0**-100, "scaled X near the bottom of the wide range"
    top = max(np.max(np.abs(it.factors.b)) + it.search.mu_hi for it in expected.iterations)
    assert top < 0.9 * bf.WIDE_MAX, f"B + mu_hi I reaches 2^{np.log2(top):.2f}"


async def run_high_case(bench, seed, s, power, case):
    job = high_channel_job(seed, s, power, tag_of(bench, case), bench.slot())
    expected = bench.load(job)
    check_high_case(bench, job, expected, s)
    failures = await run_checked(bench, [job], [expected])
    mu, wsr = record(bench, job)
    bench.log.info("block: WSR %s, mu %.4g, rate of the emitted V %.4g", ["%.4g" % w for w in wsr], mu,
                   rate(job, emitted(bench, job, expected)))
    report(failures)
    bench.assert_clean()


# the channel 2^62 higher and P 2^-124 lower than an ordinary job with P = 4.67
@cocotb.test()
async def test_solver_x_near_bottom_s62(dut):
    bench = await Bench.create(dut)
    await bench.start()
    await run_high_case(bench, 12, 62, 2.197e-37, 1)


# the channel 2^60 higher and P 2^-120 lower than an ordinary job with P = 1.14
@cocotb.test()
async def test_solver_x_near_bottom_s60(dut):
    bench = await Bench.create(dut)
    await bench.start()
    await run_high_case(bench, 24, 60, 8.6e-37, 2)


# one job under channel scales of 2^s and budgets of 2^-2s

# The job keeps B below 2^3 and its Gram products far enough above 2^-6, so that B stays inside
# the wide range from s = -60 to 62 and the products that flush at s = -60 are too small to move
# the rates. Most jobs of 5 to 30 dB leave it at one end or the other.
SHIFTS = (0, 30, 60, 62, -60)


def scale_job(tag, base):
    rng = np.random.default_rng(142)
    snr = float(rng.uniform(5.0, 30.0))
    power = 2.0 ** int(rng.integers(0, 7))
    return uj.random_job(rng, 8, [(2, 1), (1, 1), (2, 2)], snr_db=snr, power=power, iters=3,
                         rounds=4, tag=tag, base=base)


@cocotb.test()
async def test_scaled_job_keeps_its_outcome(dut):
    bench = await Bench.create(dut)
    await bench.start()
    ordinary = scale_job(0, 0)
    jobs = [shifted(ordinary, s, tag_of(bench, 3), bench.slot()) for s in SHIFTS]
    expected = [bench.load(job) for job in jobs]
    first = expected[0]
    for s, job, exp in zip(SHIFTS, jobs, expected):
        bench.log.info("s = %d: row exponents %s, P 2^%.2f, model status %#x, WSR %s, mu 2^-2s %.6g", s,
                       row_exponents(job), np.log2(job.power), exp.status, ["%.5g" % w for w in exp.wsr_all],
                       exp.mu * 2.0 ** (-2 * s))
        assert exp.status == um.ST_OK and exp.mu > 0.0 and exp.n == job.iters
        # at s = -60 the off-diagonal parts of B that fall below 2^-126 flush in the model too
        assert all(rel_err(a, b) < 0.1 * WSR_TOL for a, b in zip(exp.wsr_all, first.wsr_all))
        assert rel_err(exp.mu * 2.0 ** (-2 * s), first.mu) < 0.1 * MU_TOL
        assert all(np.max(np.abs(it.factors.b)) + it.search.mu_hi < 2.0**127 for it in exp.iterations)
    failures = await run_checked(bench, jobs, expected)

    # the block against its own run at s = 0
    runs = [record(bench, job) for job in jobs]
    mu_first, wsr_first = runs[0]
    for s, job, (mu, wsr) in zip(SHIFTS, jobs, runs):
        bench.log.info("s = %d: block WSR %s, mu 2^-2s %.6g", s, ["%.5g" % w for w in wsr], mu * 2.0 ** (-2 * s))
        if s == 0:
            continue
        problems = []
        if len(wsr) != len(wsr_first):
            problems.append(f"{len(wsr)} rates against {len(wsr_first)}")
        problems += [f"WSR_{j + 1} {a:.6g} against {b:.6g}" for j, (a, b) in enumerate(zip(wsr, wsr_first))
                     if rel_err(a, b) > WSR_TOL]
        if rel_err(mu * 2.0 ** (-2 * s), mu_first) > MU_TOL:
            problems.append(f"mu 2^-2s {mu * 2.0 ** (-2 * s):.6g} against {mu_first:.6g}")
        if problems:
            failures.append(f"tag {job.tag:#06x} at s = {s} differs from the block's run at s = 0: "
                            + ", ".join(problems))
    report(failures)
    bench.assert_clean()


# inactive constraint with P far from one

# Two users of one and two streams whose budget mu = 0 meets at every iteration, with the emitted
# power near 0.56 P. The shift c is -50 for P = 2^100 and 50 for P = 2^-100, so the V that leaves
# the array is 2^c V and must be scaled back by 2^-c although its power is within P 2^2c.
def inactive_job(tag, base):
    rng = np.random.default_rng(7)
    snr = float(rng.uniform(5.0, 30.0))
    return uj.random_job(rng, 12, [(4, 1), (4, 2)], snr_db=snr, spread_db=3.0, iters=3, rounds=4, tag=tag, base=base)


@cocotb.test()
async def test_inactive_constraint_far_budget(dut):
    bench = await Bench.create(dut)
    await bench.start()
    ordinary = inactive_job(0, 0)
    jobs = [shifted(ordinary, s, tag_of(bench, 4), bench.slot()) for s in (-50, 50)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        first = exp.iterations[0].search.probes[0]
        bench.log.info("tag %#06x: P 2^%.0f (c = %d), model status %#x, WSR %s, emitted power %.4f P, "
                       "||X_0||^2 2^%.1f", job.tag, np.log2(job.power), budget_shift(job), exp.status,
                       ["%.5g" % w for w in exp.wsr_all], um.power(exp.v) / job.power, np.log2(first.x2))
        assert exp.status == um.ST_OK and exp.n == job.iters and exp.mu == 0.0
        assert all(it.search.mu == 0.0 and len(it.search.probes) == 1 for it in exp.iterations)
        assert um.power(exp.v) < 0.9 * job.power
    assert expected[0].iterations[0].search.probes[0].x2 > bf.WIDE_MAX, "||X_0||^2 inside the wide range at P = 2^100"
    failures = await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs))

    # the power and rate that the emitted V carries, against the model's emitted V
    for job, exp in zip(jobs, expected):
        v = emitted(bench, job, exp)
        want_power, want_rate = um.power(exp.v_emitted()), rate(job, exp.v_emitted())
        got_power, got_rate = um.power(v), rate(job, v)
        bench.log.info("tag %#06x: emitted power %.5f P (model %.5f P), rate %.5g (model %.5g)", job.tag,
                       got_power / job.power, want_power / job.power, got_rate, want_rate)
        if not (1.0 - V_TOL) ** 2 <= got_power / want_power <= (1.0 + V_TOL) ** 2:
            failures.append(f"tag {job.tag:#06x}: emitted power {got_power / job.power:.5g} P, model "
                            f"{want_power / job.power:.5g} P")
        if rel_err(got_rate, want_rate) > WSR_TOL:
            failures.append(f"tag {job.tag:#06x}: rate of the emitted V {got_rate:.5g}, model {want_rate:.5g}")
    report(failures)
    bench.assert_clean()


# a search that ends far below the budget

# Single-antenna users of one stream, channel parts near 2^29, sigma^2 = 2^-60 and a warm start of
# power 2^-100 along the conjugate channel rows, against P = 2^40. Probe 0 meets the budget with
# p(0) near 2^-100, B near 2^120 and X near 2^-110, so X 2^c with c = -20 lies below 2^-126 and
# flushes in the solver's rows unless probe 0 runs again at c_0 near 50. The two users' rows are
# made orthogonal before they are rounded, so that each is limited by its noise alone.
FAR_POWER = 2.0**40
FAR_START = 2.0**-100


def far_below_job(seed, users, iters, tag, base):
    rng = np.random.default_rng(seed)
    h = uj.cgauss(rng, (users, 4))
    for row in range(1, users):
        h[row] -= h[:row].T @ (h[:row].conj() @ h[row] / np.sum(np.abs(h[:row]) ** 2, axis=1))
    for row in range(users):
        h[row] *= 2.0 ** (28 - np.floor(np.log2(largest_part(h[row]))))
    h = bf.image_matrix(bf.matrix_image(h), users, 4)
    v = np.conj(h).T * np.sqrt(FAR_START / um.power(h))
    v = bf.image_matrix(bf.matrix_image(v.T), users, 4).T
    return uj.Job(m=4, users=[(1, 1)] * users, alpha=[1.0] * users, sigma2=[2.0**-60] * users,
                  power=FAR_POWER, h=h, iters=iters, rounds=3, threshold=0.0, warm=True, v_warm=v,
                  tag=tag, base=base)


def check_far_case(bench, job, expected):
    shift = budget_shift(job)
    assert expected.status == um.ST_OK and expected.n == job.iters and expected.emit == job.iters + 1
    assert abs(np.log2(um.power(job.v_warm) / FAR_START)) < 2.0**-8
    for i, it in enumerate(expected.iterations, 1):
        found = it.search
        first = found.probes[0]
        parts = np.abs(np.concatenate([first.x.real.ravel(), first.x.imag.ravel()]))
        bench.log.info("tag %#06x iteration %d: WSR %.8g, B_ll 2^%s, p(0) 2^%.2f, c %d, c_0 %s, largest "
                       "part of X 2^%.2f", job.tag, i, it.wsr,
                       ["%.1f" % e for e in np.log2(np.real(np.diag(it.factors.b)))], np.log2(first.p), shift,
                       found.shift, np.log2(parts.max()))
        assert found.mu == 0.0 and len(found.probes) == 1 and first.feasible
        assert 0.0 < first.p < 2.0**-64 * job.power, "p(0) not far below the budget"
        assert found.second is not None and found.second.feasible and not found.fail, "no second run"
        assert found.shift == um.budget_shift(first.p) and found.shift >= shift + 32
        assert np.all(np.real(np.diag(it.factors.b)) > 2.0**116)
        # every part of X flushes at c, and the largest lies near 2^-60 at c_0
        assert parts.max() * 2.0**shift < bf.MIN_NORMAL
        assert 2.0**-64 < parts.max() * 2.0**found.shift < 2.0**-56
    # at mu = 0 the update barely moves a noise-limited start
    for before, after in zip(expected.v_history, expected.v_history[1:]):
        assert np.linalg.norm(after - before) <= 2.0**-12 * np.linalg.norm(before)
    assert rel_err(expected.wsr_all[-1], expected.wsr_all[0]) < 2.0**-16


# The guard is open on these jobs, because WSR_2 lies within the 1% rate tolerance of WSR_1, so the
# checker accepts NONMONOTONE through a branch of the model. The model's own WSR_2 lies within
# 2^-16 of WSR_1, far inside the guard's 2^-10, and the stop is therefore compared exactly as well.
async def run_far_cases(bench, jobs):
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        check_far_case(bench, job, exp)
    failures = await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs))
    for job, exp, (_, obs) in zip(jobs, expected, bench.observed):
        status = obs.completion[1]
        mu, wsr = record(bench, job)
        v = emitted(bench, job, exp)
        bench.log.info("tag %#06x: block status %#x, WSR %s, mu %.4g, emitted power 2^%s; model status %#x, WSR %s, "
                       "emitted power 2^%.3f", job.tag, status, ["%.8g" % w for w in wsr], mu,
                       "%.3f" % np.log2(um.power(v)) if um.power(v) > 0.0 else "-inf", exp.status,
                       ["%.8g" % w for w in exp.wsr], np.log2(um.power(exp.v)))
        if status != exp.status:
            failures.append(f"tag {job.tag:#06x}: status {status:#x}, the model's run {exp.status:#x}")
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_second_run_lone_user(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [far_below_job(5, 1, iters, tag_of(bench, 5), bench.slot()) for iters in (1, 2)]
    await run_far_cases(bench, jobs)


@cocotb.test()
async def test_second_run_two_users(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [far_below_job(6, 2, iters, tag_of(bench, 6), bench.slot()) for iters in (1, 2)]
    await run_far_cases(bench, jobs)
