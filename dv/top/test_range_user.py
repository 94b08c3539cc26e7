import numpy as np
import cocotb

import bf
import ust_job as uj
import ust_model as um
from ust_bench import Bench
from test_range import (HELD_CEILING, STRICT_ALL, USERS, high_channel_job, parts_of, report, run_checked,
                        start_power, tag_of, wide)


def part_channel(rng, exponents, m):
    rows = len(exponents)
    parts = rng.uniform(0.5, 1.0, (2, rows, m)) * rng.choice([-1.0, 1.0], (2, rows, m))
    scale = 2.0 ** np.array(exponents, dtype=float)[:, None]
    h = bf.image_matrix(bf.matrix_image((parts[0] + 1j * parts[1]) * scale), rows, m)
    assert [bf.signed_byte(b) for b in bf.matrix_image(h)[:rows]] == list(exponents)
    return h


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


# largest entry of the unscaled R'_k over every user and iteration of the model's run
def largest_r_prime(job, expected):
    return max(float(np.max(np.abs(r))) for v in expected.v_history[: len(expected.iterations)]
               for r in r_primes(job, v))


def rate_of(job, v):
    return um.sum_rate(job.h, v, job.users, np.array(job.alpha), np.array(job.sigma2))


# The block holds user k's rows of HV and R'_k scaled by 2^-s_k and 2^-2s_k, and Y and X by 2^c,
# so these are the values that must lie in the wide range for the float64 model to stand for it.
def held_values(job, expected, scaled_r=True):
    found = {}

    def note(name, x):
        parts = parts_of(x)
        parts = parts[parts > 0.0]
        if parts.size:
            low, high = found.get(name, (np.inf, 0.0))
            found[name] = (min(low, float(np.min(parts))), max(high, float(np.max(parts))))

    rows, _ = um.user_slices(job.users)
    shifts = [um.noise_shift(s) for s in job.sigma2]
    solver = 2.0 ** um.budget_shift(job.power)
    for v, it in zip(expected.v_history, expected.iterations):
        fac = it.factors
        hv = job.h @ v
        for rk, shift, r_prime in zip(rows, shifts, r_primes(job, v)):
            note("HV 2^-s", hv[rk, :] * 2.0**-shift)
            if scaled_r:
                note("R' 2^-2s", r_prime * 2.0 ** (-2 * shift))
        note("G", fac.g)
        note("B", fac.b)
        for probe in it.search.probes:
            if probe.x is not None:
                note("X 2^c", probe.x * solver)
    return found


def check_held(bench, job, expected, scaled_r=True):
    for name, (low, high) in held_values(job, expected, scaled_r).items():
        bench.log.info("parts of %s from 2^%.1f to 2^%.1f", name, np.log2(low), np.log2(high))
        inside = high < HELD_CEILING and (name.startswith("X") or low >= bf.MIN_NORMAL)
        assert inside, f"{name} of the model's run leaves the wide range"


def log_job(bench, job, exp):
    bench.log.info("tag %#06x: status %#010x, n %d, WSR %s, mu %s, largest R' 2^%.2f, emitted V_%d power %.4f P "
                   "rate %.4g", job.tag, exp.status, exp.n, ["%.4g" % w for w in exp.wsr_all],
                   ["%.4g" % mu for mu in exp.mus], np.log2(largest_r_prime(job, exp)), exp.emit,
                   um.power(exp.v) / job.power, rate_of(job, exp.v))


# lone single-stream user with sigma^2 W above the wide range

# User 1 is a single-stream user of one row whose sigma^2 W_1 exceeds the largest wide value,
# while every entry of R'_k stays below 2^127. Seeds 5 and 20 are the first that keep R'_k there
# and end at mu = 0 with V_3.
def lone_user_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    return uj.Job(m=6, users=[(2, 1), (1, 1)], alpha=[wide(1.872), wide(2.797)], sigma2=[wide(6.64e36), wide(8.43e36)],
                  power=wide(0.435), h=part_channel(rng, [65, 65, 65], 6), iters=2, rounds=3, threshold=2.0**-12,
                  tag=tag, base=base)


@cocotb.test()
async def test_lone_user_noise_times_weight_above_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [lone_user_job(seed, tag_of(bench, 8), bench.slot()) for seed in (5, 20)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        lone = max(job.sigma2[1] * float(np.real(it.factors.w[1][0, 0])) for it in exp.iterations)
        bench.log.info("    sigma_1^2 W_1 up to 2^%.2f", np.log2(lone))
        assert largest_r_prime(job, exp) < 2.0**127 and lone > bf.WIDE_MAX
        assert exp.status == 0 and exp.n == 2 and exp.emit == 3 and exp.mu == 0.0
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# A four-row user whose row 3 of HV lies above 2^64, so its square is above the wide range. Seeds
# 6 and 95 keep R'_k below 2^127 and end at mu = 0 with V_3.
def four_row_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    return uj.Job(m=6, users=[(4, 1), (1, 1)], alpha=[wide(0.355), wide(2.343)], sigma2=[wide(3.0e36), wide(1.2e35)],
                  power=wide(8.816), h=part_channel(rng, [64, 64, 64, 64, 61], 6), iters=2, rounds=3,
                  threshold=2.0**-5, tag=tag, base=base)


@cocotb.test()
async def test_four_row_user_square_above_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [four_row_job(seed, tag_of(bench, 9), bench.slot()) for seed in (6, 95)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        row = float(np.max(np.abs(job.h[3] @ exp.v_history[0])))
        bench.log.info("    |x_3| of V_1 2^%.2f", np.log2(row))
        assert row > 2.0**64 and largest_r_prime(job, exp) < 2.0**127
        assert exp.status == 0 and exp.n == 2 and exp.emit == 3 and exp.mu == 0.0
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# R'_k itself above the largest wide value

def two_stream_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    return uj.Job(m=6, users=[(2, 2), (2, 2)], alpha=[wide(1.779), wide(0.845)], sigma2=[wide(1.344e38), wide(4.58e37)],
                  power=wide(9.664), h=part_channel(rng, [67, 68, 66, 66], 6), iters=2, rounds=3, tag=tag,
                  base=base)


@cocotb.test()
async def test_interference_above_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [two_stream_job(seed, tag_of(bench, 10), bench.slot()) for seed in (0, 1, 2)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        assert largest_r_prime(job, exp) > bf.WIDE_MAX
        assert exp.code == um.ST_OK and exp.n == 2 and exp.mu > 0.0 and min(exp.wsr_all) > 1.0
        check_held(bench, job, exp)
    report(await run_checked(bench, jobs, expected))
    bench.assert_clean()


# matched filter of rows at 2^62 with the noise raised by 2^124

# Gaussian rows are held at their own exponents and then given row exponent 62, so the job is the
# exact 2^62 image of one whose rows peak in [1/2, 1), and its noise power is that job's times 2^124.
def gaussian_high_channel_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    image = bytearray(bf.matrix_image(uj.cgauss(rng, (3, 6))))
    image[:3] = bytes([62] * 3)
    h = bf.image_matrix(bytes(image), 3, 6)
    snr_db = float(rng.uniform(5.0, 30.0))
    sigma2 = wide(np.mean(np.abs(h * 2.0**-62) ** 2) / 10.0 ** (snr_db / 10.0) * 2.0**124)
    alpha = [wide(a) for a in rng.uniform(0.5, 2.0, 2)]
    return uj.Job(m=6, users=USERS, alpha=alpha, sigma2=[sigma2] * 2, power=1.0, h=h, iters=2, rounds=3, tag=tag,
                  base=base), snr_db


# largest sigma_k^2 W_k and |x|^2 of a user's own layer over the model's run, unscaled
def noise_weight_and_signal(job, expected):
    rows, layers = um.user_slices(job.users)
    weighted = signal = 0.0
    for v, it in zip(expected.v_history, expected.iterations):
        hv = job.h @ v
        for rk, lk, sigma2, w in zip(rows, layers, job.sigma2, it.factors.w):
            weighted = max(weighted, sigma2 * float(np.max(np.abs(w))))
            signal = max(signal, float(np.max(np.abs(hv[rk, lk]) ** 2)))
    return weighted, signal


@cocotb.test()
async def test_high_channel_seeds(dut):
    bench = await Bench.create(dut)
    await bench.start()
    failures = []

    # gaussian parts, SNR drawn from 5 to 30 dB
    made = [gaussian_high_channel_job(seed, tag_of(bench, 11), bench.slot()) for seed in range(6)]
    jobs = [job for job, _ in made]
    expected = [bench.load(job) for job in jobs]
    for (job, snr_db), exp in zip(made, expected):
        log_job(bench, job, exp)
        weighted, signal = noise_weight_and_signal(job, exp)
        bench.log.info("    SNR %.2f dB, sigma^2 2^%.2f, sigma_k^2 W_k up to 2^%.2f, |x|^2 up to 2^%.2f", snr_db,
                       np.log2(job.sigma2[0]), np.log2(weighted), np.log2(signal))
        assert all(bf.signed_byte(b) == 62 for b in bf.matrix_image(job.h)[:3])
        assert exp.status == 0 and exp.n == 2
        check_held(bench, job, exp)
    failures += await run_checked(bench, jobs, expected)

    # uniform parts from 0.85 to 1 of 2^62, 5 dB
    jobs = [high_channel_job(seed, tag_of(bench, 11), bench.slot()) for seed in range(6)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        weighted, signal = noise_weight_and_signal(job, exp)
        bench.log.info("    start power 2^%.2f, sigma_k^2 W_k up to 2^%.2f, |x|^2 up to 2^%.2f",
                       np.log2(start_power(job)), np.log2(weighted), np.log2(signal))
        assert exp.status == 0 and exp.n == 2
        check_held(bench, job, exp)
    failures += await run_checked(bench, jobs, expected)

    report(failures)
    bench.assert_clean()


# saturated pivot of the scaled R'_k

# User 0 receives user 1's two layers near 2^16 against a noise power of 2^-120, so R'_0 2^120
# saturates while the unscaled R'_0 stays in range and far from singular. The reciprocal square
# roots of its pivots are zero, Z_0 = 0, the rate is exactly zero, the layer is absent and its
# column of V is zero.
def saturating_job(users, tag, base):
    rng = np.random.default_rng(0)
    h = part_channel(rng, [8] * sum(n for n, _ in users), 6)
    sigma2 = [2.0**-120, wide(np.mean(np.abs(h) ** 2) / 100.0)]
    return uj.Job(m=6, users=users, alpha=[1.0, 1.5], sigma2=sigma2, power=1.0, h=h, iters=2, rounds=3, tag=tag,
                  base=base)


# smallest ratio of a pivot of the unscaled R'_0 of V_1 to its diagonal
def pivot_ratio(job, expected):
    r_prime = r_primes(job, expected.v_history[0])[0]
    low, replaced, _ = um.chol_floor(r_prime, job.sigma2[0])
    assert not replaced
    return min(float(np.real(low[j, j])) ** 2 / float(np.real(r_prime[j, j])) for j in range(len(low)))


@cocotb.test()
async def test_scaled_pivot_saturates_numeric(dut):
    bench = await Bench.create(dut)
    await bench.start()
    user_sets = ([(1, 1), (2, 2)], [(2, 1), (2, 2)])
    jobs = [saturating_job(users, tag_of(bench, 12), bench.slot()) for users in user_sets]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        bench.log.info("tag %#06x: status %#010x, n %d, WSR %s, mu %s, largest R' 2^%.2f, saturating above 2^%d "
                       "when scaled", job.tag, exp.status, exp.n, ["%.4g" % w for w in exp.wsr_all],
                       ["%.4g" % mu for mu in exp.mus], np.log2(largest_r_prime(job, exp)),
                       2 * um.noise_shift(job.sigma2[0]) + 128)
        first = exp.iterations[0].factors
        bench.log.info("    smallest pivot of the unscaled R'_0 %.3f of its diagonal", pivot_ratio(job, exp))
        assert np.all(np.isinf(np.diag(first.low[0]))) and largest_r_prime(job, exp) < 2.0**127
        assert pivot_ratio(job, exp) > 0.25
        assert exp.status == um.BIT_NUMERIC and exp.n == 2
        assert all(it.factors.rates[0] == 0.0 and it.factors.b[0, 0] == 0.0 for it in exp.iterations)
        check_held(bench, job, exp, scaled_r=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()
