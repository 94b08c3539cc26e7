import itertools

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import bf
import ust_job as uj
import ust_model as um
from port_bench import bit
from ust_bench import Bench
from ust_check import WSR_TOL, check_job, compare_line, describe

DESC_BYTES = 4 * um.DESC_WORDS
HDR_BYTES = 64


def report(failures):
    assert not failures, f"{len(failures)} check(s) failed:\n" + "\n".join(failures)


def tag_of(bench, case):
    return (0xE000 | (case << 8) | bench.next_slot) & 0xFFFF


# read footprint of the interface specification

def bursts(addr, beats, beat_bytes):
    out = []
    while beats:
        room = (4096 - addr % 4096) // beat_bytes
        length = min(16, beats, room)
        out.append((addr, length))
        addr += length * beat_bytes
        beats -= length
    return out


def matrix_beats(elements, beat_bytes):
    return HDR_BYTES // beat_bytes + -(-4 * elements // beat_bytes)


def expected_reads(job, beat_bytes):
    rows = sum(n for n, _ in job.users)
    layers = sum(d for _, d in job.users)
    out = bursts(job.desc_addr, DESC_BYTES // beat_bytes, beat_bytes)
    out += bursts(job.h_addr, matrix_beats(rows * job.m, beat_bytes), beat_bytes)
    if job.warm:
        out += bursts(job.v_in_addr, matrix_beats(layers * job.m, beat_bytes), beat_bytes)
    return out


# AR requests with their lengths and every R beat, in port order
class ReadLog:

    def __init__(self, bench):
        self.bench = bench
        self.ar = []
        self.r = []
        self._beats = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.bench.cycle
            if bit(dut.m_axi_arvalid) == 1 and bit(dut.m_axi_arready) == 1:
                addr = int(dut.m_axi_araddr.value)
                length = int(dut.m_axi_arlen.value) + 1
                self.ar.append((cycle, addr, length))
                self._beats += [addr] * length
            if bit(dut.m_axi_rvalid) == 1 and bit(dut.m_axi_rready) == 1:
                self.r.append((cycle, self._beats.pop(0) if self._beats else None))


def owner(jobs, addr):
    for idx, job in enumerate(jobs):
        lo, hi = Bench.slot_range(job)
        if lo <= addr < hi:
            return idx
    return None


# per job: its AR bursts against the footprint, and no read of a job before the last R beat of
# the job ahead of it
def read_order(jobs, log, beat_bytes):
    failures = []
    for idx, job in enumerate(jobs):
        got = [(addr, length) for _, addr, length in log.ar if owner(jobs, addr) == idx]
        want = expected_reads(job, beat_bytes)
        if got != want:
            failures.append(f"job {idx}: AR bursts {[(hex(a), n) for a, n in got]}, "
                            f"expected {[(hex(a), n) for a, n in want]}")
    owners = [owner(jobs, addr) for _, addr, _ in log.ar]
    if None in owners:
        failures.append("an AR outside every job's slot")
    elif owners != sorted(owners):
        failures.append(f"AR requests out of job order: {owners}")
    for idx in range(1, len(jobs)):
        last_r = max((cycle for cycle, addr in log.r if addr is not None and owner(jobs, addr) == idx - 1),
                     default=None)
        first_ar = min((cycle for cycle, addr, _ in log.ar if owner(jobs, addr) == idx), default=None)
        if last_r is None or first_ar is None:
            failures.append(f"job {idx - 1} or {idx} made no read")
        elif first_ar <= last_r:
            failures.append(f"job {idx}: first AR at cycle {first_ar}, last R beat of job {idx - 1} at {last_r}")
    return failures


def span(addr, elements):
    return addr, addr + HDR_BYTES + 4 * elements


# The job that runs first stores a V of 16 columns, the warm job behind it has an H of 514 beats
# and a warm V, and a small job follows.
def order_jobs(bench):
    rng = np.random.default_rng(811)
    first = uj.random_job(rng, 64, [(2, 2)] * 8, snr_db=10.0, iters=1, rounds=1, tag=tag_of(bench, 1),
                          base=bench.slot())
    rng = np.random.default_rng(812)
    warm = uj.random_job(rng, 64, [(4, 1)] * 16, snr_db=10.0, warm=True, iters=1, rounds=1,
                         tag=tag_of(bench, 2), base=bench.slot())
    rng = np.random.default_rng(813)
    last = uj.random_job(rng, 8, [(2, 1), (1, 1)], snr_db=10.0, iters=1, rounds=2, tag=tag_of(bench, 3),
                         base=bench.slot())
    return [first, warm, last]


# R beats of the warm job's H come one cycle in four; every other read runs unthrottled
def throttle_h(bench, job):
    lo, hi = span(job.h_addr, sum(n for n, _ in job.users) * job.m)
    channel = bench.ram.read_if.r_channel
    read_original = bench.ram.read_if._read
    seen = []

    async def read(address, length):
        if lo <= address < hi:
            if not seen:
                seen.append(bench.cycle)
                channel.set_pause_generator(itertools.cycle([True, True, True, False]))
        elif seen:
            channel.clear_pause_generator()
            channel.pause = False
        return await read_original(address, length)

    bench.ram.read_if._read = read
    return seen


# cycles from the push to the first AW of the V store, with the job alone
async def store_due(bench, job):
    bench.ram.written.clear()
    expected = bench.load(job)
    lo, hi = span(job.v_out_addr, sum(d for _, d in job.users) * job.m)
    first_aw = []

    async def watch():
        while True:
            await RisingEdge(bench.dut.clk)
            if bit(bench.dut.m_axi_awvalid) == 1 and bit(bench.dut.m_axi_awready) == 1:
                if lo <= int(bench.dut.m_axi_awaddr.value) < hi and not first_aw:
                    first_aw.append(bench.cycle)

    task = cocotb.start_soon(watch())
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed))
    task.cancel()
    return first_aw[0] - pushed[0]


async def run_order(bench, jobs, gap):
    seen = throttle_h(bench, jobs[1])
    log = ReadLog(bench)
    bench.ram.written.clear()
    expected = [bench.load(job) for job in jobs]
    log.start()
    pushed = await bench.push_all(jobs[:1])
    if gap:
        await ClockCycles(bench.dut.clk, gap)
    pushed += await bench.push_all(jobs[1:])
    failures = await bench.finish(jobs, expected, pushed)
    log.stop()
    return failures, log, pushed, seen


# The warm job is pushed so that its descriptor and H are read during the first job's store,
# and its H is still being read when the first job completes.
@cocotb.test()
async def test_reads_in_order_late_push(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = order_jobs(bench)
    lone = uj.Job(**{**jobs[0].__dict__, "tag": jobs[0].tag + 1, "base": bench.slot()})
    due = await store_due(bench, lone)

    completions = []
    original = bench.collect

    async def collect(count, limit=100_000):
        got = await original(count, limit)
        completions.extend(got)
        return got

    bench.collect = collect
    lead = 250
    failures, log, pushed, seen = await run_order(bench, jobs, due - lead)
    h_lo, h_hi = span(jobs[1].h_addr, sum(n for n, _ in jobs[1].users) * jobs[1].m)
    h_last = max(cycle for cycle, addr in log.r if addr is not None and h_lo <= addr < h_hi)
    bench.log.info("store due %d cycles after the first push; warm H throttled from %d, last H beat %d, "
                   "first completion %d", due, seen[0] - pushed[0], h_last - pushed[0],
                   completions[0][2] - pushed[0])
    assert seen and seen[0] < pushed[0] + due, "the warm job's H read began after the store was due"
    assert h_last > completions[0][2], "the warm job's H read ended before the first job completed"
    failures += read_order(jobs, log, bench.axi_bytes)
    report(failures)
    bench.assert_clean()


# The warm job is pushed right behind the first, while that one's descriptor is being read.
@cocotb.test()
async def test_reads_in_order_early_push(dut):
    bench = await Bench.create(dut)
    await bench.start()
    jobs = order_jobs(bench)
    failures, log, _, _ = await run_order(bench, jobs, 0)
    failures += read_order(jobs, log, bench.axi_bytes)
    report(failures)
    bench.assert_clean()


# A job's output V is the warm-start V of the next job and of the one after it. The address first
# holds a V that rates far lower, so a read of the old bytes shows in WSR_1.
@cocotb.test()
async def test_warm_start_from_previous_output(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(821)
    users = [(2, 1), (2, 1)]
    first = uj.random_job(rng, 8, users, snr_db=20.0, iters=4, rounds=4, tag=tag_of(bench, 4),
                          base=bench.slot())
    stale = np.zeros((8, 2), dtype=np.complex128)
    stale[0, :] = 0.5
    stale = bf.image_matrix(bf.matrix_image(stale.T), 2, 8).T
    jobs = [first]
    for case in (5, 6):
        job = uj.Job(**{**first.__dict__, "tag": tag_of(bench, case), "base": bench.slot(), "warm": True,
                        "v_warm": stale, "iters": 1, "rounds": 2})
        job.addr_overrides = {"v_in": first.v_out_addr}
        jobs.append(job)

    bench.ram.written.clear()
    before = [bench.load(job) for job in jobs]
    pushed = await bench.push_all(jobs)
    got = await bench.collect(len(jobs))
    assert len(got) == len(jobs), f"{len(got)} completions for {len(jobs)} jobs"

    # the two warm jobs against the model run on the memory as the first job left it
    after = [before[0]] + [um.run_job_at(job.desc_addr, bench.ram, bench.build) for job in jobs[1:]]
    failures = []
    for idx, (job, exp, (tag, status, irq_cycle)) in enumerate(zip(jobs, after, got)):
        obs = bench.observe(job, exp, (tag, status), bench.slot_range(job))
        bench.log.info("%s: %d cycles, status %#010x\n    %s", describe(job, exp), irq_cycle - pushed[idx],
                       status, compare_line(exp, obs))
        errors = check_job(exp, obs)
        if errors:
            failures.append(describe(job, exp) + "\n    " + "\n    ".join(errors))
        if idx:
            old, new = before[idx].wsr_all[0], exp.wsr_all[0]
            bench.log.info("    WSR_1 from the old bytes %.6g, from the first job's V %.6g", old, new)
            if abs(new - old) <= 10 * WSR_TOL * abs(new):
                failures.append(f"job {idx}: WSR_1 {old:.6g} from the old bytes is too close to {new:.6g}")
    report(failures)
    bench.assert_clean()
