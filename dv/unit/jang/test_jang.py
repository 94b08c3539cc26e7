import math
import random
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import jang_ref as ref

CLOCK_NS = 2.5
WIDE_ONE = 0x3F80_0000
TAU_DEFAULT = Fraction(1, 1 << 16)
BOUND = Fraction(1, 1 << 22)
MEAN_BOUND = 2.0 ** -25
CS_BOUND = 2.0 ** -21
RATIO_BOUND = 2.0 ** -20
RESIDUAL_BOUND = 2.0 ** -20
WATCHDOG = 200


def split(bits):
    return bits & 0xFFFF_FFFF, bits >> 32


def cwide(gr, gi):
    return (ref.to_wide(gi) << 32) | ref.to_wide(gr)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.jrot_gram_valid.value = 0
    dut.jrot_norm_valid.value = 0
    dut.jrot_gram_pair.value = 0
    dut.jrot_gram_pad.value = 0
    dut.jrot_gram_alpha.value = 0
    dut.jrot_gram_beta.value = 0
    dut.jrot_gram_gamma.value = 0
    dut.jrot_norm_col.value = 0
    dut.jrot_norm_alpha.value = 0
    dut.jctl_job_tau.value = ref.to_wide(TAU_DEFAULT)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def sample(dut, cycle, results):
    rot = int(dut.jang_rot_valid.value)
    sig = int(dut.jang_sig_valid.value)
    assert not (rot and sig), "a rotation and a norm result in one cycle"
    if rot:
        results.append(("rot", cycle, int(dut.jang_rot_pair.value), int(dut.jang_rot_apply.value),
                        int(dut.jang_rot_c.value), int(dut.jang_rot_s.value),
                        int(dut.jang_rot_ratio.value)))
    if sig:
        results.append(("norm", cycle, int(dut.jang_sig_col.value), int(dut.jang_sig_sigma.value),
                        int(dut.jang_sig_inv.value)))


def drive(dut, request):
    if request is None:
        dut.jrot_gram_valid.value = 0
        dut.jrot_norm_valid.value = 0
    elif request[0] == "rot":
        _, pair, pad, alpha, beta, gr, gi = request
        dut.jrot_norm_valid.value = 0
        dut.jrot_gram_valid.value = 1
        dut.jrot_gram_pair.value = pair
        dut.jrot_gram_pad.value = pad
        dut.jrot_gram_alpha.value = ref.to_wide(alpha)
        dut.jrot_gram_beta.value = ref.to_wide(beta)
        dut.jrot_gram_gamma.value = cwide(gr, gi)
    else:
        _, col, alpha = request
        dut.jrot_gram_valid.value = 0
        dut.jrot_norm_valid.value = 1
        dut.jrot_norm_col.value = col
        dut.jrot_norm_alpha.value = ref.to_wide(alpha)


async def run(dut, requests, gaps=None):
    """Issue requests one a cycle (with optional idle cycles before each) and collect every result.

    A request is ("rot", pair, pad, alpha, beta, gamma_r, gamma_i) with exact wide values, or
    ("norm", col, alpha). Every result must come back in request order after one fixed latency;
    the results are returned in arrival order with that latency.
    """
    schedule = []
    for index, request in enumerate(requests):
        schedule.extend([None] * (gaps[index] if gaps else 0))
        schedule.append(request)
    results = []
    issued = []
    cycle = 0
    idle = 0
    # runs until every result is in and a few cycles more, or the watchdog ends it
    while cycle < len(schedule) or (len(results) < len(requests) and idle < WATCHDOG) or idle < 4:
        sample(dut, cycle, results)
        request = schedule[cycle] if cycle < len(schedule) else None
        drive(dut, request)
        if request is not None:
            issued.append(cycle)
        if cycle >= len(schedule):
            idle += 1
        cycle += 1
        await FallingEdge(dut.clk)

    assert len(results) == len(requests), f"{len(requests)} requests, {len(results)} results"
    latencies = set()
    for request, result, cycle in zip(requests, results, issued):
        assert request[0] == result[0], f"result kinds out of order: {request[0]} then {result[0]}"
        assert request[1] == result[2], f"tag {result[2]} for request {request[1]}"
        latencies.add(result[1] - cycle)
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    return results, latencies.pop()


def random_column(rng, length, scale):
    values = []
    for _ in range(length):
        part = []
        for _ in range(2):
            x = np.float32(rng.uniform(-1, 1) * 2.0 ** scale)
            part.append(Fraction(float(x)))
        values.append(tuple(part))
    return values


def nearly_orthogonal(rng, p, q):
    """q with most of its component along p taken out, in float32."""
    alpha, _, (gr, gi) = gram_of(p, q)
    if alpha == 0:
        return q
    keep = 1 - 2.0 ** -rng.randint(4, 22)
    kr = float(gr / alpha) * keep
    ki = float(gi / alpha) * keep
    out = []
    for (x1, x2), (y1, y2) in zip(p, q):
        real = float(y1) - (kr * float(x1) - ki * float(x2))
        imag = float(y2) - (kr * float(x2) + ki * float(x1))
        out.append((Fraction(float(np.float32(real))), Fraction(float(np.float32(imag)))))
    return out


def gram_of(p, q):
    alpha = sum(x * x + y * y for x, y in p)
    beta = sum(x * x + y * y for x, y in q)
    gr = sum(x1 * x2 + y1 * y2 for (x1, y1), (x2, y2) in zip(p, q))
    gi = sum(x1 * y2 - y1 * x2 for (x1, y1), (x2, y2) in zip(p, q))
    return alpha, beta, (gr, gi)


class Checker:
    """Checks of one rotation result against the reference, with running figures."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.norm_errors = []
        self.worst_cs = 0.0
        self.worst_ratio = 0.0
        self.worst_residual = 0.0
        self.tiny_count = 0
        self.rotations = 0

    def check(self, request, result, tau, gram=None):
        _, pair, pad, alpha, beta, gr, gi = request
        _, _, _, apply, c_bits, s_bits, ratio_bits = result
        sr_bits, si_bits = split(s_bits)
        rotate, tiny, _ = ref.gate(alpha, beta, (gr, gi), tau)
        want_apply = rotate and not pad
        tag = f"pair {pair} alpha {float(alpha):.6g} beta {float(beta):.6g} gamma {float(gr):.6g}{float(gi):+.6g}j tau {float(tau):.3g}"
        if apply != want_apply:
            self.errors.append(f"{tag}: apply {apply}, expected {int(want_apply)}")
            return
        c = ref.wide_value(c_bits)
        sr = ref.wide_value(sr_bits)
        si = ref.wide_value(si_bits)
        # ratio, zero for a pad pair or a zero norm
        if pad or alpha == 0 or beta == 0:
            want_ratio = 0.0
        else:
            want_ratio = math.hypot(float(gr), float(gi)) / math.sqrt(float(alpha) * float(beta))
        ratio = float(ref.wide_value(ratio_bits))
        ratio_error = abs(ratio - want_ratio)
        self.worst_ratio = max(self.worst_ratio, ratio_error)
        if ratio_error > RATIO_BOUND * max(1.0, want_ratio):
            self.errors.append(f"{tag}: ratio {ratio:.9g}, expected {want_ratio:.9g}")
        if not want_apply:
            if c_bits != WIDE_ONE or s_bits != 0:
                self.errors.append(f"{tag}: identity expected, c {c_bits:#x} s {s_bits:#x}")
            return
        self.rotations += 1
        error = ref.norm_error(c, sr, si)
        if abs(error) > BOUND:
            self.errors.append(f"{tag}: c^2 + |s|^2 - 1 = {float(error):.3g}")
        self.norm_errors.append(float(error))
        if tiny:
            self.tiny_count += 1
            if c_bits != WIDE_ONE:
                self.errors.append(f"{tag}: tiny rotation with c {float(c)!r}")
        elif c == 1 and ref.exact_rotation(alpha, beta, (gr, gi))[0] < 1 - 2.0 ** -23:
            self.errors.append(f"{tag}: c is one outside the tiny-rotation rule")
        want_c, want_sr, want_si = ref.exact_rotation(alpha, beta, (gr, gi))
        cs_error = max(abs(float(sr) - want_sr), abs(float(si) - want_si))
        if not tiny:
            cs_error = max(cs_error, abs(float(c) - want_c))
        self.worst_cs = max(self.worst_cs, cs_error)
        if cs_error > CS_BOUND:
            self.errors.append(f"{tag}: c {float(c)!r} s {float(sr)!r}{float(si):+}j, expected "
                               f"{want_c!r} {want_sr!r}{want_si:+}j")
        if gram is not None:
            real, imag = ref.residual_exact(gram, c, sr, si)
            size = math.sqrt(float(gram[0]) * float(gram[1]))
            if size > 0:
                off = math.hypot(float(real), float(imag)) / size
                self.worst_residual = max(self.worst_residual, off)

    def mean(self):
        return sum(self.norm_errors) / len(self.norm_errors) if self.norm_errors else 0.0

    def finish(self, name):
        worst = max((abs(e) for e in self.norm_errors), default=0.0)
        self.log.info(
            f"{name}: {self.rotations} rotations ({self.tiny_count} tiny), largest |c^2 + |s|^2 - 1| "
            f"{worst / 2.0 ** -24:.3f} x 2^-24, mean {self.mean() / 2.0 ** -24:+.4f} x 2^-24, "
            f"largest c or s error {self.worst_cs / 2.0 ** -24:.2f} x 2^-24, ratio error "
            f"{self.worst_ratio / 2.0 ** -24:.2f} x 2^-24, residual / sqrt(alpha beta) "
            f"{self.worst_residual:.3g}")
        for line in self.errors[:20]:
            self.log.error(line)
        assert not self.errors, f"{name}: {len(self.errors)} failures"


def wide_gram(gram):
    alpha, beta, (gr, gi) = gram
    return (ref.round_wide(alpha), ref.round_wide(beta), (ref.round_wide(gr), ref.round_wide(gi)))


@cocotb.test()
async def test_random_rotations(dut):
    """Rotations of random column pairs over a wide dynamic range, against the exact rotation."""
    rng = random.Random(11)
    await start(dut)
    taus = [Fraction(0), TAU_DEFAULT, Fraction(1, 1 << 8)]
    checker = Checker(dut._log)
    residual_limit = 0.0
    for tau in taus:
        dut.jctl_job_tau.value = ref.to_wide(tau)
        requests = []
        grams = []
        for index in range(1500):
            length = rng.choice([2, 3, 4, 8, 16])
            spread = rng.choice([0, 0, 0, 4, 12, 40])
            base = rng.randint(-30, 0)
            p = random_column(rng, length, base)
            q = random_column(rng, length, base - rng.randint(0, spread))
            if rng.random() < 0.5:
                p, q = q, p
            if rng.random() < 0.2:
                q = nearly_orthogonal(rng, p, q)
            gram = gram_of(p, q)
            alpha, beta, gamma = wide_gram(gram)
            requests.append(("rot", index % 32, 0, alpha, beta, gamma[0], gamma[1]))
            grams.append(gram)
        results, latency = await run(dut, requests)
        for request, result, gram in zip(requests, results, grams):
            checker.check(request, result, tau, gram)
    dut._log.info(f"latency {latency} cycles")
    checker.finish("random pairs")
    assert abs(checker.mean()) <= MEAN_BOUND, f"mean {checker.mean():.3g} beyond 2^-25"
    # the pair is exactly orthogonal after the exact rotation of the rounded Gram entries, so the
    # residual comes from the rounding of the Gram entries and of c and s
    assert checker.worst_residual <= RESIDUAL_BOUND, f"residual {checker.worst_residual:.3g}"


def boundary_taus(alpha, beta, gamma):
    """Thresholds within a few ulp of the point where |gamma|^2 = tau^2 alpha beta."""
    gr, gi = gamma
    g2 = float(gr) ** 2 + float(gi) ** 2
    ab = float(alpha) * float(beta)
    if g2 == 0 or ab == 0:
        return []
    centre = ref.float_to_wide(math.sqrt(g2 / ab))
    return [ref.wide_value(centre + step) for step in range(-3, 4)]


@cocotb.test()
async def test_special_pairs(dut):
    """d = 0, gamma = 0, a zero norm, pad pairs, extreme ranges, and both sides of each boundary."""
    rng = random.Random(12)
    await start(dut)
    checker = Checker(dut._log)

    def wide_random(low, high):
        return ref.round_wide(Fraction(float(np.float32(rng.uniform(1, 2)))) *
                              Fraction(2) ** rng.randint(low, high))

    def gamma_within(alpha, beta, fraction):
        size = math.sqrt(float(alpha) * float(beta)) * fraction
        phase = rng.uniform(0, 2 * math.pi)
        return (ref.round_wide(Fraction(size * math.cos(phase))),
                ref.round_wide(Fraction(size * math.sin(phase))))

    cases = []
    for _ in range(200):
        # d = 0
        alpha = wide_random(-40, 5)
        cases.append((Fraction(0), alpha, alpha, gamma_within(alpha, alpha, rng.uniform(0, 1))))
        # gamma = 0
        cases.append((Fraction(0), wide_random(-40, 5), wide_random(-40, 5), (Fraction(0), Fraction(0))))
        # a zero norm beside a small gamma left by rounding
        other = wide_random(-40, 5)
        small = (ref.round_wide(other * Fraction(1, 1 << 70)), Fraction(0))
        cases.append((Fraction(0), Fraction(0), other, small))
        cases.append((Fraction(0), other, Fraction(0), small))
        cases.append((TAU_DEFAULT, Fraction(0), other, small))
        # extreme ranges
        alpha = wide_random(-126, -100)
        beta = wide_random(-5, 6)
        cases.append((Fraction(0), alpha, beta, gamma_within(alpha, beta, rng.uniform(0, 1))))
        cases.append((Fraction(0), beta, alpha, gamma_within(alpha, beta, rng.uniform(0, 1))))
        alpha = wide_random(-126, -120)
        beta = wide_random(-126, -120)
        cases.append((Fraction(0), alpha, beta, gamma_within(alpha, beta, rng.uniform(0, 1))))
        alpha = wide_random(4, 6)
        beta = wide_random(4, 6)
        cases.append((Fraction(0), alpha, beta, gamma_within(alpha, beta, rng.uniform(0, 1))))
        # d = 0 with a gamma far below the norms
        alpha = wide_random(-5, 5)
        gamma = gamma_within(alpha, alpha, 2.0 ** -rng.randint(30, 110))
        cases.append((Fraction(0), alpha, alpha, gamma))

    # both sides of the tiny-rotation rule 4 |gamma|^2 < 2^-24 d^2
    tiny_sides = set()
    for _ in range(300):
        alpha = wide_random(-20, 5)
        beta = wide_random(-20, 5)
        d = ref.round24(beta - alpha)
        if d == 0:
            continue
        phase = rng.uniform(0, 2 * math.pi)
        size = abs(float(d)) * 2.0 ** -13 * (1 + rng.randint(-6, 6) * 2.0 ** -23)
        gamma = (ref.round_wide(Fraction(size * math.cos(phase))),
                 ref.round_wide(Fraction(size * math.sin(phase))))
        tiny_sides.add(ref.gate(alpha, beta, gamma, Fraction(0))[1])
        cases.append((Fraction(0), alpha, beta, gamma))
    assert tiny_sides == {False, True}, "the tiny-rotation cases miss a side of the boundary"

    # both sides of the threshold test
    test_sides = set()
    for _ in range(100):
        alpha = wide_random(-20, 5)
        beta = wide_random(-20, 5)
        gamma = gamma_within(alpha, beta, 2.0 ** -rng.randint(1, 20))
        for tau in boundary_taus(alpha, beta, gamma):
            test_sides.add(ref.gate(alpha, beta, gamma, tau)[0])
            cases.append((tau, alpha, beta, gamma))
    assert test_sides == {False, True}, "the threshold cases miss a side of the boundary"

    # tau changes only between runs, so cases are grouped by it
    by_tau = {}
    for tau, alpha, beta, gamma in cases:
        by_tau.setdefault(tau, []).append((alpha, beta, gamma))
    for tau, group in by_tau.items():
        dut.jctl_job_tau.value = ref.to_wide(tau)
        requests = [("rot", index % 32, 0, alpha, beta, gamma[0], gamma[1])
                    for index, (alpha, beta, gamma) in enumerate(group)]
        # pad pairs on the same inputs
        requests += [("rot", index % 32, 1, alpha, beta, gamma[0], gamma[1])
                     for index, (alpha, beta, gamma) in enumerate(group[:8])]
        results, _ = await run(dut, requests)
        for request, result in zip(requests, results):
            gram = (request[3], request[4], (request[5], request[6]))
            checker.check(request, result, tau, gram)
    checker.finish("special pairs")
    assert abs(checker.mean()) <= MEAN_BOUND, f"mean {checker.mean():.3g} beyond 2^-25"
    assert checker.worst_residual <= RESIDUAL_BOUND, f"residual {checker.worst_residual:.3g}"


@cocotb.test()
async def test_norms(dut):
    """sigma and 1/sigma within 2 ulp over the whole range, zero for a zero norm."""
    rng = random.Random(13)
    await start(dut)
    values = [Fraction(0), ref.wide_value(0x0080_0000), ref.wide_value(0x7F7F_FFFF),
              Fraction(64), Fraction(1), Fraction(4), Fraction(2)]
    for power in range(-126, 8):
        values.append(Fraction(2) ** power)
        values.append(ref.wide_value(ref.to_wide(Fraction(2) ** power) - 1) if power > -126 else Fraction(0))
        values.append(ref.wide_value(ref.to_wide(Fraction(2) ** power) + 1))
    for _ in range(3000):
        values.append(ref.wide_value((rng.randint(1, 254) << 23) | rng.getrandbits(23)))
    requests = [("norm", index % 64, value) for index, value in enumerate(values)]
    results, latency = await run(dut, requests)
    errors = []
    worst_sigma = worst_inverse = 0.0
    for request, result in zip(requests, results):
        alpha = request[2]
        sigma = ref.wide_value(result[3])
        inverse = ref.wide_value(result[4])
        if alpha == 0:
            if result[3] != 0 or result[4] != 0:
                errors.append(f"alpha 0: sigma {result[3]:#x}, 1/sigma {result[4]:#x}")
            continue
        root = math.sqrt(float(alpha))
        sigma_ulps = ref.sqrt_ulps(sigma, root)
        inverse_ulps = ref.sqrt_ulps(inverse, 1 / root)
        worst_sigma = max(worst_sigma, sigma_ulps)
        worst_inverse = max(worst_inverse, inverse_ulps)
        if sigma_ulps > 2 or inverse_ulps > 2:
            errors.append(f"alpha {float(alpha)!r}: sigma {float(sigma)!r} ({sigma_ulps:.2f} ulp), "
                          f"1/sigma {float(inverse)!r} ({inverse_ulps:.2f} ulp)")
    dut._log.info(f"norms: {len(values)} values, latency {latency}, largest error sigma "
                  f"{worst_sigma:.3f} ulp, 1/sigma {worst_inverse:.3f} ulp")
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} failures"


@cocotb.test()
async def test_mixed_order(dut):
    """Rotation and norm requests interleaved with gaps come back in order, one each."""
    rng = random.Random(14)
    await start(dut)
    requests = []
    gaps = []
    for index in range(2000):
        if rng.random() < 0.4:
            requests.append(("norm", rng.randrange(64), Fraction(rng.randint(1, 1000), 32)))
        else:
            alpha = Fraction(rng.randint(1, 1000), 64)
            beta = Fraction(rng.randint(1, 1000), 64)
            requests.append(("rot", rng.randrange(32), rng.random() < 0.1, alpha, beta,
                             Fraction(rng.randint(-100, 100), 64), Fraction(rng.randint(-100, 100), 64)))
        gaps.append(rng.choice([0, 0, 0, 1, 2, 5]))
    results, latency = await run(dut, requests, gaps)
    dut._log.info(f"mixed order: {len(requests)} requests in order, latency {latency}")


@cocotb.test()
async def test_reset_in_flight(dut):
    """A reset drops every request in flight, and the unit takes requests right after it."""
    await start(dut)
    for cycle in range(20):
        drive(dut, ("rot", cycle, 0, Fraction(1), Fraction(2), Fraction(1, 4), Fraction(0)))
        await FallingEdge(dut.clk)
    drive(dut, None)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.jang_rot_valid.value) == 0 and int(dut.jang_sig_valid.value) == 0
    dut.rst_n.value = 1
    requests = [("rot", 5, 0, Fraction(1), Fraction(2), Fraction(1, 4), Fraction(0)),
                ("norm", 7, Fraction(9))]
    # run() fails on any result beyond the two requests
    results, _ = await run(dut, requests)
    assert results[1][3] == ref.to_wide(Fraction(3))


def to_float32(bits):
    return np.frombuffer(np.uint32(bits).tobytes(), dtype=np.float32)[0]


def rotate_lanes(p, q, c, sr, si):
    """The rotation of two columns as the lanes form it: every product and sum rounded to wide."""
    pr, pi = p
    qr, qi = q
    # c a_p - conj(s) a_q
    ar, ai = sr, np.float32(-si)
    conj_real = ar * qr - ai * qi
    conj_imag = ar * qi + ai * qr
    new_pr = c * pr - conj_real
    new_pi = c * pi - conj_imag
    # s a_p + c a_q
    s_real = sr * pr - si * pi
    s_imag = sr * pi + si * pr
    new_qr = s_real + c * qr
    new_qi = s_imag + c * qi
    return (new_pr, new_pi), (new_qr, new_qi)


def gram_wide(p, q):
    """Gram entries of two float32 columns, summed in float64 and rounded once to wide."""
    pr, pi = (x.astype(np.float64) for x in p)
    qr, qi = (x.astype(np.float64) for x in q)
    alpha = np.float32(np.sum(pr * pr + pi * pi))
    beta = np.float32(np.sum(qr * qr + qi * qi))
    gr = np.float32(np.sum(pr * qr + pi * qi))
    gi = np.float32(np.sum(pr * qi - pi * qr))
    return [Fraction(float(v)) for v in (alpha, beta, gr, gi)]


@cocotb.test()
async def test_chained_rotations(dut):
    """10^4 rotations of a 32-column matrix through the lane arithmetic, at tau = 0."""
    rng = np.random.default_rng(15)
    await start(dut)
    dut.jctl_job_tau.value = 0
    size = 32
    pairs = size // 2
    total = 10_000

    # a Hermitian positive definite matrix with a 40 dB eigenvalue spread, scaled below one
    basis, _ = np.linalg.qr(rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size)))
    eigen = 10.0 ** (-4 * rng.random(size))
    eigen[0] = 1.0
    matrix = (basis * eigen) @ basis.conj().T
    matrix /= 1.01 * np.max(np.abs(matrix))
    columns = [(matrix[:, j].real.astype(np.float32), matrix[:, j].imag.astype(np.float32))
               for j in range(size)]
    start_matrix = np.array([cr.astype(np.float64) + 1j * ci for cr, ci in columns]).T
    start_frobenius = np.sum(np.abs(start_matrix) ** 2)
    start_singular = np.linalg.svd(start_matrix, compute_uv=False)

    top = list(range(0, size, 2))
    bottom = list(range(1, size, 2))
    done = applied = tiny = 0
    while done < total:
        requests = []
        for index in range(pairs):
            alpha, beta, gr, gi = gram_wide(columns[top[index]], columns[bottom[index]])
            requests.append(("rot", index, 0, alpha, beta, gr, gi))
        results, _ = await run(dut, requests)
        for index, result in enumerate(results):
            _, _, _, apply, c_bits, s_bits, _ = result
            if not apply:
                continue
            applied += 1
            tiny += c_bits == WIDE_ONE
            sr_bits, si_bits = split(s_bits)
            p, q = top[index], bottom[index]
            columns[p], columns[q] = rotate_lanes(columns[p], columns[q], to_float32(c_bits),
                                                  to_float32(sr_bits), to_float32(si_bits))
        done += pairs
        top, bottom = ([top[0], bottom[0]] + top[1:-1], bottom[1:] + [top[-1]])

    end_matrix = np.array([cr.astype(np.float64) + 1j * ci for cr, ci in columns]).T
    frobenius_drift = abs(np.sum(np.abs(end_matrix) ** 2) - start_frobenius) / start_frobenius
    singular_drift = np.max(np.abs(np.linalg.svd(end_matrix, compute_uv=False) - start_singular))
    singular_drift /= start_singular[0]
    norms = np.sort(np.linalg.norm(end_matrix, axis=0))[::-1]
    norm_drift = np.max(np.abs(norms - start_singular)) / start_singular[0]
    dut._log.info(
        f"chained: {done} requests, {applied} rotations ({tiny} with c = 1), relative drift of the "
        f"Frobenius norm 2^{math.log2(max(frobenius_drift, 1e-300)):.1f}, of the singular values "
        f"2^{math.log2(max(singular_drift, 1e-300)):.1f} sigma_max, final column norms against the "
        f"singular values 2^{math.log2(max(norm_drift, 1e-300)):.1f} sigma_max")
    assert frobenius_drift <= 2.0 ** -16, "the Frobenius norm drifts"
    assert singular_drift <= 2.0 ** -14, "the singular values drift"
    assert norm_drift <= 2.0 ** -14, "the column norms miss the singular values"
