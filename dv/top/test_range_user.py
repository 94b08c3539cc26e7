import struct

import numpy as np
import pytest
import cocotb

import bf
import ust_job as uj
import ust_model as um
from ust_bench import Bench
from test_range import (STRICT_ALL, USERS, check_held, high_channel_job, largest_part, r_primes, report,
                        run_checked, start_power, tag_of, wide)


def part_channel(rng, exponents, m):
    rows = len(exponents)
    parts = rng.uniform(0.5, 1.0, (2, rows, m)) * rng.choice([-1.0, 1.0], (2, rows, m))
    scale = 2.0 ** np.array(exponents, dtype=float)[:, None]
    h = bf.image_matrix(bf.matrix_image((parts[0] + 1j * parts[1]) * scale), rows, m)
    assert [bf.signed_byte(b) for b in bf.matrix_image(h)[:rows]] == list(exponents)
    return h


# largest entry of the unscaled R'_k over every user and iteration of the model's run
def largest_r_prime(job, expected):
    return max(float(np.max(np.abs(r))) for v in expected.v_history[: len(expected.iterations)]
               for r in r_primes(job, v))


def rate_of(job, v):
    return um.sum_rate(job.h, v, job.users, np.array(job.alpha), np.array(job.sigma2))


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
        check_held(bench, job, exp, unscaled_hv=False)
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
        check_held(bench, job, exp, unscaled_hv=False)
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
        check_held(bench, job, exp, unscaled_hv=False)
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
        check_held(bench, job, exp, unscaled_hv=False)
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
        check_held(bench, job, exp, unscaled_hv=False)
    failures += await run_checked(bench, jobs, expected)

    report(failures)
    bench.assert_clean()


# interference far above the noise

# User 0 receives user 1's two layers near 2^16 against a noise power of 2^-120, so R'_0 2^120
# lies far above the wide range while the unscaled R'_0 stays in range and far from singular. With
# the smallest noise power and rows at 2^54, 2^62 or 2^66, R'_0 lies more than 2^226 above the
# noise.
def saturating_job(users, tag, base, expo=8, noise=2.0**-120):
    rng = np.random.default_rng(0)
    h = part_channel(rng, [expo] * sum(n for n, _ in users), 6)
    sigma2 = [noise, wide(np.mean(np.abs(h) ** 2) / 100.0)]
    return uj.Job(m=6, users=users, alpha=[1.0, 1.5], sigma2=sigma2, power=1.0, h=h, iters=2, rounds=3, tag=tag,
                  base=base)


# smallest ratio of a pivot of the unscaled R'_0 of V_1 to its diagonal
def pivot_ratio(job, expected):
    r_prime = r_primes(job, expected.v_history[0])[0]
    low, replaced, _ = um.chol_floor(r_prime, job.sigma2[0])
    assert not replaced
    return min(float(np.real(low[j, j])) ** 2 / float(np.real(r_prime[j, j])) for j in range(len(low)))


SHIFT_TERMS = ("noise", "row", "third", "fourth", "last")


# Largest part of user k's rows of HV as held, the five terms of s_k on V (the row and fourth terms
# None for an all-zero user), the term that sets s_k and the model's s_k. A term sets s_k only where
# it changes the value of the terms before it.
def shift_terms(job, v, k):
    rows, _ = um.user_slices(job.users)
    hv_rows = job.h[rows[k], :] @ v
    part = largest_part(bf.wide(hv_rows))
    noise = um.unbiased_exponent(job.sigma2[k])
    top = None
    if part > 0.0:
        top = 128 if np.isinf(part) else um.unbiased_exponent(part)
    terms = [noise // 2, None if top is None else top + 4, (noise + 100) // 2, None if top is None else top - 60,
             (noise + 126) // 2]
    value, setter = terms[0], SHIFT_TERMS[0]
    for name, term, pick in zip(SHIFT_TERMS[1:], terms[1:], (max, min, max, min)):
        if term is not None and pick(value, term) != value:
            value, setter = term, name
    shift = um.user_shift(hv_rows, job.sigma2[k])
    assert shift == value
    return part, terms, setter, shift


def log_shifts(bench, job, v):
    for k, sigma2 in enumerate(job.sigma2):
        part, terms, setter, shift = shift_terms(job, v, k)
        bench.log.info("    user %d: largest part 2^%.2f, square 2^%.2f sigma^2, terms %s, s_k %d by the %s term", k,
                       np.log2(part), np.log2(part**2 / sigma2), terms, shift, setter)


def shift_set_by(job, v, k):
    return shift_terms(job, v, k)[2]


# the square of the largest part lies above 2^90 sigma_k^2 and the third term sets s_k
def third_term_sets(job, v, k):
    part, _, setter, _ = shift_terms(job, v, k)
    return setter == "third" and part**2 > 2.0**90 * job.sigma2[k]


@cocotb.test()
async def test_strong_interference_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    user_sets = ([(1, 1), (2, 2)], [(2, 1), (2, 2)])
    jobs = [saturating_job(users, tag_of(bench, 12), bench.slot()) for users in user_sets]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        bench.log.info("    smallest pivot of the unscaled R'_0 %.3f of its diagonal", pivot_ratio(job, exp))
        assert largest_r_prime(job, exp) < 2.0**127 and pivot_ratio(job, exp) > 0.25
        assert third_term_sets(job, exp.v_history[0], 0)
        assert exp.status == 0 and exp.n == 2
        assert all(it.factors.rates[0] > 0.25 for it in exp.iterations)
        check_held(bench, job, exp, unscaled_hv=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# User 0's noise power is 2^-126. With rows at 2^54 the fourth term sets s_0 near -6 and R'_0
# lies near 2^109, and with rows at 2^62 the last term sets s_0 = 0 and R'_0 lies near 2^125. The
# scaled R'_0 stays in range and the job completes without NUMERIC.
@cocotb.test()
async def test_smallest_noise_in_scaled_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    cases = [(users, expo) for expo in (54, 62) for users in ([(1, 1), (2, 2)], [(2, 1), (2, 2)])]
    jobs = [saturating_job(users, tag_of(bench, 22), bench.slot(), expo, 2.0**-126) for users, expo in cases]
    expected = [bench.load(job) for job in jobs]
    for (_, expo), job, exp in zip(cases, jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        diagonal = float(np.max(np.real(np.diag(r_primes(job, exp.v_history[0])[0]))))
        assert diagonal > 2.0**226 * job.sigma2[0] and largest_r_prime(job, exp) < 2.0**126
        assert shift_set_by(job, exp.v_history[0], 0) == ("fourth" if expo == 54 else "last")
        assert exp.status == 0 and exp.n == 2
        assert all(it.factors.rates[0] > 0.25 for it in exp.iterations)
        check_held(bench, job, exp, unscaled_hv=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# User 0's noise power is 2^-126 and its rows lie at 2^66, so R'_0 itself lies near 2^133, above
# the largest wide value. The last term sets s_0 = 0 and the pivots of the scaled R'_0 saturate.
# Their reciprocal square roots are zero, Z_0 = 0, the rate is exactly zero, the layer is absent
# and its column of V is zero.
@cocotb.test()
async def test_scaled_pivot_saturates_numeric(dut):
    bench = await Bench.create(dut)
    await bench.start()
    user_sets = ([(1, 1), (2, 2)], [(2, 1), (2, 2)])
    jobs = [saturating_job(users, tag_of(bench, 13), bench.slot(), 66, 2.0**-126) for users in user_sets]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        first = exp.iterations[0].factors
        diagonal = np.real(np.diag(r_primes(job, exp.v_history[0])[0]))
        assert np.all(diagonal > bf.WIDE_MAX)
        assert shift_set_by(job, exp.v_history[0], 0) == "last" and first.shifts[0] == 0
        assert np.all(np.isinf(np.diag(first.low[0])))
        assert exp.status == um.BIT_NUMERIC and exp.n == 2
        assert all(it.factors.rates[0] == 0.0 and it.factors.b[0, 0] == 0.0 for it in exp.iterations)
        assert not np.any(exp.v[:, 0])
        check_held(bench, job, exp, unscaled_hv=False, scaled_r=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# fixed jobs of two single-row users

# M = 4, K = 2, I = 1, R = 3, a matched-filter start, a zero threshold and P = 1. Both users have one
# row and one stream and alpha = 1. The rows are written with one exponent e and the element words
# below, so H = 2^(e - 1) [1 0 0 0; 1 1 0 0], and the sum-rate is log2 2 + log2 5. With e = 5 and
# sigma^2 = 0x022AAAAB each user's interference lies 2^129 above its noise, and with e = 61 and
# sigma^2 = 0x052AAAAB (2^-115 / 3) it lies 2^235 above it, with R'_k near 2^118.4.
FIXED_DESC = [0x00310204, 0, 0x3F800000, 0]
FIXED_ROWS = [[0x4000, 0, 0, 0], [0x4000, 0x4000, 0, 0]]


def fixed_job(tag, base, exponent=5, noise=0x022AAAAB):
    image = bytes([exponent, exponent] + [0] * 62) + b"".join(struct.pack("<I", word) for row in FIXED_ROWS
                                                              for word in row)
    h = bf.image_matrix(image, 2, 4)
    sigma2 = bf.wide_value(noise)
    job = uj.Job(m=4, users=[(1, 1), (1, 1)], alpha=[1.0, 1.0], sigma2=[sigma2] * 2, power=1.0, h=h, iters=1,
                 rounds=3, tag=tag, base=base)
    words = job.desc_words()
    assert words[:4] == [FIXED_DESC[0], tag, *FIXED_DESC[2:]] and words[16:24] == [0x101, 0x3F800000, noise, 0] * 2
    assert not any(words[24:]) and bf.matrix_image(h) == image
    return job


def check_fixed(bench, job, exp):
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    assert exp.status == 0 and exp.n == 1 and exp.emit == 2
    assert abs(exp.wsr_all[0] - np.log2(10.0)) < 1e-4 and abs(exp.mu - 1.2275) < 1e-4
    assert abs(um.power(exp.v) - 1.0) < 2.0**-10
    check_held(bench, job, exp, unscaled_hv=False)


@cocotb.test()
async def test_fixed_two_user_job(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = fixed_job(tag_of(bench, 14), bench.slot())
    exp = bench.load(job)
    check_fixed(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


@cocotb.test()
async def test_fixed_two_user_job_noise_2_235_below(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = fixed_job(tag_of(bench, 24), bench.slot(), 61, 0x052AAAAB)
    exp = bench.load(job)
    check_fixed(bench, job, exp)
    levels = [np.log2(float(np.real(r[0, 0]))) for r in r_primes(job, exp.v_history[0])]
    bench.log.info("    R'_k 2^%.4f and 2^%.4f at the start", *levels)
    assert abs(np.log2(3.0 * job.sigma2[0]) + 115.0) < 2.0**-20
    assert np.array_equal(job.h, 2.0**46 * np.array(FIXED_ROWS))
    assert all(abs(level - 118.4) < 0.05 for level in levels)
    assert abs(exp.wsr_all[0] - 3.3219) < 1e-4
    assert [shift_set_by(job, exp.v_history[0], k) for k in range(2)] == ["fourth"] * 2
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# interference near the noise beside a layer far above it

# M = 4, K = 2, N = (1, 2), d = (1, 1), alpha = 1, sigma^2 = 1, a warm start, I = 1, R = 3 and P = 8.
# User 1 receives its own layer at 2^61 on its first row and user 0's layer near 0.7 on both rows,
# so the last term sets s_1 = 50 and the interference is held near 0.7 2^-50 beside a scaled noise
# power of 2^-100. The part 0.7 2^-60 of the warm V is written as 11469 2^-74, the nearest value
# that the block-floating format holds.
def near_noise_job(tag, base):
    h = np.zeros((3, 4), dtype=np.complex128)
    h[0, 2] = h[1, 1] = h[1, 2] = h[2, 0] = h[2, 2] = 2.0**60
    v = np.zeros((4, 2), dtype=np.complex128)
    v[2, 0] = 11469 * 2.0**-74
    v[1, 1] = 2.0
    assert np.array_equal(bf.image_matrix(bf.matrix_image(h), 3, 4), h)
    assert np.array_equal(bf.image_matrix(bf.matrix_image(v.T), 2, 4).T, v)
    return uj.Job(m=4, users=[(1, 1), (2, 1)], alpha=[1.0, 1.0], sigma2=[1.0, 1.0], power=8.0, h=h, iters=1,
                  rounds=3, warm=True, v_warm=v, tag=tag, base=base)


# T_k of a single-stream user on the warm V, sqrt(alpha_k) x^H / sqrt(1 + h^H x) with x = R'_k^-1 h
# for its own column h of HV
def closed_form_t(job, k):
    rows, layers = um.user_slices(job.users)
    own = (job.h[rows[k]] @ job.v_warm)[:, layers[k]]
    x = np.linalg.solve(r_primes(job, job.v_warm)[k], own)
    return np.sqrt(job.alpha[k]) * x.conj().T / np.sqrt(1.0 + float(np.real(np.vdot(own, x))))


@cocotb.test()
async def test_interference_near_noise_beside_strong_layer(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = near_noise_job(tag_of(bench, 19), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, job.v_warm)
    fac = exp.iterations[0].factors
    want = closed_form_t(job, 1)
    bench.log.info("    T_1 %s, closed form %s", np.round(fac.t[1], 6), np.round(want, 6))
    received = np.abs(job.h[1:3] @ job.v_warm[:, 0]) ** 2 / job.sigma2[1]
    assert np.array_equal(exp.v_history[0], job.v_warm) and np.all((received > 0.25) & (received < 1.0))
    assert third_term_sets(job, job.v_warm, 1) and fac.shifts[1] == 50
    assert np.linalg.norm(fac.t[1] - want) < 2.0**-40 * np.linalg.norm(want)
    assert exp.status == 0 and exp.n == 1 and exp.emit == 2
    check_held(bench, job, exp, unscaled_hv=False)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# interference of each user at the start, on its rows of HV, unscaled
def start_interference(job):
    v = um.scale_to(um.matched_filter(job.h, job.users), job.power)
    hv = job.h @ v
    rows, layers = um.user_slices(job.users)
    found = []
    for rk, lk in zip(rows, layers):
        others = hv[rk, :].copy()
        others[:, lk] = 0.0
        found.append(np.sum(np.abs(others) ** 2, axis=1))
    return v, found


# drawn single-row users

# Single-row users drawn at 10 to 20 dB of P = 2^16, whose noise is then lowered to 2^-ratio of the
# interference that each receives at the start. Where a raise is given, the channel is first raised
# by the power of two that puts the geometric mean of the smallest and largest interference near
# 2^(raise), so that both R'_k and sigma_k^2 stay in range.
def drawn_job(seed, users, tag, base, ratio=129, raise_to=None):
    rng = np.random.default_rng(seed)
    snr_db = float(rng.uniform(10.0, 20.0))
    m = int(rng.integers(4, 9))
    job = uj.random_job(rng, m, [(1, 1)] * users, snr_db=snr_db, power=2.0**16, iters=2, rounds=4, tag=tag,
                        base=base)
    if raise_to is not None:
        _, received = start_interference(job)
        levels = np.log2([float(power[0]) for power in received])
        job.h = job.h * 2.0 ** np.floor((raise_to - (levels.min() + levels.max()) / 2.0) / 2.0)
        assert np.array_equal(bf.image_matrix(bf.matrix_image(job.h), users, m), job.h)
    _, received = start_interference(job)
    job.sigma2 = [wide(float(power[0]) * 2.0**-ratio) for power in received]
    return job


def check_drawn(bench, job, exp, ratio):
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    start, received = start_interference(job)
    assert np.array_equal(start, exp.v_history[0])
    ratios = [float(power[0]) / sigma2 for power, sigma2 in zip(received, job.sigma2)]
    assert all(abs(np.log2(value) - ratio) < 2.0**-20 for value in ratios)
    assert exp.status == 0 and exp.n == 2
    check_held(bench, job, exp, unscaled_hv=False)
    return start


@cocotb.test()
async def test_noise_far_below_interference(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [drawn_job(seed, users, tag_of(bench, 15), bench.slot()) for users in (2, 3) for seed in range(4)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        start = check_drawn(bench, job, exp, 129.0)
        assert all(third_term_sets(job, start, k) for k in range(len(job.users)))
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# The jobs above with the noise 2^235 below the interference and the channel raised so that the
# interference lies near 2^118. Every R'_k stays below 2^126 and every sigma_k^2 above 2^-125
# through the model's run, and the fourth term sets every s_k.
@cocotb.test()
async def test_noise_2_235_below_interference(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [drawn_job(seed, users, tag_of(bench, 23), bench.slot(), 235, 118) for users in (2, 3)
            for seed in range(4)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        start = check_drawn(bench, job, exp, 235.0)
        bench.log.info("    sigma^2 from 2^%.2f to 2^%.2f", np.log2(min(job.sigma2)), np.log2(max(job.sigma2)))
        assert largest_r_prime(job, exp) < 2.0**126 and min(job.sigma2) > 2.0**-125
        assert all(shift_set_by(job, start, k) == "fourth" for k in range(len(job.users)))
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# a row without interference

# User 0 has two rows on distinct antennas. Its first row carries its own layer on antenna 0 and
# user 1's on antenna 2, and its second row, on antenna 0 alone, carries its own layer 10 dB above
# the noise and no interference at all. The noise is 2^-129 of the interference on the first row,
# so the first pivot of R'_0 lies 2^129 above sigma_0^2 and the second is sigma_0^2 itself. User 1
# has one row on antennas 2 and 3 at 10 dB.
def two_row_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    users = [(2, 1), (1, 1)]
    h = np.zeros((3, 4), dtype=np.complex128)
    parts = uj.cgauss(rng, 5) * 2.0**10
    h[0, [0, 2]] = parts[:2]
    h[1, 0] = parts[2]
    h[2, 2:] = parts[3:]
    h = bf.image_matrix(bf.matrix_image(h), 3, 4)
    hv = h @ um.scale_to(um.matched_filter(h, users), 1.0)
    noise = abs(hv[0, 1]) ** 2 * 2.0**-129
    h[1] *= np.sqrt(10.0 * noise) / abs(hv[1, 0])
    h = bf.image_matrix(bf.matrix_image(h), 3, 4)
    sigma2 = [wide(noise), wide(np.sum(np.abs(h[2]) ** 2) / 10.0)]
    alpha = [wide(a) for a in rng.uniform(0.5, 2.0, 2)]
    return uj.Job(m=4, users=users, alpha=alpha, sigma2=sigma2, power=1.0, h=h, iters=2, rounds=4, tag=tag,
                  base=base)


@cocotb.test()
async def test_row_without_interference(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [two_row_job(seed, tag_of(bench, 16), bench.slot()) for seed in range(3)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        hv = job.h @ exp.v_history[0]
        low = exp.iterations[0].factors.low[0]
        bench.log.info("    interference on row 0 2^%.3f sigma_0^2, own layer on row 1 %.3f sigma_0^2",
                       np.log2(abs(hv[0, 1]) ** 2 / job.sigma2[0]), abs(hv[1, 0]) ** 2 / job.sigma2[0])
        assert hv[1, 1] == 0.0 and abs(np.log2(abs(hv[0, 1]) ** 2 / job.sigma2[0]) - 129.0) < 2.0**-20
        assert float(np.real(low[1, 1])) ** 2 == pytest.approx(job.sigma2[0], rel=1e-12)
        assert third_term_sets(job, exp.v_history[0], 0)
        assert exp.status == 0 and exp.n == 2
        check_held(bench, job, exp, unscaled_hv=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# shift set by its third term

# User 0 has one row, whose largest part's square lies 2^ratio above its noise, and receives user
# 1's two layers. User 1 has two rows at 10 dB. The channel is raised with the ratio, so that the
# noise stays in range, and R'_0 reaches 2^119 at the largest ratio, where W_0 times its diagonal
# stays below 2^224 sigma_0^2. User 0's noise lies below half an ulp of every sum it enters, and
# the jobs of a seed differ otherwise by powers of two only, so the block must write the same
# record and V for each ratio.
CLAMP_RATIOS = ((95.0, 0), (135.0, 20), (175.0, 40), (215.0, 60))


def clamped_job(seed, ratio, expo, tag, base):
    rng = np.random.default_rng(seed)
    users = [(1, 1), (2, 2)]
    h = bf.image_matrix(bf.matrix_image(uj.cgauss(rng, (3, 6)) * 2.0**expo), 3, 6)
    top = largest_part(bf.wide(h[0] @ um.scale_to(um.matched_filter(h, users), 1.0)))
    sigma2 = [wide(top**2 * 2.0**-ratio), wide(np.mean(np.abs(h[1:]) ** 2) / 10.0)]
    alpha = [wide(a) for a in rng.uniform(0.5, 2.0, 2)]
    return uj.Job(m=6, users=users, alpha=alpha, sigma2=sigma2, power=1.0, h=h, iters=2, rounds=4, tag=tag,
                  base=base)


# largest W_k times the largest diagonal entry of R'_k over the model's run, in units of sigma_k^2
def weighted_diagonal(job, expected, k):
    found = 0.0
    for v, it in zip(expected.v_history, expected.iterations):
        diagonal = float(np.max(np.real(np.diag(r_primes(job, v)[k]))))
        found = max(found, float(np.max(np.abs(it.factors.w[k]))) * diagonal / job.sigma2[k])
    return found


@cocotb.test()
async def test_third_term_sets_shift(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [clamped_job(seed, ratio, expo, tag_of(bench, 17), bench.slot()) for seed in (0, 1)
            for ratio, expo in CLAMP_RATIOS]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        weighted = weighted_diagonal(job, exp, 0)
        bench.log.info("    W_0 times the largest diagonal of R'_0 up to 2^%.2f sigma_0^2", np.log2(weighted))
        assert third_term_sets(job, exp.v_history[0], 0)
        assert largest_r_prime(job, exp) < 2.0**120 and weighted < 2.0**224
        assert exp.status == 0 and exp.n == 2
        check_held(bench, job, exp, unscaled_hv=False)
    failures = await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs))

    # the block's record and V of each seed at every ratio, against those at the first
    seen = [((obs.record or [])[:1] + (obs.record or [])[2:], obs.v_image) for _, obs in bench.observed]
    for index, (job, results) in enumerate(zip(jobs, seen)):
        if results != seen[index - index % len(CLAMP_RATIOS)]:
            failures.append(f"tag {job.tag:#06x}: record or V differs from that of the same seed at the first ratio")
    report(failures)
    bench.assert_clean()


# lone single-stream form at an SNR and an INR of 2^64

# The lone single-stream form of the user unit forms NUM = p_3 W_k from the last pivot of the
# scaled R'_k. K = 2, N = (1, 4), d = (1, 1), sigma^2 = 2 and alpha = 1, with the warm V = [e_0 e_1]
# and P = 2, so HV is the first two columns of H at the start. User 1's own layer lies on its rows
# 0 to 2 at an SNR of 2^64 and user 0's layer on its row 3 at an INR of 2^64, where p_3 W_1 lies
# near 2^130.6 unscaled.
def lone_form_job(seed, tag, base):
    rng = np.random.default_rng(seed)
    level = np.sqrt(2.0**64 * 2.0)
    phases = np.exp(2j * np.pi * rng.random(4))
    h = np.zeros((5, 4), dtype=np.complex128)
    h[0, :2] = [0.75 - 0.5j, 0.25 + 0.5j]
    h[1:4, 1] = level * phases[:3]
    h[4, 0] = level * phases[3]
    h = bf.image_matrix(bf.matrix_image(h), 5, 4)
    v = np.zeros((4, 2), dtype=np.complex128)
    v[0, 0] = v[1, 1] = 1.0
    return uj.Job(m=4, users=[(1, 1), (4, 1)], alpha=[1.0, 1.0], sigma2=[2.0, 2.0], power=2.0, h=h, iters=2,
                  rounds=4, warm=True, v_warm=v, tag=tag, base=base)


# p_3 W_1 of user 1 in each iteration of the model's run, unscaled and as the unit holds it
def lone_products(exp):
    found = []
    for it in exp.iterations:
        fac = it.factors
        product = float(np.real(fac.low[1][3, 3])) ** 2 * float(np.real(fac.w[1][0, 0]))
        found.append((product, product * 2.0 ** (-2 * fac.shifts[1]), float(np.real(fac.w[1][0, 0]))))
    return found


@cocotb.test()
async def test_lone_form_snr_and_inr_of_2_64(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [lone_form_job(seed, tag_of(bench, 18), bench.slot()) for seed in (0, 1)]
    expected = [bench.load(job) for job in jobs]
    for job, exp in zip(jobs, expected):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        hv = job.h @ job.v_warm
        snr = np.abs(hv[1:4, 1]) ** 2 / job.sigma2[1]
        inr = abs(hv[4, 0]) ** 2 / job.sigma2[1]
        products = lone_products(exp)
        for product, held, weight in products:
            bench.log.info("    p_3 W_1 2^%.2f, held 2^%.2f, W_1 2^%.2f", np.log2(product), np.log2(held),
                           np.log2(weight))
        assert np.array_equal(exp.v_history[0], job.v_warm)
        assert np.all(np.abs(np.log2(snr) - 64.0) < 2.0**-10) and abs(np.log2(inr) - 64.0) < 2.0**-10
        assert not np.any(hv[1:4, 0]) and hv[4, 1] == 0.0
        assert products[0][0] > bf.WIDE_MAX
        assert all(held < 2.0**-60 * bf.WIDE_MAX and weight < 2.0**125 for _, held, weight in products)
        assert exp.status == 0 and exp.n == 2
        check_held(bench, job, exp, unscaled_hv=False)
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# lone single-stream form with a large weight

# With K = 1 or 2 every user runs alone on a core of the user unit, and a single-stream one in the
# lone form. These are the conditions of the interface specification under which no value of step 2
# saturates, checked on user k in every iteration of the model's run: W_k below 2^125, every
# diagonal entry of R'_k below 2^127, no pivot replaced, and p W_k below 2^127 for the last pivot p
# of the scaled R'_k, which is the scaled noise for a user of fewer than four rows. Returns W_k,
# s_k, the term that sets s_k and p W_k, per iteration.
def lone_premises(job, exp, k):
    found = []
    rows, sigma2 = job.users[k][0], job.sigma2[k]
    for v, it in zip(exp.v_history, exp.iterations):
        fac = it.factors
        weight = float(np.real(fac.w[k][0, 0]))
        shift = fac.shifts[k]
        pivot = sigma2 if rows < 4 else float(np.real(fac.low[k][3, 3])) ** 2
        product = pivot * 2.0 ** (-2 * shift) * weight
        peak = float(np.max(np.real(np.diag(r_primes(job, v)[k]))))
        assert job.users[k][1] == 1 and not fac.numeric
        assert weight < 2.0**125 and peak < 2.0**127 and product < 2.0**127
        found.append((weight, shift, shift_set_by(job, v, k), product))
    return found


def log_lone(bench, job, exp, k):
    for weight, shift, setter, product in lone_premises(job, exp, k):
        bench.log.info("    user %d: W 2^%.3f, sqrt(alpha) W 2^%.2f, p W 2^%.2f, s_k %d by the %s term", k,
                       np.log2(weight), np.log2(np.sqrt(job.alpha[k]) * weight), np.log2(product), shift, setter)


# K = 1, N = d = 1, alpha = 1024, sigma^2 = 1, H = (1, 1, 1, 1), a matched-filter start and P = 2^118,
# so HV = 2^60, W = 1 + 2^120, T = 32 and the third term sets s = 50
def weight_1024_job(tag, base):
    h = bf.image_matrix(bf.matrix_image(np.ones((1, 4), dtype=np.complex128)), 1, 4)
    return uj.Job(m=4, users=[(1, 1)], alpha=[1024.0], sigma2=[1.0], power=2.0**118, h=h, iters=1, rounds=3, tag=tag,
                  base=base)


@cocotb.test()
async def test_lone_form_weight_1024(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = weight_1024_job(tag_of(bench, 19), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    log_lone(bench, job, exp, 0)
    fac = exp.iterations[0].factors
    assert np.array_equal(job.h @ exp.v_history[0], [[2.0**60]])
    assert fac.w[0][0, 0] == 1 + 2.0**120 and abs(fac.t[0][0, 0] - 32.0) < 2.0**-40
    assert [found[:3] for found in lone_premises(job, exp, 0)] == [(1 + 2.0**120, 50, "third")]
    assert exp.status == 0 and exp.n == 1 and exp.emit == 2 and exp.mu == 0.0
    check_held(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# User 0 has two rows and two streams on antennas 0 and 1, user 1 two rows and one stream on antennas 2
# and 3, with no coupling between them. A matched-filter start at P, with user 0 at 10 dB and
# sigma_1^2 set so that W_1 lands at weight. I = 2, R = 3.
def lone_pair_job(alpha, weight, power, tag, base):
    rng = np.random.default_rng(0)
    users = [(2, 2), (2, 1)]
    h = np.zeros((4, 4), dtype=np.complex128)
    h[:2, :2] = uj.cgauss(rng, (2, 2))
    h[2:, 2:] = uj.cgauss(rng, (2, 2))
    h = bf.image_matrix(bf.matrix_image(h), 4, 4)
    hv = h @ um.scale_to(um.matched_filter(h, users), power)
    sigma2 = [wide(np.mean(np.abs(h[:2]) ** 2) * power / 20.0), wide(np.sum(np.abs(hv[2:, 2]) ** 2) / weight)]
    return uj.Job(m=4, users=users, alpha=[1.0, wide(alpha)], sigma2=sigma2, power=power, h=h, iters=2, rounds=3,
                  tag=tag, base=base)


# alpha_1 = 1.05e6 and W_1 near 2^110 at P = 2^40, where the third term sets s_1
@cocotb.test()
async def test_lone_form_weight_2_20_beside_two_streams(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = lone_pair_job(1.05e6, 2.0**110, 2.0**40, tag_of(bench, 20), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    log_lone(bench, job, exp, 1)
    found = lone_premises(job, exp, 1)
    assert abs(np.log2(job.alpha[1]) - 20.0) < 0.1
    assert all(abs(np.log2(weight) - 110.0) < 0.5 and setter == "third" for weight, _, setter, _ in found)
    assert exp.status == 0 and exp.n == 2 and exp.mu > 0.0
    check_held(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# alpha_1 = 2^80 and W_1 near 2^86 at P = 2^50, where the row term sets s_1 and sqrt(alpha_1) W_1
# reaches 2^126
@cocotb.test()
async def test_lone_form_weight_2_80_row_term(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = lone_pair_job(2.0**80, 2.0**86, 2.0**50, tag_of(bench, 21), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    log_lone(bench, job, exp, 1)
    found = lone_premises(job, exp, 1)
    assert all(abs(np.log2(weight) - 86.0) < 0.5 and setter == "row" for weight, _, setter, _ in found)
    assert exp.status == 0 and exp.n == 2 and exp.mu > 0.0
    check_held(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# weights at the ends of the wide range

def block_image(exponents, rows):
    words = [(real & 0xFFFF) | ((imag & 0xFFFF) << 16) for row in rows for real, imag in row]
    return bytes([e & 0xFF for e in exponents] + [0] * (64 - len(exponents))) + struct.pack(f"<{len(words)}I", *words)


# a single-user job of M = 4, N = d = 1, sigma^2 = 1 unless given, a warm start, I = 1 and R = 3
def warm_user_job(alpha_bits, power_bits, h_image, v_image, tag, base, noise_bits=0x3F800000):
    h = bf.image_matrix(h_image, 1, 4)
    v = bf.image_matrix(v_image, 1, 4).T
    job = uj.Job(m=4, users=[(1, 1)], alpha=[bf.wide_value(alpha_bits)], sigma2=[bf.wide_value(noise_bits)],
                 power=bf.wide_value(power_bits), h=h, iters=1, rounds=3, warm=True, v_warm=v, tag=tag, base=base)
    words = job.desc_words()
    assert words[0] == 0x01310104 and words[2] == power_bits and words[16:19] == [0x101, alpha_bits, noise_bits]
    assert bf.matrix_image(h) == h_image and bf.matrix_image(v.T) == v_image
    return job


# alpha = 2^-126, sigma^2 = 2^-40 and P = 1. H is written with row exponent 57 and parts
# (16384, 16384, 0, 0), so h = 2^56 (1, 1, 0, 0), and V with column exponent -125 and parts
# (32767, -32766, 0, 0), so V_1 = 2^-140 (32767, -32766, 0, 0) and HV = 2^-84. T = 2^-107 lies in
# range, G = 2^-51 (1, 1, 0, 0), B = 2^-101, D = 2^-63, and the search ends at mu = 0 with
# V_2 = 2^-13 (1, 1, 0, 0).
def small_weight_job(tag, base):
    h_image = block_image([57], [[(16384, 0), (16384, 0), (0, 0), (0, 0)]])
    v_image = block_image([-125], [[(32767, 0), (-32766, 0), (0, 0), (0, 0)]])
    return warm_user_job(0x00800000, 0x3F800000, h_image, v_image, tag, base, noise_bits=0x2B800000)


@cocotb.test()
async def test_small_weight_t_in_range(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = small_weight_job(tag_of(bench, 25), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    fac = exp.iterations[0].factors
    ones = np.array([1.0, 1.0, 0.0, 0.0])
    held = float(np.real(fac.t[0][0, 0])) * 2.0 ** (fac.shifts[0] - um.unbiased_exponent(job.alpha[0]) // 2)
    bench.log.info("    T 2^%.2f, held 2^%.2f, s %d", np.log2(float(np.real(fac.t[0][0, 0]))), np.log2(held),
                   fac.shifts[0])
    assert job.alpha == [2.0**-126] and job.sigma2 == [2.0**-40]
    assert np.array_equal(exp.v_history[0], job.v_warm) and np.array_equal(job.h @ job.v_warm, [[2.0**-84]])
    assert fac.t[0][0, 0] == 2.0**-107 and np.array_equal(fac.g, 2.0**-51 * ones[None, :])
    assert fac.b[0, 0] == 2.0**-101 and fac.d[0, 0] == 2.0**-63
    assert fac.shifts[0] == -20 and bf.MIN_NORMAL <= held < 2.0**65
    assert exp.status == 0 and exp.n == 1 and exp.emit == 2 and exp.wsr_all == [0.0] and exp.mu == 0.0
    assert np.any(exp.v) and np.array_equal(exp.v, 2.0**-13 * ones[:, None])
    check_held(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()


# The single-stream form's D with a large weight. H is written with row exponent 1 and parts
# 16384 on all four antennas, so h = (1, 1, 1, 1), and V_1 = a (1, 1, 1, 0). With alpha = 2^66,
# P = 2^96 and a = 2^46 (column exponent 47, parts 16384), W = 1 + 9 2^92, D = 3 2^79 and
# V_2 = 3 2^44 (1, 1, 1, 1). With alpha = 256, P = 2^124 and a = 25978 2^46 (column exponent 61),
# 3a = 2^62.25 and W = 1 + 2^124.5. sqrt(alpha) W lies above 2^128 in both, and both end at mu = 0
# with V_2 = W / (12 a) (1, 1, 1, 1).
LARGE_WEIGHTS = ((0x60800000, 0x6F800000, 47, 16384), (0x43800000, 0x7D800000, 61, 25978))


def large_weight_job(alpha_bits, power_bits, exponent, part, tag, base):
    h_image = block_image([1], [[(16384, 0)] * 4])
    v_image = block_image([exponent], [[(part, 0)] * 3 + [(0, 0)]])
    return warm_user_job(alpha_bits, power_bits, h_image, v_image, tag, base)


@cocotb.test()
async def test_lone_form_d_large_weight(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = [large_weight_job(*weights, tag_of(bench, 26), bench.slot()) for weights in LARGE_WEIGHTS]
    expected = [bench.load(job) for job in jobs]
    for job, exp, (_, _, exponent, part) in zip(jobs, expected, LARGE_WEIGHTS):
        log_job(bench, job, exp)
        log_shifts(bench, job, exp.v_history[0])
        log_lone(bench, job, exp, 0)
        fac = exp.iterations[0].factors
        side = part * 2.0 ** (exponent - 15)
        weight = float(np.real(fac.w[0][0, 0]))
        held = float(np.real(fac.d[0, 0])) * 2.0 ** -(um.unbiased_exponent(job.alpha[0]) // 2)
        bench.log.info("    3a 2^%.4f, W 2^%.4f, sqrt(alpha) W 2^%.3f, D 2^%.3f, held 2^%.3f", np.log2(3.0 * side),
                       np.log2(weight), np.log2(np.sqrt(job.alpha[0]) * weight), np.log2(float(np.real(fac.d[0, 0]))),
                       np.log2(held))
        assert np.array_equal(job.h, np.ones((1, 4)))
        assert np.array_equal(job.v_warm[:, 0], side * np.array([1, 1, 1, 0]))
        assert np.array_equal(exp.v_history[0], job.v_warm) and weight == 1.0 + 9.0 * side**2
        assert np.sqrt(job.alpha[0]) * weight > 2.0**128 and held < 2.0**65
        assert exp.status == 0 and exp.n == 1 and exp.emit == 2 and exp.mu == 0.0
        assert np.allclose(exp.v, weight / (12.0 * side) * np.ones((4, 1)), rtol=2.0**-15, atol=0.0)
        check_held(bench, job, exp)
    assert expected[0].v[0, 0] == 3.0 * 2.0**44
    assert abs(np.log2(3.0 * jobs[1].v_warm[0, 0].real) - 62.25) < 1e-4
    report(await run_checked(bench, jobs, expected, strict_bits=[STRICT_ALL] * len(jobs)))
    bench.assert_clean()


# The single-stream form's cross term with the largest weight. M = 4, K = 2, N = (1, 4), d = (1, 1),
# P = 2, a warm V = [e_0 e_1], I = 1 and R = 3, so HV holds the first two columns of H. User 0 has
# alpha = 2^120, sigma^2 = 1 and the row (1, 0, 0, 0). User 1, the last user and alone on its core,
# has alpha = 2^127 and sigma^2 = 2^-126, receives user 0's layer on its row 0 at 2^-63 and on its
# row 3 at 8, and its own layer at 1 on row 3. The third term sets s_1 = -13, and T_1 near
# (-2^123.5, 0, 0, 2^58.5) lies in range.
def cross_term_job(tag, base):
    h_image = block_image([1, -62, 0, 0, 4], [[(16384, 0), (0, 0), (0, 0), (0, 0)],
                                              [(16384, 0), (0, 0), (0, 0), (0, 0)],
                                              [(0, 0)] * 4, [(0, 0)] * 4,
                                              [(16384, 0), (2048, 0), (0, 0), (0, 0)]])
    v_image = block_image([1, 1], [[(16384, 0), (0, 0), (0, 0), (0, 0)], [(0, 0), (16384, 0), (0, 0), (0, 0)]])
    h = bf.image_matrix(h_image, 5, 4)
    v = bf.image_matrix(v_image, 2, 4).T
    job = uj.Job(m=4, users=[(1, 1), (4, 1)], alpha=[2.0**120, 2.0**127], sigma2=[1.0, 2.0**-126], power=2.0, h=h,
                 iters=1, rounds=3, warm=True, v_warm=v, tag=tag, base=base)
    assert bf.matrix_image(h) == h_image and bf.matrix_image(v.T) == v_image
    return job


@cocotb.test()
async def test_lone_form_cross_term_largest_weight(dut):
    bench = await Bench.create(dut)
    await bench.start()
    job = cross_term_job(tag_of(bench, 27), bench.slot())
    exp = bench.load(job)
    log_job(bench, job, exp)
    log_shifts(bench, job, exp.v_history[0])
    log_lone(bench, job, exp, 1)
    fac = exp.iterations[0].factors
    t = fac.t[1][0]
    held = float(np.max(np.abs(t))) * 2.0 ** (fac.shifts[1] - um.unbiased_exponent(job.alpha[1]) // 2)
    bench.log.info("    T_1 %s, held up to 2^%.2f", t, np.log2(held))
    hv = job.h @ job.v_warm
    assert np.array_equal(exp.v_history[0], job.v_warm) and np.array_equal(hv[0], [1.0, 0.0])
    assert np.array_equal(hv[1:], [[2.0**-63, 0.0], [0.0, 0.0], [0.0, 0.0], [8.0, 1.0]])
    assert fac.shifts[1] == -13 and shift_set_by(job, job.v_warm, 1) == "third"
    assert np.real(t[0]) < 0.0 and abs(np.log2(-np.real(t[0])) - 123.5) < 0.05 and np.max(np.abs(t)) < 2.0**124
    assert abs(np.log2(np.real(t[3])) - 58.5) < 0.05 and not np.any(t[1:3]) and not np.any(np.imag(t))
    assert held < 2.0**65 and len(lone_premises(job, exp, 1)) == 1
    assert exp.status == 0 and exp.n == 1 and exp.emit == 2
    check_held(bench, job, exp)
    report(await run_checked(bench, [job], [exp], strict_bits=[STRICT_ALL]))
    bench.assert_clean()
