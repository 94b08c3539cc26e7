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
    schedule.extend([None] * WATCHDOG)
    results = []
    issued = []
    for cycle, request in enumerate(schedule):
        sample(dut, cycle, results)
        drive(dut, request)
        if request is not None:
            issued.append(cycle)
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
    assert checker.worst_residual <= 2.0 ** -18, f"residual {checker.worst_residual:.3g}"
