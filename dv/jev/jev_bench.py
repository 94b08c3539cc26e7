import struct
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge
from cocotbext.axi import AxiResp

import bf
import jev_check as jk
import jev_model as jm
import port_bench
from port_bench import (MEM_BYTES, REG_COMP_POP, REG_COMP_STATUS, REG_IRQ_STATUS, REG_PUSH, REG_STATUS,
                        RESET_LOW, RegisterPort, bit, value_of)

SLOT_BYTES = 0x10000
SLOTS = MEM_BYTES // SLOT_BYTES
R_OFFSET = 0x400
VEC_OFFSET = 0x5000
VAL_OFFSET = 0xA000
REC_OFFSET = 0xA400

# a job as software writes it

@dataclass
class Job:

    r: np.ndarray = None
    image: bytes = None
    m: int = None
    b_max: int = None
    sweeps: int = 8
    tau: int = jm.TAU_DEFAULT
    frac: int = 0
    tag: int = 0
    base: int = 0
    name: str = ""
    overrides: dict = field(default_factory=dict)
    extra: dict = field(default_factory=dict)

    def __post_init__(self):
        if self.image is None and self.r is not None:
            exps, mant = jm.quantize_hermitian(self.r)
            self.image = jm.r_image(exps, mant)
        if self.m is None:
            self.m = self.r.shape[0]
        if self.b_max is None:
            self.b_max = min(self.m, 16)

    def addr(self, name):
        offsets = dict(desc=0, r=R_OFFSET, vec=VEC_OFFSET, val=VAL_OFFSET, rec=REC_OFFSET)
        return self.overrides.get(name, self.base + offsets[name])

    @property
    def desc(self):
        return jm.Desc(m=self.m, b_max=self.b_max, sweeps=self.sweeps, tag=self.tag, frac=self.frac,
                       tau=self.tau, r_addr=self.addr("r"), vec_addr=self.addr("vec"),
                       val_addr=self.addr("val"), rec_addr=self.addr("rec"), extra=self.extra)

    def images(self):
        out = [(self.addr("desc"), self.desc.image())]
        if self.image is not None:
            out.append((self.addr("r") - self.addr("r") % 64, self.image))
        return out

    def describe(self):
        d = self.desc
        return (f"{self.name or 'job'} tag {self.tag}: M {d.m}, B_max {d.b_max}, S {d.sweeps}, "
                f"tau {bf.wide_value(d.tau):.3g}, f {bf.wide_value(d.frac):.3g}")


# memory model that also checks that bytes whose strobe is off are driven as zero

class LoggedRam(port_bench.LoggedRam):

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.violations = []
        channel = self.write_if.w_channel
        original_recv = channel.recv

        async def recv_w():
            beat = await original_recv()
            data = int(beat.wdata)
            strobe = int(beat.wstrb)
            lanes = len(channel.bus.wstrb)
            for lane in range(lanes):
                if not strobe >> lane & 1 and (data >> (8 * lane)) & 0xFF:
                    self.violations.append(f"W beat with strobe {strobe:#x} drives byte {lane} nonzero")
                    break
            return beat

        channel.recv = recv_w


# handshakes seen at the memory port, one list per channel of (cycle, fields)

class PortLog:

    def __init__(self):
        self.ar = []
        self.r = []
        self.aw = []
        self.w = []
        self.b = []
        self.reg_aw = []
        self.reg_w = []
        self.reg_ar = []
        self.irq_high = []

    def clear(self):
        for name in ("ar", "r", "aw", "w", "b", "reg_aw", "reg_w", "reg_ar", "irq_high"):
            getattr(self, name).clear()


class Bench(RegisterPort):

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.violations = []
        self.port = PortLog()
        self.cycle = 0
        self.axil = None
        self.ram = None
        self.next_slot = 0
        self.watchdog = None
        self.last_completions = []

    @classmethod
    async def create(cls, dut):
        bench = cls(dut)
        await bench.connect(LoggedRam)
        cocotb.start_soon(bench._monitor())
        cocotb.start_soon(bench._watch_reset())
        await bench.reset()
        return bench

    # monitors

    async def _monitor(self):
        dut = self.dut
        names = ["arvalid", "arready", "rvalid", "rready", "awvalid", "awready", "wvalid", "wready",
                 "bvalid", "bready"]
        handles = [getattr(dut, "m_axi_" + name) for name in names]
        regs = [getattr(dut, "s_axil_" + name) for name in
                ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready")]
        port = self.port
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if bit(dut.rst_n) != 1:
                continue
            r = [bit(h) for h in regs]
            if r[0] and r[1]:
                port.reg_aw.append(self.cycle)
            if r[2] and r[3]:
                port.reg_w.append(self.cycle)
            if r[4] and r[5]:
                port.reg_ar.append(self.cycle)
            if bit(dut.irq):
                port.irq_high.append(self.cycle)
            v = [bit(h) for h in handles]
            if v[0] and v[1]:
                fields = [value_of(getattr(dut, "m_axi_ar" + n)) for n in
                          ("addr", "len", "size", "burst", "id", "cache", "prot", "lock")]
                port.ar.append((self.cycle, fields[0], fields[1]))
                self._check_burst("ar", fields)
            if v[2] and v[3]:
                port.r.append((self.cycle, value_of(dut.m_axi_rlast), value_of(dut.m_axi_rresp)))
            if v[4] and v[5]:
                fields = [value_of(getattr(dut, "m_axi_aw" + n)) for n in
                          ("addr", "len", "size", "burst", "id", "cache", "prot", "lock")]
                port.aw.append((self.cycle, fields[0], fields[1]))
                self._check_burst("aw", fields)
            if v[6] and v[7]:
                port.w.append((self.cycle, value_of(dut.m_axi_wlast), value_of(dut.m_axi_wstrb)))
            if v[8] and v[9]:
                port.b.append((self.cycle, value_of(dut.m_axi_bresp)))

    def _check_burst(self, kind, fields):
        if any(f is None for f in fields):
            self.violations.append(f"cycle {self.cycle} {kind}: unknown fields")
            return
        addr, length, size, burst, ident, cache, prot, lock = fields
        problems = []
        if size != 5:
            problems.append(f"size {size}")
        if burst != 1:
            problems.append(f"burst type {burst}")
        if addr % jm.AXI_BYTES:
            problems.append("unaligned address")
        if (addr & 0xFFF) + (length + 1) * jm.AXI_BYTES > 0x1000:
            problems.append("crosses 4 KB")
        if ident != 0 or cache != 0b0011 or prot != 0 or lock != 0:
            problems.append(f"id {ident} cache {cache:#x} prot {prot} lock {lock}")
        if problems:
            self.violations.append(f"cycle {self.cycle} {kind} {addr:#x}: {', '.join(problems)}")

    async def _watch_reset(self):
        dut = self.dut
        while True:
            if bit(dut.rst_n) != 0:
                await FallingEdge(dut.rst_n)
            await FallingEdge(dut.clk)
            if bit(dut.rst_n) == 0:
                high = [name for name in RESET_LOW if bit(getattr(dut, name)) != 0]
                if high:
                    self.violations.append(f"cycle {self.cycle} in reset: {high} not low")

    def problems(self):
        return self.violations + self.ram.violations

    def assert_clean(self):
        problems = self.problems()
        assert not problems, "port rule violations:\n" + "\n".join(problems[:20])

    # register accesses

    # a write with its W beat sent a number of cycles after its AW, or before it when negative
    async def write_skewed(self, addr, value, skew):
        port = self.axil.write_if
        aw = port.aw_channel._transaction_obj()
        aw.awaddr = addr
        aw.awprot = 0
        w = port.w_channel._transaction_obj()
        w.wdata = value
        w.wstrb = 0xF
        first, second = (port.aw_channel, aw), (port.w_channel, w)
        if skew < 0:
            first, second = second, first
        await first[0].send(first[1])
        await ClockCycles(self.dut.clk, abs(skew))
        await second[0].send(second[1])
        b = await port.b_channel.recv()
        return AxiResp(int(b.bresp))

    # a read of any address, unaligned too, as one AR; the master's own read splits unaligned ones
    async def read_raw(self, addr):
        port = self.axil.read_if
        ar = port.ar_channel._transaction_obj()
        ar.araddr = addr
        ar.arprot = 0
        await port.ar_channel.send(ar)
        r = await port.r_channel.recv()
        return int(r.rdata), AxiResp(int(r.rresp))

    # jobs

    def place(self, job):
        job.base = (self.next_slot % SLOTS) * SLOT_BYTES
        self.next_slot += 1
        return job

    def load(self, job, rounded=True):
        for addr, data in job.images():
            self.ram.write(addr, data)
        return jm.run_job(self.ram.read, job.addr("desc"), self.ram.error_ranges, rounded)

    async def push(self, addr):
        return await self.write(REG_PUSH, addr)

    async def wait_irq(self, limit):
        if bit(self.dut.irq) != 1:
            await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, limit))
        assert bit(self.dut.irq) == 1, f"watchdog: no interrupt within {limit} cycles"

    async def pop_all(self):
        """Takes every waiting completion. A COMP_STATUS read pairs with the next COMP_POP only while
        STATUS[3] shows a completion waiting, because one may be added between the two reads."""
        taken = []
        while True:
            if not await self.read_ok(REG_STATUS) & 0x8:
                return taken
            status = await self.read_ok(REG_COMP_STATUS)
            pop = await self.read_ok(REG_COMP_POP)
            assert pop >> 31, f"COMP_POP not valid after STATUS showed a completion waiting ({pop:#x})"
            taken.append((pop & 0xFFFF, status))

    async def collect(self, count, limit):
        got = []
        while len(got) < count:
            await self.wait_irq(limit)
            await self.write_ok(REG_IRQ_STATUS, 1)
            got += await self.pop_all()
        return got

    def observe(self, expected):
        d = expected.desc
        obs = jk.Observed()
        if expected.record_written:
            obs.record = list(struct.unpack("<16I", self.ram.read(d.rec_addr, 64)))
        if expected.stores_written:
            obs.eig_words = list(struct.unpack(f"<{d.m}I", self.ram.read(d.val_addr, 4 * d.m)))
            obs.vec_head = bytes(self.ram.read(d.vec_addr, 64))
            obs.vec_body = bytes(self.ram.read(d.vec_addr + 64, 4 * d.m * d.m))
        return obs

    def written_in(self, spans):
        return {a for a in self.ram.written if any(lo <= a < hi for lo, hi in spans)}

    async def run_jobs(self, jobs, limit=200_000, push_check=True):
        """Loads, pushes and checks a batch of jobs in order; returns the failures."""
        self.ram.written.clear()
        self.port.clear()
        expected = [self.load(job) for job in jobs]
        self.last_expected = expected
        for job in jobs:
            resp = await self.push(job.addr("desc"))
            if push_check:
                assert resp == AxiResp.OKAY, f"push of {job.addr('desc'):#x} answered {resp}"
        got = await self.collect(len(jobs), limit)
        self.last_completions = got
        return self.check(jobs, expected, got)

    def check(self, jobs, expected, got):
        failures = []
        if len(got) != len(jobs):
            failures.append(f"{len(got)} completions for {len(jobs)} jobs")
        slots = []
        for idx, (job, exp) in enumerate(zip(jobs, expected)):
            slots.append((job.base, job.base + SLOT_BYTES))
            if idx >= len(got):
                break
            obs = self.observe(exp)
            obs.completion = got[idx]
            note_emitted(exp, obs)
            obs.failed_areas = failed_areas(exp, self.ram.error_ranges)
            obs.written = self.written_in([(job.base, job.base + SLOT_BYTES)] +
                                          [(lo, hi) for lo, hi in exp.footprint()])
            errors = jk.check_job(exp, obs)
            self.log.info("%s: status %#010x, %s", job.describe(), got[idx][1], jk.summary(exp, obs))
            if errors:
                failures.append(job.describe() + "\n    " + "\n    ".join(errors))
        spans = slots + [s for e in expected for s in e.footprint()]
        stray = sorted(a for a in self.ram.written if not any(lo <= a < hi for lo, hi in spans))
        if stray:
            failures.append(f"{len(stray)} bytes written outside every job, first {stray[0]:#x}")
        failures += jk.order_errors(expected, self.port)
        return failures


def note_emitted(exp, obs):
    # the footprint follows the engine's own B_out, which the checks hold to the beam rule
    if exp.stores_written and obs.record is not None and exp.comp_status == exp.status:
        if 1 <= obs.record[6] <= exp.desc.b_max:
            exp.emitted = obs.record[6]


def failed_areas(exp, error_ranges):
    d = exp.desc
    areas = {"vec": (d.vec_addr, d.vec_addr + 64 + 4 * d.m * d.m), "val": (d.val_addr, d.val_addr + 4 * d.m)}
    return {name for name, span in areas.items() if jm.writes_fail([span], error_ranges)}


def report(failures):
    assert not failures, "\n".join(failures)
