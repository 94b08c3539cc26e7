import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

import bf
import jev_cases as jc
import jev_model as jm
from jev_bench import SLOT_BYTES, Bench, Job, report
from port_bench import (REG_BUILD, REG_BUILD2, REG_COMP_POP, REG_COMP_STATUS, REG_CTRL, REG_ERROR, REG_ID,
                        REG_IRQ_EN, REG_IRQ_STATUS, REG_PUSH, REG_QLEVEL, REG_STATUS, RESET_LOW, bit,
                        irq_levels, watch_irq_timing)

RESET_VALUES = {
    REG_ID: jm.ID_VALUE, REG_BUILD: jm.BUILD_VALUE, REG_BUILD2: jm.BUILD2_VALUE, REG_CTRL: 0,
    REG_STATUS: 0x4, REG_QLEVEL: 0, REG_COMP_STATUS: 0, REG_COMP_POP: 0, REG_IRQ_EN: 0,
    REG_IRQ_STATUS: 0, REG_ERROR: 0,
}


async def fresh(dut):
    return await Bench.create(dut)


def random_job(bench, seed, m, rank=None, spread=30.0, **kwargs):
    rng = np.random.default_rng(seed)
    r = jc.covariance(rng, m, rank=rank, spread_db=spread, repeats=kwargs.pop("repeats", 0))
    return bench.place(Job(r=r, tag=seed & 0xFFFF, **kwargs))


async def reset_values_hold(bench):
    problems = []
    for addr, want in RESET_VALUES.items():
        value, resp = await bench.read(addr)
        if resp != AxiResp.OKAY or value != want:
            problems.append(f"{addr:#05x} reads {value:#x} {resp}, expected {want:#x}")
    return problems


@cocotb.test()
async def test_registers(dut):
    bench = await fresh(dut)
    problems = await reset_values_hold(bench)
    assert not problems, "; ".join(problems)

    # unlisted addresses answer SLVERR both ways, read-only registers ignore writes
    for addr in (0x00C, 0x034, 0x100, 0xFFC):
        value, resp = await bench.read(addr)
        assert resp == AxiResp.SLVERR, f"read of {addr:#05x} answered {resp}"
        assert await bench.write(addr, 0xFFFFFFFF) == AxiResp.SLVERR
    for addr in (REG_ID, REG_BUILD, REG_BUILD2, REG_STATUS, REG_QLEVEL, REG_COMP_STATUS, REG_COMP_POP):
        await bench.write_ok(addr, 0xFFFFFFFF)
    problems = await reset_values_hold(bench)
    assert not problems, "after writes to read-only registers: " + "; ".join(problems)

    # AW and W in either order, apart or together
    for skew in (-5, -1, 0, 1, 5):
        value = 1 if skew % 2 else 0
        assert await bench.write_skewed(REG_IRQ_EN, value, skew) == AxiResp.OKAY
        assert await bench.read_ok(REG_IRQ_EN) == value, f"IRQ_EN write with W {skew} cycles after AW"
    await bench.write_ok(REG_IRQ_EN, 0)

    # an unaligned address reaches its word
    assert await bench.read_raw(REG_BUILD + 2) == (jm.BUILD_VALUE, AxiResp.OKAY)

    # misaligned push refused, ERROR[1] set and cleared by a write of one
    assert await bench.push(0x1020) == AxiResp.SLVERR
    assert await bench.read_ok(REG_ERROR) == 0x2
    assert await bench.read_ok(REG_QLEVEL) == 0
    await bench.write_ok(REG_ERROR, 0x1)
    assert await bench.read_ok(REG_ERROR) == 0x2
    await bench.write_ok(REG_ERROR, 0x2)
    assert await bench.read_ok(REG_ERROR) == 0
    assert await bench.read_ok(REG_PUSH) == 0

    # partial strobes: CTRL byte 1 only leaves ENABLE clear; a push with no strobe does nothing
    assert await bench.write_strobed(REG_CTRL, 0x1, 0x2) == AxiResp.OKAY
    assert await bench.read_ok(REG_CTRL) == 0
    assert await bench.write_strobed(REG_IRQ_EN, 0xFF, 0x1) == AxiResp.OKAY
    assert await bench.read_ok(REG_IRQ_EN) == 1
    assert await bench.write_strobed(REG_PUSH, 0x40, 0x0) == AxiResp.OKAY
    assert await bench.read_ok(REG_QLEVEL) == 0
    # a push whose strobe drops the low byte takes it as zero: 0x2345 would be refused, 0x2300 is not
    assert await bench.write_strobed(REG_PUSH, 0x00002345, 0xE) == AxiResp.OKAY
    assert await bench.read_ok(REG_QLEVEL) == 1
    assert await bench.read_ok(REG_STATUS) == 0
    assert await bench.read_ok(REG_ERROR) == 0

    # the descriptor there is all zero: rejected for M, record at address 0. With IRQ_EN clear the
    # completion sets IRQ_STATUS[0] but leaves irq low
    await bench.write_ok(REG_IRQ_EN, 0)
    bench.port.clear()
    await bench.write_ok(REG_CTRL, 1)
    for _ in range(100):
        if await bench.read_ok(REG_STATUS) & 0x8:
            break
        await ClockCycles(dut.clk, 20)
    assert await bench.read_ok(REG_STATUS) == 0xC
    assert await bench.read_ok(REG_IRQ_STATUS) == 1
    assert not bench.port.irq_high, "irq rose with IRQ_EN clear"
    await bench.write_ok(REG_IRQ_EN, 1)
    assert bit(dut.irq) == 1
    await bench.write_ok(REG_IRQ_STATUS, 1)
    assert bit(dut.irq) == 0 and await bench.read_ok(REG_IRQ_STATUS) == 0
    assert await bench.read_ok(REG_COMP_STATUS) == jm.status_word(jm.ST_REJECTED, jm.RJ_M)
    got = await bench.pop_all()
    assert got == [(0, jm.status_word(jm.ST_REJECTED, jm.RJ_M))], f"completion {got}"
    assert await bench.read_ok(REG_COMP_POP) == 0 and await bench.read_ok(REG_COMP_STATUS) == 0
    assert bench.port.ar and bench.port.ar[0][1] == 0x2300, f"descriptor read at {bench.port.ar[:1]}"
    assert sorted(bench.ram.written) == list(range(64)), "record of the zero descriptor"
    bench.assert_clean()


@cocotb.test()
async def test_small_sizes(dut):
    bench = await fresh(dut)
    await bench.start()
    jobs = [random_job(bench, 10 + m, m, name=f"M {m}") for m in (2, 3, 4)]
    jobs += [random_job(bench, 20, 5, rank=1, name="rank 1"),
             bench.place(Job(r=np.eye(6), b_max=6, tag=21, name="identity")),
             bench.place(Job(r=np.diag([3.0, 0.5, 7.0, 1.0, 2.0]), b_max=5, tag=22, name="diagonal")),
             random_job(bench, 23, 7, repeats=2, name="repeated eigenvalues"),
             bench.place(Job(r=np.zeros((5, 5)), b_max=3, tag=24, name="zero matrix"))]
    failures = await bench.run_jobs(jobs)
    # no rotation at all for the identity and the diagonal matrix
    for job in jobs[4:6]:
        rec = bench.ram.read(job.addr("rec"), 32)
        sweeps, rotations = rec[12], int.from_bytes(rec[16:20], "little")
        if (sweeps, rotations) != (1, 0):
            failures.append(f"{job.name}: {sweeps} sweeps, {rotations} rotations")
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_size_sequence(dut):
    # a smaller job after a larger one must not see the larger one's elements
    bench = await fresh(dut)
    await bench.start()
    # B_out above 32 needs a second exponent beat
    jobs = [random_job(bench, 40 + m, m, sweeps=1, b_max=b_max, name=f"M {m}, B_max {b_max}")
            for m, b_max in ((64, 64), (63, 40), (40, 16))]
    report(await bench.run_jobs(jobs))
    bench.assert_clean()


@cocotb.test()
async def test_numeric_corners(dut):
    bench = await fresh(dut)
    await bench.start()
    rng = np.random.default_rng(50)
    x = rng.standard_normal((6, 6)) + 1j * rng.standard_normal((6, 6))
    indefinite = (x + x.conj().T) / 2
    indefinite[2, 2] = -3.0
    jobs = [
        random_job(bench, 51, 8, spread=60.0, name="60 dB spread"),
        bench.place(Job(r=indefinite, tag=52, name="not PSD")),
        random_job(bench, 53, 6, tau=0, sweeps=1, name="tau 0, S 1"),
        random_job(bench, 54, 6, tau=0, sweeps=8, name="tau 0, S 8"),
        random_job(bench, 55, 9, b_max=9, name="B_max = M"),
        bench.place(Job(r=np.diag([8.0, 4.0, 2.0, 1.0, 1.0, 0.5]), b_max=6, frac=bf.wide_bits(0.3), tag=56,
                        name="energy rule picks 1")),
        bench.place(Job(r=np.diag([8.0, 4.0, 2.0, 1.0, 1.0, 0.5]), b_max=4, frac=bf.wide_bits(1.0), tag=57,
                        name="energy rule picks B_max")),
        random_job(bench, 58, 10, frac=bf.wide_bits(0.9), b_max=10, name="energy rule at 0.9"),
    ]
    # non-Hermitian rows as a plain encoder writes them
    rng = np.random.default_rng(59)
    r = jc.covariance(rng, 7, spread_db=40)
    exps, mant = jm.quantize_rows(r)
    jobs.append(bench.place(Job(image=jm.r_image(exps, mant), m=7, tag=59, name="rows quantized apart")))
    report(await bench.run_jobs(jobs))
    bench.assert_clean()


@cocotb.test()
async def test_vector_parts(dut):
    bench = await fresh(dut)
    await bench.start()
    jobs = [bench.place(Job(r=np.diag(np.arange(1.0, 9.0)), b_max=3, tag=60, name="largest part last, diagonal"))]
    for idx, largest in enumerate((0.5 * (1 - 2.0**-12), 0.5 * (1 + 2.0**-12), 1 - 2.0**-17, 0.25 * (1 + 2.0**-10))):
        m = 8 if largest > 0.3 else 24
        u = jc.leading_part_vector(m, largest)
        jobs.append(bench.place(Job(r=jc.vector_covariance(u), b_max=2, tag=61 + idx,
                                    name=f"largest part {largest:.9f} last")))
    report(await bench.run_jobs(jobs))
    bench.assert_clean()


def reject_cases(bench):
    cases = []
    for reason, change in [(1, dict(m=1)), (1, dict(m=65)), (2, dict(b_max=0)), (2, dict(b_max=5)),
                           (3, dict(sweeps=0)), (4, dict(frac=0x3F800001)), (4, dict(frac=0xBF000000)),
                           (5, dict(tau=0xB7800000)), (5, dict(tau=0x7F800000)), (6, "r"), (7, "vec"),
                           (8, "val"), (9, "rec")]:
        rng = np.random.default_rng(70 + len(cases))
        job = bench.place(Job(r=jc.covariance(rng, 4), tag=0x700 + len(cases), name=f"reason {reason}"))
        if isinstance(change, str):
            job.overrides[change] = job.addr(change) + 0x20
        else:
            for key, value in change.items():
                setattr(job, key, value)
        cases.append((reason, job))
    return cases


@cocotb.test()
async def test_rejects_then_good(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    for idx, (reason, bad) in enumerate(reject_cases(bench)):
        assert jm.reject_reason(bad.desc) == reason, f"stimulus for reason {reason}"
        good = random_job(bench, 90 + idx, 2 + idx % 3, sweeps=3, name="good after reject")
        failures += await bench.run_jobs([bad, good])
    report(failures)
    bench.assert_clean()


def misaligned_record_cases(bench):
    cases = []
    for reason, change in [(1, dict(m=0)), (1, dict(m=65)), (2, dict(b_max=0)), (3, dict(sweeps=0)),
                           (4, dict(frac=0x3F800001)), (5, dict(tau=0x7F800000)), (6, ("r", 0x3F)),
                           (7, ("vec", 0x20)), (8, ("val", 0x04)), (9, None)]:
        rng = np.random.default_rng(80 + len(cases))
        job = bench.place(Job(r=jc.covariance(rng, 4), tag=0x780 + len(cases),
                              name=f"reason {reason}, record at 0x199"))
        if isinstance(change, tuple):
            job.overrides[change[0]] = job.addr(change[0]) + change[1]
        elif change:
            for key, value in change.items():
                setattr(job, key, value)
        job.overrides["rec"] = job.base + 0xB199
        cases.append((reason, job))
    return cases


@cocotb.test()
async def test_rejects_misaligned_record(dut):
    # whatever reason is reported, a misaligned record address leaves memory untouched
    bench = await fresh(dut)
    await bench.start()
    failures = []
    cases = misaligned_record_cases(bench)
    for idx, (reason, bad) in enumerate(cases):
        assert jm.reject_reason(bad.desc) == reason, f"stimulus for reason {reason}"
        good = random_job(bench, 300 + idx, 3 + idx % 3, sweeps=3, name="good after reject")
        failures += await bench.run_jobs([bad, good])
        first = bench.last_completions[:1]
        if first != [(bad.tag, jm.ST_REJECTED | reason << 8)]:
            failures.append(f"{bad.describe()}: completion {first}, expected REJECTED with reason {reason}")
        if bench.written_in([(bad.base, bad.base + SLOT_BYTES)]):
            failures.append(f"{bad.describe()}: bytes written in its slot")
        if bench.port.aw and bench.port.aw[0][1] != good.addr("vec"):
            failures.append(f"{bad.describe()}: first AW at {bench.port.aw[0][1]:#x}, not the good job's store")

    # all of them queued back to back, then a good job
    jobs = [job for _, job in cases]
    jobs.append(random_job(bench, 320, 6, sweeps=3, name="good after the queued rejects"))
    failures += await bench.run_jobs(jobs)
    got = bench.last_completions
    want = [(job.tag, jm.ST_REJECTED | reason << 8) for reason, job in cases]
    if got[:len(cases)] != want:
        failures.append(f"queued completions {[(hex(t), hex(s)) for t, s in got]}, "
                        f"expected {[(hex(t), hex(s)) for t, s in want]} first")
    bench.log.info("%d AW bursts for %d rejects and one good job", len(bench.port.aw), len(cases))
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_bus_errors(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    for idx, area in enumerate(("desc", "r", "vec", "vec_body", "val", "rec")):
        bad = random_job(bench, 100 + idx, 5, sweeps=3, name=f"error on {area}")
        offset = {"desc": bad.addr("desc") + 32, "r": bad.addr("r") + 96, "vec": bad.addr("vec"),
                  "vec_body": bad.addr("vec") + 64 + 32, "val": bad.addr("val"), "rec": bad.addr("rec") + 32}[area]
        bench.ram.error_ranges[:] = [(offset, offset + 1)]
        good = random_job(bench, 110 + idx, 4, sweeps=3, name="good after error")
        failures += await bench.run_jobs([bad, good])
        bench.ram.error_ranges.clear()
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_backpressure(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    for seed in (1, 2):
        bench.backpressure(seed, registers=True)
        jobs = [random_job(bench, 120 + 4 * seed + k, m, sweeps=3, name=f"backpressure {seed}")
                for k, m in enumerate((5, 12, 24))]
        failures += await bench.run_jobs(jobs)
    bench.backpressure(None, registers=True)
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_full_queue(dut):
    bench = await fresh(dut)
    await bench.write_ok(REG_IRQ_EN, 1)
    jobs = [random_job(bench, 140 + k, 2, sweeps=1, name="queued") for k in range(jm.QUEUE_DEPTH + 1)]
    expected = [bench.load(job) for job in jobs]
    bench.ram.written.clear()
    bench.port.clear()
    for job in jobs[:-1]:
        assert await bench.push(job.addr("desc")) == AxiResp.OKAY
    assert await bench.read_ok(REG_QLEVEL) == jm.QUEUE_DEPTH
    assert await bench.read_ok(REG_STATUS) & 0x7 == 0x2
    assert await bench.push(jobs[-1].addr("desc")) == AxiResp.SLVERR
    assert await bench.read_ok(REG_ERROR) == 0x1
    assert await bench.read_ok(REG_QLEVEL) == jm.QUEUE_DEPTH
    assert await bench.push(jobs[-1].addr("desc") + 8) == AxiResp.SLVERR
    assert await bench.read_ok(REG_ERROR) == 0x3, "a push both full and misaligned sets both bits"
    await bench.write_ok(REG_ERROR, 0x3)
    await bench.write_ok(REG_CTRL, 1)
    await ClockCycles(dut.clk, 30)
    assert await bench.read_ok(REG_STATUS) & 0x1, "busy clear while the first job runs"
    got = await bench.collect(jm.QUEUE_DEPTH, 20_000)
    report(bench.check(jobs[:-1], expected[:-1], got))
    assert await bench.read_ok(REG_STATUS) == 0x4
    bench.assert_clean()


@cocotb.test()
async def test_full_completion_fifo(dut):
    # 17 jobs with no pop: the 17th waits for room and its completion is not lost
    bench = await fresh(dut)
    await bench.write_ok(REG_IRQ_EN, 1)
    jobs = [random_job(bench, 600 + k, 2, sweeps=1, name="unpopped") for k in range(jm.COMP_DEPTH + 1)]
    expected = [bench.load(job) for job in jobs]
    bench.ram.written.clear()
    bench.port.clear()
    for job in jobs[:-1]:
        assert await bench.push(job.addr("desc")) == AxiResp.OKAY
    await bench.write_ok(REG_CTRL, 1)
    await ClockCycles(dut.clk, 100)
    assert await bench.push(jobs[-1].addr("desc")) == AxiResp.OKAY
    await ClockCycles(dut.clk, 600 * len(jobs))
    assert await bench.read_ok(REG_STATUS) & 0x8
    got = await bench.pop_all()
    got += await bench.collect(len(jobs) - len(got), 20_000) if len(got) < len(jobs) else []
    report(bench.check(jobs, expected, got))
    bench.assert_clean()


# collisions of register requests with the engine's own events

async def timed_write(bench, addr, value, at_cycle):
    while bench.cycle < at_cycle:
        await RisingEdge(bench.dut.clk)
    return await bench.write(addr, value)


async def timed_read(bench, addr, at_cycle):
    while bench.cycle < at_cycle:
        await RisingEdge(bench.dut.clk)
    return await bench.read(addr)


async def reference_latency(bench, job):
    """Cycles from the push handshake to the first cycle of irq high for a job on an idle engine."""
    bench.port.clear()
    await bench.push(job.addr("desc"))
    pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
    await bench.wait_irq(50_000)
    await RisingEdge(bench.dut.clk)
    latency = bench.port.irq_high[0] - pushed
    await bench.write_ok(REG_IRQ_STATUS, 1)
    assert len(await bench.pop_all()) == 1
    return latency


@cocotb.test()
async def test_register_collisions(dut):
    bench = await fresh(dut)
    await bench.start()
    job = random_job(bench, 150, 2, sweeps=1, name="collision")
    bench.load(job)
    latency = await reference_latency(bench, job)
    bench.log.info("push to irq: %d cycles", latency)

    # a write of one to IRQ_STATUS[0] around the cycle its completion sets it never loses the set:
    # irq rises in every case, and stays high unless the write acted after the set
    for offset in range(-2, 2):
        bench.port.clear()
        await bench.push(job.addr("desc"))
        pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
        await timed_write(bench, REG_IRQ_STATUS, 1, pushed + latency + offset - 2)
        await ClockCycles(dut.clk, 4)
        acted = max(bench.port.reg_aw[-1], bench.port.reg_w[-1]) + 1
        assert bench.port.irq_high, f"clear at offset {acted - pushed - latency}: the completion's set was lost"
        bench.log.info("IRQ_STATUS clear acting %+d cycles from irq: irq %s", acted - pushed - latency,
                       "stays high" if bit(dut.irq) else "fell")
        await bench.write_ok(REG_IRQ_STATUS, 1)
        got = await bench.pop_all()
        assert len(got) == 1, f"{len(got)} completions"

    # reads of IRQ_STATUS and COMP_POP racing the completion: the completion is taken exactly once
    outcomes = []
    for offset in range(-2, 2):
        bench.port.clear()
        await bench.push(job.addr("desc"))
        pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
        status, _ = await timed_read(bench, REG_IRQ_STATUS, pushed + latency + offset - 2)
        pop, _ = await timed_read(bench, REG_COMP_POP, 0)
        outcomes.append(status)
        await ClockCycles(dut.clk, 4)
        rest = await bench.pop_all()
        taken = (1 if pop >> 31 else 0) + len(rest)
        assert taken == 1, f"offset {offset}: completion taken {taken} times"
        await bench.write_ok(REG_IRQ_STATUS, 1)
    assert outcomes == sorted(outcomes), f"IRQ_STATUS reads around the set: {outcomes}"

    # pushes racing the take of a full queue: job 0 runs while 16 entries wait, and the take of the
    # next entry follows its completion. A push is refused exactly while the queue held 16 before its
    # cycle, and every accepted push runs once, in order
    failures = []
    outcomes = []
    for offset in range(-2, 2):
        jobs = [random_job(bench, 160 + k, 2, sweeps=1, name="race") for k in range(jm.QUEUE_DEPTH + 2)]
        expected = [bench.load(job) for job in jobs]
        bench.ram.written.clear()
        bench.port.clear()
        assert await bench.push(jobs[0].addr("desc")) == AxiResp.OKAY
        pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
        for queued in jobs[1:-1]:
            assert await bench.push(queued.addr("desc")) == AxiResp.OKAY
        assert await bench.read_ok(REG_QLEVEL) == jm.QUEUE_DEPTH, "job 0 ended before the queue filled"
        resp = await timed_write(bench, REG_PUSH, jobs[-1].addr("desc"), pushed + latency + offset - 2)
        acted = max(bench.port.reg_aw[-1], bench.port.reg_w[-1]) + 1 - pushed - latency
        outcomes.append((acted, resp == AxiResp.OKAY))
        accepted = jobs if resp == AxiResp.OKAY else jobs[:-1]
        exp = expected if resp == AxiResp.OKAY else expected[:-1]
        if resp != AxiResp.OKAY:
            assert await bench.read_ok(REG_ERROR) == 0x1
            await bench.write_ok(REG_ERROR, 0x1)
        got = await bench.collect(len(accepted), 50_000)
        failures += bench.check(accepted, exp, got)
        await bench.write_ok(REG_IRQ_STATUS, 1)
    bench.log.info("push acting at cycle offset from irq, accepted: %s", outcomes)
    accepted_flags = [ok for _, ok in sorted(outcomes)]
    if accepted_flags != sorted(accepted_flags):
        failures.append(f"a push was refused after one at an earlier cycle was accepted: {outcomes}")
    report(failures)

    # ENABLE cleared around the take that follows job 0's completion: the taken job completes and
    # nothing after it starts
    for offset in range(-2, 2):
        jobs = [random_job(bench, 180 + k, 2, sweeps=1, name="enable race") for k in range(3)]
        expected = [bench.load(job) for job in jobs]
        bench.ram.written.clear()
        bench.port.clear()
        await bench.write_ok(REG_CTRL, 1)
        assert await bench.push(jobs[0].addr("desc")) == AxiResp.OKAY
        pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
        for queued in jobs[1:]:
            assert await bench.push(queued.addr("desc")) == AxiResp.OKAY
        await timed_write(bench, REG_CTRL, 0, pushed + latency + offset - 2)
        await ClockCycles(dut.clk, 3000)
        got = await bench.pop_all()
        level = await bench.read_ok(REG_QLEVEL)
        assert len(got) + level == 3, f"offset {offset}: {len(got)} completions and {level} waiting"
        assert 1 <= len(got) <= 2, f"offset {offset}: {len(got)} jobs ran around the clear of ENABLE"
        report(bench.check(jobs[:len(got)], expected[:len(got)], got))
        await bench.write_ok(REG_CTRL, 1)
        rest = await bench.collect(level, 20_000) if level else []
        assert [t for t, _ in got + rest] == [j.tag for j in jobs]
        await bench.write_ok(REG_IRQ_STATUS, 1)
    bench.assert_clean()


async def irq_state(bench, job, expected, pending):
    """IRQ_EN set, and IRQ_STATUS[0] set by a completion of the job when pending, clear otherwise."""
    await bench.write_ok(REG_IRQ_EN, 1)
    await bench.write_ok(REG_IRQ_STATUS, 1)
    if pending:
        await bench.push(job.addr("desc"))
        await bench.wait_irq(50_000)
        assert await bench.pop_all() == [(expected.comp_tag, expected.comp_status)]
    assert await bench.read_ok(REG_IRQ_STATUS) == pending
    await ClockCycles(bench.dut.clk, 2)
    assert bit(bench.dut.irq) == pending


@cocotb.test()
async def test_irq_collisions(dut):
    """A write of IRQ_EN = 0 or of one to IRQ_STATUS[0] swept over the cycle of a completion, with
    irq compared in every cycle with IRQ_STATUS[0] and IRQ_EN[0] by the register timing."""
    bench = await fresh(dut)
    await bench.start()
    timing = []
    cocotb.start_soon(watch_irq_timing(dut, timing))
    job = random_job(bench, 230, 2, sweeps=1, name="irq collision")
    expected = bench.load(job)

    # a completion sets IRQ_STATUS[0] in the cycle before irq rises; its last B response leads it
    await irq_state(bench, job, expected, False)
    bench.port.clear()
    await bench.push(job.addr("desc"))
    pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
    await bench.wait_irq(50_000)
    await RisingEdge(dut.clk)
    latency = bench.port.irq_high[0] - 1 - pushed
    settle = bench.port.irq_high[0] - 1 - bench.port.b[-1][0]
    responses = len(bench.port.b)
    assert await bench.pop_all() == [(expected.comp_tag, expected.comp_status)]
    bench.log.info("completion %d cycles after the push, %d after the record's B response", latency, settle)

    hits = {}
    for addr, value, pending in ((REG_IRQ_EN, 0, False), (REG_IRQ_STATUS, 1, False), (REG_IRQ_STATUS, 1, True)):
        case = f"{'IRQ_EN' if addr == REG_IRQ_EN else 'IRQ_STATUS'} = {value}{' over a set bit' if pending else ''}"
        hits[case] = 0
        for offset in range(-3, 4):
            await irq_state(bench, job, expected, pending)
            bench.port.clear()
            await bench.push(job.addr("desc"))
            pushed = max(bench.port.reg_aw[-1], bench.port.reg_w[-1])
            due = pushed + latency
            await timed_write(bench, addr, value, due + offset - 2)
            acts = max(bench.port.reg_aw[-1], bench.port.reg_w[-1]) + 1
            while len(bench.port.b) < responses or bench.cycle < max(acts, due) + 8:
                await RisingEdge(dut.clk)
            completion = bench.port.b[-1][0] + settle
            assert completion == due, f"{case}: the record's B response points to cycle {completion}, not {due}"
            cycles = range(pushed + 1, max(acts, completion) + 8)
            want = irq_levels(cycles, 1, int(pending), [(acts, addr, value)], {completion})
            seen = set(bench.port.irq_high)
            wrong = [c for c in cycles if int(c in seen) != want[c]]
            assert not wrong, (f"{case}: write acting in cycle {acts}, completion in {completion}: irq "
                               f"{'high' if wrong[0] in seen else 'low'} in cycle {wrong[0]}")
            hits[case] += acts == completion
            trail = "".join(str(int(c in seen)) for c in range(completion - 3, cycles.stop))
            bench.log.info("%s acting %+d cycles from the completion: irq %s from cycle -3", case,
                           acts - completion, trail)
            assert await bench.read_ok(REG_IRQ_STATUS) == (1 if addr == REG_IRQ_EN or acts <= completion else 0)
            assert await bench.pop_all() == [(expected.comp_tag, expected.comp_status)]
    bench.log.info("writes acting in the completion's cycle: %s", hits)
    missed = [case for case, count in hits.items() if not count]
    assert not missed, f"no write acted in the cycle of a completion: {missed}"
    off_edge = [time for time, on_edge in timing if not on_edge]
    assert timing and not off_edge, f"{len(timing)} changes of irq, off a rising edge of clk at {off_edge[:5]} ns"
    bench.assert_clean()


# reset in mid-sweep

async def release_with_read(bench):
    """Raises rst_n with a read of ID valid from the first cycle after; returns its result."""
    dut = bench.dut
    await RisingEdge(dut.clk)
    read = cocotb.start_soon(bench.read(REG_ID))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert bit(dut.s_axil_arvalid) == 1, "the read was not valid in the first cycle after reset"
    return await read


@cocotb.test()
async def test_reset_mid_sweep(dut):
    bench = await fresh(dut)
    await bench.start()
    big = random_job(bench, 200, 64, sweeps=2, name="dropped by reset")
    bench.load(big)
    bench.ram.written.clear()
    bench.port.clear()
    assert await bench.push(big.addr("desc")) == AxiResp.OKAY
    # wait for the end of the R read, then into the first sweep
    r_beats = jm.r_read_bytes(64) // 32 + 2
    while len(bench.port.r) < r_beats:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 3000)
    assert not bench.port.aw, "the job started its stores before the reset point"
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    for name in RESET_LOW:
        assert bit(getattr(dut, name)) == 0, f"{name} not low in reset"
    bench.ram.written.clear()
    value, resp = await release_with_read(bench)
    assert resp == AxiResp.OKAY and value == jm.ID_VALUE, f"ID read after reset gave {value:#x} {resp}"
    problems = await reset_values_hold(bench)
    assert not problems, "after reset: " + "; ".join(problems)
    await ClockCycles(dut.clk, 2000)
    assert not bench.ram.written, f"{len(bench.ram.written)} bytes written after the reset"
    assert bit(dut.irq) == 0

    # a smaller job after the dropped one
    await bench.start()
    report(await bench.run_jobs([random_job(bench, 201, 40, sweeps=1, name="M 40 after reset"),
                                 random_job(bench, 202, 7, sweeps=8, name="M 7 after reset")]))
    bench.assert_clean()


async def reset_when(bench, condition, what):
    """Pushes a job, pulls rst_n low once condition() holds, and checks the engine after reset."""
    dut = bench.dut
    job = random_job(bench, 210 + len(what), 24, sweeps=1, name=f"dropped during {what}")
    bench.load(job)
    bench.ram.written.clear()
    bench.port.clear()
    assert await bench.push(job.addr("desc")) == AxiResp.OKAY
    for _ in range(100_000):
        if condition():
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"watchdog: {what} never came")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    areas = [(job.addr("vec"), job.addr("vec") + 64 + 4 * 24 * 24), (job.addr("val"), job.addr("val") + 4 * 24),
             (job.addr("rec"), job.addr("rec") + 64)]
    stray = [a for a in bench.ram.written if not any(lo <= a < hi for lo, hi in areas)]
    assert not stray, f"reset during {what}: bytes written outside the job's areas, first {min(stray):#x}"
    bench.ram.written.clear()
    value, resp = await release_with_read(bench)
    assert resp == AxiResp.OKAY and value == jm.ID_VALUE, f"ID read after reset gave {value:#x} {resp}"
    await ClockCycles(dut.clk, 1000)
    assert not bench.ram.written, f"{len(bench.ram.written)} bytes written after the reset"
    assert await bench.read_ok(REG_COMP_POP) == 0 and bit(dut.irq) == 0
    bench.log.info("reset during %s at cycle %d", what, bench.cycle)
    await bench.start()
    report(await bench.run_jobs([random_job(bench, 220 + len(what), 6, sweeps=3, name=f"good after {what}")]))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await fresh(dut)
    await bench.start()
    # half of the R beats in, then the first W beat of the eigenvector store, then the record's AW
    await reset_when(bench, lambda: len(bench.port.r) >= 2 + 37, "the R read")
    await reset_when(bench, lambda: len(bench.port.w) >= 1, "the eigenvector store")
    await reset_when(bench, lambda: len(bench.port.aw) >= 5, "the stores' last bursts")
    bench.assert_clean()


@cocotb.test()
async def test_random_jobs(dut):
    bench = await fresh(dut)
    await bench.start()
    rng = np.random.default_rng(400)
    jobs = []
    for k in range(10):
        m = int(rng.integers(2, 21))
        tau = [0, jm.TAU_DEFAULT, bf.wide_bits(2.0**-10), bf.wide_bits(0.25)][int(rng.integers(0, 4))]
        frac = [0, bf.wide_bits(float(rng.uniform(0.05, 1.0)))][int(rng.integers(0, 2))]
        jobs.append(random_job(bench, 400 + k, m, rank=int(rng.integers(1, m + 1)),
                               spread=float(rng.uniform(0, 60)), repeats=int(rng.integers(0, 3)),
                               sweeps=int(rng.integers(1, 5)), tau=tau, frac=frac,
                               b_max=int(rng.integers(1, m + 1)), name="random"))
    report(await bench.run_jobs(jobs))
    bench.assert_clean()


@cocotb.test()
async def test_mixed_queue(dut):
    # rejects, bus errors and good jobs queued together under backpressure retire in push order
    bench = await fresh(dut)
    await bench.start()
    bench.backpressure(7, registers=True)
    jobs = []
    for k in range(12):
        job = random_job(bench, 500 + k, 3 + k % 6, sweeps=2, name=f"mixed {k}")
        kind = k % 6
        if kind == 1:
            job.sweeps = 0
        elif kind == 2:
            bench.ram.error_ranges.append((job.addr("desc") + 40, job.addr("desc") + 41))
        elif kind == 3:
            bench.ram.error_ranges.append((job.addr("r") + 64, job.addr("r") + 65))
        elif kind == 4:
            bench.ram.error_ranges.append((job.addr("val"), job.addr("val") + 1))
        elif kind == 5:
            job.overrides["rec"] = job.addr("rec") + 4
        jobs.append(job)
    failures = await bench.run_jobs(jobs)
    bench.ram.error_ranges.clear()
    bench.backpressure(None, registers=True)
    report(failures)
    bench.assert_clean()
