"""ust_pwr against a Python model of the multiplier search, with ust_chol emulated in float64."""

import math
import random
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import ust_fp

CLOCK_NS = 2.5
PIVOT_REL = 2.0 ** -14
P16 = 0x4780_0000
# bounds go through a handful of rounded products and three reciprocal square roots
BOUND_RTOL = 2.0 ** -16
SCALE_RTOL = 2.0 ** -18
WATCHDOG = 200_000


# extended format of the sums of squares: 10-bit exponent biased by 511, 1023 for saturation
X_BIAS = 511
X_SAT_EXP = 1023
X_SIGN = 1 << 33
X_WIDE_TOP = 127 + X_BIAS


def wf(bits):
    return ust_fp.wide_to_float(bits)


def w(x):
    return ust_fp.float_to_wide(float(x))


def x_round(value):
    """Nearest even at 23 fraction bits with an unbounded exponent, then flush or saturate."""
    value = Fraction(value)
    if value == 0:
        return 0
    sign = X_SIGN if value < 0 else 0
    mag = abs(value)
    e = mag.numerator.bit_length() - mag.denominator.bit_length()
    if mag < Fraction(2) ** e:
        e -= 1
    steps = mag / Fraction(2) ** (e - 23)
    q = math.floor(steps)
    rest = steps - q
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and q & 1):
        q += 1
    if q == 1 << 24:
        q >>= 1
        e += 1
    biased = e + X_BIAS
    if biased < 1:
        return 0
    if biased >= X_SAT_EXP:
        return sign | X_SAT_EXP << 23
    return sign | biased << 23 | (q - (1 << 23))


def x_exp(bits):
    return (bits >> 23) & X_SAT_EXP


def x_value(bits):
    """Exact value as a Fraction, or a float infinity for saturation."""
    negative = bool(bits & X_SIGN)
    if x_exp(bits) == X_SAT_EXP:
        return -math.inf if negative else math.inf
    if x_exp(bits) == 0:
        return Fraction(0)
    mag = Fraction((1 << 23) | (bits & 0x7F_FFFF), 1 << 23) * Fraction(2) ** (x_exp(bits) - X_BIAS)
    return -mag if negative else mag


def xf(bits):
    return float(x_value(bits))


def xw(x):
    return x_round(Fraction(x)) if math.isfinite(x) else X_SAT_EXP << 23


def x_of_wide(bits):
    if ust_fp.is_sat(bits):
        return (bits >> 31) * X_SIGN | X_SAT_EXP << 23
    return x_round(ust_fp.value(bits))


def x_mul(a, b):
    if x_exp(a) == 0 or x_exp(b) == 0:
        return 0
    if x_exp(a) == X_SAT_EXP or x_exp(b) == X_SAT_EXP:
        return ((a ^ b) & X_SIGN) | X_SAT_EXP << 23
    return x_round(x_value(a) * x_value(b))


def x_sub(a, b):
    if x_exp(a) == X_SAT_EXP:
        return a
    if x_exp(b) == X_SAT_EXP:
        return (b ^ X_SIGN) & (X_SIGN | X_SAT_EXP << 23)
    return x_round(x_value(a) - x_value(b))


def x_over(bits):
    """Magnitude above the largest finite wide value, which the search counts as saturated."""
    return x_exp(bits) > X_WIDE_TOP


def budget_shift(p_bits):
    """c = -floor(e_P / 2) for the unbiased exponent e_P of P."""
    return -((((p_bits >> 23) & 0xFF) - 127) >> 1)


def search_budget(p_bits):
    """P 2^2c, the budget at the scale of the solver's norms."""
    return w(wf(p_bits) * 2.0 ** (2 * budget_shift(p_bits)))


class CholEmulator:
    """Float64 stand-in for ust_chol: A = B + mu I, relative pivot rule, norms of Y and X.

    D is multiplied by 2^shift on its way in, as the user unit hands it to the solver."""

    def __init__(self, b_mat, d_mat, flag_norms=True, shift=0):
        self.b = np.array(b_mat, dtype=complex)
        self.d_true = np.array(d_mat, dtype=complex)
        self.shift = shift
        self.d = self.d_true * 2.0 ** shift
        self.size = self.b.shape[0]
        # the solver flags a norm above the wide range itself unless told not to
        self.flag_norms = flag_norms
        diag = self.b.diagonal().real
        self.trace = xw(diag.sum())
        self.max_diag = w(diag.max())
        self.dnorm = xw(np.sum(np.abs(self.d) ** 2))
        self.cache = {}

    def at_budget(self, p_bits):
        """The solver of the same problem as a job with budget P feeds it."""
        return self.shifted(budget_shift(p_bits))

    def shifted(self, shift):
        """The same problem with D multiplied by 2^shift."""
        return type(self)(self.b, self.d_true, self.flag_norms, shift)

    def solve(self, mu_bits):
        if mu_bits in self.cache:
            return self.cache[mu_bits]
        mu = wf(mu_bits)
        a = self.b + mu * np.eye(self.size)
        start = a.diagonal().real.copy()
        work = a.copy()
        low = np.zeros_like(work)
        fail_row = None
        for k in range(self.size):
            pivot = work[k, k].real
            if pivot <= PIVOT_REL * start[k]:
                fail_row = k
                break
            root = math.sqrt(pivot)
            low[k:, k] = work[k:, k] / root
            work[k + 1:, k + 1:] -= np.outer(low[k + 1:, k], low[k + 1:, k].conj())
        diag_b = self.b.diagonal().real
        if fail_row is None:
            y = np.linalg.solve(low, self.d)
            x = np.linalg.solve(low.conj().T, y)
            with np.errstate(over="ignore"):
                ynorm = float(np.sum(np.abs(y) ** 2))
                xnorm = float(np.sum(np.abs(x) ** 2))
            ynorm_bits = xw(ynorm)
            xnorm_bits = xw(xnorm)
            infeasible = self.flag_norms and (x_over(ynorm_bits) or x_over(xnorm_bits))
            result = dict(ynorm=ynorm_bits, xnorm=xnorm_bits, infeasible=infeasible,
                          pivot_fail=False, min_diag=w(diag_b.min()))
        else:
            result = dict(ynorm=xw(1.0), xnorm=xw(1.0), infeasible=True,
                          pivot_fail=True, min_diag=w(diag_b[:fail_row + 1].min()))
        self.cache[mu_bits] = result
        return result


class CholPort:
    """Drives the ust_chol side of the probe interface with a delay per probe.

    Each probe solves with D scaled by the pwr_d_shift of its start, which must hold until the
    probe is done."""

    def __init__(self, dut, chol, rng, max_inflight, delay):
        self.dut = dut
        self.chol = chol
        self.rng = rng
        self.max_inflight = max_inflight
        self.delay = delay
        self.inflight = {}
        self.started = []
        self.shifts = []
        self.solvers = {chol.shift: chol}
        self.cycle = 0
        self.errors = []

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            finished = [s for s, (t, _, _) in self.inflight.items() if t <= self.cycle]
            if finished:
                slot = self.rng.choice(finished)
                _, res, _ = self.inflight.pop(slot)
                dut.chol_done.value = 1
                dut.chol_done_slot.value = slot
                dut.chol_ynorm.value = res["ynorm"]
                dut.chol_xnorm.value = res["xnorm"]
                dut.chol_infeasible.value = int(res["infeasible"])
                dut.chol_pivot_fail.value = int(res["pivot_fail"])
                dut.chol_min_diag.value = res["min_diag"]
            else:
                dut.chol_done.value = 0
                dut.chol_ynorm.value = self.rng.getrandbits(34)
                dut.chol_xnorm.value = self.rng.getrandbits(34)
            dut.chol_ready.value = int(len(self.inflight) < self.max_inflight)
            await ReadOnly()
            shift = dut.pwr_d_shift.value.to_signed()
            for slot, (_, _, held) in self.inflight.items():
                if shift != held:
                    self.errors.append(f"pwr_d_shift {shift} while slot {slot} runs at {held}")
            if int(dut.pwr_chol_start.value):
                slot = int(dut.pwr_chol_slot.value)
                mu = int(dut.pwr_chol_mu.value)
                if slot in self.inflight:
                    self.errors.append(f"probe started into busy slot {slot}")
                if shift not in self.solvers:
                    self.solvers[shift] = self.chol.shifted(shift)
                finish = self.cycle + self.rng.randint(*self.delay)
                self.inflight[slot] = (finish, self.solvers[shift].solve(mu), shift)
                self.started.append((slot, mu))
                self.shifts.append(shift)


def bounds_reference(p_bits, chol, probe0, p0_bits):
    """Initial bracket in float64 from the probe 0 outputs."""
    p = wf(p_bits)
    dnorm = xf(chol.dnorm)
    trace = xf(chol.trace)
    mu_hi = dnorm / (4.0 * p)
    if probe0["feasible"]:
        p0 = xf(p0_bits)
        lowered = trace * (math.sqrt(p0 / p) - 1.0)
        if 0.0 < lowered < mu_hi:
            mu_hi = lowered
        mu_lo = (p0 - p) / (2.0 * xf(probe0["xnorm"]))
    else:
        mu_hi = max(mu_hi, 2.0 ** -13 * wf(chol.max_diag))
        if probe0["pivot_fail"]:
            mu_lo = 2.0 ** -14 * wf(probe0["min_diag"])
        else:
            mu_lo = 2.0 ** -24 * trace
    # both leave the search rounded to wide, so a bound below its range is zero
    mu_lo, mu_hi = wf(w(mu_lo)), wf(w(mu_hi))
    return min(mu_lo, mu_hi), mu_hi


def evaluate(p_bits, chol, mu_bits):
    """p and the feasibility rules at the extended range, rounded as the format says."""
    res = chol.solve(mu_bits)
    p_mu = x_sub(res["ynorm"], x_mul(x_of_wide(mu_bits), res["xnorm"]))
    p16 = x_mul(x_of_wide(p_bits), x_of_wide(P16))
    feasible = (not res["infeasible"] and not x_over(res["ynorm"]) and not x_over(res["xnorm"])
                and not x_over(p_mu) and not x_value(res["ynorm"]) > x_value(p16))
    ok = feasible and x_value(p_mu) <= ust_fp.value(p_bits)
    return dict(res, feasible=feasible, ok=ok, p=p_mu)


def x_exponent(value):
    """Unbiased binary exponent of a positive Fraction."""
    e = value.numerator.bit_length() - value.denominator.bit_length()
    return e - 1 if value < Fraction(2) ** e else e


def repeat_shift(p0_bits, p_search_bits, shift):
    """c_0 = -floor(e_0 / 2) when 0 < p(0) < 2^-64 P, from the p(0) and P' of the search at 2^2c,
    else None."""
    p0 = x_value(p0_bits)
    if not 0 < p0 < ust_fp.value(p_search_bits) * Fraction(2) ** -64:
        return None
    return -(x_exponent(p0 * Fraction(2) ** (-2 * shift)) // 2)


def repeat_feasible(chol, p_search_bits, shift, repeat):
    """The second run of probe 0 at c_0, against 2^16 P 2^2c_0 and the saturation rule."""
    res = chol.shifted(repeat).solve(0)
    if res["infeasible"] or x_over(res["ynorm"]) or x_over(res["xnorm"]):
        return False
    budget = ust_fp.value(p_search_bits) * Fraction(2) ** (2 * (repeat - shift) + 16)
    return x_value(res["ynorm"]) <= budget


def search_reference(p_bits, rounds, chol, lo_bits, hi_bits):
    """Rounds and final probe from a given bracket, on the wide bit patterns."""
    probes = []
    hi_initial = True
    a, b = lo_bits, hi_bits
    for _ in range(rounds):
        span = b - a
        points = [a + (q * span) // 4 for q in (1, 2, 3)]
        probes.append(points)
        oks = [evaluate(p_bits, chol, mu)["ok"] for mu in points]
        for q in range(3):
            if oks[q]:
                a, b = (a if q == 0 else points[q - 1]), points[q]
                hi_initial = False
                break
        else:
            a = points[2]
    fail = False
    if hi_initial:
        probes.append([b])
        fail = not evaluate(p_bits, chol, b)["feasible"]
    return dict(probes=probes, mu=b, fail=fail)


async def reset(dut):
    dut.rst_n.value = 0
    for name in ("ctl_pwr_start", "ctl_pwr_scale_start", "ctl_pwr_scale_force", "chol_ready",
                 "chol_done", "chol_done_slot", "chol_infeasible", "chol_pivot_fail"):
        getattr(dut, name).value = 0
    for name in ("mac_pv", "chol_ynorm", "chol_xnorm", "chol_min_diag", "chol_trace", "chol_dnorm",
                 "chol_max_diag"):
        getattr(dut, name).value = 0
    dut.ctl_job_rounds.value = 1
    dut.ctl_job_p.value = ust_fp.WIDE_ONE
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


async def run_search(dut, chol, p_bits, rounds, rng, max_inflight=3, delay=(40, 120)):
    """One search against the model; returns the checked outcome.

    chol is the unscaled problem. The solver's results and the reference are at 2^2c, with the
    budget P 2^2c."""
    dut.ctl_job_p.value = p_bits
    dut.ctl_job_rounds.value = rounds
    shift = budget_shift(p_bits)
    chol = chol.at_budget(p_bits)
    p_bits = search_budget(p_bits)
    dut.chol_trace.value = chol.trace
    dut.chol_max_diag.value = chol.max_diag
    dut.chol_dnorm.value = chol.dnorm
    port = CholPort(dut, chol, rng, max_inflight, delay)
    task = cocotb.start_soon(port.run())
    await FallingEdge(dut.clk)
    dut.ctl_pwr_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_pwr_start.value = 0
    # c from the first cycle of the search, before probe 0 can start
    shifts_seen = [dut.pwr_d_shift.value.to_signed()]
    assert shifts_seen[0] == shift, f"pwr_d_shift {shifts_seen[0]} at the start, c = {shift}"
    bracket = None
    for cycles in range(WATCHDOG):
        await RisingEdge(dut.clk)
        seen = dut.pwr_d_shift.value.to_signed()
        if seen != shifts_seen[-1]:
            shifts_seen.append(seen)
        if bracket is None and len(port.started) >= 2:
            # read as int only where rounds ran, because a second probe 0 leaves it unset
            bracket = (dut.pwr_lo.value, dut.pwr_hi.value)
            bracket_cycle = cycles
        if int(dut.pwr_done.value):
            break
    else:
        raise AssertionError("watchdog: pwr_done never came")
    dut._log.info(f"search: {len(port.started)} probes, done after {cycles} cycles"
                  + (f", first round probe at {bracket_cycle}" if bracket is not None else ""))
    await FallingEdge(dut.clk)
    task.cancel()
    assert not port.errors, port.errors
    mu = int(dut.pwr_mu.value)
    out = dict(mu=mu, slot=int(dut.pwr_x_slot.value), mu0_inf=int(dut.pwr_mu0_infeasible.value),
               fail=int(dut.pwr_search_fail.value), started=port.started, bracket=bracket,
               solver=chol, p_search=p_bits, shifts=port.shifts, shifts_seen=shifts_seen,
               repeat=None)

    # probe 0, and its second run far below the budget
    assert port.started[0][1] == 0, "probe 0 not at mu = 0"
    assert port.shifts[0] == shift
    probe0 = evaluate(p_bits, chol, 0)
    if probe0["ok"]:
        repeat = repeat_shift(probe0["p"], p_bits, shift)
        out["repeat"] = repeat
        # an infeasible second run fails the search, still with mu = 0 and that run's X
        fail = repeat is not None and not repeat_feasible(chol, p_bits, shift, repeat)
        assert mu == 0 and out["mu0_inf"] == 0 and out["fail"] == int(fail), (out["fail"], fail)
        if repeat is None:
            assert len(port.started) == 1, "rounds ran although mu = 0 met the budget"
            assert shifts_seen == [shift], shifts_seen
        else:
            assert len(port.started) == 2, f"probe 0 ran {len(port.started)} times, not twice"
            assert port.started[1][1] == 0, "second run of probe 0 not at mu = 0"
            assert port.shifts == [shift, repeat], (port.shifts, repeat)
            assert shifts_seen == [shift, repeat], (shifts_seen, repeat)
        assert out["slot"] == port.started[-1][0], "pwr_x_slot does not name the last probe 0"
        out["ref"] = None
        return out
    assert shifts_seen == [shift] and set(port.shifts) == {shift}, (shifts_seen, port.shifts)
    assert out["mu0_inf"] == int(not probe0["feasible"])

    # bracket against float64, then every probe and the outcome on the patterns
    ref_lo, ref_hi = bounds_reference(p_bits, chol, probe0, probe0["p"])
    lo_bits, hi_bits = (int(bound) for bound in bracket)
    out["bracket"] = (lo_bits, hi_bits)
    for name, got, want in (("mu_lo", lo_bits, ref_lo), ("mu_hi", hi_bits, ref_hi)):
        got_f = wf(got)
        assert abs(got_f - want) <= BOUND_RTOL * abs(want), f"{name} {got_f} vs {want}"
    ref = search_reference(p_bits, rounds, chol, lo_bits, hi_bits)
    got_probes = [mu for _, mu in port.started[1:]]
    want_probes = [mu for group in ref["probes"] for mu in group]
    assert len(got_probes) == len(want_probes), (got_probes, want_probes)
    index = 0
    incumbent = None
    for group in ref["probes"]:
        got_group = port.started[1 + index:1 + index + len(group)]
        index += len(group)
        assert sorted(mu for _, mu in got_group) == sorted(group), (got_group, group)
        slots = [slot for slot, _ in got_group]
        assert len(set(slots)) == len(slots), f"probes of one round share a slot: {slots}"
        if incumbent is not None:
            assert incumbent not in slots, "probe started into the incumbent slot"
        # the smallest q whose probe meets the budget becomes the incumbent, q in issue order
        oks = [(slot, m) for slot, m in got_group if evaluate(p_bits, chol, m)["ok"]]
        if oks:
            best = min(m for _, m in oks)
            incumbent = next(slot for slot, m in oks if m == best)
    assert mu == ref["mu"], f"mu {mu:#x} vs model {ref['mu']:#x}"
    assert out["fail"] == int(ref["fail"])
    last_in_slot = {}
    for slot, mu_probe in port.started:
        last_in_slot[slot] = mu_probe
    assert last_in_slot.get(out["slot"]) == mu, "pwr_x_slot does not hold the probe at mu"
    out["ref"] = ref
    return out


def random_problem(rng, size, cols, spread_db=0.0, dup=None):
    g = (rng.standard_normal((size, cols)) + 1j * rng.standard_normal((size, cols))) / math.sqrt(2)
    g *= (10 ** (-spread_db / 20 * np.linspace(0, 1, size)))[:, None]
    if dup is not None:
        g[dup[1]] = g[dup[0]]
    b = g @ g.conj().T
    d = np.tril(rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size))) * 0.3
    d[np.diag_indices(size)] = np.abs(d.diagonal()) + 1.0
    return b, d


def at_scale(chol, p_bits):
    """The solver and budget that ust_pwr sees for a problem and its budget P."""
    return chol.at_budget(p_bits), search_budget(p_bits)


def p_at_zero(chol):
    res = chol.solve(0)
    return xf(res["ynorm"])


async def setup(dut):
    start_clock(dut)
    await reset(dut)


@cocotb.test()
async def test_inactive(dut):
    """p(0) within the budget: mu = 0 and no rounds."""
    await setup(dut)
    rng = np.random.default_rng(11)
    chol = CholEmulator(*random_problem(rng, 6, 16))
    out = await run_search(dut, chol, w(p_at_zero(chol) * 1.5), 6, random.Random(1))
    assert out["mu"] == 0
    # p(0) exactly at the budget meets it
    out = await run_search(dut, chol, w(xf(chol.solve(0)["ynorm"])), 6, random.Random(2))
    assert out["mu"] == 0


@cocotb.test()
async def test_active(dut):
    """Constraint active with the rounds 1, 6 and 10, three probes in flight."""
    await setup(dut)
    rng = np.random.default_rng(12)
    for rounds, factor, size in ((6, 0.3, 8), (1, 0.3, 4), (10, 0.3, 16), (6, 0.95, 8),
                                 (10, 0.02, 6), (6, 0.6, 3)):
        chol = CholEmulator(*random_problem(rng, size, 24, spread_db=40))
        out = await run_search(dut, chol, w(p_at_zero(chol) * factor), rounds, random.Random(rounds))
        assert out["mu"] > 0 and out["fail"] == 0
        dut._log.info(f"rounds {rounds} factor {factor}: mu {wf(out['mu']):.6g}")


@cocotb.test()
async def test_one_at_a_time(dut):
    """A solver that takes one probe at a time."""
    await setup(dut)
    rng = np.random.default_rng(13)
    chol = CholEmulator(*random_problem(rng, 8, 16))
    out = await run_search(dut, chol, w(p_at_zero(chol) * 0.5), 6, random.Random(5),
                           max_inflight=1, delay=(60, 60))
    assert out["mu"] > 0


@cocotb.test()
async def test_identical_channels(dut):
    """Probe 0 fails a pivot: min-diagonal lower bound and the raised upper bound."""
    await setup(dut)
    rng = np.random.default_rng(14)
    b, d = random_problem(rng, 6, 16, dup=(1, 4))
    chol = CholEmulator(b, d)
    assert chol.solve(0)["pivot_fail"]
    # a small D keeps ||D||^2 / 4P below the raised bound
    chol = CholEmulator(b, d * 1e-3)
    out = await run_search(dut, chol, w(1.0), 6, random.Random(7))
    assert out["mu0_inf"] == 1
    ref_hi = 2.0 ** -13 * wf(chol.max_diag)
    assert xf(chol.dnorm) / 4.0 < ref_hi, "case does not reach the raised upper bound"


@cocotb.test()
async def test_saturated_norm(dut):
    """||X_0||^2 above the wide range at mu = 0, as the solver scales it: lower bound 2^-24 tr(B).

    The scaled norm lies near p(0) over the smallest eigenvalue of B, which is put below 2^-128.
    The second run has the solver leave the norm unflagged, so that ust_pwr's own test decides."""
    await setup(dut)
    rng = np.random.default_rng(15)
    b, d = random_problem(rng, 4, 4)
    evals, vecs = np.linalg.eigh(b)
    evals[0] = evals[-1] * 2e-4
    b = (vecs * evals) @ vecs.conj().T * 2.0 ** -121
    for flag_norms in (True, False):
        chol = CholEmulator(b, d * 2.0 ** -40, flag_norms=flag_norms)
        p_bits = w(p_at_zero(chol))
        res = chol.at_budget(p_bits).solve(0)
        assert x_over(res["xnorm"]) and x_exp(res["xnorm"]) != X_SAT_EXP, res
        assert not res["pivot_fail"] and res["infeasible"] == flag_norms, res
        out = await run_search(dut, chol, p_bits, 6, random.Random(8))
        assert out["mu0_inf"] == 1


@cocotb.test()
async def test_y_above_budget(dut):
    """||Y||^2 > 2^16 P at mu = 0 makes probe 0 infeasible."""
    await setup(dut)
    rng = np.random.default_rng(16)
    chol = CholEmulator(*random_problem(rng, 6, 12))
    p0 = p_at_zero(chol)
    out = await run_search(dut, chol, w(p0 * 2.0 ** -17), 6, random.Random(9))
    assert out["mu0_inf"] == 1 and out["fail"] == 0


@cocotb.test()
async def test_search_fail(dut):
    """No probe is feasible: SEARCH_FAIL after the final probe at mu_hi."""
    await setup(dut)
    rng = np.random.default_rng(17)
    b, d = random_problem(rng, 5, 12)
    # an indefinite block with a positive diagonal fails its pivot below mu = 1e3
    b[3:, 3:] += 1e3 * np.array([[1.0, 2.0], [2.0, 1.0]])
    chol = CholEmulator(b, d)
    out = await run_search(dut, chol, w(1.0), 3, random.Random(10))
    assert out["fail"] == 1 and out["mu0_inf"] == 1


async def run_scale(dut, p_bits, pv_bits, force):
    """One scale check; returns the run flag and the factors as the ports give them."""
    dut.ctl_job_p.value = p_bits
    await FallingEdge(dut.clk)
    dut.mac_pv.value = pv_bits
    dut.ctl_pwr_scale_force.value = int(force)
    dut.ctl_pwr_scale_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_pwr_scale_start.value = 0
    dut.mac_pv.value = 0
    for _ in range(1000):
        await RisingEdge(dut.clk)
        if int(dut.pwr_scale_done.value):
            break
    else:
        raise AssertionError("watchdog: pwr_scale_done never came")
    await FallingEdge(dut.clk)
    return dict(run=int(dut.pwr_scale_run.value), scale=int(dut.pwr_scale.value),
                second=int(dut.pwr_scale_second.value), split=int(dut.pwr_scale_split.value))


WIDE_LOW = Fraction(2) ** -126
WIDE_HIGH = Fraction(2) ** 128


def check_scale(out, p, pv, force, want_split=None):
    """The factors against sqrt(p / pv) in float64; pv is exact, from its extended pattern."""
    want_run = pv > 0 and (force or pv > p)
    assert out["run"] == int(want_run), (p, pv, force, out)
    if not want_run:
        assert out["scale"] == ust_fp.WIDE_ONE and out["split"] == 0, out
        return
    want = math.sqrt(p / pv)
    first = ust_fp.value(out["scale"])
    if not out["split"]:
        assert abs(float(first) - want) <= SCALE_RTOL * want, (p, pv, float(first), want)
        assert out["scale"] == 0 or WIDE_LOW <= first < WIDE_HIGH
        if want_split is not None:
            assert not want_split, (p, pv, out)
        return
    # 2^e, then f 2^-e with e half the unbiased exponent of f rounded toward zero
    second = ust_fp.value(out["second"])
    product = first * second
    assert abs(float(product) - want) <= SCALE_RTOL * want, (p, pv, float(product), want)
    assert not WIDE_LOW <= product < WIDE_HIGH, (p, pv, float(product))
    assert out["scale"] & 0x807F_FFFF == 0, f"first factor {out['scale']:#x} is not a power of two"
    e = ((out["scale"] >> 23) & 0xFF) - 127
    exponent = product.numerator.bit_length() - product.denominator.bit_length()
    if product < Fraction(2) ** exponent:
        exponent -= 1
    assert e == int(exponent / 2), (p, pv, e, exponent)
    assert second == product / Fraction(2) ** e and WIDE_LOW <= second < WIDE_HIGH
    if want_split is not None:
        assert want_split, (p, pv, out)


@cocotb.test()
async def test_scale(dut):
    """Scale check: force, over budget, under budget and p = 0."""
    await setup(dut)
    cases = [(3.0, 12.5, False), (3.0, 1.25, False), (3.0, 1.25, True), (3.0, 0.0, True),
             (3.0, 0.0, False), (1e-30, 7e20, False), (5e12, 5e12, False), (2.0, 2.0, True)]
    for p, pv, force in cases:
        out = await run_scale(dut, w(p), xw(pv), force)
        check_scale(out, p, pv, force, want_split=False)


@cocotb.test()
async def test_scale_extended(dut):
    """Powers of V beyond the wide range, and factors that need two passes."""
    await setup(dut)
    # p as the extended format holds it, P as wide: (P, p, force, split expected)
    cases = [
        # a warm start near 2^136 against P near 1 scales by about 2^-68 in one pass
        (w(1.1), x_round(Fraction(13, 10) * Fraction(2) ** 136), False, False),
        (w(0.75), x_round(Fraction(2) ** 250), False, False),
        # below 2^-126, with an even and an odd exponent of f
        (w(1.7 * 2.0 ** -100), x_round(Fraction(13, 10) * Fraction(2) ** 200), False, True),
        (w(1.7 * 2.0 ** -100), x_round(Fraction(13, 10) * Fraction(2) ** 201), True, True),
        (w(2.0 ** -126), x_round(Fraction(2) ** 260), False, True),
        # 2^128 and above, which only a forced pass reaches
        (w(2.0 ** 120), x_round(Fraction(2) ** -150), True, True),
        (w(1.5 * 2.0 ** 100), x_round(Fraction(7, 10) * Fraction(2) ** -157), True, True),
        (w(2.0 ** 127 * 1.99), x_round(Fraction(3) * Fraction(2) ** -252), True, True),
        # f at 2^128 within the rounding of the root, so either decision holds
        (w(1.0), x_round(Fraction(2) ** -256), True, None),
        # the same ratio of P to p from the other end of the range, no split
        (w(2.0 ** -100), x_round(Fraction(2) ** -90), True, False),
    ]
    for p_bits, pv_bits, force, split in cases:
        out = await run_scale(dut, p_bits, pv_bits, force)
        p = wf(p_bits)
        pv = xf(pv_bits)
        dut._log.info(f"P {p:.4g} p {pv:.4g}: factor {out['scale']:#x}, second {out['second']:#x}, "
                      f"split {out['split']}")
        check_scale(out, p, pv, force, want_split=split)


@cocotb.test()
async def test_reset_in_search(dut):
    """Reset with probes in flight, then a whole search from a clean start."""
    await setup(dut)
    rng = np.random.default_rng(18)
    chol = CholEmulator(*random_problem(rng, 8, 16))
    p_bits = w(p_at_zero(chol) * 0.4)
    solver, _ = at_scale(chol, p_bits)
    dut.ctl_job_p.value = p_bits
    dut.ctl_job_rounds.value = 6
    dut.chol_trace.value = solver.trace
    dut.chol_max_diag.value = solver.max_diag
    dut.chol_dnorm.value = solver.dnorm
    port = CholPort(dut, solver, random.Random(3), 3, (40, 120))
    task = cocotb.start_soon(port.run())
    await FallingEdge(dut.clk)
    dut.ctl_pwr_start.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_pwr_start.value = 0
    while len(port.started) < 3:
        await RisingEdge(dut.clk)
    task.cancel()
    await FallingEdge(dut.clk)
    dut.chol_done.value = 0
    dut.chol_ready.value = 0
    await reset(dut)
    assert int(dut.pwr_chol_start.value) == 0 and int(dut.pwr_done.value) == 0
    out = await run_search(dut, chol, p_bits, 6, random.Random(4))
    assert out["mu"] > 0


class SkewedChol(CholEmulator):
    """Probe 0 reports an X norm far below the true one, which puts the tangent bound past mu_hi."""

    def solve(self, mu_bits):
        res = super().solve(mu_bits)
        if mu_bits == 0 and not res["pivot_fail"]:
            res = dict(res, xnorm=xw(xf(res["xnorm"]) * 1e-6))
            self.cache[mu_bits] = res
        return res


@cocotb.test()
async def test_clamp_lower_bound(dut):
    """A lower bound above mu_hi is clamped to it before the rounds."""
    await setup(dut)
    rng = np.random.default_rng(21)
    chol = SkewedChol(*random_problem(rng, 6, 16))
    p_bits = w(p_at_zero(chol) * 0.3)
    solver, p_search = at_scale(chol, p_bits)
    probe0 = evaluate(p_search, solver, 0)
    assert probe0["feasible"] and not probe0["ok"]
    tangent = (xf(probe0["p"]) - wf(p_search)) / (2.0 * xf(probe0["xnorm"]))
    _, ref_hi = bounds_reference(p_search, solver, probe0, probe0["p"])
    assert tangent > ref_hi, "the case does not reach the clamp"
    out = await run_search(dut, chol, p_bits, 4, random.Random(5))
    lo_bits, hi_bits = out["bracket"]
    assert lo_bits == hi_bits, f"bracket not clamped: {lo_bits:#x} {hi_bits:#x}"


class InflatedChol(CholEmulator):
    """Probe 0 reports ||X_0||^2 = 2^127, so that the tangent bound lies below the wide range."""

    def solve(self, mu_bits):
        res = super().solve(mu_bits)
        if mu_bits == 0 and not res["pivot_fail"]:
            res = dict(res, xnorm=xw(2.0 ** 127))
            self.cache[mu_bits] = res
        return res


@cocotb.test()
async def test_lower_bound_flushes(dut):
    """A tangent bound below 2^-126 is zero in wide, and the rounds quarter [0, mu_hi]."""
    await setup(dut)
    rng = np.random.default_rng(24)
    chol = InflatedChol(*random_problem(rng, 6, 16))
    p_bits = w(p_at_zero(chol) * 0.3)
    solver, p_search = at_scale(chol, p_bits)
    probe0 = evaluate(p_search, solver, 0)
    assert probe0["feasible"] and not probe0["ok"]
    tangent = (xf(probe0["p"]) - wf(p_search)) / (2.0 * xf(probe0["xnorm"]))
    assert 0.0 < tangent < 2.0 ** -126, "the case does not flush the tangent bound"
    out = await run_search(dut, chol, p_bits, 3, random.Random(24))
    lo_bits, hi_bits = out["bracket"]
    assert lo_bits == 0 and hi_bits > 0, f"bracket {lo_bits:#x} {hi_bits:#x}"


@cocotb.test()
async def test_scaled_channel(dut):
    """Gram matrix scaled by 2^80 and 2^116: ||X_0||^2 near 2^-160 and 2^-232, tangent bound.

    P lies near 2^-80 and 2^-116, so the solver's norms arrive scaled back into the wide range."""
    await setup(dut)
    rng = np.random.default_rng(22)
    b, d = random_problem(rng, 6, 16)
    for shift in (80, 116):
        chol = CholEmulator(b * 2.0 ** shift, d)
        p_bits = w(p_at_zero(chol) * 0.3)
        assert x_exp(chol.solve(0)["xnorm"]) - X_BIAS < -126, "||X_0||^2 is inside the wide range"
        solver, p_search = at_scale(chol, p_bits)
        probe0 = evaluate(p_search, solver, 0)
        assert probe0["feasible"] and not probe0["ok"]
        assert not x_exp(probe0["xnorm"]) - X_BIAS < -126, "scaled ||X_0||^2 below the wide range"
        tangent = (xf(probe0["p"]) - wf(p_search)) / (2.0 * xf(probe0["xnorm"]))
        out = await run_search(dut, chol, p_bits, 6, random.Random(shift))
        lo_bits, hi_bits = out["bracket"]
        dut._log.info(f"shift {shift}: ||X_0||^2 {xf(probe0['xnorm']):.4g}, mu_lo {wf(lo_bits):.6g}, "
                      f"mu_hi {wf(hi_bits):.6g}, mu {wf(out['mu']):.6g}")
        assert abs(wf(lo_bits) - tangent) <= BOUND_RTOL * tangent, (wf(lo_bits), tangent)
        assert lo_bits < hi_bits and out["mu"] > 0 and out["fail"] == 0


@cocotb.test()
async def test_budget_at_top(dut):
    """P = 2^127, searched as P 2^-126 = 2 on norms scaled by 2^-126: mu_hi = ||D||^2 / 4P and the
    tangent."""
    await setup(dut)
    rng = np.random.default_rng(23)
    b, d = random_problem(rng, 5, 16)
    p_bits = w(2.0 ** 127)
    unit = CholEmulator(b * 2.0 ** 20, d)
    # D scaled so that p(0) = 1.6 P, inside the wide range
    scale = math.sqrt(1.6 * 2.0 ** 127 / p_at_zero(unit))
    chol = CholEmulator(b * 2.0 ** 20, d * scale)
    solver, p_search = at_scale(chol, p_bits)
    probe0 = evaluate(p_search, solver, 0)
    assert probe0["feasible"] and not probe0["ok"], probe0
    ref_lo, ref_hi = bounds_reference(p_search, solver, probe0, probe0["p"])
    assert 0.0 < ref_lo < ref_hi
    out = await run_search(dut, chol, p_bits, 6, random.Random(23))
    lo_bits, hi_bits = out["bracket"]
    dut._log.info(f"mu_lo {wf(lo_bits):.6g}, mu_hi {wf(hi_bits):.6g}, mu {wf(out['mu']):.6g}")
    assert out["mu"] > 0 and out["fail"] == 0


def scaled_pair(b, d, p_unit, shift, ratio):
    """One problem at P in [1, 4) with p(0) = ratio P, and the same one at P 2^(2 shift)."""
    unit = CholEmulator(b, d)
    d_near = d * math.sqrt(ratio * p_unit / p_at_zero(unit))
    near = CholEmulator(b, d_near)
    far = CholEmulator(b, d_near * 2.0 ** shift)
    p_far = w(p_unit * 2.0 ** (2 * shift))
    assert budget_shift(p_far) == -shift and search_budget(p_far) == w(p_unit)
    return near, far, p_far


@cocotb.test()
async def test_budget_scaled(dut):
    """P = 2^-120 (also 2.75 2^-120 and 1.5 2^100) against the same problem at P in [1, 4).

    The solver's norms arrive scaled by 2^2c, so both runs see the same patterns, and the probes,
    the bracket and mu must agree bit for bit, as well as with the model."""
    await setup(dut)
    rng = np.random.default_rng(25)
    b, d = random_problem(rng, 6, 16, spread_db=20)
    for p_unit, shift in ((1.0, -60), (2.75, -60), (1.5, 50)):
        near, far, p_far = scaled_pair(b, d, p_unit, shift, 1.0 / 0.3)
        ref = await run_search(dut, near, w(p_unit), 6, random.Random(40))
        out = await run_search(dut, far, p_far, 6, random.Random(40))
        dut._log.info(f"P {wf(p_far):.4g}: mu {wf(out['mu']):.6g}, bracket "
                      f"{wf(out['bracket'][0]):.6g} {wf(out['bracket'][1]):.6g}")
        assert ref["mu"] > 0 and ref["fail"] == 0
        for key in ("mu", "bracket", "mu0_inf", "fail", "slot"):
            assert out[key] == ref[key], (key, out[key], ref[key])
        assert [m for _, m in out["started"]] == [m for _, m in ref["started"]]


def check_after_search(out, p_bits, pv_bits, force):
    """A check after a search whose V carries 2^c: sqrt(P / p) with the true P, and when mu = 0
    at most 2^-c, which is exact when p <= P 2^2c."""
    c = budget_shift(p_bits)
    unscale = Fraction(2) ** -c
    p = ust_fp.value(p_bits)
    pv = x_value(pv_bits)
    if not force and pv <= p * Fraction(2) ** (2 * c):
        want_run = unscale != 1
        assert out["run"] == int(want_run), (out, c)
        assert out["scale"] == (w(float(unscale)) if want_run else ust_fp.WIDE_ONE), (out, c)
        assert out["split"] == 0 and out["second"] == ust_fp.WIDE_ONE, out
        return
    check_scale(out, wf(p_bits), xf(pv_bits), True)
    if not force:
        applied = ust_fp.value(out["scale"])
        if out["split"]:
            applied *= ust_fp.value(out["second"])
        assert applied <= unscale, (float(applied), float(unscale))


@cocotb.test()
async def test_scale_after_inactive_search(dut):
    """mu = 0 with c = 60, -50, -30 and 0: 2^-c exactly for p <= P 2^2c, else sqrt(P / p)."""
    await setup(dut)
    rng = np.random.default_rng(26)
    b, d = random_problem(rng, 6, 16)
    cases = [(1.5, -60, None), (1.5, -60, 1.0), (1.5, -60, 1.25), (3.5, 50, None),
             (3.5, 50, 1.0), (3.5, 50, 1.7), (1.0, -60, 2.0 ** 260),
             # p just above P 2^2c, where the root can round up to 2^-c
             (1.5, -60, 1.0 + 2.0 ** -22), (3.0, 50, 1.0 + 2.0 ** -22), (1.0, -60, 1.0 + 2.0 ** -23),
             (2.0, 30, 1.0 + 2.0 ** -22),
             # c = 0, where a factor of one runs no pass
             (1.5, 0, None), (1.5, 0, 1.25)]
    for p_unit, shift, over in cases:
        _, far, p_far = scaled_pair(b, d, p_unit, shift, 0.6)
        out = await run_search(dut, far, p_far, 6, random.Random(41))
        assert out["mu"] == 0
        # p(0) as the search found it, or P 2^2c times a ratio
        p0 = evaluate(out["p_search"], out["solver"], 0)["p"]
        pv_bits = p0 if over is None else xw(p_unit * over)
        res = await run_scale(dut, p_far, pv_bits, False)
        dut._log.info(f"P {wf(p_far):.4g} p {xf(pv_bits):.4g}: factor {res['scale']:#x}, "
                      f"second {res['second']:#x}, split {res['split']}")
        check_after_search(res, p_far, pv_bits, False)
        if over is not None and over > 2.0 ** 200:
            assert res["split"] == 1, res


@cocotb.test()
async def test_scale_start_checks(dut):
    """Start checks and checks after a SEARCH_FAIL or a reset take no 2^-c.

    A check right after a search with mu = 0 does, and the flag ends with that check."""
    await setup(dut)
    p_bits = w(1.5 * 2.0 ** -120)
    p = wf(p_bits)
    # warm start after reset, under and over the budget, and a matched filter
    for pv, force in ((p / 2, False), (4 * p, False), (p / 2, True)):
        check_scale(await run_scale(dut, p_bits, xw(pv), force), p, pv, force)

    rng = np.random.default_rng(27)
    b, d = random_problem(rng, 6, 16)
    _, far, p_far = scaled_pair(b, d, 1.5, -60, 0.6)
    assert p_far == p_bits
    out = await run_search(dut, far, p_far, 6, random.Random(42))
    assert out["mu"] == 0
    pv_bits = evaluate(out["p_search"], out["solver"], 0)["p"]
    check_after_search(await run_scale(dut, p_bits, pv_bits, False), p_bits, pv_bits, False)
    # the next check is a start check again
    for pv, force in ((p / 2, False), (4 * p, False)):
        check_scale(await run_scale(dut, p_bits, xw(pv), force), p, pv, force)

    # SEARCH_FAIL, as in test_search_fail with D and P scaled
    b, d = random_problem(np.random.default_rng(17), 5, 12)
    b[3:, 3:] += 1e3 * np.array([[1.0, 2.0], [2.0, 1.0]])
    fail_far = CholEmulator(b, d * 2.0 ** -60)
    out = await run_search(dut, fail_far, w(2.0 ** -120), 3, random.Random(10))
    assert out["fail"] == 1
    for pv, force in ((2.0 ** -121, False), (2.0 ** -118, False)):
        check_scale(await run_scale(dut, w(2.0 ** -120), xw(pv), force), 2.0 ** -120, pv, force)

    # reset between the search and the check
    out = await run_search(dut, far, p_far, 6, random.Random(43))
    assert out["mu"] == 0
    await reset(dut)
    check_scale(await run_scale(dut, p_bits, pv_bits, False), p, xf(pv_bits), False)


@cocotb.test()
async def test_scale_after_active_search(dut):
    """mu > 0 with c = 60: the forced factor is sqrt(P / p) with the true P, never capped at 2^-c,
    and no pass runs when it is one."""
    await setup(dut)
    rng = np.random.default_rng(28)
    b, d = random_problem(rng, 6, 16, spread_db=20)
    _, far, p_far = scaled_pair(b, d, 1.0, -60, 1.0 / 0.3)
    p = wf(p_far)
    for over in (None, 0.8, 1.0, 3.0):
        out = await run_search(dut, far, p_far, 6, random.Random(44))
        assert out["mu"] > 0 and out["fail"] == 0
        if over is None:
            pv_bits = evaluate(out["p_search"], out["solver"], out["mu"])["p"]
        else:
            pv_bits = xw(over)
        res = await run_scale(dut, p_far, pv_bits, True)
        dut._log.info(f"mu {wf(out['mu']):.6g} p {xf(pv_bits):.6g}: factor {res['scale']:#x}, "
                      f"run {res['run']}")
        if over == 0.8:
            assert ust_fp.value(res["scale"]) > Fraction(2) ** -60, res
        if res["run"]:
            check_after_search(res, p_far, pv_bits, True)
        else:
            assert res["scale"] == ust_fp.WIDE_ONE and res["split"] == 0, res

    # P = p = 2^-120 after the search: the factor is one and a pass that applies it is left out
    out = await run_search(dut, far, p_far, 6, random.Random(45))
    res = await run_scale(dut, p_far, xw(2.0 ** -120), True)
    assert res["run"] == int(res["scale"] != ust_fp.WIDE_ONE), res
    check_scale(dict(res, run=1), p, 2.0 ** -120, True)


def pow2_wide(exponent):
    """2^exponent as a wide pattern, +0 below the wide range."""
    return 0 if exponent < -126 else ust_fp.pack(0, exponent + 127, 0)


def check_after_repeat(out, p_bits, pv_bits, c0):
    """The check after a search that ran probe 0 again at c_0: 2^-c_0 when p <= P 2^2c_0, split
    as any factor outside the wide range, and otherwise sqrt(P / p) below 2^-c_0."""
    p = ust_fp.value(p_bits)
    pv = x_value(pv_bits)
    unscale = Fraction(2) ** -c0
    if pv <= p * Fraction(2) ** (2 * c0):
        assert out["run"] == int(c0 != 0), (out, c0)
        if -c0 >= -126:
            want = (pow2_wide(-c0), ust_fp.WIDE_ONE, 0)
        else:
            first = int(Fraction(-c0, 2))
            want = (pow2_wide(first), pow2_wide(-c0 - first), 1)
        got = (out["scale"], out["second"], out["split"])
        assert got == want, (c0, [hex(v) for v in got], [hex(v) for v in want])
        return
    check_scale(out, float(p), float(pv), True)
    applied = ust_fp.value(out["scale"])
    if out["split"]:
        applied *= ust_fp.value(out["second"])
    assert applied <= unscale, (float(applied), float(unscale))


def problem_at_p0(b, d, p0):
    """The problem with D scaled so that p(0), as the solver rounds it at c = 0, is near p0."""
    unit = CholEmulator(b, d)
    return CholEmulator(b, d * math.sqrt(p0 / p_at_zero(unit)))


@cocotb.test()
async def test_probe0_repeat(dut):
    """p(0) = 2^-100 P' (and one step below 2^-64 P') runs probe 0 again at c_0, ends with mu = 0
    and that run's slot, and the check after it applies 2^-c_0.

    Gram matrices near 2^120 with P near 2^-20 and 2^40, and near 2^100 with P = 2^-126, where
    c_0 = 150 and 2^-c_0 is split into two passes."""
    await setup(dut)
    rng = np.random.default_rng(31)
    b, d = random_problem(rng, 6, 16)
    cases = [
        (problem_at_p0(b * 2.0 ** 120, d, 2.0 ** -120), 2.0 ** 100, None),
        (problem_at_p0(b * 2.0 ** 120, d, 2.0 ** -60), 2.0 ** 100, None),
        (problem_at_p0(b * 2.0 ** 100, d, 2.0 ** -300), None, w(2.0 ** -126)),
        (problem_at_p0(b * 2.0 ** 30, d, 2.0 ** -70), 2.0 ** 64, "above"),
    ]
    for chol, ratio, p_given in cases:
        p0 = p_at_zero(chol)
        if p_given is not None and p_given != "above":
            p_bits = p_given
        else:
            p_bits = w(p0 * ratio)
            # exact, since p(0) has a 24-bit fraction
            assert wf(p_bits) == p0 * ratio
            if p_given == "above":
                p_bits += 1
        c = budget_shift(p_bits)
        out = await run_search(dut, chol, p_bits, 6, random.Random(31))
        c0 = out["repeat"]
        assert c0 is not None, "the case runs no second probe 0"
        # c_0 from the true p(0), independent of the held value
        assert c0 == -(x_exponent(x_value(chol.solve(0)["ynorm"])) // 2), c0
        assert out["mu"] == 0 and out["fail"] == 0
        dut._log.info(f"P {wf(p_bits):.4g} p(0) {p0:.4g}: c {c}, c_0 {c0}, slot {out['slot']}")
        # the second run's p lies in [1, 4) at c_0, and only a V over P 2^2c_0 takes the root
        again = chol.shifted(c0).solve(0)["ynorm"]
        assert 1 <= x_value(again) < 4, xf(again)
        limit = ust_fp.value(p_bits) * Fraction(2) ** (2 * c0)
        for pv_bits in (again, x_round(x_value(again) / 3), x_round(limit),
                        x_round(limit * Fraction(5, 4))):
            res = await run_scale(dut, p_bits, pv_bits, False)
            dut._log.info(f"  p {xf(pv_bits):.4g}: run {res['run']}, factor {res['scale']:#x}, "
                          f"second {res['second']:#x}, split {res['split']}")
            check_after_repeat(res, p_bits, pv_bits, c0)
            out = await run_search(dut, chol, p_bits, 6, random.Random(32))
            assert out["repeat"] == c0


class FlaggedRepeat(CholEmulator):
    """A solver that flags a saturated element in the run at one shift, with its norms finite."""

    flagged = None

    def shifted(self, shift):
        other = super().shifted(shift)
        other.flagged = self.flagged
        return other

    def solve(self, mu_bits):
        res = super().solve(mu_bits)
        return dict(res, infeasible=True) if self.shift == self.flagged else res


def narrow_gram(rng, size, scale, spread):
    """A Gram matrix with its eigenvalues from scale down to spread times scale."""
    q, _ = np.linalg.qr(rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size)))
    eig = scale * np.geomspace(1.0, spread, size)
    return (q * eig) @ q.conj().T


@cocotb.test()
async def test_probe0_repeat_infeasible(dut):
    """An infeasible second run of probe 0 fails the search with mu = 0 and that run's slot, and
    the check after it is a start check that does not apply 2^-c_0.

    The run fails by ||X||^2 above the wide range at c_0 (found by the search alone, and by both),
    and by a saturated element that only the solver flags."""
    await setup(dut)
    rng = np.random.default_rng(36)
    b, d = random_problem(rng, 6, 16)
    # B near 2^-122 with its smallest eigenvalue 2^-12 of the largest puts ||X||^2 near
    # 2^134 ||Y||^2, inside the wide range at c and above it at c_0
    narrow = narrow_gram(rng, 6, 2.0 ** -122, 2.0 ** -12)
    over_alone = problem_at_p0(narrow, d, 2.0 ** -80)
    over_alone.flag_norms = False
    over_both = problem_at_p0(narrow, d, 2.0 ** -100)
    flagged = problem_at_p0(b * 2.0 ** 120, d, 2.0 ** -120)
    flagged = FlaggedRepeat(flagged.b, flagged.d_true)
    flagged.flagged = -(x_exponent(x_value(flagged.solve(0)["ynorm"])) // 2)
    cases = [(over_alone, w(1.5), "norm"), (over_both, w(1.5 * 2.0 ** -30), "norm"),
             (flagged, w(p_at_zero(flagged) * 2.0 ** 100), "flag")]
    for chol, p_bits, cause in cases:
        c = budget_shift(p_bits)
        c0 = -(x_exponent(x_value(chol.solve(0)["ynorm"])) // 2)
        first = chol.shifted(c).solve(0)
        again = chol.shifted(c0).solve(0)
        assert not first["infeasible"] and not x_over(first["xnorm"]), xf(first["xnorm"])
        assert 1 <= x_value(again["ynorm"]) < 4, xf(again["ynorm"])
        if cause == "norm":
            assert x_over(again["xnorm"]) and again["infeasible"] == chol.flag_norms
        else:
            assert again["infeasible"] and not x_over(again["xnorm"]), xf(again["xnorm"])
        out = await run_search(dut, chol, p_bits, 6, random.Random(36))
        dut._log.info(f"P {wf(p_bits):.4g}, c {c}, c_0 {out['repeat']}, ||X||^2 at c_0 "
                      f"{xf(again['xnorm']):.4g} ({cause}): fail {out['fail']}, slot {out['slot']}")
        assert out["repeat"] == c0 and len(out["started"]) == 2
        assert out["fail"] == 1 and out["mu"] == 0 and out["mu0_inf"] == 0
        assert int(dut.pwr_v_scaled.value) == 0, "a failed search left pwr_v_scaled set"

        # start checks with the true P, under and over it, and at the scale of the second run
        p = wf(p_bits)
        for pv_bits, force in ((xw(p / 2), False), (again["ynorm"], False), (xw(4 * p), False),
                               (xw(p / 2), True)):
            res = await run_scale(dut, p_bits, pv_bits, force)
            dut._log.info(f"  p {xf(pv_bits):.4g}, force {int(force)}: run {res['run']}, "
                          f"factor {res['scale']:#x}, split {res['split']}")
            check_scale(res, p, xf(pv_bits), force)
            assert int(dut.pwr_v_scaled.value) == 0


@cocotb.test()
async def test_probe0_no_repeat(dut):
    """p(0) = 2^-64 P', one step above it, and p(0) = 0 run probe 0 once, and the check after the
    search applies 2^-c."""
    await setup(dut)
    rng = np.random.default_rng(32)
    b, d = random_problem(rng, 6, 16)
    chol = problem_at_p0(b * 2.0 ** 120, d, 2.0 ** -100)
    p0 = p_at_zero(chol)
    at_limit = w(p0 * 2.0 ** 64)
    assert wf(at_limit) == p0 * 2.0 ** 64
    zero = CholEmulator(b, d * 0.0)
    for case, p_bits in ((chol, at_limit), (chol, at_limit - 1), (zero, w(2.0 ** -126)),
                         (zero, w(1.5 * 2.0 ** 100))):
        out = await run_search(dut, case, p_bits, 6, random.Random(33))
        assert out["mu"] == 0 and out["repeat"] is None and len(out["started"]) == 1, out
        pv_bits = evaluate(out["p_search"], out["solver"], 0)["p"]
        dut._log.info(f"P {wf(p_bits):.4g} p(0) {xf(pv_bits):.4g} at 2^2c: one probe 0")
        res = await run_scale(dut, p_bits, pv_bits, False)
        if x_value(pv_bits) == 0:
            assert res["run"] == 0 and res["scale"] == ust_fp.WIDE_ONE and res["split"] == 0, res
        else:
            check_after_search(res, p_bits, pv_bits, False)


@cocotb.test()
async def test_d_shift_from_start(dut):
    """pwr_d_shift is c from the first cycle of an ordinary search to its end, with mu = 0 and
    mu > 0, for c = 60, 0 and -50, and again after a search that ran probe 0 twice."""
    await setup(dut)
    rng = np.random.default_rng(33)
    b, d = random_problem(rng, 6, 16, spread_db=20)
    for p_unit, shift, ratio in ((1.5, -60, 0.6), (1.5, 0, 0.6), (3.5, 50, 0.6), (1.0, -60, 3.0),
                                 (2.5, 50, 3.0)):
        _, far, p_far = scaled_pair(b, d, p_unit, shift, ratio)
        out = await run_search(dut, far, p_far, 6, random.Random(34))
        assert out["repeat"] is None and (out["mu"] == 0) == (ratio < 1.0), out["mu"]
        assert out["shifts_seen"] == [-shift] and set(out["shifts"]) == {-shift}, out["shifts"]
    # a search with a second run, then an ordinary one
    tiny = problem_at_p0(b * 2.0 ** 120, d, 2.0 ** -100)
    out = await run_search(dut, tiny, w(p_at_zero(tiny) * 2.0 ** 90), 6, random.Random(35))
    assert out["repeat"] is not None
    _, far, p_far = scaled_pair(b, d, 1.5, 30, 3.0)
    out = await run_search(dut, far, p_far, 6, random.Random(36))
    assert out["shifts_seen"] == [-30] and set(out["shifts"]) == {-30}, out["shifts_seen"]


@cocotb.test()
async def test_active_search_unchanged(dut):
    """Searches with mu > 0, and one with probe 0 infeasible, run probe 0 once at c and match the
    model, also where p(0) is far above P, and the forced check after them uses the true P."""
    await setup(dut)
    rng = np.random.default_rng(34)
    b, d = random_problem(rng, 6, 16, spread_db=20)
    for p_unit, shift, ratio in ((1.0, -60, 1.0 / 0.3), (2.0, 40, 2.0 ** 10), (1.5, 0, 1.1)):
        _, far, p_far = scaled_pair(b, d, p_unit, shift, ratio)
        out = await run_search(dut, far, p_far, 6, random.Random(37))
        assert out["mu"] > 0 and out["fail"] == 0 and out["repeat"] is None
        assert out["started"][0][1] == 0 and all(m > 0 for _, m in out["started"][1:])
        pv_bits = evaluate(out["p_search"], out["solver"], out["mu"])["p"]
        res = await run_scale(dut, p_far, pv_bits, True)
        if res["run"]:
            check_after_search(res, p_far, pv_bits, True)
        else:
            assert res["scale"] == ust_fp.WIDE_ONE and res["split"] == 0, res
    # probe 0 over 2^16 P' is infeasible and goes to the rounds
    _, far, p_far = scaled_pair(b, d, 1.0, -60, 2.0 ** 17)
    out = await run_search(dut, far, p_far, 6, random.Random(38))
    assert out["mu0_inf"] == 1 and out["repeat"] is None
