import logging
import os
import random
import re
import struct
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from ctl_model import (
    BUILDS,
    CMD_NAMES,
    DCMD,
    MOP,
    PH,
    REG,
    Job,
    expect_job,
    irq_levels,
    wide,
)

warnings.filterwarnings("ignore", category=DeprecationWarning)

CLOCK_NS = 2.5
SEED = 20261220
WATCHDOG = 60000
UNITS = ("dma_rd", "dma_wr", "mac", "user", "pwr", "scale")


def build():
    name = cocotb.plusargs.get("ust_build")
    if name not in BUILDS:
        raise RuntimeError("plusarg +ust_build=large|small is required")
    return BUILDS[name]


def record_words(value):
    return [(value >> (32 * w)) & 0xFFFFFFFF for w in range(16)]


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.b = build()
        self.rng = random.Random(SEED)
        self.cycle = 0
        self.jobs_by_addr = {}
        self.fetch = None
        self.cur = None
        self.fetch_index = -1
        self.run_index = -1
        self.take_context = False
        self.events = []
        self.records = []
        self.contexts = []
        self.gens = {name: None for name in UNITS}
        self.protocol_errors = []
        self.delay_max = 5
        self.shuffle_desc = False
        self.hooks = []
        self.probes = []
        self.drive_idle()
        dut.rst_n.value = 0
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False
        )
        logging.getLogger("cocotb.ust_ctl.s_axil").setLevel(logging.WARNING)
        cocotb.start_soon(self.run())

    def drive_idle(self):
        d = self.dut
        for name in (
            "dma_rd_done",
            "dma_rd_err",
            "dma_wr_done",
            "dma_wr_err",
            "dma_desc_valid",
            "dma_desc_word",
            "dma_desc_data",
            "mac_done",
            "user_done",
            "user_wsr",
            "user_guard_fail",
            "user_converged",
            "user_numeric",
            "pwr_done",
            "pwr_mu",
            "pwr_mu0_infeasible",
            "pwr_search_fail",
            "pwr_scale_done",
            "pwr_scale_run",
            "pwr_scale",
            "pwr_scale_second",
            "pwr_scale_split",
        ):
            getattr(d, name).value = 0

    def drop_units(self):
        self.gens = {name: None for name in UNITS}
        self.fetch = None
        self.cur = None
        self.drive_idle()

    async def power_on(self):
        # an edge on rst_n before the clock starts, so a random start state is reset at once
        self.dut.rst_n.value = 1
        await Timer(0.5, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(0.5, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())

    async def reset(self, cycles=4):
        d = self.dut
        await FallingEdge(d.clk)
        d.rst_n.value = 0
        self.drop_units()
        for _ in range(cycles):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        for _ in range(2):
            await FallingEdge(d.clk)

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    def delay(self):
        return self.rng.randint(0, self.delay_max)

    # unit emulations, one step a cycle at the falling edge
    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG:
                raise RuntimeError("cycle watchdog")
            for probe in self.probes:
                probe(self.cycle)
            if int(d.rst_n.value) == 0:
                continue
            if self.take_context:
                self.contexts.append(self.snapshot())
                self.take_context = False
            # the job ahead becomes the running job
            if int(d.seq_promote.value):
                self.cur = self.fetch
                self.run_index = self.fetch_index
                self.take_context = True
            for name in UNITS:
                gen = self.gens[name]
                if gen is not None:
                    try:
                        next(gen)
                    except StopIteration:
                        self.gens[name] = None
            self.sample_starts()

    def add_event(self, event, index=None):
        self.events.append((self.cycle, event, self.run_index if index is None else index))
        for hook in self.hooks:
            hook(self.cycle, event)

    def start_unit(self, name, gen):
        if self.gens[name] is not None:
            self.protocol_errors.append((self.cycle, name))
        self.gens[name] = gen

    def sample_starts(self):
        d = self.dut
        phase = int(d.ctl_phase.value)
        if int(d.ctl_mem_vexp_clear.value):
            self.add_event(("clr", int(d.ctl_mem_vexp_buf.value), phase))
        for side in ("rd", "wr"):
            if int(getattr(d, f"ctl_dma_{side}_start").value):
                self.sample_dma(side, phase)
        if int(d.ctl_mac_start.value):
            op = int(d.ctl_mac_op.value)
            hbuf = int(d.ctl_mac_hbuf.value) if op in (MOP["HV"], MOP["G"], MOP["MF"]) else None
            vbuf = None if op in (MOP["G"], MOP["GRAM"]) else int(d.ctl_mac_vbuf.value)
            scale = int(d.ctl_mac_scale.value) if op in (MOP["SCALE"], MOP["RESCALE"]) else None
            self.add_event(("mac", op, hbuf, vbuf, scale, phase))
            self.start_unit("mac", self.serve_done(d.mac_done))
        if int(d.ctl_user_start.value):
            it = int(d.ctl_user_iter.value)
            self.add_event(("user", it, phase))
            self.start_unit("user", self.serve_user(self.cur, it))
        if int(d.ctl_pwr_start.value):
            self.add_event(("pwr", phase))
            self.start_unit("pwr", self.serve_pwr(self.cur))
        if int(d.ctl_pwr_scale_start.value):
            force = int(d.ctl_pwr_scale_force.value)
            self.add_event(("scale", force, phase))
            self.start_unit("scale", self.serve_scale(self.cur, force))

    def sample_dma(self, side, phase):
        d = self.dut
        cmd = int(getattr(d, f"ctl_dma_{side}_cmd").value)
        addr = int(getattr(d, f"ctl_dma_{side}_addr").value)
        if (side == "wr") != (cmd in (DCMD["STORE_V"], DCMD["RECORD"])):
            self.protocol_errors.append((self.cycle, f"command {cmd} on the {side} port"))
        buf = None
        if cmd in (DCMD["LOAD_H"], DCMD["LOAD_V"], DCMD["STORE_V"]):
            buf = int(getattr(d, f"ctl_dma_{side}_buf").value)
        ahead = cmd in (DCMD["DESC"], DCMD["LOAD_H"])
        if cmd == DCMD["DESC"]:
            self.fetch = self.jobs_by_addr.get(addr)
            self.fetch_index += 1
            if self.fetch is not None:
                self.fetch.reset_counters()
        if cmd == DCMD["RECORD"]:
            self.records.append((addr, record_words(int(d.ctl_dma_record.value))))
        if cmd == DCMD["LOAD_H"]:
            # a load carries the dimensions of the job ahead
            given = (int(d.ctl_dma_rd_cols.value), int(d.ctl_dma_rd_rows.value))
            dims = None
            if self.fetch is not None:
                rows = sum(user[0] for user in self.fetch.users[: self.fetch.k])
                dims = (self.fetch.m & 0x7F, rows & 0x7F)
            if dims != given:
                self.protocol_errors.append((self.cycle, "LOAD_H dimensions", given))
        self.add_event(("dma", cmd, addr, buf, phase), self.fetch_index if ahead else None)
        self.start_unit(f"dma_{side}", self.serve_dma(self.fetch if ahead else self.cur, cmd, side))

    def snapshot(self):
        d = self.dut
        names = (
            "ctl_job_m",
            "ctl_job_k",
            "ctl_job_l",
            "ctl_job_n",
            "ctl_job_p",
            "ctl_job_thr",
            "ctl_job_iters",
            "ctl_job_rounds",
            "ctl_user_nrx",
            "ctl_user_nstr",
            "ctl_user_row0",
            "ctl_user_layer0",
            "ctl_user_alpha",
            "ctl_user_sigma2",
            "ctl_layer_user",
            "ctl_row_user",
        )
        return {name: int(getattr(d, name).value) for name in names}

    def wait_gen(self, n):
        for _ in range(n):
            yield

    def serve_done(self, done):
        yield from self.wait_gen(self.delay())
        done.value = 1
        yield
        done.value = 0

    def serve_dma(self, job, cmd, side):
        d = self.dut
        err = job is None or CMD_NAMES[cmd] in job.faults
        if cmd == DCMD["DESC"] and job is not None:
            yield from self.wait_gen(self.delay())
            words = job.words()
            order = list(range(len(words)))
            if self.shuffle_desc:
                self.rng.shuffle(order)
            for count, index in enumerate(order):
                if err and count == 40:
                    break
                d.dma_desc_valid.value = 1
                d.dma_desc_word.value = index
                d.dma_desc_data.value = words[index]
                yield
            d.dma_desc_valid.value = 0
        delay = self.delay()
        if job is not None:
            delay = job.dma_delay.get(CMD_NAMES[cmd], delay)
        yield from self.wait_gen(delay)
        done = getattr(d, f"dma_{side}_done")
        error = getattr(d, f"dma_{side}_err")
        done.value = 1
        error.value = int(err)
        yield
        done.value = 0
        error.value = 0

    def serve_user(self, job, it):
        d = self.dut
        wsr, guard, conv, numeric = job.user_result(it)
        yield from self.wait_gen(self.delay())
        d.user_wsr.value = wide(wsr)
        d.user_guard_fail.value = guard
        d.user_converged.value = conv
        d.user_numeric.value = numeric
        d.user_done.value = 1
        yield
        d.user_done.value = 0

    def serve_pwr(self, job):
        d = self.dut
        mu, mu0, fail = job.search_result()
        yield from self.wait_gen(job.search_delay or self.delay())
        d.pwr_mu.value = wide(mu)
        d.pwr_mu0_infeasible.value = mu0
        d.pwr_search_fail.value = fail
        d.pwr_done.value = 1
        yield
        d.pwr_done.value = 0

    def serve_scale(self, job, force):
        d = self.dut
        run, scale, second, split = job.scale_result(force)
        yield from self.wait_gen(self.delay())
        d.pwr_scale_run.value = run
        d.pwr_scale.value = wide(scale)
        d.pwr_scale_second.value = wide(second)
        d.pwr_scale_split.value = split
        d.pwr_scale_done.value = 1
        yield
        d.pwr_scale_done.value = 0
        # the factors and the split flag are valid with the done pulse only
        d.pwr_scale.value = 0xFFFF_FFFF
        d.pwr_scale_second.value = 0xFFFF_FFFF
        d.pwr_scale_split.value = 1

    # register access
    async def write(self, addr, value):
        resp = await self.axil.write(addr, value.to_bytes(4, "little"))
        return resp.resp

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    async def read_ok(self, addr):
        value, resp = await self.read(addr)
        assert resp == AxiResp.OKAY, f"read 0x{addr:03x} answered {resp}"
        return value

    async def write_ok(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == AxiResp.OKAY, f"write 0x{addr:03x} answered {resp}"

    def add_job(self, job):
        self.jobs_by_addr[job.desc_addr] = job

    async def push(self, job):
        self.add_job(job)
        return await self.write(REG["PUSH"], job.desc_addr)

    async def take_completions(self, count, limit=40000):
        out = []
        start = self.cycle
        while len(out) < count:
            assert self.cycle - start < limit, f"only {len(out)} of {count} completions"
            status = await self.read_ok(REG["STATUS"])
            if status & 0x8:
                word = await self.read_ok(REG["COMP_STATUS"])
                pop = await self.read_ok(REG["COMP_POP"])
                assert pop >> 31 == 1, "COMP_POP not valid while a completion waits"
                out.append((pop & 0xFFFF, word))
            else:
                await self.cycles(8)
        return out

    async def take_waiting(self):
        out = []
        while (await self.read_ok(REG["STATUS"])) & 0x8:
            word = await self.read_ok(REG["COMP_STATUS"])
            pop = await self.read_ok(REG["COMP_POP"])
            assert pop >> 31 == 1, "COMP_POP not valid while a completion waits"
            out.append((pop & 0xFFFF, word))
        return out

    def job_groups(self):
        """Events of each job in fetch order, those of the job ahead included."""
        groups = {}
        for cycle, event, index in self.events:
            if index >= 0:
                groups.setdefault(index, []).append((cycle, event))
        return [groups[index] for index in sorted(groups)]


async def setup(dut):
    tb = Tb(dut)
    await tb.power_on()
    await tb.reset()
    return tb


def fetch_free(event):
    """The job ahead is fetched in any phase and into either H buffer, so both are masked."""
    if event[0] == "dma" and event[1] in (DCMD["DESC"], DCMD["LOAD_H"]):
        return event[:3] + (None if event[1] == DCMD["DESC"] else "H", None)
    if event[0] == "mac" and event[2] is not None:
        return event[:2] + ("H",) + event[3:]
    return event


def check_group(tb, job, group, expected_events):
    hbufs = {event[3] for _, event in group if event[0] == "dma" and event[1] == DCMD["LOAD_H"]}
    hbufs |= {event[2] for _, event in group if event[0] == "mac" and event[2] is not None}
    assert len(hbufs) <= 1, f"job {job.tag:#x} loads and reads H buffers {hbufs}"
    expected_events = [fetch_free(event) for event in expected_events]
    got = [fetch_free(event) for _, event in group]
    for index, (want, have) in enumerate(zip(expected_events, got)):
        assert want == have, f"job {job.tag:#x} event {index}: expected {want}, got {have}"
    assert len(got) == len(expected_events), (
        f"job {job.tag:#x}: {len(got)} events, expected {len(expected_events)}: {got[len(expected_events):]}"
    )
    # ust_user starts in the cycle of the HV op
    for index, (cycle, event) in enumerate(group):
        if event[0] == "user":
            prev_cycle, prev = group[index - 1]
            assert prev[0] == "mac" and prev[1] == MOP["HV"] and prev_cycle == cycle


async def run_and_check(tb, jobs, enable=True):
    """Push jobs, run them, and compare commands, records and completions with the model."""
    first_group = len(tb.job_groups())
    first_record = len(tb.records)
    done = []
    for count, job in enumerate(jobs):
        if count == 32:
            if enable:
                await tb.write_ok(REG["CTRL"], 1)
            enable = False
        # completions are taken while pushing, or a full FIFO would hold the queue
        while count >= 32 and await tb.read_ok(REG["QLEVEL"]) == 32:
            done += await tb.take_waiting()
            await tb.cycles(16)
        resp = await tb.push(job)
        assert resp == AxiResp.OKAY
    if enable:
        await tb.write_ok(REG["CTRL"], 1)
    done += await tb.take_completions(len(jobs) - len(done))
    await tb.cycles(4)
    groups = tb.job_groups()[first_group:]
    assert len(groups) == len(jobs), f"{len(groups)} jobs ran, expected {len(jobs)}"
    records = tb.records[first_record:]
    expected_records = []
    for job, group in zip(jobs, groups):
        events, record, completion = expect_job(job, tb.b)
        check_group(tb, job, group, events)
        if record is not None:
            expected_records.append((job.rec_addr, record))
        assert done.pop(0) == completion, f"job {job.tag:#x} completion"
    assert records == expected_records
    assert not tb.protocol_errors, f"start while busy: {tb.protocol_errors}"


def good_job(tag, index, **kw):
    kw.setdefault("iters", 1)
    return Job(tag, index, **kw)


@cocotb.test()
async def test_reset_values(dut):
    tb = Tb(dut)
    await tb.power_on()
    await tb.cycles(3)
    assert int(dut.s_axil_awready.value) == 0
    assert int(dut.s_axil_wready.value) == 0
    assert int(dut.s_axil_arready.value) == 0
    assert int(dut.s_axil_bvalid.value) == 0
    assert int(dut.s_axil_rvalid.value) == 0
    assert int(dut.irq.value) == 0
    dut.rst_n.value = 1
    await tb.cycles(2)
    b = tb.b
    expected = {
        "ID": 0x55535457,
        "BUILD": b.m_max | b.l_max << 8 | b.k_max << 16 | b.n_max << 24,
        "BUILD2": b.lanes | b.axi_bytes << 8 | b.build_id << 16,
        "CTRL": 0,
        "STATUS": 0x4,
        "PUSH": 0,
        "QLEVEL": 0,
        "COMP_STATUS": 0,
        "COMP_POP": 0,
        "IRQ_EN": 0,
        "IRQ_STATUS": 0,
        "ERROR": 0,
    }
    for name, value in expected.items():
        got = await tb.read_ok(REG[name])
        assert got == value, f"{name} reads {got:#x}, expected {value:#x}"
    assert int(dut.irq.value) == 0
    assert int(dut.ctl_phase.value) == PH["IDLE"]


@cocotb.test()
async def test_access_rules(dut):
    tb = await setup(dut)
    for addr in (0x00C, 0x034, 0x038, 0x100, 0x800, 0xFFC):
        value, resp = await tb.read(addr)
        assert resp == AxiResp.SLVERR, f"read of 0x{addr:03x}"
        assert await tb.write(addr, 0xFFFFFFFF) == AxiResp.SLVERR, f"write of 0x{addr:03x}"
    # read-only registers ignore writes
    for name in ("ID", "BUILD", "BUILD2", "STATUS", "QLEVEL", "COMP_STATUS", "COMP_POP"):
        before = await tb.read_ok(REG[name])
        await tb.write_ok(REG[name], 0xFFFFFFFF if before == 0 else 0)
        assert await tb.read_ok(REG[name]) == before, name
    assert await tb.read_ok(REG["PUSH"]) == 0
    # undefined writes changed nothing
    for name in ("CTRL", "IRQ_EN", "IRQ_STATUS", "ERROR", "QLEVEL"):
        assert await tb.read_ok(REG[name]) == 0, name
    # only the enabled bytes are written
    for name in ("CTRL", "IRQ_EN"):
        resp = await tb.axil.write(REG[name] + 1, b"\x01")
        assert resp.resp == AxiResp.OKAY
        assert await tb.read_ok(REG[name]) == 0, f"{name} written through byte 1"
        resp = await tb.axil.write(REG[name], b"\x01")
        assert await tb.read_ok(REG[name]) == 1, name
        resp = await tb.axil.write(REG[name] + 2, b"\x00\x00")
        assert await tb.read_ok(REG[name]) == 1, f"{name} cleared through bytes 2 and 3"
        await tb.write_ok(REG[name], 0xFFFFFFFE)
        assert await tb.read_ok(REG[name]) == 0, name
        await tb.write_ok(REG[name], 0xFFFFFFFF)
        assert await tb.read_ok(REG[name]) == 1, f"{name} reads only bit 0"
        await tb.write_ok(REG[name], 0)
    # a push with its low byte disabled takes zeros there
    job = good_job(0x51, 0)
    tb.add_job(job)
    resp = await tb.axil.write(REG["PUSH"] + 1, (job.desc_addr >> 8).to_bytes(3, "little"))
    assert resp.resp == AxiResp.OKAY
    assert await tb.read_ok(REG["QLEVEL"]) == 1
    await tb.write_ok(REG["CTRL"], 1)
    done = await tb.take_completions(1)
    events, _, completion = expect_job(job, tb.b)
    assert done == [completion]
    check_group(tb, job, tb.job_groups()[0], events)


@cocotb.test()
async def test_push_refused(dut):
    tb = await setup(dut)
    jobs = [Job(0x100 + i, i, m=2) for i in range(32)]
    # misaligned push on an empty queue
    assert await tb.write(REG["PUSH"], jobs[0].desc_addr + 0x20) == AxiResp.SLVERR
    assert await tb.read_ok(REG["ERROR"]) == 0x2
    assert await tb.read_ok(REG["QLEVEL"]) == 0
    assert await tb.read_ok(REG["STATUS"]) == 0x4
    await tb.write_ok(REG["ERROR"], 0x2)
    assert await tb.read_ok(REG["ERROR"]) == 0
    for index, job in enumerate(jobs):
        assert await tb.push(job) == AxiResp.OKAY
        assert await tb.read_ok(REG["QLEVEL"]) == index + 1
    assert await tb.read_ok(REG["STATUS"]) == 0x2
    extra = Job(0x1FF, 40, m=2)
    assert await tb.push(extra) == AxiResp.SLVERR
    assert await tb.read_ok(REG["ERROR"]) == 0x1
    assert await tb.write(REG["PUSH"], extra.desc_addr + 4) == AxiResp.SLVERR
    assert await tb.read_ok(REG["ERROR"]) == 0x3
    assert await tb.read_ok(REG["QLEVEL"]) == 32
    await tb.write_ok(REG["ERROR"], 0x1)
    assert await tb.read_ok(REG["ERROR"]) == 0x2
    await tb.write_ok(REG["ERROR"], 0x2)
    assert await tb.read_ok(REG["ERROR"]) == 0
    await tb.write_ok(REG["CTRL"], 1)
    done = await tb.take_completions(32)
    assert done == [expect_job(job, tb.b)[2] for job in jobs]
    assert [g[0][1][2] for g in tb.job_groups()] == [job.desc_addr for job in jobs]
    assert await tb.read_ok(REG["STATUS"]) == 0x4


@cocotb.test()
async def test_w1c_collision(dut):
    """A completion in the cycle of a one-to-clear of IRQ_STATUS leaves the bit set."""
    tb = await setup(dut)
    seen = {"wr": [], "push": [], "rd": []}

    def probe(cycle):
        if int(dut.u_regs.wr_exec.value):
            seen["wr"].append(cycle)
        if int(dut.u_regs.rd_exec.value):
            seen["rd"].append(cycle)
        if int(dut.seq_comp_push.value):
            seen["push"].append(cycle)

    tb.probes.append(probe)
    await tb.write_ok(REG["CTRL"], 1)
    hit = 0
    for offset in range(12):
        await tb.write_ok(REG["IRQ_STATUS"], 1)
        assert await tb.read_ok(REG["IRQ_STATUS"]) == 0
        job = Job(0x200 + offset, offset, m=2)
        fire = []

        def hook(cycle, event, fire=fire, offset=offset):
            if event[0] == "dma" and event[1] == DCMD["RECORD"] and not fire:
                fire.append(cycle + offset)

        tb.hooks = [hook]
        for key in seen:
            seen[key].clear()
        assert await tb.push(job) == AxiResp.OKAY
        while not fire:
            await tb.cycles(1)
        while tb.cycle < fire[0]:
            await tb.cycles(1)
        await tb.write_ok(REG["IRQ_STATUS"], 1)
        done = await tb.take_completions(1)
        assert done == [expect_job(job, tb.b)[2]]
        write_cycle = seen["wr"][-1]
        push_cycle = seen["push"][0]
        expected = 0 if write_cycle > push_cycle else 1
        hit += write_cycle == push_cycle
        got = await tb.read_ok(REG["IRQ_STATUS"])
        assert got == expected, f"offset {offset}: write {write_cycle}, set {push_cycle}"
    assert hit >= 1, "no offset met the completion"
    tb.hooks = []

    # read and write of IRQ_STATUS in one cycle: the read sees the clear
    job = Job(0x2FF, 20, m=2)
    assert await tb.push(job) == AxiResp.OKAY
    assert await tb.take_completions(1) == [expect_job(job, tb.b)[2]]
    assert await tb.read_ok(REG["IRQ_STATUS"]) == 1
    for key in seen:
        seen[key].clear()
    write_op = cocotb.start_soon(tb.axil.write(REG["IRQ_STATUS"], (1).to_bytes(4, "little")))
    read_op = cocotb.start_soon(tb.axil.read(REG["IRQ_STATUS"], 4))
    await write_op
    read_resp = await read_op
    assert seen["wr"] == seen["rd"], f"write {seen['wr']} and read {seen['rd']} apart"
    assert int.from_bytes(read_resp.data, "little") == 0

    # the same for ERROR, clearing one of two bits
    await tb.write_ok(REG["CTRL"], 0)
    assert await tb.write(REG["PUSH"], 0x1004) == AxiResp.SLVERR
    for _ in range(32):
        assert await tb.write(REG["PUSH"], 0x1000) == AxiResp.OKAY
    assert await tb.write(REG["PUSH"], 0x1000) == AxiResp.SLVERR
    assert await tb.read_ok(REG["ERROR"]) == 0x3
    for key in seen:
        seen[key].clear()
    write_op = cocotb.start_soon(tb.axil.write(REG["ERROR"], (1).to_bytes(4, "little")))
    read_op = cocotb.start_soon(tb.axil.read(REG["ERROR"], 4))
    await write_op
    read_resp = await read_op
    assert seen["wr"] == seen["rd"], f"write {seen['wr']} and read {seen['rd']} apart"
    assert int.from_bytes(read_resp.data, "little") == 0x2
    assert await tb.read_ok(REG["ERROR"]) == 0x2


@cocotb.test()
async def test_push_pop_collision(dut):
    """A push in the cycle the sequencer takes an entry from a full queue is refused."""
    tb = await setup(dut)
    seen = {"wr": [], "pop": [], "record": []}
    record_delay = 120

    def probe(cycle):
        if int(dut.u_regs.wr_exec.value):
            seen["wr"].append(cycle)
        if int(dut.seq_q_pop.value):
            seen["pop"].append(cycle)

    def hook(cycle, event):
        if event[0] == "dma" and event[1] == DCMD["RECORD"]:
            seen["record"].append(cycle)

    tb.probes.append(probe)
    tb.hooks.append(hook)
    jobs = [Job(0xA000 + i, i, m=2, dma_delay={"RECORD": record_delay}) for i in range(64)]
    accepted = jobs[:32]
    for job in accepted:
        assert await tb.push(job) == AxiResp.OKAY
    await tb.write_ok(REG["CTRL"], 1)
    following = 32
    done = []
    hit = 0
    for offset in range(-4, 10):
        done += await tb.take_waiting()
        count = len(seen["record"])
        while len(seen["record"]) == count:
            await tb.cycles(1)
        record_cycle = seen["record"][-1]
        # the next entry is taken as the record starts, so the queue is filled again behind it
        while await tb.read_ok(REG["QLEVEL"]) < 32:
            assert await tb.push(jobs[following]) == AxiResp.OKAY
            accepted.append(jobs[following])
            following += 1
        assert await tb.read_ok(REG["QLEVEL"]) == 32
        while tb.cycle < record_cycle + record_delay + offset:
            await tb.cycles(1)
        resp = await tb.push(jobs[following])
        write_cycle = seen["wr"][-1]
        while not seen["pop"] or seen["pop"][-1] < record_cycle + record_delay // 2:
            await tb.cycles(1)
        pop_cycle = seen["pop"][-1]
        hit += write_cycle == pop_cycle
        if write_cycle <= pop_cycle:
            assert resp == AxiResp.SLVERR, f"offset {offset}: push {write_cycle}, pop {pop_cycle}"
            assert await tb.read_ok(REG["ERROR"]) == 0x1
            await tb.write_ok(REG["ERROR"], 0x1)
        else:
            assert resp == AxiResp.OKAY, f"offset {offset}: push {write_cycle}, pop {pop_cycle}"
            accepted.append(jobs[following])
            following += 1
    assert hit >= 1, "no offset met the pop"
    done += await tb.take_completions(len(accepted) - len(done))
    assert done == [expect_job(job, tb.b)[2] for job in accepted]


@cocotb.test()
async def test_comp_pop_race(dut):
    """A COMP_POP read in the cycle a completion enters an empty FIFO returns not valid."""
    tb = await setup(dut)
    seen = {"rd": [], "push": []}

    def probe(cycle):
        if int(dut.u_regs.rd_exec.value):
            seen["rd"].append(cycle)
        if int(dut.seq_comp_push.value):
            seen["push"].append(cycle)

    tb.probes.append(probe)
    await tb.write_ok(REG["CTRL"], 1)
    hit = 0
    for offset in range(12):
        job = Job(0x300 + offset, offset, m=2)
        fire = []

        def hook(cycle, event, fire=fire, offset=offset):
            if event[0] == "dma" and event[1] == DCMD["RECORD"] and not fire:
                fire.append(cycle + offset)

        tb.hooks = [hook]
        seen["rd"].clear()
        seen["push"].clear()
        assert await tb.push(job) == AxiResp.OKAY
        while not fire:
            await tb.cycles(1)
        while tb.cycle < fire[0]:
            await tb.cycles(1)
        pop = await tb.read_ok(REG["COMP_POP"])
        read_cycle = seen["rd"][-1]
        while not seen["push"]:
            await tb.cycles(1)
        push_cycle = seen["push"][0]
        hit += read_cycle == push_cycle
        tag, status = expect_job(job, tb.b)[2]
        if read_cycle <= push_cycle:
            assert pop == 0, f"offset {offset}: read {read_cycle}, push {push_cycle}, got {pop:#x}"
            assert await tb.read_ok(REG["COMP_STATUS"]) == status
            assert await tb.read_ok(REG["COMP_POP"]) == (1 << 31) | tag
        else:
            assert pop == (1 << 31) | tag
        assert await tb.read_ok(REG["COMP_POP"]) == 0
    assert hit >= 1, "no offset met the completion"


# every register access at the port and every queue event, by the cycle it acts in
class RegisterTrace:
    def __init__(self, tb):
        self.tb = tb
        self.clear()
        cocotb.start_soon(self.run())

    def clear(self):
        self.aw = []
        self.w = []
        self.b = []
        self.ar = []
        self.r = []
        self.push = []
        self.take = []
        self.comp = []
        self.irq = []

    async def run(self):
        d = self.tb.dut
        while True:
            await FallingEdge(d.clk)
            await ReadOnly()
            cycle = self.tb.cycle
            if int(d.s_axil_awvalid.value) and int(d.s_axil_awready.value):
                self.aw.append((cycle, int(d.s_axil_awaddr.value)))
            if int(d.s_axil_wvalid.value) and int(d.s_axil_wready.value):
                self.w.append((cycle, int(d.s_axil_wstrb.value)))
            if int(d.s_axil_bvalid.value) and int(d.s_axil_bready.value):
                self.b.append(int(d.s_axil_bresp.value))
            if int(d.s_axil_arvalid.value) and int(d.s_axil_arready.value):
                self.ar.append((cycle, int(d.s_axil_araddr.value)))
            if int(d.s_axil_rvalid.value) and int(d.s_axil_rready.value):
                self.r.append(int(d.s_axil_rdata.value))
            if int(d.rst_n.value):
                for signal, seen in ((d.reg_q_push, self.push), (d.seq_q_pop, self.take),
                                     (d.seq_comp_push, self.comp), (d.irq, self.irq)):
                    if int(signal.value):
                        seen.append(cycle)

    def writes(self):
        """(cycle it acts in, address, strobe, response) of each write answered so far."""
        return [(max(aw, w) + 1, addr, strobe, resp)
                for (aw, addr), (w, strobe), resp in zip(self.aw, self.w, self.b)]

    def reads(self):
        return [(ar + 1, addr, data) for (ar, addr), data in zip(self.ar, self.r)]

    def pushes(self):
        return [cycle for cycle, addr, strobe, resp in self.writes()
                if addr & 0xFFC == REG["PUSH"] and strobe and resp == AxiResp.OKAY]

    def pops(self):
        return [cycle for cycle, addr, data in self.reads() if addr & 0xFFC == REG["COMP_POP"] and data >> 31]

    def level(self, cycle):
        return sum(c < cycle for c in self.pushes()) - sum(c < cycle for c in self.take)

    def waiting(self, cycle):
        return sum(c < cycle for c in self.comp) - sum(c < cycle for c in self.pops())

    def in_flight(self, cycle):
        return sum(c < cycle for c in self.take) - sum(c < cycle for c in self.comp)

    def expected(self, name, cycle):
        """Value and mask of a QLEVEL or STATUS read acting in the cycle, from the state before it."""
        level = self.level(cycle)
        if name == "QLEVEL":
            return level, 0xFFFFFFFF
        value = (level == 32) << 1 | (level == 0) << 2 | (self.waiting(cycle) > 0) << 3
        # busy is compared only away from takes and completions, where the rule names no outcome
        mask = 0xFFFFFFFE
        near = [c for c in self.take + self.comp if cycle - 1 <= c <= cycle + 1]
        if not near:
            value |= int(self.in_flight(cycle) > 0)
            mask = 0xFFFFFFFF
        return value, mask

    def check_pushes(self):
        assert self.pushes() == self.push, (
            f"pushes act in cycles {self.push}, the port handshakes give {self.pushes()}")


# one request driven on the register channels from a given cycle, with the master idle
class DirectPort:
    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut

    async def until(self, cycle):
        assert self.tb.cycle < cycle, f"cycle {cycle} has passed, now {self.tb.cycle}"
        while self.tb.cycle < cycle:
            await FallingEdge(self.dut.clk)
            await ReadWrite()

    async def read(self, addr, cycle):
        d = self.dut
        await self.until(cycle)
        d.s_axil_araddr.value = addr
        d.s_axil_arprot.value = 0
        d.s_axil_arvalid.value = 1
        while True:
            await ReadOnly()
            handshake = self.tb.cycle
            accepted = int(d.s_axil_arready.value)
            await FallingEdge(d.clk)
            if accepted:
                break
        d.s_axil_arvalid.value = 0
        while True:
            await ReadOnly()
            if int(d.s_axil_rvalid.value) and int(d.s_axil_rready.value):
                data = int(d.s_axil_rdata.value)
                resp = int(d.s_axil_rresp.value)
                break
            await FallingEdge(d.clk)
        # the master's own sink takes the beat as well, and it is dropped there
        await FallingEdge(d.clk)
        channel = self.tb.axil.read_if.r_channel
        while not channel.empty():
            channel.recv_nowait()
        assert resp == AxiResp.OKAY, f"read 0x{addr:03x} answered {resp}"
        return handshake + 1, data

    async def write(self, addr, value, cycle):
        d = self.dut
        await self.until(cycle)
        d.s_axil_awaddr.value = addr
        d.s_axil_awprot.value = 0
        d.s_axil_awvalid.value = 1
        d.s_axil_wdata.value = value
        d.s_axil_wstrb.value = 0xF
        d.s_axil_wvalid.value = 1
        address_taken = data_taken = None
        while address_taken is None or data_taken is None:
            await ReadOnly()
            if address_taken is None and int(d.s_axil_awready.value):
                address_taken = self.tb.cycle
            if data_taken is None and int(d.s_axil_wready.value):
                data_taken = self.tb.cycle
            await FallingEdge(d.clk)
            if address_taken is not None:
                d.s_axil_awvalid.value = 0
            if data_taken is not None:
                d.s_axil_wvalid.value = 0
        while True:
            await ReadOnly()
            if int(d.s_axil_bvalid.value) and int(d.s_axil_bready.value):
                resp = int(d.s_axil_bresp.value)
                break
            await FallingEdge(d.clk)
        await FallingEdge(d.clk)
        channel = self.tb.axil.write_if.b_channel
        while not channel.empty():
            channel.recv_nowait()
        return max(address_taken, data_taken) + 1, resp


def record_hook(records):
    def hook(cycle, event):
        if event[:2] == ("dma", DCMD["RECORD"]):
            records[event[2]] = cycle

    return hook


async def wait_for(tb, condition, limit, what):
    start = tb.cycle
    while not condition():
        assert tb.cycle - start < limit, f"no {what} within {limit} cycles"
        await tb.cycles(1)


@cocotb.test()
async def test_irq_read_collision(dut):
    """A read of IRQ_STATUS in the cycle a completion sets the bit returns the value before the set."""
    tb = await setup(dut)
    trace = RegisterTrace(tb)
    port = DirectPort(tb)
    records = {}
    tb.hooks.append(record_hook(records))
    await tb.write_ok(REG["CTRL"], 1)
    lead = None
    hits = 0
    for index, offset in enumerate([None, -3, -2, -1, 0, 1, 2, 3]):
        await tb.write_ok(REG["IRQ_STATUS"], 1)
        assert await tb.read_ok(REG["IRQ_STATUS"]) == 0
        job = Job(0xB100 + index, index, m=2, dma_delay={"RECORD": 4})
        count = len(trace.comp)
        assert await tb.push(job) == AxiResp.OKAY
        await wait_for(tb, lambda: job.rec_addr in records, 2000, "record")
        record = records[job.rec_addr]
        if offset is None:
            await wait_for(tb, lambda: len(trace.comp) > count, 200, "completion")
            lead = trace.comp[-1] - record
        else:
            acts, value = await port.read(REG["IRQ_STATUS"], record + lead + offset - 1)
            await wait_for(tb, lambda: len(trace.comp) > count, 200, "completion")
            completion = trace.comp[-1]
            hits += acts == completion
            expected = int(acts > completion)
            dut._log.info("IRQ_STATUS read in cycle %d, completion in %d: %d", acts, completion, value)
            assert value == expected, (
                f"IRQ_STATUS read acting in cycle {acts}, completion in {completion}: {value}, expected {expected}")
        assert await tb.take_completions(1) == [expect_job(job, tb.b)[2]]
        assert await tb.read_ok(REG["IRQ_STATUS"]) == 1
    dut._log.info("IRQ_STATUS reads in the completion cycle: %d of 7", hits)
    assert hits >= 1, "no read acted in the cycle of a completion"


async def watch_irq_timing(dut, changes):
    """Adds (time in ns, whether in the time step of a rising edge of clk) for every change of irq."""
    rise = [None]

    async def edges():
        while True:
            await RisingEdge(dut.clk)
            rise[0] = get_sim_time("step")

    cocotb.start_soon(edges())
    while True:
        await ValueChange(dut.irq)
        changes.append((get_sim_time("ns"), get_sim_time("step") == rise[0]))


@cocotb.test()
async def test_irq_write_collision(dut):
    """A write of IRQ_EN = 0 or of one to IRQ_STATUS[0] swept over the cycle in which a completion
    sets IRQ_STATUS[0], with irq compared in every cycle with the two registers."""
    tb = await setup(dut)
    trace = RegisterTrace(tb)
    port = DirectPort(tb)
    records = {}
    tb.hooks.append(record_hook(records))
    timing = []
    cocotb.start_soon(watch_irq_timing(dut, timing))
    await tb.write_ok(REG["CTRL"], 1)
    index = 0

    async def run_job():
        nonlocal index
        job = Job(0xB200 + index, index, m=2, dma_delay={"RECORD": 4})
        index += 1
        count = len(trace.comp)
        assert await tb.push(job) == AxiResp.OKAY
        await wait_for(tb, lambda: job.rec_addr in records, 2000, "record")
        return job, count

    # the completion's cycle after the record command
    await tb.write_ok(REG["IRQ_EN"], 1)
    job, count = await run_job()
    await wait_for(tb, lambda: len(trace.comp) > count, 200, "completion")
    lead = trace.comp[-1] - records[job.rec_addr]
    assert await tb.take_completions(1) == [expect_job(job, tb.b)[2]]

    hits = {}
    for name, value, pending in (("IRQ_EN", 0, 0), ("IRQ_STATUS", 1, 0), ("IRQ_STATUS", 1, 1)):
        case = f"{name} = {value}{' over a set bit' if pending else ''}"
        hits[case] = 0
        for offset in range(-3, 4):
            await tb.write_ok(REG["IRQ_EN"], 1)
            await tb.write_ok(REG["IRQ_STATUS"], 1)
            if pending:
                job, _ = await run_job()
                assert await tb.take_completions(1) == [expect_job(job, tb.b)[2]]
            assert await tb.read_ok(REG["IRQ_STATUS"]) == pending
            first = tb.cycle

            job, count = await run_job()
            acts, resp = await port.write(REG[name], value, records[job.rec_addr] + lead + offset - 1)
            assert resp == AxiResp.OKAY
            await wait_for(tb, lambda: len(trace.comp) > count, 200, "completion")
            completion = trace.comp[-1]
            await tb.cycles(max(acts, completion) + 8 - tb.cycle)
            cycles = range(first + 1, max(acts, completion) + 6)
            want = irq_levels(cycles, 1, pending, [(acts, name, value)], {completion})
            seen = set(trace.irq)
            wrong = [c for c in cycles if int(c in seen) != want[c]]
            assert not wrong, (f"{case}: write acting in cycle {acts}, completion in {completion}: irq "
                               f"{'high' if wrong[0] in seen else 'low'} in cycle {wrong[0]}")
            hits[case] += acts == completion
            trail = "".join(str(int(c in seen)) for c in range(completion - 3, cycles.stop))
            dut._log.info("%s acting %+d cycles from the completion: irq %s from cycle -3", case,
                          acts - completion, trail)
            cleared = name == "IRQ_STATUS" and acts > completion
            assert await tb.read_ok(REG["IRQ_STATUS"]) == int(not cleared)
            assert await tb.take_completions(1) == [expect_job(job, tb.b)[2]]
    dut._log.info("writes acting in the completion's cycle: %s", hits)
    missed = [case for case, count in hits.items() if not count]
    assert not missed, f"no write acted in the cycle of a completion: {missed}"
    off_edge = [time for time, on_edge in timing if not on_edge]
    assert timing and not off_edge, f"{len(timing)} changes of irq, off a rising edge of clk at {off_edge[:5]} ns"


async def start_handover(tb, trace, records, index, queued):
    """Runs a job with the next one taken ahead and `queued` entries behind, up to its record."""
    first = good_job(0xC000 + index, index, dma_delay={"RECORD": 4})
    first.search_delay = 150 + 8 * queued
    jobs = [first, good_job(0xC001 + index, index + 1), good_job(0xC002 + index, index + 2)]
    jobs += [Job(0xC000 + index + count, index + count, m=2) for count in range(3, queued + 2)]
    await tb.write_ok(REG["CTRL"], 0)
    takes = len(trace.take)
    for job in jobs[:2]:
        assert await tb.push(job) == AxiResp.OKAY
    await tb.write_ok(REG["CTRL"], 1)
    await wait_for(tb, lambda: len(trace.take) == takes + 2, 2000, "take of the job ahead")
    for job in jobs[2:]:
        assert await tb.push(job) == AxiResp.OKAY
    assert await tb.read_ok(REG["QLEVEL"]) == queued
    await wait_for(tb, lambda: first.rec_addr in records, 4000, "record of the running job")
    return jobs, records[first.rec_addr]


async def check_level_read(tb, trace, name, acts, value, case):
    # the events around the read are in the trace two cycles on
    await tb.cycles(2)
    expected, mask = trace.expected(name, acts)
    level = trace.level(acts)
    tb.dut._log.debug("%s: %s read acting in cycle %d gave %#x, level before %d", case, name, acts, value, level)
    assert value & mask == expected, (
        f"{case}: {name} read acting in cycle {acts} gave {value:#x}, expected {expected:#x} under mask {mask:#x}"
        f" (pushes {trace.pushes()[-3:]}, takes {trace.take[-3:]}, completions {trace.comp[-3:]})")


@cocotb.test()
async def test_level_read_collision(dut):
    """A read of STATUS or QLEVEL shows the queue as it was before the pushes and takes of its cycle."""
    tb = await setup(dut)
    trace = RegisterTrace(tb)
    port = DirectPort(tb)
    records = {}
    tb.hooks.append(record_hook(records))
    hits = {"push": 0, "take from idle": 0, "take": 0, "take from full": 0, "push and take": 0}

    async def restart():
        await tb.reset()
        trace.clear()
        records.clear()

    # a push at an empty queue and at 31 entries, with ENABLE clear
    for name in ("QLEVEL", "STATUS"):
        for before in (0, 31):
            for offset in range(-2, 3):
                await restart()
                for count in range(before):
                    assert await tb.write(REG["PUSH"], 0x1000 + 64 * count) == AxiResp.OKAY
                start = tb.cycle + 3
                push = cocotb.start_soon(port.write(REG["PUSH"], 0x8000, start))
                read = cocotb.start_soon(port.read(REG[name], start + offset))
                push_acts, resp = await push
                acts, value = await read
                assert resp == AxiResp.OKAY
                await check_level_read(tb, trace, name, acts, value, f"push onto {before}")
                trace.check_pushes()
                hits["push"] += acts == push_acts

    # the take of a lone entry by an idle sequencer, a number of cycles after its push
    index = 0
    lead = None
    for name, offset in [(None, None)] + [(name, k) for name in ("QLEVEL", "STATUS") for k in range(-2, 3)]:
        await restart()
        await tb.write_ok(REG["CTRL"], 1)
        job = Job(0xC800 + index, 0x800 + index, m=2)
        index += 1
        tb.add_job(job)
        start = tb.cycle + 3
        push = cocotb.start_soon(port.write(REG["PUSH"], job.desc_addr, start))
        if name is None:
            push_acts, resp = await push
            await wait_for(tb, lambda: trace.take, 100, "take")
            lead = trace.take[0] - push_acts
            continue
        read = cocotb.start_soon(port.read(REG[name], start + lead + offset))
        push_acts, resp = await push
        acts, value = await read
        await check_level_read(tb, trace, name, acts, value, "take from idle")
        trace.check_pushes()
        assert trace.take and trace.take[0] == push_acts + lead, f"take {trace.take}, push {push_acts}"
        hits["take from idle"] += acts == trace.take[0]

    # the take of the entry at the head while a job runs, at one and at 32 entries, alone and with
    # a push in the same cycle
    index = 0
    lead = {}
    for queued in (1, 32):
        await restart()
        _, record = await start_handover(tb, trace, records, index, queued)
        index += queued + 2
        takes = len(trace.take)
        await wait_for(tb, lambda: len(trace.take) > takes, 200, "take of the head")
        lead[queued] = trace.take[-1] - record
    cases = [(1, name, k, push) for push in (False, True) for name in ("QLEVEL", "STATUS") for k in range(-1, 2)]
    cases += [(32, name, k, False) for name in ("QLEVEL", "STATUS") for k in range(-1, 2)]
    for queued, name, offset, with_push in cases:
        await restart()
        _, record = await start_handover(tb, trace, records, index, queued)
        index += queued + 2
        takes = len(trace.take)
        target = record + lead[queued] + offset
        read = cocotb.start_soon(port.read(REG[name], target - 1))
        if with_push:
            extra = Job(0xCF00 + index, 0xF00 + index, m=2)
            tb.add_job(extra)
            push_acts, resp = await cocotb.start_soon(port.write(REG["PUSH"], extra.desc_addr, target - 1))
            assert resp == AxiResp.OKAY
        acts, value = await read
        await wait_for(tb, lambda: len(trace.take) > takes, 200, "take of the head")
        take = trace.take[takes]
        case = f"take at {queued} entries" + (" with a push" if with_push else "")
        await check_level_read(tb, trace, name, acts, value, case)
        trace.check_pushes()
        assert take == record + lead[queued], f"{case}: take in cycle {take}, {lead[queued]} after the record"
        if with_push:
            hits["push and take"] += acts == take == push_acts
        else:
            hits["take" if queued == 1 else "take from full"] += acts == take

    dut._log.info("reads of STATUS and QLEVEL in the cycle of the event: %s",
                  ", ".join(f"{what} {count}" for what, count in hits.items()))
    missed = [what for what, count in hits.items() if count == 0]
    assert not missed, f"no read acted in the cycle of: {', '.join(missed)}"


@cocotb.test()
async def test_enable_clear_on_take(dut):
    """A write that clears ENABLE in the cycle the sequencer takes an entry does not stop that entry."""
    tb = await setup(dut)
    trace = RegisterTrace(tb)
    port = DirectPort(tb)
    records = {}
    tb.hooks.append(record_hook(records))
    index = 0
    lead = None
    hits = 0
    for offset in (None, -2, -1, 0, 1, 2):
        first_group = len(tb.job_groups())
        jobs, record = await start_handover(tb, trace, records, index, 2)
        index += 4
        takes = len(trace.take)
        if offset is None:
            await wait_for(tb, lambda: len(trace.take) > takes, 200, "take of the head")
            lead = trace.take[-1] - record
            done = await tb.take_completions(len(jobs))
            assert done == [expect_job(job, tb.b)[2] for job in jobs]
            continue
        take = record + lead
        acts, resp = await port.write(REG["CTRL"], 0, take + offset - 1)
        assert resp == AxiResp.OKAY
        hits += acts == take

        # the jobs in flight finish, and nothing is taken after the clear
        running = jobs[:3] if acts >= take else jobs[:2]
        done = await tb.take_completions(len(running))
        await tb.cycles(200)
        taken = trace.take[takes:]
        dut._log.info("ENABLE cleared in cycle %d, head due in %d: taken in %s", acts, take, taken)
        assert taken == ([take] if acts >= take else []), (
            f"ENABLE cleared in cycle {acts}, head due in cycle {take}: taken in cycles {taken}")
        assert done == [expect_job(job, tb.b)[2] for job in running]
        for job, group in zip(running, tb.job_groups()[first_group:]):
            check_group(tb, job, group, expect_job(job, tb.b)[0])
        assert await tb.read_ok(REG["QLEVEL"]) == len(jobs) - len(running)
        assert await tb.read_ok(REG["STATUS"]) & 0x1 == 0

        await tb.write_ok(REG["CTRL"], 1)
        done += await tb.take_completions(len(jobs) - len(running))
        assert done == [expect_job(job, tb.b)[2] for job in jobs]
        assert not tb.protocol_errors, f"start while busy: {tb.protocol_errors}"
    dut._log.info("ENABLE clears in the cycle of a take: %d of 5", hits)
    assert hits >= 1, "no clear of ENABLE acted in the cycle of a take"


@cocotb.test()
async def test_mf_job(dut):
    tb = await setup(dut)
    b = tb.b
    job = Job(
        0x1234,
        0,
        m=8,
        users=((2, 1), (2, 2), (1, 1)),
        iters=3,
        rounds=6,
        power=2.0,
        thr=0.0,
        wsr=(1.0, 1.5, 1.75),
        search=((0.5, 0, 0), (0.0, 0, 0), (0.25, 0, 0)),
        scale_over={2: True},
    )
    await run_and_check(tb, [job])
    ctx = tb.contexts[0]
    assert ctx["ctl_job_m"] == 8 and ctx["ctl_job_k"] == 3
    assert ctx["ctl_job_l"] == 4 and ctx["ctl_job_n"] == 5
    assert ctx["ctl_job_p"] == wide(2.0) and ctx["ctl_job_thr"] == 0
    assert ctx["ctl_job_iters"] == 3 and ctx["ctl_job_rounds"] == 6

    def field(name, width, index):
        return (ctx[name] >> (width * index)) & ((1 << width) - 1)

    assert [field("ctl_user_nrx", 3, k) for k in range(3)] == [2, 2, 1]
    assert [field("ctl_user_nstr", 2, k) for k in range(3)] == [1, 2, 1]
    assert [field("ctl_user_row0", 7, k) for k in range(3)] == [0, 2, 4]
    assert [field("ctl_user_layer0", 7, k) for k in range(3)] == [0, 1, 3]
    assert [field("ctl_user_alpha", 32, k) for k in range(3)] == [wide(a) for _, _, a, _ in job.users[:3]]
    assert [field("ctl_user_sigma2", 32, k) for k in range(3)] == [wide(s) for _, _, _, s in job.users[:3]]
    assert [field("ctl_row_user", 4, r) for r in range(5)] == [0, 0, 1, 1, 2]
    assert [field("ctl_layer_user", 4, l) for l in range(4)] == [0, 1, 1, 2]


@cocotb.test()
async def test_warm_job(dut):
    tb = await setup(dut)
    b = tb.b
    users = tuple((4, 2) for _ in range(b.l_max // 2))
    jobs = [
        Job(0x2001, 0, m=b.m_max, users=users, iters=2, warm=True, scale_over={0: True}),
        Job(0x2002, 1, m=16, users=((1, 1), (3, 2)), iters=2, warm=True, scale_over={0: False, 1: True},
            search=((0.0, 0, 0), (0.0, 0, 0))),
        # all K_max users at four rows, the largest N
        Job(0x2003, 2, m=b.m_max, users=tuple((4, 1) for _ in range(b.k_max)), iters=1),
    ]
    tb.shuffle_desc = True
    await run_and_check(tb, jobs)
    assert tb.contexts[0]["ctl_job_l"] == b.l_max
    assert tb.contexts[2]["ctl_job_n"] == b.n_max


@cocotb.test()
async def test_split_scale(dut):
    """A factor in two parts runs a second RESCALE pass, with its own tracker clear, before the
    scale ends: at the start, in an iteration, in the last one and in a job that stops early."""
    tb = await setup(dut)
    jobs = [
        Job(0x2101, 0, iters=3, scale_split={0, 2}, search=((0.5, 0, 0), (0.25, 0, 0), (0.125, 0, 0))),
        Job(0x2102, 1, iters=2, warm=True, scale_over={0: True, 2: True}, scale_split={0, 2},
            search=((0.5, 0, 0), (0.0, 0, 0))),
        # a warm start within P: no pass, so the split flag of the check is ignored
        Job(0x2103, 2, iters=2, warm=True, scale_split={0, 1}, search=((0.0, 0, 0), (0.5, 0, 0))),
        # the guard fires at iteration 3, after a split pass at iteration 2
        Job(0x2104, 3, iters=4, wsr=(8.0, 8.5, 7.0, 9.0), scale_split={1, 2}),
    ]
    await run_and_check(tb, jobs)
    passes = [event for _, event, _ in tb.events if event[0] == "mac" and event[1] == MOP["RESCALE"]]
    # six passes for the first job, five for the second, one for the third and five for the fourth
    assert len(passes) == 17, passes


@cocotb.test()
async def test_stop_rules(dut):
    tb = await setup(dut)
    boundary = 8.5 * (1 - 2**-10)
    below = struct.unpack("<f", struct.pack("<I", wide(boundary) - 1))[0]
    jobs = [
        # a fall just beyond 2^-10 at iteration 3 emits V_2
        Job(0x3001, 0, iters=4, wsr=(8.0, 8.5, below, 9.0)),
        # a fall of exactly 2^-10 passes the guard
        Job(0x3002, 1, iters=3, wsr=(8.0, 8.5, boundary)),
        # a fall at iteration 2 emits the start V
        Job(0x3003, 2, iters=3, wsr=(4.0, 3.0, 5.0)),
        # guard and convergence both raised: the guard wins
        Job(0x3004, 3, iters=3, thr=2**-7, wsr=(10.0, 9.9, 12.0)),
        # convergence at iteration 2 emits V_2
        Job(0x3005, 4, iters=4, thr=0.01, wsr=(5.0, 5.04, 6.0, 7.0)),
        # the same rates with a zero threshold run to the limit
        Job(0x3006, 5, iters=4, thr=0.0, wsr=(5.0, 5.04, 6.0, 7.0)),
        # iteration limits
        Job(0x3007, 6, iters=1),
        Job(0x3008, 7, iters=8, wsr=tuple(1.0 + i for i in range(8))),
        # search failures at iterations 1 and 3
        Job(0x3009, 8, iters=4, search=((0.5, 1, 1),)),
        Job(0x300A, 9, iters=4, search=((0.5, 0, 0), (0.75, 1, 0), (1.0, 0, 1))),
        # flags that the stopping rules do not allow are ignored: iteration 1, zero threshold
        Job(0x300C, 11, iters=3, user_flags={1: (1, 1), 2: (0, 1)}),
        # flags gather over the job
        Job(0x300B, 10, iters=3, numeric=(1, 0, 0), search=((0.5, 0, 0), (0.25, 1, 0), (0.0, 0, 0))),
    ]
    await run_and_check(tb, jobs)


@cocotb.test()
async def test_rejects(dut):
    tb = await setup(dut)
    b = tb.b
    half = b.l_max // 2 + 1
    bad = [
        (1, dict(m=3)),
        (1, dict(m=b.m_max + 1)),
        (2, dict(users=())),
        (2, dict(users=tuple((1, 1) for _ in range(b.k_max)), k=b.k_max + 1)),
        (3, dict(users=((2, 1), (0, 1)))),
        (3, dict(users=((5, 1),))),
        (4, dict(users=((2, 1), (1, 2)))),
        (4, dict(users=((4, 0),))),
        (4, dict(users=((4, 3),))),
        (5, dict(m=4, users=((2, 2), (2, 2), (1, 1)))),
        (5, dict(m=b.m_max, users=tuple((2, 2) for _ in range(half)))),
        (7, dict(iters=0)),
        (7, dict(iters=9)),
        (8, dict(rounds=0)),
        (8, dict(rounds=11)),
        (9, dict(power=-1.0)),
        (9, dict(power_raw=0x00400000)),
        (9, dict(power_raw=0x7F800000)),
        (10, dict(alpha=(1.0, 0.0))),
        (10, dict(alpha=(1.0, -2.0))),
        (11, dict(sigma=(1.0, -0.5))),
        (11, dict(sigma=(1.0, 0.0))),
        (11, dict(sigma_raw=(0x3F800000, 0x7F800000))),
        (12, dict(thr=-0.5)),
        (12, dict(thr_raw=0x7F800000)),
        (13, dict(h_off=0x20)),
        (14, dict(vout_off=0x4)),
        (14, dict(warm=True, vin_off=0x10)),
        (15, dict(rec_off=0x8)),
        # the lowest reason wins
        (3, dict(users=((0, 1),), power=-1.0, rec_off=0x10)),
        (7, dict(iters=0, rounds=0, h_off=4)),
        # a misaligned record address drops the record of any reason
        (1, dict(m=2, rec_off=0x20)),
    ]
    # every higher rule broken as well, so the lowest reason must win
    higher = {
        7: dict(iters=0),
        8: dict(rounds=0),
        9: dict(power=-1.0),
        10: dict(alpha=(0.0,)),
        11: dict(sigma=(-1.0,)),
        12: dict(thr=-2.0),
        13: dict(h_off=0x10),
        14: dict(vout_off=0x30),
        15: dict(rec_off=0x4),
    }
    for reason, kw in list(bad):
        combined = dict(kw)
        for rule, extra in higher.items():
            if rule > reason and not set(extra) & set(combined):
                combined.update(extra)
        bad.append((reason, combined))
    jobs = []
    index = 0
    for reason, kw in bad:
        job = Job(0x4000 + index, index, **kw)
        assert job.reason(b) == reason, f"test descriptor {kw} breaks rule {job.reason(b)}"
        jobs.append(job)
        index += 1
        jobs.append(good_job(0x4000 + index, index))
        index += 1
    # values the rules let through
    fine = [
        dict(thr_raw=0x80000000),
        dict(thr_raw=0x00001234),
        dict(vin_off=0x10),
        dict(users=((1, 1),), m=4, iters=8, rounds=10),
        dict(m=b.m_max, users=tuple((2, 1) for _ in range(b.l_max))),
    ]
    for kw in fine:
        job = good_job(0x4000 + index, index, **kw)
        assert job.reason(b) == 0
        jobs.append(job)
        index += 1
    await run_and_check(tb, jobs)


@cocotb.test()
async def test_errors(dut):
    tb = await setup(dut)
    jobs = [
        Job(0x5001, 0, iters=2, faults=("DESC",)),
        good_job(0x5002, 1),
        Job(0x5003, 2, iters=2, faults=("LOAD_H",)),
        good_job(0x5004, 3),
        Job(0x5005, 4, iters=2, warm=True, faults=("LOAD_V",)),
        good_job(0x5006, 5, warm=True),
        Job(0x5007, 6, iters=2, faults=("STORE_V",), wsr=(1.0, 2.0)),
        good_job(0x5008, 7),
        Job(0x5009, 8, iters=2, faults=("RECORD",), thr=0.5, wsr=(1.0, 1.25)),
        good_job(0x500A, 9),
        Job(0x500B, 10, m=2, faults=("RECORD",)),
        Job(0x500C, 11, iters=2, faults=("STORE_V", "RECORD")),
        good_job(0x500D, 12),
    ]
    await run_and_check(tb, jobs)


@cocotb.test()
async def test_order_and_irq(dut):
    tb = await setup(dut)
    jobs = [
        Job(0x6001, 0, iters=2),
        Job(0x6002, 1, m=1),
        Job(0x6003, 2, iters=1, warm=True),
        Job(0x6004, 3, faults=("DESC",)),
        Job(0x6005, 4, iters=3, search=((0.5, 0, 1),)),
    ]
    for job in jobs:
        assert await tb.push(job) == AxiResp.OKAY
    await tb.write_ok(REG["CTRL"], 1)
    # interrupt stays low while disabled
    while not (await tb.read_ok(REG["STATUS"])) & 0x8:
        await tb.cycles(4)
    assert await tb.read_ok(REG["IRQ_STATUS"]) == 1
    await tb.cycles(2)
    assert int(dut.irq.value) == 0
    await tb.write_ok(REG["IRQ_EN"], 1)
    await tb.cycles(2)
    assert int(dut.irq.value) == 1
    await tb.write_ok(REG["IRQ_STATUS"], 1)
    await tb.cycles(2)
    if (await tb.read_ok(REG["IRQ_STATUS"])) == 0:
        assert int(dut.irq.value) == 0
    # wait for the rest on the interrupt
    done = []
    while len(done) < len(jobs):
        start = tb.cycle
        while not int(dut.irq.value):
            await tb.cycles(1)
            assert tb.cycle - start < 20000, "no interrupt"
        await tb.write_ok(REG["IRQ_STATUS"], 1)
        while (await tb.read_ok(REG["STATUS"])) & 0x8:
            word = await tb.read_ok(REG["COMP_STATUS"])
            pop = await tb.read_ok(REG["COMP_POP"])
            done.append((pop & 0xFFFF, word))
    assert done == [expect_job(job, tb.b)[2] for job in jobs]
    for job, group in zip(jobs, tb.job_groups()):
        check_group(tb, job, group, expect_job(job, tb.b)[0])
    await tb.write_ok(REG["IRQ_EN"], 0)


@cocotb.test()
async def test_comp_full_wait(dut):
    """With 32 completions waiting, the next job finishes its writes and holds its completion."""
    tb = await setup(dut)
    jobs = [Job(0x7000 + i, i, m=2) for i in range(33)]
    for job in jobs[:32]:
        assert await tb.push(job) == AxiResp.OKAY
    await tb.write_ok(REG["CTRL"], 1)
    while (await tb.read_ok(REG["QLEVEL"])) or (await tb.read_ok(REG["STATUS"])) & 0x1:
        await tb.cycles(16)
    assert await tb.push(jobs[32]) == AxiResp.OKAY
    await tb.cycles(400)
    assert len(tb.job_groups()) == 33
    assert len(tb.records) == 33
    assert await tb.read_ok(REG["STATUS"]) == 0x1 | 0x4 | 0x8
    done = await tb.take_completions(33)
    assert done == [expect_job(job, tb.b)[2] for job in jobs]
    assert await tb.read_ok(REG["STATUS"]) == 0x4


@cocotb.test()
async def test_enable_gating(dut):
    """Clearing ENABLE stops taking entries, and a job already taken ahead still completes."""
    tb = await setup(dut)
    jobs = [Job(0x8001, 0, iters=3), Job(0x8002, 1, iters=1), Job(0x8003, 2, iters=1)]
    for job in jobs:
        assert await tb.push(job) == AxiResp.OKAY
    await tb.cycles(100)
    assert not tb.events
    assert await tb.read_ok(REG["STATUS"]) == 0x0
    await tb.write_ok(REG["CTRL"], 1)
    while not any(e[0] == "user" for _, e, _ in tb.events):
        await tb.cycles(1)
    descs = [e for _, e, _ in tb.events if e[0] == "dma" and e[1] == DCMD["DESC"]]
    assert [e[2] for e in descs] == [jobs[0].desc_addr, jobs[1].desc_addr], "second job not fetched ahead"
    await tb.write_ok(REG["CTRL"], 0)
    done = await tb.take_completions(2)
    await tb.cycles(100)
    assert len(tb.job_groups()) == 2
    assert await tb.read_ok(REG["QLEVEL"]) == 1
    assert await tb.read_ok(REG["STATUS"]) & 0x1 == 0
    await tb.write_ok(REG["CTRL"], 1)
    done += await tb.take_completions(1)
    assert done == [expect_job(job, tb.b)[2] for job in jobs]
    for job, group in zip(jobs, tb.job_groups()):
        check_group(tb, job, group, expect_job(job, tb.b)[0])


@cocotb.test()
async def test_reset_mid_job(dut):
    tb = await setup(dut)
    tb.delay_max = 3
    first = Job(0x9001, 0, iters=4)
    first.search_delay = 300
    for index, job in enumerate([first, good_job(0x9002, 1), good_job(0x9003, 2)]):
        assert await tb.push(job) == AxiResp.OKAY
    await tb.write_ok(REG["CTRL"], 1)
    while int(dut.ctl_phase.value) != PH["SEARCH"]:
        await tb.cycles(1)
    await tb.cycles(5)
    # the second job is held ahead with its H loaded, and the reset drops it too
    limit = tb.cycle + 400
    while int(dut.u_seq.fstate.value) != 5:
        assert tb.cycle < limit, "second job not held ahead"
        await tb.cycles(1)
    assert int(dut.ctl_phase.value) == PH["SEARCH"]
    assert [e[2] for _, e, i in tb.events if i == 1 and e[0] == "dma"] == [0x110000, 0x111000]
    dut.rst_n.value = 0
    tb.drop_units()
    for _ in range(3):
        await tb.cycles(1)
        assert int(dut.s_axil_arready.value) == 0
        assert int(dut.s_axil_awready.value) == 0
        assert int(dut.s_axil_wready.value) == 0
        assert int(dut.irq.value) == 0
    # a read held valid from the first cycle after reset
    dut.s_axil_araddr.value = REG["STATUS"]
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.rst_n.value = 1
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            break
        waited += 1
        assert waited < 8, "read not accepted after reset"
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    while not int(dut.s_axil_rvalid.value):
        await FallingEdge(dut.clk)
    assert int(dut.s_axil_rdata.value) == 0x4
    assert int(dut.s_axil_rresp.value) == 0
    await tb.cycles(4)
    while not tb.axil.read_if.r_channel.empty():
        tb.axil.read_if.r_channel.recv_nowait()
    assert await tb.read_ok(REG["QLEVEL"]) == 0
    assert await tb.read_ok(REG["COMP_POP"]) == 0
    assert await tb.read_ok(REG["CTRL"]) == 0
    assert int(dut.ctl_phase.value) == PH["IDLE"]
    # the block runs the next job cleanly
    assert int(dut.u_seq.fstate.value) == 0
    tb.events.clear()
    tb.records.clear()
    await run_and_check(tb, [Job(0x9004, 3, iters=2, warm=True)])



def event_cycle(group, kind, cmd):
    return next(cycle for cycle, event in group if event[0] == kind and event[1] == cmd)


@cocotb.test()
async def test_prefetch(dut):
    """The next job is fetched and its H loaded while the running job computes."""
    tb = await setup(dut)
    slow = Job(0xA001, 0, iters=2)
    slow.search_delay = 200
    jobs = [
        slow,
        good_job(0xA002, 1, warm=True),
        # a bad descriptor right behind a good one fetches nothing more
        Job(0xA003, 2, m=3),
        Job(0xA004, 3, faults=("DESC",)),
        good_job(0xA005, 4),
        Job(0xA006, 5, iters=2, faults=("LOAD_H",)),
        good_job(0xA007, 6),
        Job(0xA008, 7, m=3, rec_off=0x20),
        good_job(0xA009, 8, iters=2),
    ]
    await run_and_check(tb, jobs)
    groups = tb.job_groups()
    store = event_cycle(groups[0], "dma", DCMD["STORE_V"])
    load = next(event for _, event in groups[1] if event[0] == "dma" and event[1] == DCMD["LOAD_H"])
    assert event_cycle(groups[1], "dma", DCMD["LOAD_H"]) < store
    assert load[4] in (PH["START"], PH["HV"], PH["G"], PH["GRAM"], PH["SEARCH"], PH["VX"], PH["SCALE"])
    hbuf = [next((e[2] for _, e in g if e[0] == "mac" and e[2] is not None), None) for g in groups]
    loads = [next((e[3] for _, e in g if e[0] == "dma" and e[1] == DCMD["LOAD_H"]), None) for g in groups]
    assert loads[1] != hbuf[0], "the job ahead loaded the H buffer in use"
    # the buffers alternate over the jobs that compute
    used = [h for h in hbuf if h is not None]
    assert all(a != b for a, b in zip(used, used[1:])), f"H buffers {used}"
    # a rejected or failed job ahead starts no load
    for index in (2, 3, 7):
        assert loads[index] is None

    # the running job's store does not wait for a long H load of the job ahead
    tb.events.clear()
    tb.records.clear()
    tb.delay_max = 2
    first = good_job(0xA101, 10)
    first.search_delay = 150
    second = good_job(0xA102, 11, dma_delay={"LOAD_H": 400})
    await run_and_check(tb, [first, second])
    groups = tb.job_groups()[-2:]
    load = event_cycle(groups[1], "dma", DCMD["LOAD_H"])
    store = event_cycle(groups[0], "dma", DCMD["STORE_V"])
    record = event_cycle(groups[0], "dma", DCMD["RECORD"])
    assert load < store and record < load + 400, (
        f"LOAD_H at {load}, STORE_V at {store}, RECORD at {record}")


def c_header(path):
    values = {}
    with open(path) as text:
        for line in text:
            match = re.match(r"#define (UST_\w+)\s+(0x[0-9a-fA-F]+|\d+)u$", line.strip())
            if match:
                values[match.group(1)] = int(match.group(2), 0)
            match = re.match(r"#define (UST_\w+)\s+\(1u << (\d+)\)$", line.strip())
            if match:
                values[match.group(1)] = 1 << int(match.group(2))
    return values


def verilog_header(path):
    bases = {"h": 16, "d": 10, "b": 2}
    values = {}
    with open(path) as text:
        for line in text:
            match = re.match(r"localparam (?:\[\d+:0\] )?(UST_\w+) = (?:\d+'([hdb]))?([0-9a-fA-F_]+);", line.strip())
            if match:
                values[match.group(1)] = int(match.group(3).replace("_", ""), bases[match.group(2) or "d"])
    return values


@cocotb.test()
async def test_register_header(dut):
    """The C header and the RTL definitions agree with the register map."""
    tb = await setup(dut)
    root = os.path.join(os.path.dirname(__file__), "..", "..", "..")
    c_defs = c_header(os.path.join(root, "sw", "ust_regs.h"))
    v_defs = verilog_header(os.path.join(root, "rtl", "include", "ust_regs.vh"))
    expected = {f"UST_REG_{name}": offset for name, offset in REG.items()}
    codes = ["OK", "REJECTED", "DESC_ERROR", "READ_ERROR", "WRITE_ERROR"]
    expected.update({f"UST_ST_{name}": code for code, name in enumerate(codes)})
    # reason 6 is reserved and has no name
    reasons = ["M", "K", "NRX", "NSTR", "LAYERS", None, "ITERS", "ROUNDS", "POWER", "ALPHA", "SIGMA",
               "THRESH", "H_ADDR", "V_ADDR", "REC_ADDR"]
    expected.update({f"UST_RJ_{name}": number for number, name in enumerate(reasons, 1) if name})
    expected.update(UST_ID_VALUE=0x55535457, UST_DESC_WORDS=80, UST_REC_WORDS=16, UST_QUEUE_DEPTH=32,
                    UST_COMP_DEPTH=32)
    for name, value in expected.items():
        assert c_defs[name] == value, f"{name} in the C header"
        assert v_defs[name] == value, f"{name} in ust_regs.vh"
    assert c_defs["UST_DESC_REC_ADDR"] == 7 and c_defs["UST_REC_COUNT"] == 3
    flags = ["NUMERIC", "NONMONOTONE", "CONVERGED", "MU0_INFEASIBLE", "START_V", "SEARCH_FAIL"]
    for bit, name in enumerate(flags, 16):
        assert c_defs[f"UST_STW_{name}"] == 1 << bit, name
    assert c_defs["UST_STATUS_COMP_WAITING"] == 8 and c_defs["UST_ERROR_MISALIGNED"] == 2
    assert await tb.read_ok(REG["ID"]) == 0x55535457
