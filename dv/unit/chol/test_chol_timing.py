import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from test_chol import (
    PROBE0_BUDGET,
    WATCHDOG_CYCLES,
    Bench,
    Probe,
    check_probe,
    hermitian_from_upper,
    random_probe,
    random_unitary,
    random_streams,
    random_d,
    run_round,
)

LOOP_CYCLES = 12
ENGINES = 3
LATE_WANTED = 5


class Watch:
    """Pivot landings, forward grants, load arrivals and credited diagonals of every engine, by cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.engines = [bench.dut.u_chol.g_engine[e].u_engine for e in range(ENGINES)]
        self.clear()

    def clear(self):
        self.lands = [dict() for _ in range(ENGINES)]
        self.grants = [dict() for _ in range(ENGINES)]
        self.starts = []
        self.row0_reads = []
        self.diagonals = [[] for _ in range(ENGINES)]
        self.arrivals = [[] for _ in range(ENGINES)]

    async def run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle
            if int(dut.pwr_chol_start.value) and int(dut.chol_ready.value):
                self.starts.append(cycle)
            if int(dut.chol_mem_req.value) and int(dut.chol_mem_major.value) == 0:
                self.row0_reads.append(cycle)
            for e, engine in enumerate(self.engines):
                if int(engine.chol_start.value):
                    self.lands[e] = {}
                    self.grants[e] = {}
                    self.diagonals[e] = []
                    self.arrivals[e] = []
                if int(engine.chol_bd_valid.value):
                    self.diagonals[e].append((cycle, int(engine.chol_bd_row.value)))
                if int(engine.chol_ld_arrive.value):
                    self.arrivals[e].append((cycle, int(engine.eng_ld_arrive_row.value)))
                if int(engine.chol_out_land.value):
                    self.lands[e][int(engine.chol_out_row.value)] = cycle
                if int(engine.chol_fwd_issue.value):
                    step = int(engine.chol_fwd_eff_k.value)
                    target = int(engine.chol_fwd_eff_i.value)
                    self.grants[e][(step, target)] = cycle

    def engine_of_run(self):
        used = [e for e in range(ENGINES) if self.lands[e]]
        assert len(used) == 1, f"landings seen on engines {used}"
        return used[0]


def gram_with_last_max(rng, size, cond):
    """Random B whose largest diagonal sits in the last row."""
    q = random_unitary(rng, size)
    eig = np.logspace(0, -np.log10(cond), size)
    full = (q * eig) @ q.conj().T
    order = np.argsort(np.real(np.diag(full)))
    gram = hermitian_from_upper(full[np.ix_(order, order)])
    diag = np.real(np.diag(gram))
    assert int(np.argmax(diag)) == size - 1 and diag[-1] > np.max(diag[:-1])
    return gram


@cocotb.test()
async def test_landing_spacing(dut):
    """Lone probes at L = 16 and L = 8: pivot rows land 12 cycles apart once the steps have 12 ops or fewer."""
    bench = Bench(dut)
    await bench.start()
    watch = Watch(bench)
    cocotb.start_soon(watch.run())
    rng = np.random.default_rng(101)
    for size in sorted({min(16, bench.lmax), 8}, reverse=True):
        probe = random_probe(rng, size, 1e2, 0.0)
        watch.clear()
        out, cycles = await bench.run(probe, 1)
        xmat = await bench.read_x(1, size)
        check_probe(dut._log, probe, out, xmat, f"lone L={size} ({cycles} cycles)")

        engine = watch.engine_of_run()
        lands = watch.lands[engine]
        grants = watch.grants[engine]
        assert sorted(lands) == list(range(size)), f"L={size}: pivot rows landed {sorted(lands)}"
        spacing = [lands[k + 1] - lands[k] for k in range(size - 1)]
        dut._log.info("L=%d: pivot landing spacing %s, %d cycles start to done", size, spacing, cycles)
        # P_(k+1) comes from the first op of step k, which can be granted a cycle ahead of the
        # landing of P_k only once step k - 1 has issued its L - k ops. Step 0 waits for the
        # load to end instead.
        for k in range(1, size - 1):
            want = max(LOOP_CYCLES, size - k)
            assert spacing[k] == want, f"L={size}: P_{k + 1} lands {spacing[k]} cycles after P_{k}, not {want}"
            if size - k <= LOOP_CYCLES:
                assert grants[(k, k + 1)] == lands[k] - 1, (
                    f"L={size}: first op of step {k} granted at {grants[(k, k + 1)]}, P_{k} lands at {lands[k]}"
                )
        if size == 16:
            assert cycles <= PROBE0_BUDGET, f"lone probe takes {cycles} cycles, above {PROBE0_BUDGET}"


@cocotb.test()
async def test_round_late_second_op(dut):
    """Rounds at L_max with start gaps chosen so that contention delays the second op of step L - 3."""
    bench = Bench(dut)
    await bench.start()
    watch = Watch(bench)
    cocotb.start_soon(watch.run())
    rng = np.random.default_rng(103)
    size = bench.lmax
    step = size - 3
    base = random_probe(rng, size, 1e2, 0.0)
    trace = float(np.trace(base.gram).real) / size
    probes = [Probe(base.gram, base.dmat, base.streams, rel * trace) for rel in (1e-3, 3e-2, 0.5)]
    slots = [0, 1, 2]
    bench.x_slot = 3
    dut.pwr_x_slot.value = 3
    # The third probe starts late, so its forward steps near the end meet the other two
    # probes' long back steps, which keep both row units busy.
    gap_sets = [[0, 0, gap] for gap in (150, 170, 190, 210, 230)] + [[0, 60, 120], [0, 90, 180]]
    worst = (0, None)
    for gaps in gap_sets:
        watch.clear()
        dut.pwr_x_slot.value = 3
        results, cycles = await run_round(bench, probes, slots, gaps)
        late = []
        for e in range(ENGINES):
            lands = watch.lands[e]
            grants = watch.grants[e]
            if step in lands and (step, step + 2) in grants:
                late.append(grants[(step, step + 2)] - lands[step])
        dut._log.info(
            "gaps %s: second op of step %d granted %s cycles after P_%d lands, round %d cycles",
            gaps, step, late, step, cycles,
        )
        if late and max(late) > worst[0]:
            worst = (max(late), gaps)
        for probe, slot in zip(probes, slots):
            xmat = await bench.read_x(slot, size)
            check_probe(dut._log, probe, results[slot][0], xmat, f"gaps {gaps} slot {slot}")
    dut._log.info("second op of step %d at most %d cycles late, with gaps %s", step, worst[0], worst[1])
    if size == 16:
        assert worst[0] >= LATE_WANTED, f"stimulus no longer delays the second op of step {step} by {LATE_WANTED}"


@cocotb.test()
async def test_trace_across_loads(dut):
    """Probe A starts at c and probe B at c + 4, so B waits for a load of its own behind A's."""
    bench = Bench(dut)
    await bench.start()
    watch = Watch(bench)
    cocotb.start_soon(watch.run())
    rng = np.random.default_rng(107)
    size = bench.lmax
    gram = gram_with_last_max(rng, size, 1e2)
    streams = random_streams(rng, size)
    dmat = random_d(rng, streams)
    trace = float(np.trace(gram).real) / size
    bench.x_slot = 0
    dut.pwr_x_slot.value = 0
    for offset in (4, 1, 8, size, size + 1, size + 2):
        watch.clear()
        dut.pwr_x_slot.value = 0
        probes = [Probe(gram, dmat, streams, rel * trace) for rel in (1e-2, 0.2)]
        slots = [1, 3]
        results, _ = await run_round(bench, probes, slots, [0, offset - 1])
        assert len(watch.starts) == 2 and watch.starts[1] - watch.starts[0] == offset, (
            f"starts at {watch.starts}, {offset} apart wanted"
        )
        dut._log.info(
            "B %d cycles after A: starts %s, GRAM row 0 read at %s",
            offset, watch.starts, watch.row0_reads,
        )
        owners = [e for e in range(ENGINES) if watch.diagonals[e]]
        assert len(owners) == 2, f"diagonals credited on engines {owners}"
        for e in owners:
            rows = [row for _, row in watch.diagonals[e]]
            assert rows == list(range(size)), f"engine {e} credited diagonals of rows {rows}"
            dut._log.info(
                "engine %d: row 0 arrives at %d, B_%d,%d in chol_bd_* at %d",
                e, watch.arrivals[e][0][0], size - 1, size - 1, watch.diagonals[e][-1][0],
            )
        for probe, slot, name in zip(probes, slots, "AB"):
            xmat = await bench.read_x(slot, size)
            check_probe(dut._log, probe, results[slot][0], xmat, f"probe {name} of offset {offset}")


@cocotb.test()
async def test_start_after_reset(dut):
    """A reset in the middle of a probe, then a new probe started in the first cycle after it."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(109)
    size = bench.lmax
    for cut in (2, 5, 9, 14, 18, 40, 120):
        old = random_probe(rng, size, 1e2, 0.0, 100.0)
        bench.probe = old
        bench.set_context(old)
        bench.x_slot = 0
        dut.pwr_x_slot.value = 0
        dut.pwr_chol_slot.value = 2
        dut.pwr_chol_mu.value = old.mu
        dut.pwr_chol_start.value = 1
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        for _ in range(cut):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
            assert not int(dut.chol_done.value)

        # the start is sampled by the first rising edge with reset released
        new = random_probe(rng, size, 1e3, 0.02, 0.01)
        bench.probe = new
        bench.set_context(new)
        dut.pwr_chol_mu.value = new.mu
        dut.pwr_chol_slot.value = 2
        dut.pwr_chol_start.value = 1
        dut.rst_n.value = 1
        start = bench.cycle
        await FallingEdge(dut.clk)
        dut.pwr_chol_start.value = 0
        while not int(dut.chol_done.value):
            await FallingEdge(dut.clk)
            assert bench.cycle - start < WATCHDOG_CYCLES, "probe after reset never finished"
        assert int(dut.chol_done_slot.value) == 2
        names = ["ynorm", "xnorm", "min_diag", "trace", "max_diag", "dnorm"]
        out = {name: int(getattr(dut, "chol_" + name).value) for name in names}
        out["infeasible"] = int(dut.chol_infeasible.value)
        out["pivot_fail"] = int(dut.chol_pivot_fail.value)
        await FallingEdge(dut.clk)
        xmat = await bench.read_x(2, size)
        check_probe(dut._log, new, out, xmat, f"start after reset at cycle {cut}")
