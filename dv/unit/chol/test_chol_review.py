import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from test_chol import (
    CLOCK_NS,
    PIVOT_REL,
    WATCHDOG_CYCLES,
    Bench,
    Probe,
    check_probe,
    first_failing_row,
    from_wide,
    from_xwide,
    hermitian_from_upper,
    is_xsat,
    quantize,
    random_d,
    random_unitary,
    tolerance,
)

ROUND_TARGET = 530
RESULT_NAMES = ["ynorm", "xnorm", "min_diag", "trace", "max_diag", "dnorm"]


def read_results(dut):
    out = {name: int(getattr(dut, "chol_" + name).value) for name in RESULT_NAMES}
    out["infeasible"] = int(dut.chol_infeasible.value)
    out["pivot_fail"] = int(dut.chol_pivot_fail.value)
    return out


def two_stream_users(size):
    return [2] * (size // 2) + [1] * (size % 2)


def dense_probe(rng, size, cond, mu_rel, streams=None, scale=1.0, d_scale=1.0):
    q = random_unitary(rng, size)
    eig = np.logspace(0, -np.log10(cond), size) * scale
    gram = hermitian_from_upper((q * eig) @ q.conj().T)
    streams = streams if streams is not None else two_stream_users(size)
    dmat = random_d(rng, streams, d_scale)
    mu = mu_rel * float(np.trace(gram).real) / size
    return Probe(gram, dmat, streams, mu)


def scaled_pair(scale, corr, d_scale, mu=0.0, streams=(1, 1)):
    gram = hermitian_from_upper(scale * np.array([[1.0, corr], [corr, 1.0]], dtype=complex))
    dmat = np.vectorize(quantize)(d_scale * np.eye(2, dtype=complex))
    return Probe(gram, dmat, list(streams), mu)


def x_error(probe, xmat):
    _, xref, cond = probe.reference()
    return np.linalg.norm(xmat - xref) / np.linalg.norm(xref), tolerance(probe.size, cond)


class ReviewBench(Bench):
    async def start_with_probe(self, probe, slot):
        """Leave reset with a probe start in the first cycle after it."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.pwr_chol_start.value = 0
        dut.pwr_chol_slot.value = 0
        dut.pwr_chol_mu.value = 0
        dut.pwr_x_slot.value = 3
        dut.mac_x_req.value = 0
        dut.mac_x_row.value = 0
        dut.mac_x_col.value = 0
        dut.mem_chol_mem_rdata.value = 0
        dut.user_d_data.value = 0
        self.x_slot = 3
        self.probe = probe
        self.set_context(probe)
        for _ in range(3):
            await FallingEdge(dut.clk)
        cocotb.start_soon(self.ports())
        await self.release_with_start(probe, slot)

    async def release_with_start(self, probe, slot):
        dut = self.dut
        self.probe = probe
        self.set_context(probe)
        dut.pwr_chol_slot.value = slot
        dut.pwr_chol_mu.value = probe.mu
        dut.pwr_chol_start.value = 1
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0

    async def wait_done(self, slot):
        dut = self.dut
        start = self.cycle
        while not int(dut.chol_done.value):
            await FallingEdge(dut.clk)
            assert self.cycle - start < WATCHDOG_CYCLES, "probe never finished"
        assert int(dut.chol_done_slot.value) == slot
        return read_results(dut)

    async def round(self, probes, slots, offsets):
        """Start each probe at its offset from the first start, or later when not ready."""
        dut = self.dut
        self.probe = probes[0]
        self.set_context(probes[0])
        while not int(dut.chol_ready.value):
            await FallingEdge(dut.clk)
        step = 0
        results = {}
        started = []
        done_cycles = []
        gram_reads = 0
        pending = list(zip(offsets, probes, slots))
        while len(results) < len(probes):
            assert step < WATCHDOG_CYCLES, "round never finished"
            dut.pwr_chol_start.value = 0
            if pending and step >= pending[0][0] and int(dut.chol_ready.value):
                _, probe, slot = pending.pop(0)
                started.append(step)
                dut.pwr_chol_slot.value = slot
                dut.pwr_chol_mu.value = probe.mu
                dut.pwr_chol_start.value = 1
            await FallingEdge(dut.clk)
            step += 1
            gram_reads += int(dut.chol_mem_req.value)
            if int(dut.chol_done.value):
                slot = int(dut.chol_done_slot.value)
                assert slot in slots and slot not in results, f"done names slot {slot} twice or unknown"
                results[slot] = read_results(dut)
                done_cycles.append(step)
        dut.pwr_chol_start.value = 0
        return results, started, done_cycles, gram_reads


async def check_x(bench, probe, out, slot, label):
    xmat = await bench.read_x(slot, probe.size)
    check_probe(bench.dut._log, probe, out, xmat, label)


# The first test meets slot RAMs that hold the simulator's random start state.
@cocotb.test()
async def test_x_rows_first_probe_after_reset(dut):
    """A probe started in the first cycle after reset, and the first probe of each slot."""
    bench = ReviewBench(dut)
    rng = np.random.default_rng(101)
    example = scaled_pair(1.0, 0.5, 1.0)
    example.gram = hermitian_from_upper(np.array([[2.0, 1.0], [1.0, 2.0]], dtype=complex))
    await bench.start_with_probe(example, 0)
    out = await bench.wait_done(0)
    xmat = await bench.read_x(0, 2)
    want = np.array([[2.0, -1.0], [-1.0, 2.0]]) / 3.0
    dut._log.info("L=2 example after reset: x_0 = %s, want %s", xmat[0], want[0])
    check_probe(dut._log, example, out, xmat, "L=2 example, start in the first cycle after reset")

    for slot, size in ((1, bench.lmax), (2, 3), (3, bench.lmax - 1)):
        probe = dense_probe(rng, size, 1e2, 0.0)
        bench.x_slot = 0
        dut.pwr_x_slot.value = 0
        out, _ = await bench.run(probe, slot)
        await check_x(bench, probe, out, slot, f"first probe of slot {slot}, L={size}")


@cocotb.test()
async def test_x_rows_stale_slot(dut):
    """Two probes in one slot with different A, the second smaller or of another shape."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(103)
    example = scaled_pair(1.0, 0.5, 1.0, streams=(2,))
    example.gram = hermitian_from_upper(np.array([[2.0, 1.0], [1.0, 2.0]], dtype=complex))
    pairs = [
        (dense_probe(rng, bench.lmax, 1e3, 0.0, scale=1e4), example),
        (dense_probe(rng, bench.lmax, 1e1, 0.0), dense_probe(rng, bench.lmax, 1e2, 0.05)),
        (dense_probe(rng, bench.lmax, 1e2, 0.0, scale=1e-3), dense_probe(rng, bench.lmax - 2, 1e2, 0.0)),
        (dense_probe(rng, 5, 1e2, 0.0), dense_probe(rng, 4, 1e3, 0.0, scale=1e3)),
    ]
    for n, (first, second) in enumerate(pairs):
        slot = n % 3
        out, _ = await bench.run(first, slot)
        await check_x(bench, first, out, slot, f"pair {n} first, L={first.size}")
        out, _ = await bench.run(second, slot)
        await check_x(bench, second, out, slot, f"pair {n} second in the same slot, L={second.size}")


async def solve_cases(bench, cases, slot):
    """Run each case to the end and list the ones that miss, so one report shows them all."""
    misses = []
    for label, probe in cases:
        out, _ = await bench.run(probe, slot)
        xmat = await bench.read_x(slot, probe.size)
        try:
            check_probe(bench.dut._log, probe, out, xmat, label)
        except AssertionError as err:
            bench.dut._log.error("%s", err)
            misses.append(label)
    return misses


@cocotb.test()
async def test_range_tiny_identical(dut):
    """Identical channels at 2^-70 must fail the pivot test at mu = 0."""
    bench = ReviewBench(dut)
    await bench.start()
    misses = []
    for scale in (1.0, 2.0**-70):
        probe = scaled_pair(scale, 1.0, 2.0**-40 if scale < 1 else 1.0)
        row, _ = first_failing_row(probe)
        assert row == 1, "reference does not fail on row 1"
        out, _ = await bench.run(probe, 0)
        dut._log.info(
            "B = %.3e [[1,1],[1,1]]: pivot_fail %d infeasible %d min_diag %.3e",
            scale, out["pivot_fail"], out["infeasible"], from_wide(out["min_diag"]),
        )
        if not (out["pivot_fail"] == 1 and out["infeasible"] == 1 and from_wide(out["min_diag"]) == scale):
            misses.append(f"{scale:.3e}")
    assert not misses, f"singular B read feasible at scales {misses}"


@cocotb.test()
async def test_range_tiny_correlated(dut):
    """Channels of correlation 1 - 2^-8 at 2^-70 solve as at unit scale."""
    bench = ReviewBench(dut)
    await bench.start()
    corr = 1.0 - 2.0**-8
    cases = [
        (f"B = {scale:.3e} [[1,c],[c,1]], c = 1 - 2^-8", scaled_pair(scale, corr, d_scale))
        for scale, d_scale in ((1.0, 1.0), (2.0**-70, 2.0**-40))
    ]
    misses = await solve_cases(bench, cases, 1)
    assert not misses, f"missed: {misses}"


@cocotb.test()
async def test_range_large_b(dut):
    """B = 2^70 [[1,.5],[.5,1]] is feasible and solves at zero and positive mu."""
    bench = ReviewBench(dut)
    await bench.start()
    cases = [
        (f"B = 2^70 [[1,.5],[.5,1]], mu = {mu:.3e}", scaled_pair(2.0**70, 0.5, 2.0**40, mu))
        for mu in (0.0, 2.0**60, 2.0**69)
    ]
    misses = await solve_cases(bench, cases, 2)
    assert not misses, f"missed: {misses}"


@cocotb.test()
async def test_range_top_diagonal(dut):
    """B = 2^126 [[1,.5],[.5,1]] with mu = 2^125, where 1/d_0 is below 2^-126."""
    bench = ReviewBench(dut)
    await bench.start()
    probe = scaled_pair(2.0**126, 0.5, 2.0**63, 2.0**125)
    out, _ = await bench.run(probe, 0)
    xmat = await bench.read_x(0, 2)
    ymat, xref, cond = probe.reference()
    err, tol = x_error(probe, xmat)
    ynorm_ref = float(np.linalg.norm(ymat) ** 2)
    xnorm_ref = float(np.linalg.norm(xref) ** 2)
    ynorm = from_xwide(out["ynorm"])
    xnorm = from_xwide(out["xnorm"])
    dut._log.info(
        "B = 2^126 [[1,.5],[.5,1]], mu = 2^125: X err %.3e (tol %.3e), ||Y||^2 %.6e against %.6e, "
        "||X||^2 %.3e against %.3e, infeasible %d",
        err, tol, ynorm, ynorm_ref, xnorm, xnorm_ref, out["infeasible"],
    )
    # every square in ||X||^2 is below 2^-126, which the extended format holds
    assert np.max(np.abs(xref)) ** 2 < 2.0**-126
    assert out["pivot_fail"] == 0 and out["infeasible"] == 0, "feasible probe flagged"
    assert err <= tol, f"X error {err:.3e} above {tol:.3e}"
    assert abs(ynorm - ynorm_ref) <= 2 * tol * ynorm_ref, "||Y||^2 off"
    assert abs(xnorm - xnorm_ref) <= 2 * tol * xnorm_ref, "||X||^2 off"


@cocotb.test()
async def test_infeasible_rule(dut):
    """A product of B entries overflows the wide format while pivots pass and norms stay finite."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(107)
    probes = [scaled_pair(2.0**65, 0.7, 2.0**38), scaled_pair(2.0**70, 0.5, 2.0**40, 2.0**66)]
    size = min(4, bench.lmax)
    probes.append(dense_probe(rng, size, 1e1, 0.0, scale=2.0**66, d_scale=2.0**40))
    flagged = []
    for n, probe in enumerate(probes):
        row, _ = first_failing_row(probe)
        ymat, xref, _ = probe.reference()
        ynorm_ref = float(np.linalg.norm(ymat) ** 2)
        xnorm_ref = float(np.linalg.norm(xref) ** 2)
        assert row is None and ynorm_ref < 2.0**120 and 2.0**-120 < xnorm_ref < 2.0**120
        big = np.max(np.abs(probe.gram - np.diag(np.diag(probe.gram)))) ** 2
        assert big >= 2.0**128, "no product of off-diagonal B entries overflows"
        out, _ = await bench.run(probe, n % 3)
        xmat = await bench.read_x(n % 3, probe.size)
        err, tol = x_error(probe, xmat)
        dut._log.info(
            "case %d L=%d: largest |b_ij|^2 %.3e, ||Y||^2 %.3e ||X||^2 %.3e, infeasible %d pivot_fail %d "
            "ynorm sat %d xnorm sat %d, X err %.3e (tol %.3e)",
            n, probe.size, big, ynorm_ref, xnorm_ref, out["infeasible"], out["pivot_fail"],
            is_xsat(out["ynorm"]), is_xsat(out["xnorm"]), err, tol,
        )
        if out["infeasible"]:
            flagged.append(n)
    assert not flagged, f"cases {flagged} flagged infeasible with passing pivots and finite norms"


@cocotb.test()
async def test_lone_probe_long_back(dut):
    """Lone probes at L = 13 to 16 with dense A and two-stream D."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(109)
    sizes = [size for size in (13, 14, 15, 16) if size <= bench.lmax] or list(range(bench.lmax - 3, bench.lmax + 1))
    for size in sizes:
        for mu_rel, cond in ((0.0, 1e2), (0.1, 1e4)):
            probe = dense_probe(rng, size, cond, mu_rel)
            out, cycles = await bench.run(probe, size % 3)
            await check_x(bench, probe, out, size % 3, f"lone L={size} mu_rel {mu_rel} ({cycles} cycles)")


@cocotb.test()
async def test_row_lane_mask(dut):
    """Rows keep their Y lanes k+1..i under step k, with dense D of two-stream users."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(113)
    cases = [(3, [2, 1]), (3, [1, 2]), (bench.lmax, two_stream_users(bench.lmax))]
    for size, streams in cases:
        probe = dense_probe(rng, size, 1e2, 0.0, streams=streams)
        out, _ = await bench.run(probe, 1)
        await check_x(bench, probe, out, 1, f"L={size} users {streams}")


async def shared_round(bench, offsets, seed):
    rng = np.random.default_rng(seed)
    size = bench.lmax
    base = dense_probe(rng, size, 1e2, 0.0)
    trace = float(np.trace(base.gram).real) / size
    probes = [Probe(base.gram, base.dmat, base.streams, rel * trace) for rel in (1e-3, 1e-2, 1e-1)]
    slots = [0, 1, 2]
    bench.x_slot = 3
    bench.dut.pwr_x_slot.value = 3
    results, started, done_cycles, gram_reads = await bench.round(probes, slots, offsets)
    for probe, slot in zip(probes, slots):
        await check_x(bench, probe, results[slot], slot, f"starts at +{started}, slot {slot}")
    return started, max(done_cycles), gram_reads, size


@cocotb.test()
async def test_shared_load_members(dut):
    """Starts at s, s+1, s+2 share one GRAM pass, and a start at s+3 leaves the round correct."""
    bench = ReviewBench(dut)
    await bench.start()
    started, cycles, reads, size = await shared_round(bench, [0, 1, 2], 127)
    dut._log.info("starts at +%s: round %d cycles, %d GRAM row reads at L=%d", started, cycles, reads, size)
    assert started == [0, 1, 2], f"not ready for starts in successive cycles: {started}"
    assert reads == size, f"{reads} GRAM row reads for one shared load of {size} rows"
    started, cycles, reads, size = await shared_round(bench, [0, 1, 3], 131)
    dut._log.info("starts at +%s: round %d cycles, %d GRAM row reads at L=%d", started, cycles, reads, size)
    assert started == [0, 1, 3], f"not ready for starts at s, s+1, s+3: {started}"


@cocotb.test()
async def test_shared_load_round_cycles(dut):
    """The round of three at L = 16 with starts at s, s+1, s+2, as the search issues them."""
    bench = ReviewBench(dut)
    await bench.start()
    started, cycles, _, size = await shared_round(bench, [0, 1, 2], 137)
    assert started == [0, 1, 2], f"not ready for starts in successive cycles: {started}"
    dut._log.info("round of three at L=%d: %d cycles from the first start to the last done", size, cycles)
    # the target is stated for L = 16 only
    if size == 16:
        assert cycles <= ROUND_TARGET, f"round takes {cycles} cycles against {ROUND_TARGET}"


@cocotb.test()
async def test_three_probes_l1(dut):
    """Three probes at L = 1, results right and done pulses at least two cycles apart."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(139)
    for offsets in ([0, 1, 2], [0, 3, 5]):
        base = dense_probe(rng, 1, 1.0, 0.0, streams=[1])
        probes = [Probe(base.gram, base.dmat, [1], rel * base.gram[0, 0].real) for rel in (0.0, 0.5, 4.0)]
        bench.x_slot = 3
        dut.pwr_x_slot.value = 3
        results, started, done_cycles, _ = await bench.round(probes, [2, 0, 1], offsets)
        gaps = np.diff(sorted(done_cycles))
        dut._log.info("L=1 starts at +%s: done at %s", started, done_cycles)
        assert all(gap >= 2 for gap in gaps), f"done pulses {done_cycles} closer than two cycles"
        for probe, slot in zip(probes, [2, 0, 1]):
            await check_x(bench, probe, results[slot], slot, f"L=1 slot {slot} starts at +{offsets}")


@cocotb.test()
async def test_reset_then_start(dut):
    """Reset in mid-probe, then a new probe in the same slot in the first cycle after reset."""
    bench = ReviewBench(dut)
    await bench.start()
    rng = np.random.default_rng(149)
    size = bench.lmax
    # cuts spread over the forward pass and the back substitution of the estimated lone probe
    lone = 440 if size == 16 else 228
    for cut in (6, 120, lone - 150, lone - 60, lone - 20):
        cut = max(cut, 3)
        first = dense_probe(rng, size, 1e3, 0.0, scale=1e3)
        bench.probe = first
        bench.set_context(first)
        bench.x_slot = 3
        dut.pwr_x_slot.value = 3
        dut.pwr_chol_slot.value = 1
        dut.pwr_chol_mu.value = first.mu
        dut.pwr_chol_start.value = 1
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        for _ in range(cut):
            await FallingEdge(dut.clk)
        assert not int(dut.chol_done.value), "probe finished before the reset"
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        again = dense_probe(rng, size - (cut % 3), 1e2, 0.02)
        await bench.release_with_start(again, 1)
        out = await bench.wait_done(1)
        await check_x(bench, again, out, 1, f"start in the first cycle after a reset at cycle {cut}")
