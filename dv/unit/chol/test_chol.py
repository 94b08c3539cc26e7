import collections
import random
from fractions import Fraction

import cocotb
import numpy as np
import scipy.linalg
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ust_fp
import ust_model as um

CLOCK_NS = 2.5
RD_LAT = 2
WATCHDOG_CYCLES = 4000
UNIT = 2.0**-24
PIVOT_REL = 2.0**-14

WIDE_SAT = 0x7F80_0000


# wide format: float32 bits, nearest even from float64, no denormals, overflow saturates
def to_wide(x):
    with np.errstate(over="ignore"):
        bits = int(np.array([x], dtype=np.float64).astype(np.float32).view(np.uint32)[0])
    exp = (bits >> 23) & 0xFF
    if exp == 0:
        return 0
    if exp == 255:
        return (bits & 0x8000_0000) | WIDE_SAT
    return bits


def from_wide(bits):
    exp = (bits >> 23) & 0xFF
    if exp == 0:
        return 0.0
    if exp == 255:
        return float("inf") if not bits >> 31 else float("-inf")
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def to_cwide(z):
    return (to_wide(z.imag) << 32) | to_wide(z.real)


def from_cwide(c):
    return complex(from_wide(c & 0xFFFF_FFFF), from_wide(c >> 32))


def quantize(z):
    return from_cwide(to_cwide(complex(z)))


def is_sat(bits):
    return ((bits >> 23) & 0xFF) == 255


# the norms and tr(B) come in the extended format
def from_xwide(bits):
    return ust_fp.xwide_to_float(bits)


def is_xsat(bits):
    return ust_fp.x_is_sat(bits)


class Probe:
    """One system (B + mu I) X = D with the job context that places D."""

    def __init__(self, gram, dmat, streams, mu):
        self.size = gram.shape[0]
        self.gram = gram
        self.dmat = dmat
        self.streams = streams
        self.mu = to_wide(mu)
        self.mu_value = from_wide(self.mu)
        self.layer0 = []
        self.layer_user = []
        first = 0
        for user, count in enumerate(streams):
            self.layer0.append(first)
            self.layer_user += [user] * count
            first += count

    def d_word(self, row):
        user = self.layer_user[row]
        first = self.layer0[user]
        low = to_cwide(self.dmat[row, first])
        high = to_cwide(self.dmat[row, first + 1]) if first + 1 <= row else 0
        return (high << 64) | low

    def reference(self):
        amat = self.gram + self.mu_value * np.eye(self.size)
        lower = scipy.linalg.cholesky(amat, lower=True)
        ymat = scipy.linalg.solve_triangular(lower, self.dmat, lower=True)
        xmat = scipy.linalg.cho_solve((lower, True), self.dmat)
        eig = np.linalg.eigvalsh(amat)
        return ymat, xmat, eig[-1] / eig[0]


def random_unitary(rng, size):
    z = rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size))
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def hermitian_from_upper(upper):
    """Quantized Hermitian matrix built from the upper triangle the solver reads."""
    size = upper.shape[0]
    out = np.zeros((size, size), dtype=complex)
    for i in range(size):
        out[i, i] = quantize(upper[i, i].real)
        for j in range(i + 1, size):
            out[i, j] = quantize(upper[i, j])
            out[j, i] = np.conj(out[i, j])
    return out


def random_streams(rng, size):
    streams = []
    left = size
    while left:
        count = 2 if left >= 2 and rng.random() < 0.5 else 1
        streams.append(count)
        left -= count
    return streams


def random_d(rng, streams, scale=1.0):
    size = sum(streams)
    dmat = np.zeros((size, size), dtype=complex)
    first = 0
    for count in streams:
        alpha = rng.uniform(0.25, 4.0)
        for q in range(count):
            dmat[first + q, first + q] = np.sqrt(alpha) * rng.uniform(1.0, 3.0)
            for p in range(q):
                dmat[first + q, first + p] = np.sqrt(alpha) * (rng.standard_normal() + 1j * rng.standard_normal())
        first += count
    dmat *= scale
    return np.vectorize(quantize)(dmat)


def random_probe(rng, size, cond, mu_rel, scale=1.0):
    q = random_unitary(rng, size)
    eig = np.logspace(0, -np.log10(cond), size) * scale
    gram = hermitian_from_upper((q * eig) @ q.conj().T)
    streams = random_streams(rng, size)
    dmat = random_d(rng, streams)
    mu = mu_rel * float(np.trace(gram).real) / size
    return Probe(gram, dmat, streams, mu)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lmax = len(dut.ctl_layer_user) // 4
        self.kmax = len(dut.ctl_user_layer0) // 7
        self.lanes = len(dut.mem_chol_mem_rdata) // 64
        self.probe = None
        self.junk = random.Random(7)
        self.x_queue = collections.deque()
        self.x_results = []
        self.x_slot = 0
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.pwr_chol_start.value = 0
        dut.pwr_chol_slot.value = 0
        dut.pwr_chol_mu.value = 0
        dut.pwr_x_slot.value = 0
        dut.mac_x_req.value = 0
        dut.mac_x_row.value = 0
        dut.mac_x_col.value = 0
        dut.ctl_job_l.value = 1
        dut.ctl_layer_user.value = 0
        dut.ctl_user_layer0.value = 0
        dut.mem_chol_mem_rdata.value = 0
        dut.user_d_data.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.ports())
        await FallingEdge(dut.clk)

    def junk_bits(self, width):
        return self.junk.getrandbits(width)

    async def ports(self):
        """GRAM, D and X ports, sampled and driven at the falling edge."""
        dut = self.dut
        gram_due = collections.deque([None] * RD_LAT)
        d_due = collections.deque([None] * RD_LAT)
        x_due = collections.deque([None] * RD_LAT)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            gram_row = gram_due.popleft()
            d_row = d_due.popleft()
            x_req = x_due.popleft()
            if gram_row is None:
                dut.mem_chol_mem_rdata.value = self.junk_bits(64 * self.lanes)
            else:
                dut.mem_chol_mem_rdata.value = gram_row
            dut.user_d_data.value = self.junk_bits(128) if d_row is None else d_row
            if x_req is not None:
                self.x_results.append((x_req, int(dut.chol_x_data.value)))

            if int(dut.chol_mem_req.value):
                assert int(dut.chol_mem_region.value) == 3, "GRAM request names another region"
                assert int(dut.chol_mem_col.value) == 0 and int(dut.chol_mem_minor.value) == 0
                row = int(dut.chol_mem_major.value)
                assert row < self.probe.size, f"GRAM row {row} past L"
                word = 0
                for j in range(self.lanes):
                    if j < self.probe.size:
                        lane = to_cwide(self.probe.gram[row, j])
                    else:
                        lane = self.junk_bits(64)
                    word |= lane << (64 * j)
                gram_due.append(word)
            else:
                gram_due.append(None)
            if int(dut.chol_d_req.value):
                row = int(dut.chol_d_row.value)
                assert row < self.probe.size, f"D row {row} past L"
                d_due.append(self.probe.d_word(row))
            else:
                d_due.append(None)

            if self.x_queue:
                slot, row, col = self.x_queue.popleft()
                self.x_slot = slot
                dut.pwr_x_slot.value = slot
                dut.mac_x_req.value = 1
                dut.mac_x_row.value = row
                dut.mac_x_col.value = col
                x_due.append((slot, row, col))
            else:
                dut.mac_x_req.value = 0
                x_due.append(None)

    def set_context(self, probe):
        layer_user = 0
        for layer, user in enumerate(probe.layer_user):
            layer_user |= user << (4 * layer)
        layer0 = 0
        for user, first in enumerate(probe.layer0):
            layer0 |= first << (7 * user)
        self.dut.ctl_job_l.value = probe.size
        self.dut.ctl_layer_user.value = layer_user
        self.dut.ctl_user_layer0.value = layer0

    async def run(self, probe, slot):
        """Start one probe and return its results and its cycle count."""
        dut = self.dut
        self.probe = probe
        self.set_context(probe)
        while not int(dut.chol_ready.value):
            await FallingEdge(dut.clk)
        # pwr_x_slot names the incumbent, which a probe never shares
        if self.x_queue:
            self.x_slot = self.x_queue[0][0]
            assert self.x_slot != slot, "X reads queued from the slot of the next probe"
        elif self.x_slot == slot:
            self.x_slot = (slot + 1) % 4
        dut.pwr_x_slot.value = self.x_slot
        dut.pwr_chol_slot.value = slot
        dut.pwr_chol_mu.value = probe.mu
        dut.pwr_chol_start.value = 1
        start = self.cycle
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        while not int(dut.chol_done.value):
            await FallingEdge(dut.clk)
            assert self.cycle - start < WATCHDOG_CYCLES, "probe never finished"
        cycles = self.cycle - start
        assert int(dut.chol_done_slot.value) == slot
        names = ["ynorm", "xnorm", "min_diag", "trace", "max_diag", "dnorm"]
        out = {name: int(getattr(dut, "chol_" + name).value) for name in names}
        out["infeasible"] = int(dut.chol_infeasible.value)
        out["pivot_fail"] = int(dut.chol_pivot_fail.value)
        await FallingEdge(dut.clk)
        assert not int(dut.chol_done.value), "done longer than one cycle"
        return out, cycles

    async def read_x(self, slot, size):
        self.x_results = []
        for row in range(size):
            for col in range(size):
                self.x_queue.append((slot, row, col))
        while len(self.x_results) < size * size:
            await FallingEdge(self.dut.clk)
        xmat = np.zeros((size, size), dtype=complex)
        for (got_slot, row, col), word in self.x_results:
            assert got_slot == slot
            xmat[row, col] = from_cwide(word)
        return xmat


def tolerance(size, cond):
    # The solve is backward stable, so with inputs that are exact in the wide format its relative
    # forward error stays below about cond(A) times gamma_(3L+1), the rounding growth of the
    # factorization and both triangular solves; complex products round up to three times per
    # entry and 1/u_kk comes from a 2 ulp reciprocal square root, hence the factor 4 on the unit
    # roundoff 2^-24. Y gets the same bound, because ||Y||_F^2 = tr(D^H A^-1 D) and the pivots
    # carry the cancellation of A.
    return 4.0 * (3 * size + 1) * UNIT * cond


def check_probe(log, probe, out, xmat, label, infeasible=0):
    ymat, xref, cond = probe.reference()
    size = probe.size
    tol_x = tolerance(size, cond)
    tol_y = tol_x
    err_x = np.linalg.norm(xmat - xref) / np.linalg.norm(xref)
    assert err_x <= tol_x, f"{label}: X error {err_x:.3e} above {tol_x:.3e} (cond {cond:.2e})"

    ynorm_ref = float(np.linalg.norm(ymat) ** 2)
    xnorm_ref = float(np.linalg.norm(xref) ** 2)
    ynorm = from_xwide(out["ynorm"])
    xnorm = from_xwide(out["xnorm"])
    err_yn = abs(ynorm - ynorm_ref) / ynorm_ref
    err_xn = abs(xnorm - xnorm_ref) / xnorm_ref
    assert err_yn <= 2 * tol_y, f"{label}: ||Y||^2 {ynorm:.6e} against {ynorm_ref:.6e}"
    assert err_xn <= 2 * tol_x, f"{label}: ||X||^2 {xnorm:.6e} against {xnorm_ref:.6e}"

    # p carries the absolute errors of both norms through the subtraction
    mu = probe.mu_value
    p_ref = ynorm_ref - mu * xnorm_ref
    p_dut = ynorm - mu * xnorm
    p_tol = 2 * tol_y * ynorm_ref + 2 * tol_x * mu * xnorm_ref
    assert abs(p_dut - p_ref) <= p_tol, f"{label}: p {p_dut:.6e} against {p_ref:.6e}"

    diag = np.real(np.diag(probe.gram))
    dnorm_ref = float(np.sum(np.abs(probe.dmat) ** 2))
    trace_ref = float(np.sum(diag))
    sum_tol = (2 * size + 4) * UNIT
    assert abs(from_xwide(out["dnorm"]) - dnorm_ref) <= sum_tol * dnorm_ref, f"{label}: ||D||^2"
    assert abs(from_xwide(out["trace"]) - trace_ref) <= sum_tol * trace_ref, f"{label}: trace"
    assert from_wide(out["max_diag"]) == float(np.max(diag)), f"{label}: max diagonal"
    assert out["pivot_fail"] == 0, f"{label}: a pivot failed"
    assert out["infeasible"] == infeasible, f"{label}: infeasible {out['infeasible']}, {infeasible} wanted"
    log.info(
        "%s: L=%d cond=%.1e mu=%.3e X err %.2e (tol %.2e) ||Y||^2 err %.2e ||X||^2 err %.2e",
        label, size, cond, mu, err_x, tol_x, err_yn, err_xn,
    )


@cocotb.test()
async def test_solve_sweep(dut):
    """Random systems over L = 1 to L_max, several condition numbers, mu zero and positive."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    conds = [1.0, 1e2, 1e4, 3e1, 1e3]
    count = 0
    for size in range(1, bench.lmax + 1):
        for trial in range(2):
            cond = conds[(size + trial) % len(conds)]
            mu_rel = 0.0 if trial == 0 else rng.choice([1e-3, 0.1, 2.0])
            scale = 10.0 ** rng.uniform(-3, 3)
            probe = random_probe(rng, size, cond, mu_rel, scale)
            slot = (size + trial) % 4
            out, cycles = await bench.run(probe, slot)
            xmat = await bench.read_x(slot, size)
            check_probe(dut._log, probe, out, xmat, f"L={size} trial {trial} slot {slot} ({cycles} cycles)")
            count += 1
    dut._log.info("%d probes checked", count)


@cocotb.test()
async def test_slots_and_x_port(dut):
    """Each slot keeps its own X, and X of one slot is read while a probe runs in another."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(23)
    size = bench.lmax
    probes = {}
    for slot in range(4):
        probes[slot] = random_probe(rng, size - slot, 1e2, 0.05 * slot)
        out, _ = await bench.run(probes[slot], slot)
        probes[slot].out = out
    for slot in (2, 0, 3, 1):
        xmat = await bench.read_x(slot, probes[slot].size)
        check_probe(dut._log, probes[slot], probes[slot].out, xmat, f"slot {slot} kept")

    # read slot 0 continuously while a new probe runs in slot 1
    new = random_probe(rng, size, 1e3, 0.01)
    reads = []
    repeats = 1 + 1000 // (probes[0].size * probes[0].size)
    for _ in range(repeats):
        for row in range(probes[0].size):
            for col in range(probes[0].size):
                reads.append((0, row, col))
    bench.x_results = []
    bench.x_queue.extend(reads)
    out, cycles = await bench.run(new, 1)
    assert len(bench.x_results) > 0 and bench.x_queue, "X reads did not overlap the probe"
    while len(bench.x_results) < len(reads):
        await FallingEdge(dut.clk)
    _, xref0, _ = probes[0].reference()
    xmat0 = np.zeros_like(xref0)
    for (slot, row, col), word in bench.x_results:
        value = from_cwide(word)
        if xmat0[row, col] != 0:
            assert value == xmat0[row, col], "slot 0 changed while slot 1 ran"
        xmat0[row, col] = value
    check_probe(dut._log, probes[0], probes[0].out, xmat0, "slot 0 read during a probe")
    xmat1 = await bench.read_x(1, size)
    check_probe(dut._log, new, out, xmat1, f"slot 1 probe under X reads ({cycles} cycles)")


def first_failing_row(probe):
    """First row whose pivot falls to 2^-14 of its starting diagonal, in float64."""
    amat = probe.gram + probe.mu_value * np.eye(probe.size)
    work = amat.copy()
    for k in range(probe.size):
        pivot = work[k, k].real
        if pivot <= PIVOT_REL * amat[k, k].real:
            return k, pivot / amat[k, k].real
        work[k + 1 :, k + 1 :] -= np.outer(work[k + 1 :, k], work[k, k + 1 :]) / pivot
    return None, None


@cocotb.test()
async def test_pivot_fail(dut):
    """Identical rows of G make B singular; the pivot test names the row and min_diag follows."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(31)
    cases = [(2, 0, 1), (5, 1, 3), (bench.lmax, 2, bench.lmax - 2), (bench.lmax, 0, bench.lmax - 1)]
    for size, copy_from, copy_to in cases:
        width = size + 3
        gmat = rng.standard_normal((size, width)) + 1j * rng.standard_normal((size, width))
        gmat *= 10.0 ** rng.uniform(-1, 1, size)[:, None]
        gmat[copy_to] = gmat[copy_from]
        gram = hermitian_from_upper(gmat @ gmat.conj().T)
        streams = random_streams(rng, size)
        probe = Probe(gram, random_d(rng, streams), streams, 0.0)
        row, _ = first_failing_row(probe)
        assert row == copy_to, "reference does not fail where the copy is"
        out, cycles = await bench.run(probe, size % 4)
        assert out["pivot_fail"] == 1, f"L={size}: copied row {copy_to} passed the pivot test"
        assert out["infeasible"] == 1
        want = float(np.min(np.real(np.diag(gram))[: copy_to + 1]))
        assert from_wide(out["min_diag"]) == want, f"L={size}: min_diag {from_wide(out['min_diag'])} not {want}"
        dut._log.info("L=%d copy %d->%d: pivot fail, min_diag %.4e (%d cycles)", size, copy_from, copy_to, want, cycles)

        # a multiplier well above the failing pivot clears the test and the solve is checked again
        probe_mu = Probe(gram, probe.dmat, streams, 1e-2 * float(np.trace(gram).real) / size)
        out, _ = await bench.run(probe_mu, (size + 1) % 4)
        xmat = await bench.read_x((size + 1) % 4, size)
        check_probe(dut._log, probe_mu, out, xmat, f"L={size} with mu")


@cocotb.test()
async def test_saturation(dut):
    """A tiny B against a large D puts ||Y||^2 above the wide range and saturates X, and a
    saturated B entry saturates the solve."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(41)
    size = min(4, bench.lmax)
    streams = [1] * size
    gram = hermitian_from_upper(np.eye(size) * 1e-30)
    dmat = random_d(rng, streams, scale=1e10)
    probe = Probe(gram, dmat, streams, 0.0)
    out, _ = await bench.run(probe, 2)
    ymat, _, _ = probe.reference()
    ynorm_ref = float(np.linalg.norm(ymat) ** 2)
    assert ynorm_ref > 2.0**128
    assert out["infeasible"] == 1 and out["pivot_fail"] == 0
    ynorm = from_xwide(out["ynorm"])
    assert abs(ynorm - ynorm_ref) <= 2 * tolerance(size, 1.0) * ynorm_ref, f"||Y||^2 {ynorm:.6e} against {ynorm_ref:.6e}"
    assert is_xsat(out["xnorm"]), "X saturated but ||X||^2 did not"

    gram = random_probe(rng, size, 10.0, 0.0).gram
    gram[1, 2] = complex(3.5e38, 0.0)
    gram[2, 1] = np.conj(gram[1, 2])
    out, _ = await bench.run(Probe(gram, random_d(rng, streams), streams, 0.0), 3)
    assert out["infeasible"] == 1, "saturated B entry not flagged"


def check_x_sum(log, out, xmat, label):
    """||X||_F^2 against the exact sum of squares of the X that the probe wrote. Every term is
    positive, so each rounding adds at most one unit roundoff of the sum along its chain: the
    square, three tree levels, the beats of one partial sum and the two levels that fold them."""
    exact = sum(Fraction(z.real) ** 2 + Fraction(z.imag) ** 2 for z in xmat.flat)
    size = xmat.shape[0]
    chain = 6 + size * ((size + 3) // 4)
    got = ust_fp.xvalue(out["xnorm"])
    err = abs(got - exact) / exact
    log.info("%s: ||X||^2 %.6e, relative error %.2e to the sum of the X read back", label, float(got), float(err))
    assert err <= chain * Fraction(UNIT), f"{label}: ||X||^2 {float(got):.6e} against {float(exact):.6e}"


def scaled_probe(rng, size, cond, b_scale, d_scale, mu_rel=0.0):
    q = random_unitary(rng, size)
    eig = np.logspace(0, -np.log10(cond), size) * b_scale
    gram = hermitian_from_upper((q * eig) @ q.conj().T)
    streams = random_streams(rng, size)
    dmat = random_d(rng, streams, d_scale)
    return Probe(gram, dmat, streams, mu_rel * float(np.trace(gram).real) / size)


@cocotb.test()
async def test_norm_range(dut):
    """Norms and tr(B) outside the wide range: X near 2^-80, ||Y||^2, ||X||^2 and ||D||^2 above
    2^128, and tr(B) above 2^128. A norm above the largest wide value makes the probe infeasible."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(43)
    size = bench.lmax
    cases = [
        ("X near 2^-80", scaled_probe(rng, size, 10.0, 2.0**80, 1.0), 0),
        ("X near 2^-80, mu > 0", scaled_probe(rng, size, 10.0, 2.0**80, 1.0, 0.05), 0),
        ("Y and X near 2^70", scaled_probe(rng, size, 10.0, 1.0, 2.0**70), 1),
        ("Y and X near 2^70, mu > 0", scaled_probe(rng, size, 10.0, 1.0, 2.0**70, 0.1), 1),
        ("Y and X near 2^52", scaled_probe(rng, size, 10.0, 1.0, 2.0**52), 0),
        ("diagonal of B near 2^127", scaled_probe(rng, size, 2.0, 2.0**127, 2.0**63), 0),
    ]
    for n, (label, probe, infeasible) in enumerate(cases):
        ymat, xref, _ = probe.reference()
        ynorm_ref = float(np.linalg.norm(ymat) ** 2)
        xnorm_ref = float(np.linalg.norm(xref) ** 2)
        trace_ref = float(np.trace(probe.gram).real)
        dnorm_ref = float(np.sum(np.abs(probe.dmat) ** 2))
        log_range = [np.log2(v) for v in (ynorm_ref, xnorm_ref, dnorm_ref, trace_ref)]
        dut._log.info("%s: log2 of ||Y||^2, ||X||^2, ||D||^2, tr(B): %.1f %.1f %.1f %.1f", label, *log_range)
        if n < 2:
            assert xnorm_ref < 2.0**-140 and np.max(np.abs(xref)) < 2.0**-70
        elif infeasible:
            assert min(ynorm_ref, xnorm_ref, dnorm_ref) > 2.0**136 and np.max(np.abs(xref)) < 2.0**100
        elif n == 4:
            assert 2.0**96 < min(ynorm_ref, xnorm_ref) and max(ynorm_ref, xnorm_ref, dnorm_ref) < 2.0**126
        else:
            assert trace_ref > 2.0**128
        slot = n % 4
        out, _ = await bench.run(probe, slot)
        xmat = await bench.read_x(slot, size)
        check_probe(dut._log, probe, out, xmat, label, infeasible)
        check_x_sum(dut._log, out, xmat, label)


@cocotb.test()
async def test_cycles(dut):
    """Cycles of one probe from start to done at L = 16 and L = 8."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(53)
    for size in sorted({min(16, bench.lmax), 8}, reverse=True):
        probe = random_probe(rng, size, 1e2, 0.0)
        out, cycles = await bench.run(probe, 0)
        xmat = await bench.read_x(0, size)
        check_probe(dut._log, probe, out, xmat, f"cycle run L={size}")
        dut._log.info("one probe at L=%d takes %d cycles from start to done", size, cycles)


@cocotb.test()
async def test_reset_mid_probe(dut):
    """A reset in the middle of a probe drops it, and the next probe runs clean."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(61)
    size = bench.lmax
    for cut in (5, 40, 200):
        probe = random_probe(rng, size, 1e2, 0.0)
        bench.probe = probe
        bench.set_context(probe)
        bench.x_slot = 0
        dut.pwr_x_slot.value = 0
        dut.pwr_chol_slot.value = 2
        dut.pwr_chol_mu.value = probe.mu
        dut.pwr_chol_start.value = 1
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        for _ in range(cut):
            await FallingEdge(dut.clk)
        assert not int(dut.chol_done.value)
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert not int(dut.chol_done.value)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.chol_ready.value), "not ready in the first cycle after reset"
        again = random_probe(rng, size, 1e3, 0.02)
        out, _ = await bench.run(again, 2)
        xmat = await bench.read_x(2, size)
        check_probe(dut._log, again, out, xmat, f"after reset at cycle {cut}")


def check_absent(log, probe, out, xmat, label, tol=None):
    """Results of a probe with absent layers against the reference model's solve."""
    absent = um.absent_layers(probe.gram)
    rows = np.flatnonzero(~absent)
    ref = um.probe(probe.gram, probe.dmat, probe.mu_value, 1e300)
    assert ref.feasible, f"{label}: the model finds the probe infeasible"
    assert out["pivot_fail"] == 0 and out["infeasible"] == 0, f"{label}: flagged infeasible"
    assert not np.any(xmat[absent, :]), f"{label}: X row of an absent layer is not zero"
    eig = np.linalg.eigvalsh(probe.gram[np.ix_(rows, rows)] + probe.mu_value * np.eye(len(rows)))
    if tol is None:
        tol = tolerance(len(rows), eig[-1] / eig[0])
    err_x = np.linalg.norm(xmat - ref.x) / np.linalg.norm(ref.x)
    assert err_x <= tol, f"{label}: X error {err_x:.3e} above {tol:.3e}"
    for name, want in (("ynorm", ref.y2), ("xnorm", ref.x2)):
        got = from_xwide(out[name])
        assert abs(got - want) <= 2 * tol * want, f"{label}: {name} {got:.6e} against {want:.6e}"
    diag = np.real(np.diag(probe.gram))
    sum_tol = (2 * probe.size + 4) * UNIT
    dnorm_ref = float(np.sum(np.abs(probe.dmat[rows, :]) ** 2))
    assert abs(from_xwide(out["dnorm"]) - dnorm_ref) <= sum_tol * dnorm_ref, f"{label}: ||D||^2"
    assert abs(from_xwide(out["trace"]) - np.sum(diag)) <= sum_tol * np.sum(diag), f"{label}: trace"
    assert from_wide(out["min_diag"]) == float(np.min(diag[rows])), f"{label}: min_diag"
    assert from_wide(out["max_diag"]) == float(np.max(diag)), f"{label}: max_diag"
    log.info("%s: layers %s absent, X err %.2e (tol %.2e)", label, [int(j) for j in np.flatnonzero(absent)], err_x, tol)


def absent_gram(rng, size, zero_rows, tiny_rows):
    """Gram matrix of a G with zero rows and rows whose diagonal flushes but whose products do not."""
    width = size + 2
    gmat = rng.standard_normal((size, width)) + 1j * rng.standard_normal((size, width))
    gmat *= 10.0 ** rng.uniform(-1, 1, size)[:, None]
    for row in zero_rows:
        gmat[row] = 0
    for row in tiny_rows:
        gmat[row] *= 2.0**-72
    gram = hermitian_from_upper(gmat @ gmat.conj().T)
    for row in tiny_rows:
        assert gram[row, row] == 0 and np.any(gram[row, np.arange(size) != row]), "diagonal did not flush"
    return gram


@cocotb.test()
async def test_absent_layers(dut):
    """Layers whose diagonal of B is zero solve as identity rows, at mu = 0 and above."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(71)
    lmax = bench.lmax
    cases = [(min(6, lmax), [2], []), (lmax, [], [0, lmax - 1]), (lmax, [1], [lmax // 2]), (3, [], [1])]
    for n, (size, zero_rows, tiny_rows) in enumerate(cases):
        gram = absent_gram(rng, size, zero_rows, tiny_rows)
        streams = random_streams(rng, size)
        dmat = random_d(rng, streams)
        trace = float(np.trace(gram).real) / size
        for mu in (0.0, 1e-2 * trace):
            probe = Probe(gram, dmat, streams, mu)
            slot = (n + int(mu > 0)) % 4
            out, cycles = await bench.run(probe, slot)
            xmat = await bench.read_x(slot, size)
            check_absent(dut._log, probe, out, xmat, f"L={size} mu={mu:.2e} slot {slot} ({cycles} cycles)")

    # every layer absent: Y and X are zero and the probe is feasible
    size = min(4, lmax)
    streams = [1] * size
    probe = Probe(np.zeros((size, size), dtype=complex), random_d(rng, streams), streams, 0.0)
    out, _ = await bench.run(probe, 1)
    xmat = await bench.read_x(1, size)
    assert out["infeasible"] == 0 and out["pivot_fail"] == 0
    assert out["ynorm"] == 0 and out["xnorm"] == 0 and out["dnorm"] == 0 and out["trace"] == 0
    assert not np.any(xmat), "X of an all-absent probe is not zero"


@cocotb.test()
async def test_absent_beside_failing_pivot(dut):
    """A failing pivot after an absent layer: min_diag passes over the absent diagonal."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(73)
    size = bench.lmax
    width = size + 3
    gmat = rng.standard_normal((size, width)) + 1j * rng.standard_normal((size, width))
    gmat[0] *= 1e-3
    gmat[1] = 0
    gmat[size - 2] = gmat[2]
    gram = hermitian_from_upper(gmat @ gmat.conj().T)
    streams = random_streams(rng, size)
    probe = Probe(gram, random_d(rng, streams), streams, 0.0)
    ref = um.probe(gram, probe.dmat, 0.0, 1e300)
    assert not ref.feasible and ref.fail_row == size - 2, "reference does not fail where the copy is"
    out, _ = await bench.run(probe, 2)
    assert out["pivot_fail"] == 1 and out["infeasible"] == 1
    diag = np.real(np.diag(gram))
    want = float(np.min(np.delete(diag[: size - 1], 1)))
    assert from_wide(out["min_diag"]) == want, f"min_diag {from_wide(out['min_diag'])} not {want}"


def saturating_probe(rng, size, huge):
    """An absent layer l whose column holds a huge entry above a tiny diagonal. B is not a Gram
    matrix here, so u_0l = B_0l / sqrt(B_00) saturates; it only ever multiplies z_l = 0, so X
    stays finite and every pivot passes."""
    layer = size - 1
    gram = np.diag(10.0 ** rng.uniform(-1, 1, size)).astype(complex)
    gram[0, 0] = 1e-10
    gram[layer, layer] = 0.0
    gram[0, layer] = huge
    gram[layer, 0] = np.conj(huge)
    gram = hermitian_from_upper(gram)
    streams = [1] * size
    return Probe(gram, random_d(rng, streams), streams, 0.0)


def assert_flagged(out, label):
    assert out["infeasible"] == 1, f"{label}: a saturated factor entry left the probe feasible"
    assert out["pivot_fail"] == 0, f"{label}: a pivot failed, so the flag was not tested alone"
    assert not is_xsat(out["ynorm"]) and not is_xsat(out["xnorm"]), f"{label}: a norm saturated"


@cocotb.test()
async def test_saturated_factor(dut):
    """A saturated entry of U multiplying a zero entry of z makes the probe infeasible, in every
    slot, alone and interleaved, while the probes beside it stay clean."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(97)
    size = min(4, bench.lmax)

    # control: the same shape below saturation solves as the model has it; A is diagonal once
    # the absent layer is removed, so the bound of a diagonal solve applies
    clean = saturating_probe(rng, size, 1e30)
    out, _ = await bench.run(clean, 0)
    xmat = await bench.read_x(0, size)
    check_absent(dut._log, clean, out, xmat, "column entry below saturation", tol=8 * UNIT)

    for slot in range(4):
        probe = saturating_probe(rng, size, complex(2e34, -1e34))
        out, _ = await bench.run(probe, slot)
        xmat = await bench.read_x(slot, size)
        assert np.all(np.isfinite(xmat)), "X saturated, so the case does not isolate the flag"
        assert_flagged(out, f"lone probe slot {slot}")

    # rounds of three interleaved probes, each slot in turn, then a clean round in the same
    # slots, which a flag left from the round before would fail
    for incumbent in range(4):
        slots = [slot for slot in range(4) if slot != incumbent]
        bad = saturating_probe(rng, size, 3e34)
        probes = [Probe(bad.gram, bad.dmat, bad.streams, mu) for mu in (0.0, 1e-12, 1e-11)]
        bench.x_slot = incumbent
        dut.pwr_x_slot.value = incumbent
        results, _ = await run_round(bench, probes, slots)
        for slot in slots:
            assert_flagged(results[slot][0], f"round probe slot {slot}")
        base = random_probe(rng, size, 1e2, 0.0)
        probes = [Probe(base.gram, base.dmat, base.streams, mu) for mu in (0.0, 0.01, 0.1)]
        results, _ = await run_round(bench, probes, slots)
        for probe, slot in zip(probes, slots):
            xmat = await bench.read_x(slot, size)
            check_probe(dut._log, probe, results[slot][0], xmat, f"clean round after it, slot {slot}")


@cocotb.test()
async def test_back_to_back(dut):
    """Each start lands in the cycle of the previous done, with L changing between probes."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(83)
    sizes = [bench.lmax, 1, 3, bench.lmax - 1, 2, 5 % bench.lmax + 1]
    probes = [random_probe(rng, size, 1e2, 0.1 * (n % 2)) for n, size in enumerate(sizes)]
    slots = [n % 4 for n in range(len(probes))]
    results = []
    bench.x_slot = 3
    dut.pwr_x_slot.value = 3
    for n, probe in enumerate(probes):
        bench.probe = probe
        bench.set_context(probe)
        # the last slot is the incumbent here, so no probe may use it
        dut.pwr_chol_slot.value = slots[n] if slots[n] != 3 else 1
        dut.pwr_chol_mu.value = probe.mu
        dut.pwr_chol_start.value = 1
        assert int(dut.chol_ready.value), "not ready in the cycle of done"
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        start = bench.cycle
        while not int(dut.chol_done.value):
            await FallingEdge(dut.clk)
            assert bench.cycle - start < WATCHDOG_CYCLES
        names = ["ynorm", "xnorm", "min_diag", "trace", "max_diag", "dnorm"]
        out = {name: int(getattr(dut, "chol_" + name).value) for name in names}
        out["infeasible"] = int(dut.chol_infeasible.value)
        out["pivot_fail"] = int(dut.chol_pivot_fail.value)
        results.append(out)
    await FallingEdge(dut.clk)
    dut.pwr_x_slot.value = 0
    bench.x_slot = 0
    # X of the last probe of each slot
    last = {}
    for n in range(len(probes)):
        last[slots[n] if slots[n] != 3 else 1] = n
    for slot, n in sorted(last.items()):
        xmat = await bench.read_x(slot, probes[n].size)
        check_probe(dut._log, probes[n], results[n], xmat, f"back to back probe {n} slot {slot}")


ROUND_BUDGET = 530
PROBE0_BUDGET = 450


async def run_round(bench, probes, slots, gaps=None):
    """Start the probes as chol_ready allows, each after its gap, and collect their done pulses.

    The probes of a round share B and D."""
    dut = bench.dut
    bench.probe = probes[0]
    bench.set_context(probes[0])
    results = {}
    start = bench.cycle
    waiting = list(zip(probes, slots))
    gaps = list(gaps) if gaps else [0] * len(probes)
    idle = 0
    while len(results) < len(probes):
        assert bench.cycle - start < WATCHDOG_CYCLES, "round never finished"
        if waiting and int(dut.chol_ready.value) and idle >= gaps[len(probes) - len(waiting)]:
            idle = 0
            probe, slot = waiting.pop(0)
            dut.pwr_chol_slot.value = slot
            dut.pwr_chol_mu.value = probe.mu
            dut.pwr_chol_start.value = 1
        else:
            idle += 1
            dut.pwr_chol_start.value = 0
        await FallingEdge(dut.clk)
        if int(dut.chol_done.value):
            slot = int(dut.chol_done_slot.value)
            assert slot in slots and slot not in results, f"done names slot {slot} twice or unknown"
            names = ["ynorm", "xnorm", "min_diag", "trace", "max_diag", "dnorm"]
            out = {name: int(getattr(dut, "chol_" + name).value) for name in names}
            out["infeasible"] = int(dut.chol_infeasible.value)
            out["pivot_fail"] = int(dut.chol_pivot_fail.value)
            results[slot] = (out, bench.cycle - start)
    dut.pwr_chol_start.value = 0
    return results, bench.cycle - start


@cocotb.test()
async def test_round_cycles(dut):
    """Three probes of a round at L_max run interleaved beside X reads of the incumbent."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(59)
    size = bench.lmax
    base = random_probe(rng, size, 1e2, 0.0)
    bench.x_slot = 0
    dut.pwr_x_slot.value = 0
    out, lone = await bench.run(base, 3)
    incumbent = await bench.read_x(3, size)
    check_probe(dut._log, base, out, incumbent, f"lone mu = 0 probe L={size}")

    trace = float(np.trace(base.gram).real) / size
    probes = [Probe(base.gram, base.dmat, base.streams, rel * trace) for rel in (1e-3, 1e-2, 1e-1)]
    slots = [0, 1, 2]
    bench.x_results = []
    repeats = 1 + 1000 // (size * size)
    reads = [(3, row, col) for _ in range(repeats) for row in range(size) for col in range(size)]
    bench.x_queue.extend(reads)
    results, round_cycles = await run_round(bench, probes, slots)
    assert bench.x_queue, "incumbent reads ended before the round"
    while len(bench.x_results) < len(reads):
        await FallingEdge(dut.clk)
    for (slot, row, col), word in bench.x_results:
        assert from_cwide(word) == incumbent[row, col], "incumbent X changed during the round"
    for probe, slot in zip(probes, slots):
        xmat = await bench.read_x(slot, size)
        out, cycles = results[slot]
        check_probe(dut._log, probe, out, xmat, f"round probe slot {slot} done at {cycles}")

    dut._log.info(
        "L=%d: lone mu = 0 probe %d cycles (plan %d with bounds), round of three %d cycles (plan %d)",
        size, lone, PROBE0_BUDGET, round_cycles, ROUND_BUDGET,
    )
    if size == 16:
        # the plan's figures are for L = 16; a miss is printed, never asserted
        if round_cycles > ROUND_BUDGET:
            dut._log.warning("round of three misses the plan: %d > %d cycles", round_cycles, ROUND_BUDGET)
        if lone > PROBE0_BUDGET:
            dut._log.warning("lone mu = 0 probe misses the plan: %d > %d cycles", lone, PROBE0_BUDGET)


@cocotb.test()
async def test_reset_mid_round(dut):
    """A reset with three probes in flight drops them all, and the next round runs clean."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(67)
    size = bench.lmax
    base = random_probe(rng, size, 1e3, 0.0)
    trace = float(np.trace(base.gram).real) / size
    probes = [Probe(base.gram, base.dmat, base.streams, rel * trace) for rel in (2e-3, 2e-2, 2e-1)]
    bench.x_slot = 3
    dut.pwr_x_slot.value = 3
    bench.probe = base
    bench.set_context(base)
    for probe, slot in zip(probes, (0, 1, 2)):
        while not int(dut.chol_ready.value):
            await FallingEdge(dut.clk)
        dut.pwr_chol_slot.value = slot
        dut.pwr_chol_mu.value = probe.mu
        dut.pwr_chol_start.value = 1
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
    assert not int(dut.chol_ready.value), "ready with three probes in flight"
    for _ in range(150):
        await FallingEdge(dut.clk)
        assert not int(dut.chol_done.value)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert not int(dut.chol_done.value)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.chol_ready.value), "not ready in the first cycle after reset"
    results, _ = await run_round(bench, probes, [2, 0, 1])
    for probe, slot in zip(probes, (2, 0, 1)):
        xmat = await bench.read_x(slot, size)
        check_probe(dut._log, probe, results[slot][0], xmat, f"round after reset, slot {slot}")


@cocotb.test()
async def test_round_sweep(dut):
    """Rounds over several L with random start gaps, slots and incumbents."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(73)
    sizes = [bench.lmax, bench.lmax - 3, 5, 2, 1, bench.lmax]
    for n, size in enumerate(sizes):
        base = random_probe(rng, size, [1e1, 1e3, 1e2][n % 3], 0.0, 10.0 ** rng.uniform(-2, 2))
        trace = float(np.trace(base.gram).real) / size
        probes = [Probe(base.gram, base.dmat, base.streams, rel * trace) for rel in rng.uniform(1e-4, 1.0, 3)]
        incumbent = int(rng.integers(4))
        slots = [slot for slot in range(4) if slot != incumbent]
        rng.shuffle(slots)
        gaps = [int(gap) for gap in rng.integers(0, 60, 3)]
        bench.x_slot = incumbent
        dut.pwr_x_slot.value = incumbent
        results, cycles = await run_round(bench, probes, slots, gaps)
        for probe, slot in zip(probes, slots):
            xmat = await bench.read_x(slot, size)
            check_probe(dut._log, probe, results[slot][0], xmat, f"round {n} L={size} slot {slot} gaps {gaps}")
        dut._log.info("round %d at L=%d took %d cycles", n, size, cycles)


@cocotb.test()
async def test_round_pivot_fail(dut):
    """A singular B in a round: the probes below the failing pivot report it, the one above solves."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(79)
    size = bench.lmax
    copy_from, copy_to = 1, size - 2
    gmat = rng.standard_normal((size, size + 3)) + 1j * rng.standard_normal((size, size + 3))
    gmat[copy_to] = gmat[copy_from]
    gram = hermitian_from_upper(gmat @ gmat.conj().T)
    streams = random_streams(rng, size)
    dmat = random_d(rng, streams)
    trace = float(np.trace(gram).real) / size
    probes = [Probe(gram, dmat, streams, mu) for mu in (0.0, 1e-2 * trace, 0.0)]
    row, _ = first_failing_row(probes[0])
    assert row == copy_to, "reference does not fail where the copy is"
    bench.x_slot = 0
    dut.pwr_x_slot.value = 0
    results, _ = await run_round(bench, probes, [3, 1, 2])
    want = float(np.min(np.real(np.diag(gram))[: copy_to + 1]))
    for slot in (3, 2):
        out = results[slot][0]
        assert out["pivot_fail"] == 1 and out["infeasible"] == 1, f"slot {slot}: singular probe passed"
        assert from_wide(out["min_diag"]) == want, f"slot {slot}: min_diag {from_wide(out['min_diag'])} not {want}"
    xmat = await bench.read_x(1, size)
    check_probe(dut._log, probes[1], results[1][0], xmat, "round probe above the failing pivot")
