import re
import struct
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

import bf
import ust_job as uj
import ust_model as um
from port_bench import (
    REG_BUILD2, REG_COMP_POP, REG_COMP_STATUS, REG_CTRL, REG_ERROR, REG_ID, REG_IRQ_EN, REG_IRQ_STATUS,
    REG_PUSH, REG_QLEVEL, REG_STATUS, bit, value_of,
)
from ust_bench import Bench, ID_VALUE

LATENCY_TARGET = 32_000
UTIL_TARGET = 0.75
FULL_JOB_WATCHDOG = 400_000
SEARCH_WATCHDOG = 20_000
RESET_ROUND = 5
STOP_BITS = um.BIT_NONMONOTONE | um.BIT_CONVERGED | um.BIT_SEARCH_FAIL
RTL_DIR = Path(__file__).resolve().parents[2] / "rtl"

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


def report(failures):
    assert not failures, f"{len(failures)} job(s) differ from the model:\n" + "\n".join(failures)


def tag_of(bench, case):
    return (0xC000 | (case << 6) | bench.next_slot) & 0xFFFF


# unit-norm row of (+-1 +-1j) / 4 entries scaled to M, exact in the block-floating layout
def exact_row(rng, m):
    return (rng.choice([-1.0, 1.0], m) + 1j * rng.choice([-1.0, 1.0], m)) * np.sqrt(1.0 / (2.0 * m))


def exact_job(bench, case, m, users, h, power, sigma2, alpha=None, iters=4, rounds=6, warm=False, v_warm=None):
    k = len(users)
    h = bf.image_matrix(bf.matrix_image(h), h.shape[0], m)
    return uj.Job(m=m, users=list(users), alpha=list(alpha or [1.0] * k), sigma2=[float(bf.wide(s)) for s in sigma2],
                  power=float(bf.wide(power)), h=h, iters=iters, rounds=rounds, warm=warm, v_warm=v_warm,
                  tag=tag_of(bench, case), base=bench.slot())


# K = 16 single-stream users of 4 rows at M = 64, gains spread over 40 dB, sigma^2 = 3.2 P
def full_size_job(bench, case, seed, power, iters):
    rng = np.random.default_rng(seed)
    job = uj.random_job(rng, 64, [(4, 1)] * 16, spread_db=40.0, power=power, iters=iters, rounds=6,
                        tag=tag_of(bench, case), base=bench.slot())
    job.sigma2 = [float(bf.wide(3.2 * power))] * 16
    return job


# edge counts of the memory port handshakes, sampled at every rising clock edge
class PortTimes:

    def __init__(self, bench):
        self.bench = bench
        self.ar = []
        self.r = []
        self.aw = []
        self.b = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if bit(dut.m_axi_arvalid) == 1 and bit(dut.m_axi_arready) == 1:
                self.ar.append(self.bench.cycle)
            if bit(dut.m_axi_rvalid) == 1 and bit(dut.m_axi_rready) == 1:
                self.r.append(self.bench.cycle)
            if bit(dut.m_axi_awvalid) == 1 and bit(dut.m_axi_awready) == 1:
                self.aw.append(self.bench.cycle)
            if bit(dut.m_axi_bvalid) == 1 and bit(dut.m_axi_bready) == 1:
                self.b.append(self.bench.cycle)


# AW and W handshakes of the register port, paired in order because it takes one write at a time
class RegisterWrites:

    def __init__(self, bench):
        self.bench = bench
        self.aw = []
        self.w = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    def handshakes(self, offset):
        return [(aw, w) for (aw, addr), w in zip(self.aw, self.w) if addr is not None and addr & 0xFFC == offset]

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if bit(dut.s_axil_awvalid) == 1 and bit(dut.s_axil_awready) == 1:
                self.aw.append((self.bench.cycle, value_of(dut.s_axil_awaddr)))
            if bit(dut.s_axil_wvalid) == 1 and bit(dut.s_axil_wready) == 1:
                self.w.append(self.bench.cycle)


def encodings(path, prefix):
    text = (RTL_DIR / path).read_text()
    found = re.findall(r"localparam\s*\[[^\]]*\]\s*(" + prefix + r"\w+)\s*=\s*\d+'d(\d+)\s*;", text)
    assert found, f"no {prefix} encodings found in {path}"
    return {name: int(value) for name, value in found}


# cycle-by-cycle phase of the running job, taken from the sequencer's and ust_pwr's own states
class Phases:

    def __init__(self, bench):
        self.bench = bench
        self.labels = {}
        self.task = None
        seq = encodings("ctl/ust_ctl_seq.v", "ST_")
        pwr = encodings("pwr/ust_pwr.v", "ST_")
        self.seq = seq
        self.pwr = pwr
        self.start_states = {seq[name] for name in ("ST_MF_CLR", "ST_MF", "ST_MEAS_CLR", "ST_MEAS")}
        self.scale_states = {seq[name] for name in ("ST_SCHK", "ST_SCL_CLR", "ST_SCL")}
        self.fixed = {
            seq["ST_G"]: "G",
            seq["ST_GRAM"]: "Gram",
            seq["ST_VX_CLR"]: "V = G^H X",
            seq["ST_VX"]: "V = G^H X",
            seq["ST_SCHK"]: "scale check",
            seq["ST_SCL_CLR"]: "scale pass",
            seq["ST_SCL"]: "scale pass",
            seq["ST_STORE_REQ"]: "V store",
            seq["ST_STORE"]: "V store",
            seq["ST_REC_REQ"]: "record",
            seq["ST_REC"]: "record",
            seq["ST_RETIRE"]: "completion",
        }
        self.probe0_states = {pwr[name] for name in ("ST_IDLE", "ST_PROBE0", "ST_PROBE0_WAIT")}

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    def _search(self, seq_dut, pwr_dut):
        pwr_state = int(pwr_dut.pwr_state.value)
        if pwr_state in self.probe0_states:
            return "mu = 0 probe"
        if pwr_state == self.pwr["ST_ARITH"]:
            return "bounds"
        if pwr_state == self.pwr["ST_ROUND"]:
            round_index = int(pwr_dut.pwr_round.value) + 1
            # a round lasts until its third probe leaves the solver, then its evaluation begins
            label = f"round {round_index}" if self.round_ends < 3 else f"after round {round_index}"
            self.round_ends += bit(pwr_dut.chol_done) == 1
            return label
        self.round_ends = 0
        if pwr_state in (self.pwr["ST_CLAMP"], self.pwr["ST_SPLIT"], self.pwr["ST_PLACE"]):
            round_index = int(pwr_dut.pwr_round.value)
            return "bounds" if round_index == 0 else f"after round {round_index}"
        if pwr_state == self.pwr["ST_DECIDE"]:
            return f"after round {int(pwr_dut.pwr_round.value) + 1}"
        return "search end"

    async def _run(self):
        dut = self.bench.dut
        seq_dut = dut.u_ctl.u_seq
        pwr_dut = dut.u_pwr
        seq = self.seq
        begun = False
        iteration = 0
        self.round_ends = 0
        while True:
            await RisingEdge(dut.clk)
            state = int(seq_dut.state.value)
            if state == seq["ST_IDLE"] or state == seq["ST_BEGIN"]:
                label = "completion" if begun and state == seq["ST_IDLE"] else "descriptor and H load"
                iteration = 0
            elif state in (seq["ST_LOAD_V_REQ"], seq["ST_LOAD_V"]) or state in self.start_states:
                label = "start"
            elif state in self.scale_states and bit(seq_dut.in_start) == 1:
                label = "start"
            else:
                if state == seq["ST_HV"]:
                    iteration = int(seq_dut.iter.value)
                    label = "user tail" if bit(seq_dut.mac_seen) == 1 else "HV"
                elif state == seq["ST_SRCH"]:
                    label = self._search(seq_dut, pwr_dut)
                else:
                    label = self.fixed.get(state, f"state {state}")
                if iteration and label not in ("V store", "record", "completion"):
                    label = (iteration, label)
            if state != seq["ST_IDLE"]:
                begun = True
            self.labels[self.bench.cycle] = label

    # per-phase cycles over [first, last), one column per iteration
    def report(self, first, last, log):
        job_rows = {}
        iteration_rows = {}
        for cycle in range(first, last):
            label = self.labels.get(cycle, "not sampled")
            if isinstance(label, tuple):
                row = iteration_rows.setdefault(label[1], {})
                row[label[0]] = row.get(label[0], 0) + 1
            else:
                job_rows[label] = job_rows.get(label, 0) + 1
        iterations = sorted({i for row in iteration_rows.values() for i in row})
        blank = " " * 8 * len(iterations)
        lines = ["%-24s%s%9s" % ("phase", "".join("%8s" % f"i = {i}" for i in iterations), "job")]
        head = [name for name in ("descriptor and H load", "start") if name in job_rows]
        for name in head:
            lines.append("%-24s%s%9d" % (name, blank, job_rows[name]))
        for name, row in iteration_rows.items():
            columns = "".join("%8d" % row.get(i, 0) for i in iterations)
            lines.append("%-24s%s%9d" % (name, columns, sum(row.values())))
        for name, cycles in job_rows.items():
            if name not in head:
                lines.append("%-24s%s%9d" % (name, blank, cycles))
        total = sum(job_rows.values()) + sum(sum(row.values()) for row in iteration_rows.values())
        lines.append("%-24s%s%9d" % ("total", blank, total))
        log.info("cycles by phase from the descriptor AR to the last B\n%s", "\n".join(lines))
        return job_rows.get("not sampled", 0)


# the model's probes that a rule of the search made infeasible, as (iteration, probe, cause)
def infeasible_probes(expected):
    return [(i, j, probe.cause) for i, it in enumerate(expected.iterations, 1)
            for j, probe in enumerate(it.search.probes) if not probe.feasible]


async def run_review_job(bench, job, cause, first_only=False):
    bench.ram.written.clear()
    expected = bench.load(job)
    found = [(i, j) for i, j, why in infeasible_probes(expected) if why == cause and (j == 0 or not first_only)]
    bench.log.info("probes of the model made infeasible by %s: %s", cause, found)
    assert found, f"no probe of the model is infeasible by {cause}, so the case is not exercised"
    pushed = await bench.push_all([job])
    report(await bench.finish([job], [expected], pushed, limit=FULL_JOB_WATCHDOG))


@cocotb.test()
async def test_case1_unit_budget(dut):
    bench = await Bench.create(dut)
    await bench.start()
    await run_review_job(bench, full_size_job(bench, 1, 101, 1.0, iters=8), "norm")
    bench.assert_clean()


@cocotb.test()
async def test_case2_large_budget(dut):
    bench = await Bench.create(dut)
    await bench.start()
    await run_review_job(bench, full_size_job(bench, 2, 101, 1024.0, iters=8), "saturation", first_only=True)
    bench.assert_clean()


@cocotb.test()
async def test_case3_mixed(dut):
    bench = await Bench.create(dut)
    await bench.start()
    failures = []
    for seed, power in ((301, 1.0), (302, 1.0), (303, 16.0), (304, 0.125)):
        rng = np.random.default_rng(seed)
        job = uj.random_job(rng, 8, [(1, 1), (2, 2), (2, 2)], snr_db=0.0, spread_db=40.0, power=power, iters=8,
                            rounds=6, tag=tag_of(bench, 3), base=bench.slot())
        failures += await bench.run_jobs([job])
    report(failures)
    bench.assert_clean()


@cocotb.test()
async def test_case13_aligned_users(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(13)
    m = 8

    # far and near user in one direction, Gram block [1, 2^10; 2^10, 2^20]
    far = exact_row(rng, m)
    third = uj.cgauss(rng, (1, m))[0]
    third *= np.sqrt(2.0**20 * 1e-4) / np.linalg.norm(third)
    job = exact_job(bench, 13, m, [(1, 1)] * 3, np.vstack([far, 1024.0 * far, third]), 1.0, [1.0] * 3)
    gram = (job.h @ job.h.conj().T)[:2, :2]
    assert np.array_equal(gram, np.array([[1.0, 2.0**10], [2.0**10, 2.0**20]])), f"Gram block {gram}"

    exp = bench.load(job)
    first = exp.iterations[0].search.probes[0]
    assert first.cause == "pivot" and first.fail_row == 1, f"probe 0 of the model: {first.cause} {first.fail_row}"
    report(await bench.run_jobs([job], strict_bits=[um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL]))
    bench.assert_clean()


@cocotb.test()
async def test_case14_identical_single_antenna(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(14)
    m = 8
    row = exact_row(rng, m)

    # warm start at 2^-20 P
    v_warm = uj.cgauss(rng, (m, 2))
    v_warm /= np.linalg.norm(v_warm)
    v_warm = bf.image_matrix(bf.matrix_image(v_warm.T), 2, m).T
    job = exact_job(bench, 14, m, [(1, 1)] * 2, np.vstack([row, row]), 2.0**20, [1.0, 1.0], warm=True,
                    v_warm=v_warm)
    assert abs(np.linalg.norm(job.h[0]) ** 2 - 1.0) < 1e-12
    report(await bench.run_jobs([job], strict_bits=[um.BIT_MU0_INFEASIBLE | um.BIT_SEARCH_FAIL]))
    bench.assert_clean()


def equal_rows_job(bench):
    rng = np.random.default_rng(15)
    row = uj.cgauss(rng, (1, 64))
    return exact_job(bench, 15, 64, [(2, 2)], np.vstack([row, row]), 1.0, [10.0**-5.4])


# every check but mu, which test_case15_mu compares
@cocotb.test()
async def test_case15_equal_rows(dut):
    bench = await Bench.create(dut)
    await bench.start()
    report(await bench.run_jobs([equal_rows_job(bench)], compare_mu=False))
    bench.assert_clean()


# B is singular up to rounding, so p at small mu and with it mu follow the rounding. The model's
# own run and the block can end far apart (mu 39.4 against 0.018), and the job passes only where
# the block matches a branch of the model at its open decisions.
@cocotb.test()
async def test_case15_mu(dut):
    bench = await Bench.create(dut)
    await bench.start()
    report(await bench.run_jobs([equal_rows_job(bench)]))
    bench.assert_clean()


@cocotb.test()
async def test_single_antenna_beside_two_stream(dut):
    bench = await Bench.create(dut)
    await bench.start()
    failures = []
    cases = [
        (401, 16, [(2, 2), (1, 1), (4, 2), (1, 1), (3, 2)], 10.0, 40.0, False),
        (402, 24, [(1, 1), (2, 2), (2, 2), (2, 2), (1, 1), (4, 2)], 20.0, 20.0, True),
        (403, 6, [(4, 2), (1, 1), (2, 2)], -5.0, 40.0, False),
    ]
    for seed, m, users, snr, spread, warm in cases:
        rng = np.random.default_rng(seed)
        job = uj.random_job(rng, m, users, snr_db=snr, spread_db=spread, warm=warm, iters=4, rounds=6,
                            tag=tag_of(bench, 4), base=bench.slot())
        failures += await bench.run_jobs([job])
    report(failures)
    bench.assert_clean()


async def release_with_read(bench):
    dut = bench.dut
    await RisingEdge(dut.clk)
    read = cocotb.start_soon(bench.read(REG_ID))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert bit(dut.s_axil_arvalid) == 1, "the read was not valid in the first cycle after reset"
    return await read


# sequencer state, ust_pwr state and round index, None while any of them is unknown
def search_state(dut):
    values = (value_of(dut.u_ctl.u_seq.state), value_of(dut.u_pwr.pwr_state), value_of(dut.u_pwr.pwr_round))
    return None if None in values else values


@cocotb.test()
async def test_reset_during_search(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(501)
    long_search = uj.random_job(rng, 12, [(2, 2)] * 4, snr_db=10.0, iters=1, rounds=10, tag=tag_of(bench, 5),
                                base=bench.slot())
    short_search = uj.Job(**{**long_search.__dict__, "rounds": 1, "tag": long_search.tag + 1,
                             "base": bench.slot()})
    phases = Phases(bench)
    searching = phases.seq["ST_SRCH"]
    in_round = phases.pwr["ST_ROUND"]

    # The reset falls 100 cycles into the fifth of the ten rounds. The states are read in the cycle
    # in which rst_n falls, so that a reset outside that round fails the test.
    bench.load(long_search)
    bench.ram.written.clear()
    resp, pushed = await bench.push(long_search.desc_addr)
    assert resp == AxiResp.OKAY
    search_start = None
    for _ in range(SEARCH_WATCHDOG):
        await RisingEdge(dut.clk)
        state = search_state(dut)
        if state and state[0] == searching and search_start is None:
            search_start = bench.cycle
        if state and state[0] == searching and state[1] == in_round and state[2] == RESET_ROUND - 1:
            break
    else:
        raise AssertionError(f"watchdog: round {RESET_ROUND} not reached within {SEARCH_WATCHDOG} cycles")
    round_start = bench.cycle
    await ClockCycles(dut.clk, 100)
    state = search_state(dut)
    dut.rst_n.value = 0
    bench.log.info("search from %d cycles after the push, round %d from %d, reset at %d", search_start - pushed,
                   RESET_ROUND, round_start - pushed, bench.cycle - pushed)
    assert state == (searching, in_round, RESET_ROUND - 1), (
        f"reset at sequencer state {state and state[0]}, search state {state and state[1]}, round index "
        f"{state and state[2]}, not in round {RESET_ROUND} of the search")
    assert not bench.ram.written, "the store began before the reset"
    await ClockCycles(dut.clk, 6)
    bench.ram.written.clear()
    value, resp = await release_with_read(bench)
    assert resp == AxiResp.OKAY and value == ID_VALUE, f"ID read after reset gave {value:#x} {resp}"
    for addr, want in RESET_VALUES.items():
        got = await bench.read_ok(addr)
        assert got == want, f"after reset {addr:#05x} = {got:#x}, reset value {want:#x}"

    # the dropped job leaves nothing behind
    await ClockCycles(dut.clk, 2000)
    assert not bench.ram.written, f"{len(bench.ram.written)} bytes written after the reset"
    assert bit(dut.irq) == 0

    await bench.start()
    again = uj.Job(**{**long_search.__dict__, "tag": long_search.tag + 2, "base": bench.slot()})
    report(await bench.run_jobs([again, uj.Job(**{**short_search.__dict__, "base": bench.slot()})]))
    bench.assert_clean()


@cocotb.test()
async def test_latency_full_size(dut):
    bench = await Bench.create(dut)
    await bench.start()
    rng = np.random.default_rng(601)
    job = uj.random_job(rng, 64, [(4, 1)] * 16, snr_db=10.0, iters=4, rounds=6, tag=tag_of(bench, 6),
                        base=bench.slot())
    bench.ram.written.clear()
    expected = bench.load(job)

    times = PortTimes(bench)
    phases = Phases(bench)
    writes = RegisterWrites(bench)
    times.start()
    phases.start()
    writes.start()
    pushed = await bench.push_all([job])
    writes.stop()
    failures = await bench.finish([job], [expected], pushed, limit=FULL_JOB_WATCHDOG)
    times.stop()
    phases.stop()
    assert times.ar and times.b, "no read or no write response seen on the memory port"
    push = writes.handshakes(REG_PUSH)
    assert len(push) == 1, f"PUSH handshakes (AW, W) seen: {push}"

    # the first AR of the descriptor read stands for the sequencer taking the entry
    latency = times.b[-1] - times.ar[0]
    bench.log.info("latency %d cycles from the descriptor AR to the last B, target %d (%d from the push)",
                   latency, LATENCY_TARGET, times.b[-1] - pushed[0])

    # the take follows the push, so a count from the push handshake bounds the latency from above
    push_start = min(push[0])
    bound = times.b[-1] - push_start
    bench.log.info("latency bound %d cycles from the PUSH handshake (AW %d, W %d) to the last B, target %d",
                   bound, push[0][0], push[0][1], LATENCY_TARGET)
    unsampled = phases.report(times.ar[0], times.b[-1], bench.log)
    assert unsampled == 0, f"{unsampled} cycles of the job have no phase"
    report(failures)

    # a job stopped early by the guard would understate the figure
    status, _, _, count = struct.unpack("<4I", bench.ram.read(job.rec_addr, 16))
    assert count == 4 and not status & STOP_BITS, f"job stopped early: status {status:#010x}, n {count}"
    assert latency <= LATENCY_TARGET, f"latency {latency} cycles, target {LATENCY_TARGET}"
    assert bound <= LATENCY_TARGET, f"latency bound {bound} cycles from the push, target {LATENCY_TARGET}"
    bench.assert_clean()


# HV and user tail cycles of each iteration within [first, last), keyed by iteration
def phase_by_iteration(phases, first, last, name):
    counts = {}
    for cycle in range(first, last):
        label = phases.labels.get(cycle)
        if label == name:
            counts[0] = counts.get(0, 0) + 1
        elif isinstance(label, tuple) and label[1] == name:
            counts[label[0]] = counts.get(label[0], 0) + 1
    return counts


async def hv_utilization(bench, lanes, m, users, iters, seed):
    job = uj.random_job(np.random.default_rng(seed), m, users, snr_db=10.0, iters=iters, rounds=6,
                        tag=tag_of(bench, 7), base=bench.slot())
    rows = sum(n for n, _ in users)
    layers = sum(d for _, d in users)
    bench.ram.written.clear()
    expected = bench.load(job)

    times = PortTimes(bench)
    phases = Phases(bench)
    times.start()
    phases.start()
    pushed = await bench.push_all([job])
    failures = await bench.finish([job], [expected], pushed, limit=FULL_JOB_WATCHDOG)
    times.stop()
    phases.stop()
    assert times.ar and times.b, "no read or no write response seen on the memory port"
    bench.log.info("M = %d, K = %d, N = %d, L = %d, %d iterations", m, len(users), rows, layers, iters)
    phases.report(times.ar[0], times.b[-1], bench.log)
    report(failures)

    # a job stopped early would leave iterations without an HV phase
    status, _, _, count = struct.unpack("<4I", bench.ram.read(job.rec_addr, 16))
    assert count == iters and not status & STOP_BITS, f"job stopped early: status {status:#010x}, n {count}"

    hv = phase_by_iteration(phases, times.ar[0], times.b[-1], "HV")
    tail = phase_by_iteration(phases, times.ar[0], times.b[-1], "user tail")
    assert len(hv) == iters, f"HV phases seen in iterations {sorted(hv)}, expected {iters}"
    macs = rows * layers * m
    figures = {}
    for iteration in sorted(hv):
        utilization = macs / (lanes * hv[iteration])
        figures[iteration] = utilization
        bench.log.info("M = %d iteration %d: HV %d cycles for %d complex MACs on %d lanes, utilization %.1f%%"
                       " (target %.0f%%), user tail %d cycles, %.1f%% over HV and tail", m, iteration,
                       hv[iteration], macs, lanes, 100 * utilization, 100 * UTIL_TARGET, tail.get(iteration, 0),
                       100 * macs / (lanes * (hv[iteration] + tail.get(iteration, 0))))
    return figures


# HV utilization in whole jobs of K_max users of 4 rows and one stream each, at M = 32 and at the
# build's M_max
@cocotb.test()
async def test_hv_utilization(dut):
    bench = await Bench.create(dut)
    await bench.start()
    build = bench.build
    lanes = (await bench.read_ok(REG_BUILD2)) & 0xFF
    assert lanes == build.lanes, f"BUILD2 gives {lanes} lanes, the {build.name} build has {build.lanes}"

    users = [(4, 1)] * build.k_max
    misses = []
    sizes = [32] if build.m_max == 32 else [32, build.m_max]
    for m in sizes:
        figures = await hv_utilization(bench, lanes, m, users, 2, 700 + m)
        for iteration, utilization in figures.items():
            if utilization < UTIL_TARGET:
                misses.append(f"M = {m} iteration {iteration}: {100 * utilization:.1f}%")
    assert not misses, f"HV utilization below {100 * UTIL_TARGET:.0f}%: " + ", ".join(misses)
    bench.assert_clean()
