import itertools

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

import bf
import ust_job as uj
import ust_model as um
from port_bench import REG_CTRL, REG_ERROR, REG_PUSH, REG_QLEVEL, bit
from ust_bench import Bench
from ust_check import check_job, compare_line, describe

RSQRT_ULPS = 2
SIGMA2_MIN = 2.0**-126
NUMERIC_MARGIN = 2.0**-24
STRICT_ALL = um.BIT_NUMERIC | um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ from the model:\n" + "\n".join(failures)


def tag_of(bench, case):
    return (0xD000 | (case << 8) | bench.next_slot) & 0xFFFF


# wide arithmetic of the interface specification

def wide(x):
    return float(bf.wide(x))


def cmul(a, b):
    re = wide(wide(a.real * b.real) + -wide(a.imag * b.imag))
    im = wide(wide(a.real * b.imag) + wide(a.imag * b.real))
    return complex(re, im)


def cadd(a, b):
    return complex(wide(a.real + b.real), wide(a.imag + b.imag))


# wide values within 2 ulp of 1/sqrt(x), nearest first
def rsqrt_choices(x):
    exact = 1.0 / np.sqrt(x)
    ulp = 2.0 ** (np.floor(np.log2(exact)) - 23)
    nearest = np.float32(exact)
    found = [float(nearest)]
    for toward in (0.0, np.inf):
        value = nearest
        while True:
            value = np.nextafter(value, np.float32(toward))
            if abs(float(value) - exact) > RSQRT_ULPS * ulp:
                break
            found.append(float(value))
    return found


# Largest value each pivot of R'_k takes in wide arithmetic over the choices the specification
# leaves open: every order of the terms, where sigma_k^2 is added, and every reciprocal square
# root within 2 ulp. A pivot whose largest value is not positive is replaced whatever the choice.
# The rows and noise are those the user unit holds, already scaled by 2^-s_k and 2^-2s_k.
def r_prime_pivots(hv_rows, own, sigma2):
    rows = hv_rows.shape[0]
    others = [j for j in range(hv_rows.shape[1]) if j not in own]
    hv_rows = np.array([[complex(wide(z.real), wide(z.imag)) for z in row] for row in hv_rows])
    highest = [-np.inf] * rows
    for noise_first, order, pick in itertools.product((True, False), itertools.permutations(others),
                                                      range(4 * RSQRT_ULPS + 1)):
        r_prime = np.zeros((rows, rows), dtype=np.complex128)
        for a in range(rows):
            for b in range(rows):
                acc = complex(sigma2 if a == b and noise_first else 0.0)
                for j in order:
                    acc = cadd(acc, cmul(hv_rows[a, j], hv_rows[b, j].conjugate()))
                if a == b and not noise_first:
                    acc = cadd(acc, complex(sigma2))
                r_prime[a, b] = acc
        low = np.zeros((rows, rows), dtype=np.complex128)
        for j in range(rows):
            pivot = r_prime[j, j].real
            for i in range(j):
                pivot = wide(pivot - wide(wide(low[j, i].real ** 2) + wide(low[j, i].imag ** 2)))
            highest[j] = max(highest[j], pivot)
            if pivot <= 0.0:
                pivot = sigma2
            choices = rsqrt_choices(pivot)
            scale = choices[min(pick, len(choices) - 1)]
            low[j, j] = wide(pivot * scale)
            for q in range(j + 1, rows):
                acc = r_prime[q, j]
                for i in range(j):
                    acc = cadd(acc, -cmul(low[q, i], low[j, i].conjugate()))
                low[q, j] = cmul(acc, complex(scale))
    return highest


# stimulus

# User 0 has two rows that are nearly parallel on antennas 0 to 3 and zero elsewhere, and each of
# four single-row users has its layer on one of antennas 0 to 3 at 2^-2. With sigma_0^2 = 2^-34
# the user unit holds user 0's HV rows as the integers below times 2^-18 and its noise as 2^-36,
# which is the wide arithmetic of the integers under unit noise scaled by a power of two. R'_0 is
# near rank one with a diagonal above 2^31 times the noise, and its second pivot is decided by the
# rounding of its elements, far above the noise. The integers come from search_numeric_rows.py and make that
# pivot negative in every order of the terms, wherever the noise is added, and with every
# reciprocal square root within 2 ulp. User 0's own layer is on antenna 4, so Z_0 = 0 and the
# results do not depend on how its factor was mended. P = 2^8 puts p(0) well below P, so the
# search ends at mu = 0.
NUMERIC_ROWS = (
    [31413-15200j, 23551+29659j, 25002-30621j, -30240+8321j],
    [21046-10183j, 15782+19874j, 16756-20517j, -20263+5580j],
)


def numeric_job(tag, base):
    m = 8
    rng = np.random.default_rng(3)
    h = np.zeros((6, m), dtype=np.complex128)
    h[0:2, :4] = np.array(NUMERIC_ROWS) * 2.0**-15
    h[2:, :] = uj.cgauss(rng, (4, m))
    h = bf.image_matrix(bf.matrix_image(h), 6, m)
    assert np.array_equal(h[0:2, :4], np.array(NUMERIC_ROWS) * 2.0**-15), "user 0's rows not exact"
    v = np.zeros((m, 5), dtype=np.complex128)
    v[4, 0] = 0.25
    for j in range(4):
        v[j, j + 1] = 0.25
    return uj.Job(m=m, users=[(2, 1)] + [(1, 1)] * 4, alpha=[1.0] * 5, sigma2=[2.0**-34] + [2.0**-6] * 4,
                  power=256.0, h=h, iters=1, rounds=5, warm=True, v_warm=v, tag=tag, base=base)


# The job of numeric_job before the user unit scaled its rows. User 0 has two rows and sees only
# the interference of user 1's layer, which lands on its first row as (1 + j) 0.99 2^-63. Each
# squared part of that flushed to zero in the unscaled R'_0, which made its second pivot negative.
# Held times 2^13, with the noise as 2^-100, nothing flushes and the second pivot is near a third
# of R'[1, 1].
def flushed_square_job(tag, base):
    m = 4
    rng = np.random.default_rng(3)
    h = np.zeros((3, m), dtype=np.complex128)
    h[0, 0] = 2.0**-40
    h[1, 1] = 1.0
    h[2, :2] = uj.cgauss(rng, 2)
    h = bf.image_matrix(bf.matrix_image(h), 3, m)
    v = np.zeros((m, 2), dtype=np.complex128)
    v[2, 0] = 0.5 + 0.25j
    v[3, 0] = -0.375 + 0.5j
    v[0, 1] = (127 + 127j) * 2.0**-30
    v[1, 1] = 2.0**-16
    v[2, 1] = (0.75 - 0.5j) * 2.0**-16
    v[3, 1] = (-0.25 + 0.625j) * 2.0**-16
    assert np.array_equal(bf.image_matrix(bf.matrix_image(v.T), 2, m).T, v), "warm V not exact"
    return uj.Job(m=m, users=[(2, 1), (1, 1)], alpha=[2.0**-20, 1.0], sigma2=[SIGMA2_MIN, 2.0**-35],
                  power=1.0, h=h, iters=1, rounds=5, warm=True, v_warm=v, tag=tag, base=base)


# A warm start at the model's own V after eight iterations, then one search round: the coarse
# multiplier gives a V_2 whose sum-rate is 6% below WSR_1, so the guard emits the start V.
def guard_job(tag, base, build):
    rng = np.random.default_rng(1041)
    m = int(rng.integers(4, 9))
    k = int(rng.integers(2, 4))
    users = [(int(rng.integers(1, 3)), 1) for _ in range(k)]
    snr = float(rng.choice([0.0, 10.0, 20.0, 30.0]))
    spread = float(rng.choice([0.0, 10.0, 20.0]))
    settled = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, iters=8, rounds=6, tag=tag, base=base)
    memory = uj.DictMemory()
    memory.load(settled)
    v = um.run_job_at(settled.desc_addr, memory, build).v_history[-1]
    v = bf.image_matrix(bf.matrix_image(v.T), v.shape[1], m).T
    return uj.Job(**{**settled.__dict__, "iters": 2, "rounds": 1, "warm": True, "v_warm": v})


# Tiny weights and P = 2^40 put ||X||_F^2 near 16 P^2 / ||D||_F^2 = 2^145 at every probe, mu_hi
# included. The solver holds it times 2^-80, inside the wide range, so the job completes.
def search_fail_job(tag, base):
    rng = np.random.default_rng(22)
    job = uj.random_job(rng, 8, [(2, 2), (1, 1)], snr_db=15.0, power=2.0**40, iters=3, rounds=4, tag=tag, base=base)
    job.alpha = [wide(a * 2.0**-72) for a in job.alpha]
    return job


# One user at 30 dB with a warm V far below P and the given SINR
def single_user_job(tag, base, power, alpha, sinr, m=8):
    rng = np.random.default_rng(31)
    h = bf.image_matrix(bf.matrix_image(uj.cgauss(rng, (1, m))), 1, m)
    gain = float(np.sum(np.abs(h) ** 2))
    sigma2 = wide(power * 2.0**-10 * gain)
    v = np.conj(h.T) * np.sqrt(sinr * sigma2) / gain
    v = bf.image_matrix(bf.matrix_image(v.T), 1, m).T
    return uj.Job(m=m, users=[(1, 1)], alpha=[wide(alpha)], sigma2=[sigma2], power=power, h=h, iters=4,
                  rounds=6, warm=True, v_warm=v, tag=tag, base=base)


# P = 2^40 and an SINR of 3. p(0) stays below 1% of P, so mu = 0, and from iteration 3 every probe
# has ||X||_F^2 above the largest wide value, which the solver holds times 2^-40.
def later_search_fail_job(tag, base):
    return single_user_job(tag, base, 2.0**40, 2.0**-64.7, 3.0)


# Two single-stream users at 30 dB, 20 dB apart, from a matched-filter start
def two_user_job(tag, base, power):
    rng = np.random.default_rng(3)
    return uj.random_job(rng, 7, [(2, 1), (1, 1)], snr_db=30.0, spread_db=20.0, power=power, iters=4, rounds=8,
                         tag=tag, base=base)


# P = 2^80 and weights near 2^17 put ||X||_F^2 above the largest wide value at every probe, where
# the solver holds it times 2^-80, and mu > 0 in every iteration.
def pushed_search_fail_job(tag, base):
    job = two_user_job(tag, base, 2.0**80)
    job.alpha = [wide(a * 2.0**16.93) for a in job.alpha]
    return job


# A saturated element of B is carried into A at every mu, so every probe of a search on it is
# infeasible and the search fails. B = G G^H grows with the weights and with the rates, and the
# jobs below place its largest diagonal above the largest wide value in the iteration at which
# the search must fail.

# The job of search_fail_job at P = 1, which keeps its SNR, with the weights raised by 2^121. The
# largest diagonal of B is near 1.5 of the largest wide value in iteration 1, so the start V is
# emitted.
def saturated_start_job(tag, base):
    rng = np.random.default_rng(22)
    job = uj.random_job(rng, 8, [(2, 2), (1, 1)], snr_db=15.0, iters=3, rounds=4, tag=tag, base=base)
    job.alpha = [wide(a * 2.0**121) for a in job.alpha]
    return job


# With mu = 0 the SINR s of the single user becomes s + 2 + 1/s in the next iteration, and its
# diagonal of B goes as s / (1 + s). The warm SINR of 1 gives 1, 4 and 6.25 in iterations 1 to 3,
# the largest rise of B from iteration 2 to 3 (7.8%) that this job allows, and alpha = 2^118.27
# centers it on the largest wide value. B is near 0.96 of that value in iteration 2 and 1.04 in
# iteration 3, so the search of iteration 3 fails and V_3 is emitted with mu = 0.
def later_saturated_job(tag, base):
    return single_user_job(tag, base, 1.0, 2.0**118.27, 1.0)


# The users of pushed_search_fail_job at P = 1, with the weak user's weight raised by 2^8 over the
# other's and both by 2^113.9. Iteration 1 ends at mu > 0, with the strong user's diagonal of B
# largest at 0.75 of the largest wide value. V_2 raises the weak user's diagonal from 0.0015 to
# 1.36 of that value, so the search of iteration 2 fails and V_2 is emitted with the mu of
# iteration 1.
def saturated_after_search_job(tag, base):
    job = two_user_job(tag, base, 1.0)
    job.alpha = [wide(job.alpha[0] * 2.0**113.9), wide(job.alpha[1] * 2.0**121.9)]
    return job


# largest diagonal of B in float64 from the stored G, in units of the largest wide value
def gram_peak(it):
    return float(np.max(np.sum(np.abs(it.factors.g) ** 2, axis=1))) / bf.WIDE_MAX


# smallest ||X||_F^2 over the probes of a search, and largest as the solver holds it, times 2^2c
def norm_span(search, budget):
    shift = 2.0 ** (2 * um.budget_shift(budget))
    norms = [probe.x2 for probe in search.probes]
    return min(norms), max(norms) * shift


def probe_margin(search, budget):
    worst = np.inf
    for probe in search.probes[1:]:
        if np.isfinite(probe.y2):
            worst = min(worst, abs(probe.y2 / (um.SEARCH_LIMIT * budget) - 1.0))
        if probe.feasible:
            worst = min(worst, abs(probe.p / budget - 1.0))
    return worst


@cocotb.test()
async def test_numeric_pivot(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = numeric_job(tag_of(bench, 1), bench.slot())
    bench.ram.written.clear()
    expected = bench.load(job)

    # the block's pivots of user 0 in iteration 1, from the rows and noise it holds
    hv = job.h @ job.v_warm
    assert np.all(hv[0:2, 0] == 0.0), "user 0's own layer reaches its rows"
    shift = um.user_shift(hv[0:2, :], job.sigma2[0])
    rows = hv[0:2, :] * 2.0**-shift
    noise = job.sigma2[0] * 2.0 ** (-2 * shift)
    assert np.array_equal(rows[:, 1:] / np.sqrt(noise), np.array(NUMERIC_ROWS)), "rows not held as designed"
    pivots = r_prime_pivots(rows, [0], noise)
    diagonal = float(np.sum(np.abs(rows[1]) ** 2))
    bench.log.info("largest pivots of the scaled R'_0 in wide arithmetic: %s, R'[1, 1] = %.6g, noise %g",
                   pivots, diagonal, noise)
    assert pivots[1] < -NUMERIC_MARGIN * diagonal, "second pivot of R'_0 not clearly negative"

    # the float64 model finds a positive pivot, so the bit comes from the wide arithmetic above
    # and the rest from the model
    assert probe_margin(expected.iterations[0].search, job.power) > 0.02, "a probe of the model is near a rule"
    bench.log.info("model status %#010x, NUMERIC set from the wide pivots", expected.status)
    expected.status |= um.BIT_NUMERIC
    pushed = await bench.push_all([job])
    failures = await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL])

    # the job that made the pivot negative before the rows were scaled completes without NUMERIC
    job = flushed_square_job(tag_of(bench, 1), bench.slot())
    bench.ram.written.clear()
    expected = bench.load(job)
    hv = job.h @ job.v_warm
    shift = um.user_shift(hv[0:2, :], job.sigma2[0])
    pivots = r_prime_pivots(hv[0:2, :] * 2.0**-shift, [0], job.sigma2[0] * 2.0 ** (-2 * shift))
    bench.log.info("largest pivots of the scaled R'_0 of the second job: %s", pivots)
    assert not expected.status & um.BIT_NUMERIC, f"model status {expected.status:#x}"
    assert probe_margin(expected.iterations[0].search, job.power) > 0.02, "a probe of the model is near a rule"
    pushed = await bench.push_all([job])
    failures += await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL])
    report(failures)
    bench.assert_clean()


# With a threshold of 2^-7 the convergence test would also stop the job at iteration 2 and emit
# V_2, so the second job checks that the guard is applied first.
@cocotb.test()
async def test_start_v_by_guard(dut):
    bench = await Bench.create(dut)
    await bench.start()
    failures = []
    for threshold in (0.0, 2.0**-7):
        job = guard_job(tag_of(bench, 2), bench.slot(), bench.build)
        job.threshold = threshold
        expected = bench.load(job)
        assert expected.outcomes() == {(1, "nonmonotone", 1)}, f"model outcomes {sorted(expected.outcomes())}"
        guard, conv, scale = expected.iterations[1].margins
        assert -guard > 0.03 * scale, f"WSR_2 only {-guard / scale:.3%} below the guard"
        assert threshold == 0.0 or conv > 0.03 * scale, "the convergence test would not stop the job"
        assert probe_margin(expected.iterations[0].search, job.power) > 0.05, "a probe of the model is near P"
        assert expected.status & um.BIT_START_V
        bench.ram.written.clear()
        pushed = await bench.push_all([job])
        failures += await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL])
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_search_fail(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = saturated_start_job(tag_of(bench, 3), bench.slot())
    expected = bench.load(job)
    search = expected.iterations[0].search
    assert expected.outcomes() == {(1, "search_fail", 1)}, f"model outcomes {sorted(expected.outcomes())}"
    peak = gram_peak(expected.iterations[0])
    bench.log.info("iteration 1: largest diagonal of B %.3f of the largest wide value, %d probes", peak,
                   len(search.probes))
    assert peak > 1.25, "B of iteration 1 not clearly saturated"
    assert not any(probe.feasible for probe in search.probes)
    want = um.BIT_SEARCH_FAIL | um.BIT_START_V | um.BIT_MU0_INFEASIBLE
    assert expected.status & want == want, f"model status {expected.status:#x}"
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# the job that failed its search before the solver scaled D by 2^c
@cocotb.test()
async def test_search_fail_job_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = search_fail_job(tag_of(bench, 3), bench.slot())
    expected = bench.load(job)
    assert expected.outcomes() == {(3, "limit", 4)}, f"model outcomes {sorted(expected.outcomes())}"
    for i, it in enumerate(expected.iterations, 1):
        lowest, held = norm_span(it.search, job.power)
        bench.log.info("iteration %d: ||X||^2 at least 2^%.1f, held at most %.3g of the largest wide value", i,
                       np.log2(lowest), held / bf.WIDE_MAX)
        assert lowest > 2.0**136 and held < 2.0**-12 * bf.WIDE_MAX
        assert all(probe.cause == "" for probe in it.search.probes)
    assert expected.status == um.ST_OK and expected.n == 3, f"model status {expected.status:#x}"
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


@cocotb.test()
async def test_later_search_fail(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = later_saturated_job(tag_of(bench, 5), bench.slot())
    expected = bench.load(job)
    assert expected.outcomes() == {(3, "search_fail", 3)}, f"model outcomes {sorted(expected.outcomes())}"

    # distance of B from saturation
    for i, it in enumerate(expected.iterations[:3], 1):
        peak = gram_peak(it)
        bench.log.info("iteration %d: %d probes, largest diagonal of B %.4f of the largest wide value", i,
                       len(it.search.probes), peak)
        if i < 3:
            assert it.search.mu == 0.0 and peak < 0.97, f"iteration {i} near saturation"
            assert all(probe.cause != "saturation" for probe in it.search.probes)
        else:
            assert peak > 1.03 and not any(probe.feasible for probe in it.search.probes)
    want = um.BIT_SEARCH_FAIL | um.BIT_MU0_INFEASIBLE
    assert expected.status == um.ST_OK | want, f"model status {expected.status:#x}"
    assert expected.n == 3 and expected.mu == 0.0 and expected.emit == 3

    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# the job whose third search failed before the solver scaled D by 2^c
@cocotb.test()
async def test_later_search_fail_job_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = later_search_fail_job(tag_of(bench, 5), bench.slot())
    expected = bench.load(job)
    assert expected.outcomes() == {(4, "limit", 5)}, f"model outcomes {sorted(expected.outcomes())}"
    for i, it in enumerate(expected.iterations, 1):
        lowest, held = norm_span(it.search, job.power)
        bench.log.info("iteration %d: ||X||^2 2^%.2f, held %.3g of the largest wide value", i, np.log2(lowest),
                       held / bf.WIDE_MAX)
        assert it.search.mu == 0.0 and held < 2.0**-30 * bf.WIDE_MAX
        assert i < 3 or lowest > 1.05 * bf.WIDE_MAX, f"iteration {i}: ||X||^2 inside the wide range"
    assert expected.status == um.ST_OK and expected.n == 4 and expected.mu == 0.0, (
        f"model status {expected.status:#x}")
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


@cocotb.test()
async def test_search_fail_after_pushed_search(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = saturated_after_search_job(tag_of(bench, 7), bench.slot())
    expected = bench.load(job)
    assert expected.outcomes() == {(2, "search_fail", 2)}, f"model outcomes {sorted(expected.outcomes())}"
    first, second = (it.search for it in expected.iterations[:2])

    # the budget sets the multiplier of iteration 1, on a B below the wide range's top
    peak = gram_peak(expected.iterations[0])
    factors = expected.iterations[0].factors
    top = um.probe(factors.b, factors.d, first.mu_hi, job.power)
    bench.log.info("iteration 1: mu %.4g, %d probes, largest diagonal of B %.4f of the largest wide value", first.mu,
                   len(first.probes), peak)
    assert first.mu > 0.0 and not first.mu0_infeasible and peak < 0.8, "iteration 1 not in the case"
    assert top.feasible and all(probe.cause != "saturation" for probe in first.probes)

    # B of iteration 2 saturates, so no probe is feasible
    peak = gram_peak(expected.iterations[1])
    bench.log.info("iteration 2: %d probes, largest diagonal of B %.4f of the largest wide value", len(second.probes),
                   peak)
    assert second.fail and not any(probe.feasible for probe in second.probes) and peak > 1.25
    want = um.BIT_SEARCH_FAIL | um.BIT_MU0_INFEASIBLE
    assert expected.status == um.ST_OK | want, f"model status {expected.status:#x}"
    assert expected.n == 2 and expected.emit == 2 and expected.mu == first.mu

    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# The job whose second search failed before the solver scaled D by 2^c. The guard of iterations
# 2 and 3 is open, so the block may also stop there.
@cocotb.test()
async def test_pushed_search_job_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = pushed_search_fail_job(tag_of(bench, 7), bench.slot())
    expected = bench.load(job)
    assert (4, "limit", 5) in expected.outcomes(), f"model outcomes {sorted(expected.outcomes())}"
    assert all(kind != "search_fail" for _, kind, _ in expected.outcomes())
    for i, it in enumerate(expected.iterations, 1):
        lowest, held = norm_span(it.search, job.power)
        bench.log.info("iteration %d: mu %.4g, ||X||^2 at least 2^%.1f, held at most %.3g of the largest wide "
                       "value", i, it.search.mu, np.log2(lowest), held / bf.WIDE_MAX)
        assert it.search.mu > 0.0 and lowest > 2.0**130 and held < 2.0**-50 * bf.WIDE_MAX
        assert all(probe.cause != "saturation" for probe in it.search.probes)
    assert expected.status == um.ST_OK and expected.n == 4, f"model status {expected.status:#x}"
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# zero rows of G

# User 1 has an all-zero channel row, so its rows of HV, T and G are zero from the start and its
# diagonal of B is zero in every search.
def zero_channel_job(tag, base):
    rng = np.random.default_rng(12)
    job = uj.random_job(rng, 8, [(2, 1), (1, 1), (2, 2)], snr_db=10.0, iters=3, rounds=2, tag=tag, base=base)
    job.h[2, :] = 0.0
    return job


# User 2 sits 60 dB below two users at 0 dB SNR. From the matched-filter start its rows of G
# fall by about 10 decades an iteration, and from iteration 3 its diagonal of B is zero.
def switched_off_job(tag, base):
    rng = np.random.default_rng(1)
    users = [(2, 1), (1, 1), (2, 1)]
    h = uj.cgauss(rng, (5, 12))
    h[3:, :] *= 1e-3
    return uj.random_job(rng, 12, users, snr_db=0.0, power=1.0, iters=6, rounds=4, tag=tag, base=base, h=h)


def absent_in(expected):
    return [[int(layer) for layer in np.flatnonzero(um.absent_layers(it.factors.b))]
            for it in expected.iterations]


@cocotb.test()
async def test_zero_channel_user(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = zero_channel_job(tag_of(bench, 8), bench.slot())
    expected = bench.load(job)
    absent = absent_in(expected)
    bench.log.info("absent layers by iteration: %s", absent)
    assert all(layers == [1] for layers in absent), "the zero-channel user is not absent in every search"
    assert not any(d.key[2] == "absent" for d in expected.open_decisions)
    assert not expected.v[:, 1].any(), "the model gives the zero-channel user a column of V"
    assert expected.mu > 0.0
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, strict_bits=[STRICT_ALL]))
    bench.assert_clean()


@cocotb.test()
async def test_switched_off_user(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = switched_off_job(tag_of(bench, 9), bench.slot())
    expected = bench.load(job)
    absent = absent_in(expected)
    bench.log.info("absent layers by iteration: %s", absent)
    assert absent[:2] == [[], []] and all(layers == [2] for layers in absent[2:]), "user 2 not switched off"
    assert not any(d.key[2] == "absent" for d in expected.open_decisions)
    # probe 0 fails on the weak layer while it is present and passes once the layer is absent
    zero_probes = [it.search.mu0_infeasible for it in expected.iterations]
    bench.log.info("probe 0 infeasible by iteration: %s", zero_probes)
    assert zero_probes[:2] == [True, True] and not any(zero_probes[2:])
    bench.ram.written.clear()
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed))
    bench.assert_clean()


# the PUSH register with some byte strobes off

def strobe_job(bench, seed, base, iters=2):
    rng = np.random.default_rng(seed)
    return uj.random_job(rng, 6, [(2, 1), (1, 1)], snr_db=10.0, iters=iters, rounds=3, tag=tag_of(bench, 4),
                         base=base)


@cocotb.test()
async def test_push_partial_strobes(dut):
    bench = await Bench.create(dut)
    await bench.write_ok(REG_CTRL, 0)
    bench.ram.written.clear()

    # job at the address left after the strobe-off bytes are taken as zero
    jobs = [strobe_job(bench, 600 + i, bench.slot()) for i in range(3)]
    decoy_offset = 0x1200
    decoy = uj.Job(**{**jobs[1].__dict__, "tag": jobs[1].tag ^ 0x0800,
                      "addr_overrides": {"desc": jobs[1].desc_addr + decoy_offset}})
    for addr, data in decoy.images()[:1]:
        bench.ram.write(addr, data)
    expected = [bench.load(job) for job in jobs]
    writes = [
        # value, strobe
        (jobs[0].desc_addr | 0x3F, 0b1110),
        (jobs[1].desc_addr | decoy_offset, 0b1101),
        (jobs[2].desc_addr | 0xA5000000, 0b0111),
    ]
    assert all(job.desc_addr & 0xFF00FFFF == 0 for job in jobs), "a strobed-off byte of an address is not zero"

    # no strobe at all
    resp = await bench.write_strobed(REG_PUSH, jobs[0].desc_addr, 0b0000)
    assert resp == AxiResp.OKAY, f"PUSH with no strobe answered {resp}"
    assert await bench.read_ok(REG_QLEVEL) == 0, "PUSH with no strobe queued an entry"

    pushed = []
    for count, (value, strobe) in enumerate(writes, start=1):
        resp = await bench.write_strobed(REG_PUSH, value, strobe)
        pushed.append(bench.cycle)
        assert resp == AxiResp.OKAY, f"PUSH {value:#010x} with wstrb {strobe:04b} answered {resp}"
        assert await bench.read_ok(REG_QLEVEL) == count, f"QLEVEL after PUSH with wstrb {strobe:04b}"
    assert await bench.read_ok(REG_ERROR) == 0, "a strobed PUSH set an ERROR bit"

    # one more, whole, after them
    after = strobe_job(bench, 610, bench.slot(), iters=1)
    expected.append(bench.load(after))
    resp, cycle = await bench.push(after.desc_addr)
    assert resp == AxiResp.OKAY
    pushed.append(cycle)
    assert await bench.read_ok(REG_QLEVEL) == 4
    await bench.start()
    report(await bench.finish(jobs + [after], expected, pushed))
    assert await bench.read_ok(REG_QLEVEL) == 0
    bench.assert_clean()


# the V store of a running job against the next job's H read

class PortLog:

    def __init__(self, bench):
        self.bench = bench
        self.ar = []
        self.aw = []
        self.r = []
        self.w = []
        self.task = None
        self._reads = []
        self._writes = []

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    # one ID, so R beats follow the AR order and W beats the AW order
    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.bench.cycle
            if bit(dut.m_axi_arvalid) == 1 and bit(dut.m_axi_arready) == 1:
                addr = int(dut.m_axi_araddr.value)
                self.ar.append((cycle, addr))
                self._reads += [addr] * (int(dut.m_axi_arlen.value) + 1)
            if bit(dut.m_axi_awvalid) == 1 and bit(dut.m_axi_awready) == 1:
                addr = int(dut.m_axi_awaddr.value)
                self.aw.append((cycle, addr))
                self._writes += [addr] * (int(dut.m_axi_awlen.value) + 1)
            if bit(dut.m_axi_rvalid) == 1 and bit(dut.m_axi_rready) == 1:
                self.r.append((cycle, self._reads.pop(0) if self._reads else None))
            if bit(dut.m_axi_wvalid) == 1 and bit(dut.m_axi_wready) == 1:
                self.w.append((cycle, self._writes.pop(0) if self._writes else None))

    @staticmethod
    def within(events, lo, hi):
        return [cycle for cycle, addr in events if addr is not None and lo <= addr < hi]


def v_span(job):
    return job.v_out_addr, job.v_out_addr + 64 + 4 * job.m * sum(d for _, d in job.users)


def h_span(job):
    return job.h_addr, job.h_addr + 64 + 4 * job.m * sum(n for n, _ in job.users)


def store_beats(job, build):
    return 1 + -(-4 * job.m * sum(d for _, d in job.users) // build.axi_bytes)


def overlap_jobs(bench):
    rng = np.random.default_rng(701)
    running = uj.random_job(rng, 64, [(2, 2)] * 8, snr_db=10.0, iters=1, rounds=1, tag=tag_of(bench, 5),
                            base=bench.slot())
    rng = np.random.default_rng(702)
    following = uj.random_job(rng, 64, [(4, 1)] * 16, snr_db=10.0, iters=1, rounds=1, tag=tag_of(bench, 6),
                              base=bench.slot())
    return running, following


# cycles from the push to the first AW of the V store, with the job alone
async def store_start(bench, job):
    log = PortLog(bench)
    bench.ram.written.clear()
    expected = bench.load(job)
    log.start()
    pushed = await bench.push_all([job])
    failures = await bench.finish([job], [expected], pushed)
    log.stop()
    report(failures)
    lo, hi = v_span(job)
    return PortLog.within(log.aw, lo, hi)[0] - pushed[0]


# listed in the README's known issues until the DMA carries reads and writes in separate streams
@cocotb.test()
async def test_store_beside_prefetch(dut):
    bench = await Bench.create(dut)
    await bench.start()
    running, following = overlap_jobs(bench)
    lone = uj.Job(**{**running.__dict__, "tag": running.tag + 1, "base": bench.slot()})
    alone = await store_start(bench, lone)
    h_beats = (h_span(following)[1] - h_span(following)[0]) // bench.axi_bytes
    assert h_beats >= 512, f"H of the following job is {h_beats} beats"

    # the following job is pushed so that its H read would still run when the store is due
    lead = 250
    log = PortLog(bench)
    bench.ram.written.clear()
    expected = [bench.load(running), bench.load(following)]
    log.start()
    pushed = await bench.push_all([running])
    await ClockCycles(dut.clk, alone - lead - (bench.cycle - pushed[0]))
    pushed += await bench.push_all([following])
    failures = await bench.finish([running, following], expected, pushed)
    log.stop()
    report(failures)

    h_lo, h_hi = h_span(following)
    v_lo, v_hi = v_span(running)
    h_ar = PortLog.within(log.ar, h_lo, h_hi)
    h_r = PortLog.within(log.r, h_lo, h_hi)
    store_aw = PortLog.within(log.aw, v_lo, v_hi)
    store_w = PortLog.within(log.w, v_lo, v_hi)
    bench.log.info("store due %d cycles after the push; H read AR %d to last R %d (%d beats), store AW %d, "
                   "W %d to %d (%d beats)", alone, h_ar[0] - pushed[0], h_r[-1] - pushed[0], len(h_r),
                   store_aw[0] - pushed[0], store_w[0] - pushed[0], store_w[-1] - pushed[0], len(store_w))
    assert h_ar[0] < pushed[0] + alone, "the H read began after the store was due, so nothing was tested"
    beats = store_beats(running, bench.build)
    assert len(store_w) == beats, f"{len(store_w)} W beats in the store, expected {beats}"
    assert store_aw[0] < h_r[-1], "the store's first AW waited for the last R beat of the H read"
    assert store_w[0] < h_r[-1], "the store's first W beat waited for the last R beat of the H read"
    assert store_w[-1] - store_aw[0] <= beats + 16, (
        f"store took {store_w[-1] - store_aw[0]} cycles from the first AW to the last W, limit {beats + 16}")
    bench.assert_clean()


# listed in the README's known issues until the DMA carries reads and writes in separate streams
@cocotb.test()
async def test_store_under_stalled_prefetch(dut):
    bench = await Bench.create(dut)
    await bench.start()
    running, following = overlap_jobs(bench)
    lone = uj.Job(**{**running.__dict__, "tag": running.tag + 1, "base": bench.slot()})
    alone = await store_start(bench, lone)
    h_lo, h_hi = h_span(following)

    # every R beat is held back from the moment the memory takes the first burst of the H read
    stalled = []
    read_original = bench.ram.read_if._read

    async def read(address, length):
        if not stalled and h_lo <= address < h_hi:
            stalled.append(bench.cycle)
            bench.ram.read_if.r_channel.set_pause_generator(itertools.repeat(True))
        return await read_original(address, length)

    bench.ram.read_if._read = read
    log = PortLog(bench)
    bench.ram.written.clear()
    expected = [bench.load(running), bench.load(following)]
    log.start()
    pushed = await bench.push_all([running])
    await ClockCycles(dut.clk, max(1, alone - 600 - (bench.cycle - pushed[0])))
    pushed += await bench.push_all([following])

    # clearing the generator leaves the last pause value in place, so the pause is dropped too
    try:
        first = await bench.collect(1, limit=4 * alone)
    finally:
        bench.ram.read_if.r_channel.clear_pause_generator()
        bench.ram.read_if.r_channel.pause = False
    assert stalled and stalled[0] < pushed[0] + alone, "the H read did not begin before the store was due"
    rest = await bench.collect(1)
    log.stop()
    v_lo, v_hi = v_span(running)
    store_w = PortLog.within(log.w, v_lo, v_hi)
    h_r = PortLog.within(log.r, h_lo, h_hi)
    bench.log.info("H read stalled %d cycles after the push, store W %d to %d, completion %d, first H R beat %d",
                   stalled[0] - pushed[0], store_w[0] - pushed[0], store_w[-1] - pushed[0], first[0][2] - pushed[0],
                   h_r[0] - pushed[0])
    assert store_w and h_r and store_w[-1] < h_r[0], "store W beats after the first R beat of the stalled H read"

    # both completions against the model
    failures = []
    for job, exp, (tag, status, _) in zip([running, following], expected, first + rest):
        obs = bench.observe(job, exp, (tag, status), bench.slot_range(job))
        bench.log.info("%s: status %#010x\n    %s", describe(job, exp), status, compare_line(exp, obs))
        errors = check_job(exp, obs)
        if errors:
            failures.append(describe(job, exp) + "\n    " + "\n    ".join(errors))
    report(failures)
    bench.assert_clean()
