import struct

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiResp

import ust_job as uj
import ust_model as um
from port_bench import (CLOCK_NS, MEM_BYTES, REG_COMP_POP, REG_COMP_STATUS, REG_IRQ_STATUS, REG_PUSH,
                        RESET_LOW, LoggedRam, RegisterPort, bit)
from ust_check import Observed, check_job, compare_line, describe

SLOTS = MEM_BYTES // uj.SLOT_BYTES - 2
SPARE_BASE = SLOTS * uj.SLOT_BYTES
JOB_WATCHDOG = 100_000

ID_VALUE = 0x55535457


class Bench(RegisterPort):
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        width = len(dut.m_axi_wdata)
        self.build = um.LARGE if width == 256 else um.SMALL
        self.axi_bytes = width // 8
        self.violations = []
        self.observed = []
        self.next_slot = 0
        self.axil = None
        self.ram = None

    @classmethod
    async def create(cls, dut):
        bench = cls(dut)
        await bench.connect(LoggedRam)
        bench._watch_bursts()
        cocotb.start_soon(bench._watch_reset())
        await bench.reset()
        return bench

    @property
    def cycle(self):
        return int(get_sim_time("ps") // int(CLOCK_NS * 1000))

    # monitors

    def _check_burst(self, kind, fields):
        addr, length, size, burst, ident, cache, prot, lock = fields
        problems = []
        if (1 << size) != self.axi_bytes:
            problems.append(f"size {size}")
        if burst != 1:
            problems.append(f"burst type {burst}")
        if length > 15:
            problems.append(f"{length + 1} beats")
        if addr % self.axi_bytes:
            problems.append("unaligned address")
        if (addr & 0xFFF) + (length + 1) * self.axi_bytes > 0x1000:
            problems.append("crosses 4 KB")
        if ident != 0 or cache != 0b0011 or prot != 0 or lock != 0:
            problems.append(f"id {ident} cache {cache:#x} prot {prot} lock {lock}")
        if problems:
            self.violations.append(f"cycle {self.cycle} {kind} {addr:#x}: {', '.join(problems)}")

    # checks every AW and AR request as the memory model takes it
    def _watch_bursts(self):
        for kind, channel in (("aw", self.ram.write_if.aw_channel), ("ar", self.ram.read_if.ar_channel)):
            original = channel.recv

            async def recv(original=original, kind=kind):
                req = await original()
                try:
                    fields = [int(getattr(req, kind + name)) for name in
                              ("addr", "len", "size", "burst", "id", "cache", "prot", "lock")]
                except ValueError:
                    self.violations.append(f"cycle {self.cycle} {kind} fields unknown")
                else:
                    self._check_burst(kind, fields)
                return req

            channel.recv = recv

    async def _watch_reset(self):
        dut = self.dut
        while True:
            if bit(dut.rst_n) != 0:
                await FallingEdge(dut.rst_n)
            await FallingEdge(dut.clk)
            if bit(dut.rst_n) == 0:
                high = [name for name in RESET_LOW if bit(getattr(dut, name)) != 0]
                if high:
                    self.violations.append(f"cycle {self.cycle} in reset: {sorted(high)} not low")

    def assert_clean(self):
        assert not self.violations, "port rule violations:\n" + "\n".join(self.violations[:20])

    # jobs

    def slot(self):
        base = (self.next_slot % SLOTS) * uj.SLOT_BYTES
        self.next_slot += 1
        return base

    def load(self, job):
        for addr, data in job.images():
            self.ram.write(addr, data)
        return um.run_job_at(job.desc_addr, self.ram, self.build, self.ram.error_ranges)

    async def push(self, addr):
        resp = await self.write(REG_PUSH, addr)
        return resp, self.cycle

    async def wait_irq(self, limit):
        if bit(self.dut.irq) != 1:
            await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, limit))
        assert bit(self.dut.irq) == 1, f"watchdog: no interrupt within {limit} cycles"
        return self.cycle

    # takes every waiting completion: COMP_STATUS, then COMP_POP
    async def pop_all(self):
        taken = []
        while True:
            status = await self.read_ok(REG_COMP_STATUS)
            pop = await self.read_ok(REG_COMP_POP)
            if not pop >> 31:
                return taken
            taken.append((pop & 0xFFFF, status))

    # completions in arrival order with the cycle of the interrupt that announced each
    async def collect(self, count, limit=JOB_WATCHDOG):
        got = []
        while len(got) < count:
            irq_cycle = await self.wait_irq(limit)
            await self.write_ok(REG_IRQ_STATUS, 1)
            for tag, status in await self.pop_all():
                got.append((tag, status, irq_cycle))
        return got

    def observe(self, job, expected, completion, span):
        desc = expected.desc
        lo, hi = span
        obs = Observed(completion=completion, written={a for a in self.ram.written if lo <= a < hi})
        if expected.record_written and not expected.rec_failed:
            obs.record = list(struct.unpack("<16I", self.ram.read(desc.rec_addr, 64)))
        if expected.v_written and not expected.v_failed:
            obs.v_image = bytes(self.ram.read(desc.v_out_addr, 64 + 4 * desc.m * desc.n_layers))
        return obs

    @staticmethod
    def slot_range(job):
        lo = job.desc_addr - job.desc_addr % uj.SLOT_BYTES
        return lo, lo + uj.SLOT_BYTES

    async def push_all(self, jobs):
        cycles = []
        for job in jobs:
            resp, cycle = await self.push(job.desc_addr)
            assert resp == AxiResp.OKAY, f"push of {job.desc_addr:#x} answered {resp}"
            cycles.append(cycle)
        return cycles

    # Collects and checks the completions of jobs already pushed, and returns the failures. Each
    # job's model run and observation are kept in observed for a further check by the test.
    async def finish(self, jobs, expected, pushed, strict_bits=None, spans=None, limit=JOB_WATCHDOG,
                     compare_mu=True):
        strict_bits = strict_bits or [0] * len(jobs)
        spans = spans or [self.slot_range(job) for job in jobs]
        got = await self.collect(len(jobs), limit)
        self.observed = []
        failures = []
        if len(got) != len(jobs):
            failures.append(f"{len(got)} completions for {len(jobs)} jobs")
        for idx, (job, exp, strict) in enumerate(zip(jobs, expected, strict_bits)):
            if idx >= len(got):
                break
            tag, status, irq_cycle = got[idx]
            self.log.info("job %s: %d cycles from push to interrupt, status %#010x",
                          describe(job, exp), irq_cycle - pushed[idx], status)
            obs = self.observe(job, exp, (tag, status), spans[idx])
            if exp.code == um.ST_OK:
                self.log.info("    %s", compare_line(exp, obs))
            self.observed.append((exp, obs))
            errors = check_job(exp, obs, strict, compare_mu=compare_mu)
            if exp.open_decisions:
                self.log.info("    %d open decisions in the model's run", len(exp.open_decisions))
            for decision in obs.branch:
                self.log.info("    matched the model's branch through %s", decision)
            if errors:
                failures.append(describe(job, exp) + "\n    " + "\n    ".join(errors))
        stray = sorted(a for a in self.ram.written if not any(lo <= a < hi for lo, hi in spans))
        if stray:
            failures.append(f"{len(stray)} bytes written outside every job, first {hex(stray[0])}")
        return failures

    # loads, pushes and checks a batch of jobs, each in its own 64 KB slot
    async def run_jobs(self, jobs, strict_bits=None, limit=JOB_WATCHDOG, compare_mu=True):
        self.ram.written.clear()
        expected = [self.load(job) for job in jobs]
        pushed = await self.push_all(jobs)
        return await self.finish(jobs, expected, pushed, strict_bits, limit=limit * len(jobs),
                                 compare_mu=compare_mu)
