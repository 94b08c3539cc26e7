import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

import bf
import ust_job as uj
import ust_model as um
from port_bench import (
    REG_BUILD, REG_BUILD2, REG_COMP_POP, REG_COMP_STATUS, REG_CTRL, REG_ERROR, REG_ID, REG_IRQ_EN,
    REG_IRQ_STATUS, REG_PUSH, REG_QLEVEL, REG_STATUS, bit,
)
from ust_bench import Bench, ID_VALUE, JOB_WATCHDOG, SPARE_BASE

RESET_VALUES = {
    REG_CTRL: 0,
    REG_STATUS: 0x4,
    REG_QLEVEL: 0,
    REG_COMP_STATUS: 0,
    REG_COMP_POP: 0,
    REG_IRQ_EN: 0,
    REG_IRQ_STATUS: 0,
    REG_ERROR: 0,
}
UNDEFINED = [0x00C, 0x034, 0x038, 0x040, 0x100, 0x7FC, 0xFFC]


def uniform_job(bench, seed, m, k, n, d, warm=False, snr_db=10.0, spread_db=0.0, iters=3, rounds=5,
                power=1.0, threshold=0.0, h=None):
    rng = np.random.default_rng(seed)
    return uj.random_job(rng, m, [(n, d)] * k, snr_db=snr_db, spread_db=spread_db, power=power, warm=warm,
                         iters=iters, rounds=rounds, threshold=threshold, tag=(0x100 * seed + bench.next_slot) & 0xFFFF,
                         base=bench.slot(), h=h)


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ from the model:\n" + "\n".join(failures)


async def fresh(dut):
    return await Bench.create(dut)


async def reset_values_hold(bench):
    problems = []
    for addr, want in RESET_VALUES.items():
        value = await bench.read_ok(addr)
        if value != want:
            problems.append(f"{addr:#05x} = {value:#x}, reset value {want:#x}")
    return problems


@cocotb.test()
async def test_registers(dut):
    bench = await fresh(dut)
    build = bench.build
    assert await bench.read_ok(REG_ID) == ID_VALUE
    assert await bench.read_ok(REG_BUILD) == build.build_word
    assert await bench.read_ok(REG_BUILD2) == build.build2_word
    problems = await reset_values_hold(bench)
    assert not problems, "; ".join(problems)
    assert bit(dut.irq) == 0

    # read-only registers ignore writes and answer OKAY
    for addr in (REG_ID, REG_BUILD, REG_BUILD2, REG_STATUS, REG_QLEVEL, REG_COMP_STATUS, REG_COMP_POP):
        before = await bench.read_ok(addr)
        await bench.write_ok(addr, 0xFFFFFFFF)
        assert await bench.read_ok(addr) == before, f"write changed read-only {addr:#05x}"

    # read-write fields
    await bench.write_ok(REG_IRQ_EN, 0xFFFFFFFF)
    assert await bench.read_ok(REG_IRQ_EN) & 1 == 1
    await bench.write_ok(REG_IRQ_EN, 0)
    assert await bench.read_ok(REG_IRQ_EN) & 1 == 0
    assert await bench.write_strobed(REG_IRQ_EN, 0xFFFFFFFF, 0b1110) == AxiResp.OKAY
    assert await bench.read_ok(REG_IRQ_EN) & 1 == 0, "a write with wstrb 1110 set IRQ_EN[0]"
    assert await bench.write_strobed(REG_IRQ_EN, 0x00000001, 0b0001) == AxiResp.OKAY
    assert await bench.read_ok(REG_IRQ_EN) & 1 == 1
    await bench.write_ok(REG_IRQ_EN, 0)
    value, resp = await bench.read(REG_PUSH)
    assert resp == AxiResp.OKAY and value == 0, f"PUSH read {value:#x} {resp}"

    # undefined addresses answer SLVERR and change nothing
    await bench.write_ok(REG_IRQ_EN, 1)
    for addr in UNDEFINED:
        _, resp = await bench.read(addr)
        assert resp == AxiResp.SLVERR, f"read of {addr:#05x} answered {resp}"
        resp = await bench.write(addr, 0xFFFFFFFF)
        assert resp == AxiResp.SLVERR, f"write of {addr:#05x} answered {resp}"
    assert await bench.read_ok(REG_IRQ_EN) == 1
    assert await bench.read_ok(REG_CTRL) == 0
    assert await bench.read_ok(REG_ERROR) == 0
    assert await bench.read_ok(REG_QLEVEL) == 0
    bench.assert_clean()


def rejected_job(addr, tag, m=3):
    return uj.Job(m=m, users=[(1, 1)], alpha=[1.0], sigma2=[1.0], power=1.0, h=None, iters=1, rounds=1,
                  tag=tag, addr_overrides={"desc": addr, "rec": addr + 0x140})


@cocotb.test()
async def test_refused_pushes(dut):
    bench = await fresh(dut)
    await bench.write_ok(REG_IRQ_EN, 1)
    base = SPARE_BASE

    # misaligned
    for low in (0x20, 0x01, 0x3C):
        resp, _ = await bench.push(base + low)
        assert resp == AxiResp.SLVERR, f"misaligned push answered {resp}"
        assert await bench.read_ok(REG_ERROR) == 0x2
        assert await bench.read_ok(REG_QLEVEL) == 0
        await bench.write_ok(REG_ERROR, 0x2)
        assert await bench.read_ok(REG_ERROR) == 0

    # 32 accepted with ENABLE clear, the 33rd refused
    jobs = [rejected_job(base + 0x200 * i, 0xA000 + i) for i in range(32)]
    bench.ram.written.clear()
    expected = [bench.load(job) for job in jobs]
    pushed = []
    for i, job in enumerate(jobs):
        resp, cycle = await bench.push(job.desc_addr)
        assert resp == AxiResp.OKAY, f"push {i + 1} answered {resp}"
        pushed.append(cycle)
        assert await bench.read_ok(REG_QLEVEL) == i + 1
    status = await bench.read_ok(REG_STATUS)
    assert status & 0x7 == 0x2, f"STATUS {status:#x} with 32 queued and ENABLE clear"
    extra = rejected_job(base + 0x200 * 32, 0xA0FF)
    bench.load(extra)
    resp, _ = await bench.push(extra.desc_addr)
    assert resp == AxiResp.SLVERR, f"push 33 answered {resp}"
    assert await bench.read_ok(REG_ERROR) == 0x1
    assert await bench.read_ok(REG_QLEVEL) == 32
    await ClockCycles(dut.clk, 200)
    assert not bench.ram.written, "the block wrote memory with ENABLE clear"
    assert bit(dut.irq) == 0

    # enabled, the 32 retire in push order, rejected with reason 1
    await bench.write_ok(REG_CTRL, 1)
    spans = [(job.desc_addr, job.desc_addr + 0x200) for job in jobs]
    failures = await bench.finish(jobs, expected, pushed, spans=spans, limit=JOB_WATCHDOG)
    report(failures)
    assert await bench.read_ok(REG_QLEVEL) == 0
    assert await bench.read_ok(REG_STATUS) & 0xF == 0x4
    assert await bench.read_ok(REG_ERROR) == 0x1
    await bench.write_ok(REG_ERROR, 0x3)
    assert await bench.read_ok(REG_ERROR) == 0
    bench.assert_clean()


@cocotb.test()
async def test_smoke_job(dut):
    bench = await fresh(dut)
    await bench.start()
    report(await bench.run_jobs([uniform_job(bench, 1, 8, 2, 2, 1)]))
    bench.assert_clean()


UNIFORM = [
    # seed, M, K, N_k, d_k, warm, SNR dB, P
    (2, 4, 1, 1, 1, False, 10.0, 1.0),
    (3, 4, 4, 1, 1, False, 20.0, 1.0),
    (4, 8, 2, 2, 2, True, 10.0, 4.0),
    (5, 8, 3, 3, 2, False, 0.0, 1.0),
    (6, 16, 4, 4, 2, False, 15.0, 0.25),
    (7, 16, 4, 4, 1, True, 5.0, 1.0),
    (8, 5, 2, 2, 2, True, 25.0, 2.0),
    (9, 12, 3, 4, 1, False, -5.0, 1.0),
    (10, 16, 2, 3, 2, False, 30.0, 16.0),
    (11, 7, 4, 1, 1, True, 10.0, 1.0),
]


@cocotb.test()
async def test_uniform_jobs(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    for seed, m, k, n, d, warm, snr, power in UNIFORM:
        if k * d > bench.build.l_max or m > bench.build.m_max:
            continue
        job = uniform_job(bench, seed, m, k, n, d, warm=warm, snr_db=snr, power=power)
        failures += await bench.run_jobs([job])
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_corner_jobs(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []

    # a budget that mu = 0 already meets
    job = uniform_job(bench, 5, 16, 1, 4, 1, snr_db=20.0)
    exp = bench.load(job)
    assert exp.mu == 0.0 and all(it.search.mu == 0.0 for it in exp.iterations)
    failures += await bench.run_jobs([job])

    # two users with identical channels: B is singular, the mu = 0 probe fails its pivot
    rng = np.random.default_rng(15)
    row = uj.cgauss(rng, (1, 8))
    h = np.vstack([row, row, uj.cgauss(rng, (1, 8))])
    job = uniform_job(bench, 15, 8, 3, 1, 1, snr_db=15.0, h=h)
    failures += await bench.run_jobs([job], strict_bits=[um.BIT_MU0_INFEASIBLE])

    # one weak user 40 dB below the others
    rng = np.random.default_rng(16)
    h = uj.cgauss(rng, (8, 12))
    h[6:, :] *= 0.01
    job = uniform_job(bench, 16, 12, 4, 2, 1, snr_db=10.0, h=h, iters=4)
    failures += await bench.run_jobs([job])

    # layers equal to M, with and without a warm start
    failures += await bench.run_jobs([uniform_job(bench, 17, 4, 2, 2, 2, snr_db=20.0)])
    failures += await bench.run_jobs([uniform_job(bench, 18, 6, 3, 2, 2, warm=True, snr_db=10.0)])

    # convergence test stops the job at iteration 3
    job = uniform_job(bench, 19, 8, 2, 2, 1, iters=6, threshold=0.1)
    assert bench.load(job).outcomes() == {(3, "converged", 3)}
    failures += await bench.run_jobs([job])

    # one search round leaves mu coarse, and the guard stops the job at iteration 4;
    # every probe before it is at least 10% away from P, so no quarter is in doubt
    job = uniform_job(bench, 17, 8, 4, 1, 1, snr_db=30.0, spread_db=20.0, iters=4, rounds=1)
    assert bench.load(job).outcomes() == {(3, "nonmonotone", 3)}
    failures += await bench.run_jobs([job])
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_mixed_jobs(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []

    # a single-antenna user beside two-stream users, 40 dB apart
    cases = [
        (91, 8, [(1, 1), (2, 2), (2, 2)], 0.0, 40.0),
        (92, 12, [(3, 2), (1, 1), (4, 1), (2, 2)], 20.0, 10.0),
    ]
    for seed, m, users, snr, spread in cases:
        rng = np.random.default_rng(seed)
        job = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, iters=3, rounds=5,
                            tag=0x900 + seed, base=bench.slot())
        failures += await bench.run_jobs([job])
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_back_to_back(dut):
    bench = await fresh(dut)
    await bench.start()
    jobs = [
        uniform_job(bench, 20, 8, 2, 2, 1),
        uniform_job(bench, 21, 4, 1, 2, 2, warm=True),
        uniform_job(bench, 22, 12, 3, 1, 1, snr_db=20.0),
    ]
    report(await bench.run_jobs(jobs))

    # two more pushed while ENABLE is clear, then released together
    await bench.write_ok(REG_CTRL, 0)
    jobs = [uniform_job(bench, 23, 6, 2, 1, 1), uniform_job(bench, 24, 4, 2, 2, 1)]
    bench.ram.written.clear()
    expected = [bench.load(job) for job in jobs]
    pushed = await bench.push_all(jobs)
    assert await bench.read_ok(REG_QLEVEL) == 2
    await bench.write_ok(REG_CTRL, 1)
    report(await bench.finish(jobs, expected, pushed, limit=2 * JOB_WATCHDOG))
    bench.assert_clean()


@cocotb.test()
async def test_backpressure(dut):
    bench = await fresh(dut)
    await bench.start()
    bench.backpressure(seed=3, busy=0.5)
    jobs = [
        uniform_job(bench, 40, 16, 2, 4, 2, warm=True),
        uniform_job(bench, 41, 12, 3, 2, 1),
        rejected_job(bench.slot(), 0x4242, m=70),
    ]
    report(await bench.run_jobs(jobs))
    bench.backpressure(seed=4, busy=0.8)
    report(await bench.run_jobs([uniform_job(bench, 42, 9, 2, 1, 1, iters=2)]))
    bench.assert_clean()


@cocotb.test()
async def test_bus_errors(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    cases = [
        ("descriptor", lambda job: (job.desc_addr + 64, job.desc_addr + 68), False),
        ("channel", lambda job: (job.h_addr + 64 + 4 * job.m, job.h_addr + 68 + 4 * job.m), False),
        ("warm V", lambda job: (job.v_in_addr + 64 + 4 * job.m, job.v_in_addr + 68 + 4 * job.m), True),
        ("output V", lambda job: (job.v_out_addr + 72, job.v_out_addr + 76), False),
        ("record", lambda job: (job.rec_addr + 32, job.rec_addr + 36), False),
    ]
    want = [um.ST_DESC_ERROR, um.ST_READ_ERROR, um.ST_READ_ERROR, um.ST_WRITE_ERROR, um.ST_WRITE_ERROR]
    for i, ((name, place, warm), code) in enumerate(zip(cases, want)):
        bad = uniform_job(bench, 70 + i, 8, 2, 2, 1, warm=warm, iters=2, rounds=3)
        good = uniform_job(bench, 80 + i, 6, 2, 1, 1, iters=2, rounds=3)
        bench.ram.error_ranges = [place(bad)]
        exp = bench.load(bad)
        assert exp.code == code, f"{name} error case gives model status {exp.status:#x}"
        failures += await bench.run_jobs([bad, good])
        bench.ram.error_ranges = []
    report(failures)
    bench.assert_clean()


def broken(bench, reason, seed):
    job = uniform_job(bench, seed, 8, 2, 2, 1, iters=1, rounds=1)
    if reason == um.RJ_M:
        job.m = 3
    elif reason == um.RJ_K:
        job.word_overrides[0] = job.desc_words()[0] & ~(0x1F << 8)
    elif reason == um.RJ_NRX:
        job.word_overrides[16] = (job.desc_words()[16] & ~0x7) | 5
    elif reason == um.RJ_NSTR:
        job.users = [(2, 1), (1, 2)]
    elif reason == um.RJ_LAYERS:
        job.m, job.users = 4, [(2, 2), (2, 2), (1, 1)]
        job.alpha, job.sigma2 = job.alpha + [1.0], job.sigma2 + [1.0]
    elif reason == um.RJ_ITERS:
        job.iters = 9
    elif reason == um.RJ_ROUNDS:
        job.word_overrides[0] = job.desc_words()[0] & ~(0xF << 20)
    elif reason == um.RJ_POWER:
        job.word_overrides[2] = 0xBF800000
    elif reason == um.RJ_ALPHA:
        job.word_overrides[17] = 0
    elif reason == um.RJ_SIGMA:
        job.word_overrides[18 + 4] = 0
    elif reason == um.RJ_THRESH:
        job.word_overrides[3] = 0xBF800000
    elif reason == um.RJ_H_ADDR:
        job.addr_overrides["h"] = job.h_addr + 0x20
    elif reason == um.RJ_V_ADDR:
        job.addr_overrides["v_out"] = job.v_out_addr + 0x4
    elif reason == um.RJ_REC_ADDR:
        job.addr_overrides["rec"] = job.rec_addr + 0x10
    return job


@cocotb.test()
async def test_rejects_then_good(dut):
    bench = await fresh(dut)
    await bench.start()
    failures = []
    reasons = [um.RJ_M, um.RJ_K, um.RJ_NRX, um.RJ_NSTR, um.RJ_LAYERS, um.RJ_ITERS, um.RJ_ROUNDS,
               um.RJ_POWER, um.RJ_ALPHA, um.RJ_SIGMA, um.RJ_THRESH, um.RJ_H_ADDR, um.RJ_V_ADDR,
               um.RJ_REC_ADDR]
    for i, reason in enumerate(reasons):
        bad = broken(bench, reason, 30 + i)
        good = uniform_job(bench, 50 + i, 4 + (i % 3) * 2, 1 + i % 2, 2, 1, iters=2, rounds=3)
        exp = um.run_job(bad.desc_words(), {}, bench.build)
        assert exp.reason == reason, f"stimulus for reason {reason} gives {exp.reason}"
        failures += await bench.run_jobs([bad, good])
    report(failures)
    bench.assert_clean()


# raises rst_n with a read of ID valid from the first cycle after; returns its result
async def release_with_read(bench):
    dut = bench.dut
    await RisingEdge(dut.clk)
    read = cocotb.start_soon(bench.read(REG_ID))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert bit(dut.s_axil_arvalid) == 1, "the read was not valid in the first cycle after reset"
    return await read


async def reset_mid_job(bench, fraction, seed):
    dut = bench.dut
    job = uniform_job(bench, seed, 12, 3, 2, 1, iters=3, rounds=6)
    bench.ram.written.clear()
    bench.load(job)
    start = bench.cycle
    report(await bench.run_jobs([job]))
    length = bench.cycle - start

    # the same job again, dropped part way
    bench.ram.written.clear()
    resp, _ = await bench.push(job.desc_addr)
    assert resp == AxiResp.OKAY
    await ClockCycles(dut.clk, max(1, int(fraction * length)))
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    bench.ram.written.clear()
    value, resp = await release_with_read(bench)
    assert resp == AxiResp.OKAY and value == ID_VALUE, f"ID read after reset gave {value:#x} {resp}"
    problems = await reset_values_hold(bench)
    assert not problems, "after reset: " + "; ".join(problems)

    # nothing of the dropped job may follow
    await ClockCycles(dut.clk, 2000)
    assert not bench.ram.written, f"{len(bench.ram.written)} bytes written after the reset"
    assert bit(dut.irq) == 0
    assert await bench.read_ok(REG_COMP_POP) == 0
    bench.log.info("reset at %d of %d cycles of the job", int(fraction * length), length)

    await bench.start()
    report(await bench.run_jobs([uniform_job(bench, seed + 1, 8, 2, 2, 2, warm=True)]))


@cocotb.test()
async def test_reset_mid_job(dut):
    bench = await fresh(dut)
    await bench.start()
    await reset_mid_job(bench, 0.1, 60)
    await reset_mid_job(bench, 0.6, 62)
    bench.assert_clean()
