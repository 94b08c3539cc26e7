import struct
from dataclasses import dataclass

import numpy as np
import cocotb

import bf
import ust_job as uj
import ust_model as um
from ust_bench import Bench

STRICT_ALL = um.BIT_NUMERIC | um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL
USERS = [(2, 1), (1, 1)]

# The float64 model stands for the block only while the values that the block holds in the wide
# format stay inside its range. Parts of X far below its largest part may flush, and so may a
# product of user k's scaled parts of HV that lies below 2^-26 of the scaled noise power.
HELD_CEILING = 2.0**126
FLUSH_BOUND = 2.0**-26


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ from the model:\n" + "\n".join(failures)


def tag_of(bench, case):
    return (0xE000 | (case << 8) | bench.next_slot) & 0xFFFF


def wide(x):
    return float(bf.wide(x))


def parts_of(x):
    x = np.asarray(x)
    return np.abs(np.concatenate([x.real.ravel(), x.imag.ravel()]))


def largest_part(x):
    parts = parts_of(x)
    return float(np.max(parts)) if parts.size else 0.0


# R'_k of every user on V, in float64
def r_primes(job, v):
    rows, layers = um.user_slices(job.users)
    hv = job.h @ v
    found = []
    for rk, lk, sigma2 in zip(rows, layers, job.sigma2):
        interference = hv[rk, :].copy()
        interference[:, lk] = 0.0
        found.append(interference @ interference.conj().T + sigma2 * np.eye(interference.shape[0]))
    return found


# Largest product of user k's scaled parts of HV that the wide format loses, over the scaled noise
# power. A scaled part that flushes loses its product with every part, its own included.
def flushed_product(rows, sigma2, shift):
    scaled = parts_of(rows) * 2.0**-shift
    scaled = scaled[scaled > 0.0]
    products = np.outer(scaled, scaled)
    flushed = scaled < bf.MIN_NORMAL
    lost = (products < bf.MIN_NORMAL) | flushed[:, None] | flushed[None, :]
    return float(np.max(products[lost], initial=0.0)) / (sigma2 * 2.0 ** (-2 * shift))


# Smallest nonzero and largest part of HV, of each user's rows of HV and R'_k as the user unit
# holds them, of G, B and of X as the solver holds it, over every iteration of the model's run,
# and the largest flushed product of scaled parts of HV against the scaled noise power
def held_values(job, expected, unscaled_hv=True, scaled_r=True):
    found = {}
    flushed = 0.0

    def note(name, x):
        parts = parts_of(x)
        parts = parts[parts > 0.0]
        if parts.size:
            low, high = found.get(name, (np.inf, 0.0))
            found[name] = (min(low, float(np.min(parts))), max(high, float(np.max(parts))))

    rows, _ = um.user_slices(job.users)
    solver = 2.0 ** um.budget_shift(job.power)
    for v, it in zip(expected.v_history, expected.iterations):
        fac = it.factors
        hv = job.h @ v
        if unscaled_hv:
            note("HV", hv)
        for rk, sigma2, shift, r_prime in zip(rows, job.sigma2, fac.shifts, r_primes(job, v)):
            note("HV 2^-s", hv[rk, :] * 2.0**-shift)
            flushed = max(flushed, flushed_product(hv[rk, :], sigma2, shift))
            if scaled_r:
                note("R' 2^-2s", r_prime * 2.0 ** (-2 * shift))
        note("G", fac.g)
        note("B", fac.b)
        for probe in it.search.probes:
            if probe.x is not None:
                note("X 2^c", probe.x * solver)
    return found, flushed


# Scaled parts of HV and entries of the scaled R'_k may lie below 2^-126. A part is held to the
# bound on flushed products instead, and an entry of R'_k that flushes is far below its diagonal,
# which holds the scaled noise.
def check_held(bench, job, expected, skip=(), unscaled_hv=True, scaled_r=True):
    found, flushed = held_values(job, expected, unscaled_hv, scaled_r)
    for name, (low, high) in found.items():
        if name in skip:
            continue
        bench.log.info("parts of %s from 2^%.1f to 2^%.1f", name, np.log2(low), np.log2(high))
        floor = name in ("X 2^c", "HV 2^-s", "R' 2^-2s") or low >= bf.MIN_NORMAL
        assert high < HELD_CEILING and floor, f"{name} of the model's run leaves the wide range"
    if flushed > 0.0:
        bench.log.info("largest flushed product of scaled parts of HV 2^%.1f of the scaled noise", np.log2(flushed))
    assert flushed < FLUSH_BOUND, "a flushed product of scaled parts of HV reaches 2^-26 of the scaled noise"


def start_power(job):
    if job.warm:
        return um.power(job.v_warm)
    return um.power(um.matched_filter(job.h, job.users))


def scaled_channel(rng, m, users, expo, snr_db, power, alpha_scale=1.0):
    rows = sum(n for n, _ in users)
    h = bf.image_matrix(bf.matrix_image(uj.cgauss(rng, (rows, m)) * 2.0**expo), rows, m)
    sigma2 = wide(power * np.mean(np.abs(h) ** 2) / 10.0 ** (snr_db / 10.0))
    alpha = [wide(a * alpha_scale) for a in rng.uniform(0.5, 2.0, len(users))]
    return h, [sigma2] * len(users), alpha


async def run_checked(bench, jobs, expected, strict_bits=None):
    bench.ram.written.clear()
    pushed = await bench.push_all(jobs)
    return await bench.finish(jobs, expected, pushed, strict_bits=strict_bits)


# multiplier search with ||X_0||_F^2 below the wide range

# Every row of H is raised by 2^40 and P lowered by 2^80 with sigma^2 kept, so the SNR and the rates
# stay as they were, V falls by 2^40, B and mu rise by 2^80, and ||X||_F^2 falls by 2^160 to near
# 2^-160.
def low_norm_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    snr = float(rng.uniform(5.0, 20.0))
    job = uj.random_job(rng, 8, [(2, 1), (2, 2)], snr_db=snr, iters=2, rounds=3, tag=tag, base=base)
    job.h = job.h * 2.0**40
    job.power = job.power * 2.0**-80
    return job


@cocotb.test()
async def test_search_norm_below_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [low_norm_job(seed, tag_of(bench, 1), bench.slot()) for seed in (0, 4, 9)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        search = exp.iterations[0].search
        zero = search.probes[0]
        bench.log.info("tag %#06x: ||X_0||^2 %.3g, p(0) %.4g P, mu_lo %.4g, mu_hi %.4g, mu %.4g, WSR %s",
                       job.tag, zero.x2, zero.p / job.power, search.mu_lo, search.mu_hi, search.mu,
                       ["%.4g" % w for w in exp.wsr_all])
        assert zero.feasible and zero.p > job.power and zero.x2 < 2.0**-150, "probe 0 not in the case"
        assert 0.0 < search.mu_lo < search.mu < 0.8 * search.mu_hi, "mu not well inside the bracket"
        assert exp.code == um.ST_OK and exp.mu > 0.0
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# start V whose power lies above the wide range

# every part of the warm V is set to 0.9 2^66 of its column's peak, so each column exponent is 66
def high_warm_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    job = uj.random_job(rng, 6, USERS, snr_db=5.0, iters=2, rounds=3, warm=True, tag=tag, base=base)
    v = job.v_warm.copy()
    for col in range(v.shape[1]):
        v[:, col] *= 0.9 * 2.0**66 / largest_part(v[:, col])
    image = bf.matrix_image(v.T)
    assert [bf.signed_byte(b) for b in image[: v.shape[1]]] == [66] * v.shape[1]
    job.v_warm = bf.image_matrix(image, v.shape[1], 6).T
    return job


# Gaussian parts under row exponents of 62 leave a matched filter of two columns of six near 2^127,
# so every part has a magnitude from 0.85 to 1 of 2^62 and a random sign.
def high_channel_job(seed, tag, base, snr_db=5.0):
    rng = np.random.default_rng(seed)
    parts = rng.uniform(0.85, 1.0, (2, 3, 6)) * rng.choice([-1.0, 1.0], (2, 3, 6))
    unit = parts[0] + 1j * parts[1]
    h = bf.image_matrix(bf.matrix_image(unit * 2.0**62), 3, 6)
    assert [bf.signed_byte(b) for b in bf.matrix_image(h)[:3]] == [62] * 3
    sigma2 = wide(np.mean(np.abs(unit) ** 2) / 10.0 ** (snr_db / 10.0) * 2.0**124)
    alpha = [wide(a) for a in rng.uniform(0.5, 2.0, 2)]
    return uj.Job(m=6, users=USERS, alpha=alpha, sigma2=[sigma2] * 2, power=1.0, h=h, iters=2, rounds=3,
                  tag=tag, base=base)


@cocotb.test()
async def test_start_power_above_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [high_warm_job(1, tag_of(bench, 2), bench.slot()), high_channel_job(1, tag_of(bench, 2), bench.slot())]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        rate = um.sum_rate(job.h, exp.v, job.users, np.array(job.alpha), np.array(job.sigma2))
        bench.log.info("tag %#06x: start power 2^%.2f, V_1 power %.6f P, WSR %s, mu %.4g, rate of the emitted "
                       "V %.4g", job.tag, np.log2(start_power(job)), um.power(exp.v_history[0]) / job.power,
                       ["%.4g" % w for w in exp.wsr_all], exp.mu, rate)
        assert start_power(job) > 2.0**128, "start power inside the wide range"
        assert abs(um.power(exp.v_history[0]) / job.power - 1.0) < 2.0**-10
        assert exp.code == um.ST_OK and exp.mu > 0.0 and exp.n == 2
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# scale factor outside the wide range

# A warm V with parts near 2^120 against P = 2^-100 gives a factor near 2^-171. A matched filter of
# rows near 2^-110 against P = 2^100 gives one near 2^158. There ||X||_F^2 goes as P^2 / (SNR alpha),
# and with sigma^2 at or above 2^-126 it lies above the wide range for weights near one, so the
# weights are raised by 2^90 to let the search run.
def tiny_budget_job(seed, tag, base, alpha_scale=1.0):
    rng = np.random.default_rng(seed)
    h, sigma2, alpha = scaled_channel(rng, 6, USERS, 0, 5.0, 2.0**-100, alpha_scale)
    v = bf.image_matrix(bf.matrix_image(uj.cgauss(rng, (2, 6)) * 2.0**119), 2, 6).T
    return uj.Job(m=6, users=USERS, alpha=alpha, sigma2=sigma2, power=2.0**-100, h=h, iters=2, rounds=3,
                  warm=True, v_warm=v, tag=tag, base=base)


def huge_budget_job(seed, tag, base, alpha_scale):
    rng = np.random.default_rng(seed)
    h, sigma2, alpha = scaled_channel(rng, 6, USERS, -110, 5.0, 2.0**100, alpha_scale)
    return uj.Job(m=6, users=USERS, alpha=alpha, sigma2=sigma2, power=2.0**100, h=h, iters=2, rounds=3,
                  tag=tag, base=base)


def factor_exponent(job):
    return 0.5 * np.log2(job.power / start_power(job))


@cocotb.test()
async def test_two_pass_scale(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [tiny_budget_job(0, tag_of(bench, 3), bench.slot()),
            huge_budget_job(1, tag_of(bench, 3), bench.slot(), 2.0**90)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        bench.log.info("tag %#06x: factor 2^%.1f, V_1 power %.6f P, WSR %s, mu %.4g", job.tag, factor_exponent(job),
                       um.power(exp.v_history[0]) / job.power, ["%.4g" % w for w in exp.wsr_all], exp.mu)
        assert not -126 <= factor_exponent(job) < 128, "factor inside the wide range"
        assert abs(um.power(exp.v_history[0]) / job.power - 1.0) < 2.0**-10
        assert exp.code == um.ST_OK and exp.mu > 0.0 and exp.n == 2
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# The warm V of tiny_budget_job with the weights raised by 2^25. The factor near 2^-171 still
# scales V_1 to P, and B, which goes as alpha SNR / P, has its largest diagonal near 1.9 of the
# largest wide value in iteration 1. A saturated B makes every probe infeasible, so the search
# fails and the two-pass V_1 is emitted.
@cocotb.test()
async def test_two_pass_start_emitted_by_search_fail(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = tiny_budget_job(0, tag_of(bench, 4), bench.slot(), 2.0**25)
    expected = bench.load(job)
    probes = expected.iterations[0].search.probes
    peak = float(np.max(np.sum(np.abs(expected.iterations[0].factors.g) ** 2, axis=1))) / bf.WIDE_MAX
    bench.log.info("factor 2^%.1f, V_1 power %.6f P, %d probes, largest diagonal of B %.3f of the largest wide "
                   "value", factor_exponent(job), um.power(expected.v_history[0]) / job.power, len(probes), peak)
    assert not -126 <= factor_exponent(job) < 128
    assert abs(um.power(expected.v_history[0]) / job.power - 1.0) < 2.0**-10
    assert peak > 1.25 and not any(probe.feasible for probe in probes)
    want = um.BIT_SEARCH_FAIL | um.BIT_MU0_INFEASIBLE | um.BIT_START_V
    assert expected.status == want and expected.n == 1 and expected.emit == 1, f"model status {expected.status:#x}"
    check_held(bench, job, expected, skip=("B",))
    report(await run_checked(bench, [job], [expected], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# channel at 2^-40, P = 2^80
def norm_above_range_job(tag, base):
    rng = np.random.default_rng(1)
    h, sigma2, alpha = scaled_channel(rng, 6, USERS, -40, 5.0, 2.0**80)
    return uj.Job(m=6, users=USERS, alpha=alpha, sigma2=sigma2, power=2.0**80, h=h, iters=2, rounds=3, tag=tag,
                  base=base)


# smallest ||X||_F^2 over the probes of iteration 1, and largest as the solver holds it, times 2^2c
def norm_span(job, expected):
    norms = [probe.x2 for probe in expected.iterations[0].search.probes]
    return min(norms), max(norms) * 2.0 ** (2 * um.budget_shift(job.power))


# With D scaled by 2^c the jobs that failed their search complete. The held ||X||_F^2 stays far
# below the largest wide value while the unscaled one lies above it at every probe.
@cocotb.test()
async def test_norm_above_range_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [norm_above_range_job(tag_of(bench, 5), bench.slot()),
            huge_budget_job(1, tag_of(bench, 4), bench.slot(), 1.0)]
    expected = [bench.load(job) for job in jobs]
    for job, exp, floor in zip(jobs, expected, (2.0**140, 2.0**160)):
        lowest, held = norm_span(job, exp)
        bench.log.info("tag %#06x: factor 2^%.1f, ||X||^2 at least 2^%.1f, held at most %.3g of the largest wide "
                       "value, WSR %s, mu %.4g", job.tag, factor_exponent(job), np.log2(lowest),
                       held / bf.WIDE_MAX, ["%.4g" % w for w in exp.wsr_all], exp.mu)
        assert lowest > floor and held < 2.0**-20 * bf.WIDE_MAX
        assert exp.outcomes() == {(2, "limit", 3)}, f"model outcomes {sorted(exp.outcomes())}"
        assert exp.status == um.ST_OK and exp.n == 2 and exp.mu > 0.0, f"model status {exp.status:#x}"
        check_held(bench, job, exp)
    assert -126 <= factor_exponent(jobs[0]) < 128 and not -126 <= factor_exponent(jobs[1]) < 128
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * 2))
    bench.assert_clean()


# a channel that flushes whole on load

# H written with row exponents of -128 and nonzero element words, so every part is below 2^-126
@dataclass
class FlushedChannelJob(uj.Job):
    h_image: bytes = b""

    def images(self):
        return [(addr, self.h_image if addr == self.h_addr else data) for addr, data in super().images()]


def flushed_channel_job(rng, m, users, sigma2, iters, tag, base):
    rows = sum(n for n, _ in users)
    words = rng.integers(1, 1 << 32, rows * m, dtype=np.uint64)
    words[:2] = [0x80008000, 0x7FFF7FFF]
    image = bytes([0x80] * rows + [0] * (64 - rows)) + b"".join(struct.pack("<I", int(w)) for w in words)
    h = bf.image_matrix(image, rows, m)
    return FlushedChannelJob(m=m, users=users, alpha=[1.0] * len(users), sigma2=[wide(sigma2)] * len(users),
                             power=1.0, h=h, iters=iters, rounds=3, threshold=0.5, tag=tag, base=base,
                             h_image=image)


# A single-stream user of 1 to 4 rows beside a user of two rows and two streams, in either order,
# with three noise powers. Every rate is exactly zero, so the guard passes and the convergence test
# stops the job at iteration 2 with an all-zero V_2.
@cocotb.test()
async def test_flushed_channel_zero_rate(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(40)
    jobs = []
    for case, (rows, first) in enumerate((n, first) for n in range(1, 5) for first in (True, False)):
        users = [(rows, 1), (2, 2)] if first else [(2, 2), (rows, 1)]
        jobs.append(flushed_channel_job(rng, 4 + case % 5, users, (0.013, 0.2, 3.0)[case % 3], 2 + case % 3,
                                        tag_of(bench, 6), bench.slot()))
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        assert not np.any(exp.h), "a part of H survived the load"
        assert exp.status == um.BIT_CONVERGED and exp.n == 2 and exp.emit == 2
        assert exp.outcomes() == {(2, "converged", 2)}
        assert exp.record_words[2:6] == [0, 2, 0, 0] and not np.any(exp.v)
    failures = await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs))

    # the record against the model's word for word, WSR words included
    for job, exp in zip(jobs, expected):
        words = list(struct.unpack("<16I", bench.ram.read(job.rec_addr, 64)))
        if words != exp.record_words:
            failures.append(f"tag {job.tag:#06x} users {job.users} M {job.m} sigma^2 {job.sigma2[0]:.3g}: record "
                            f"{[hex(w) for w in words[:6]]}, expected {[hex(w) for w in exp.record_words[:6]]}")
    report(failures)
    bench.assert_clean()
