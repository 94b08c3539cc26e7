import itertools
import random
import struct
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam, AxiResp

CLOCK_NS = 2.5
MEM_BYTES = 1 << 22
FILL = 0xA5
WATCHDOG = 20_000
CREDITS = 4

REG_ID, REG_BUILD, REG_BUILD2 = 0x000, 0x004, 0x008
REG_CTRL, REG_STATUS, REG_PUSH, REG_QLEVEL = 0x010, 0x014, 0x018, 0x01C
REG_COMP_STATUS, REG_COMP_POP = 0x020, 0x024
REG_IRQ_EN, REG_IRQ_STATUS, REG_ERROR = 0x028, 0x02C, 0x030

OK, REJECTED, DESC_ERROR, READ_ERROR, WRITE_ERROR = 0, 1, 2, 3, 4
CONVERGED, NOT_CONVERGED, NOT_PSD, RANK_DEFICIENT = 1 << 16, 1 << 17, 1 << 18, 1 << 19


def f32_bits(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def bits_f32(b):
    return struct.unpack("<f", struct.pack("<I", b))[0]


def s16(v):
    return v - 0x10000 if v & 0x8000 else v


def s8(v):
    return v - 0x100 if v & 0x80 else v


# block-floating part to wide, as the load rule of the specification states it
def load_part(mant, rel):
    value = Fraction(mant) * Fraction(2) ** (rel - 15)
    if value == 0 or abs(value) < Fraction(2) ** -126:
        return 0.0
    out = float(value)
    assert Fraction(out) == value
    return out


# wide part to block-floating by the column exponent e: rne(x 2^(15 - e)), saturated
def store_part(bits, e):
    expo = (bits >> 23) & 0xFF
    if expo == 0:
        return 0
    if expo == 255:
        return -32768 if bits >> 31 else 32767
    scaled = Fraction(bits_f32(bits)) * Fraction(2) ** (15 - e)
    return max(-32768, min(32767, round(scaled)))


def column_exponent(parts):
    top = max(((b >> 23) & 0xFF) for b in parts)
    return 0 if top == 0 else top - 126


class Job:
    def __init__(self, rng, m, bmax, tag, base, sweeps=8, frac=0.0, tau=2.0 ** -16):
        self.m, self.bmax, self.tag, self.sweeps = m, bmax, tag, sweeps
        self.frac_bits = f32_bits(frac)
        self.tau_bits = f32_bits(tau)
        self.desc_addr = base
        self.rec_addr = base + 0x40
        self.val_addr = base + 0x80
        self.vec_addr = base + 0x200
        self.r_addr = base + 0x4800
        self.exps = [rng.randint(-8, 6) for _ in range(m)]
        # one row far below the others, partly or wholly under the smallest wide value
        if m > 3:
            self.exps[rng.randrange(m)] = rng.choice((-128, -124, -118))
        self.mants = [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(m)]
                      for _ in range(m)]
        self.not_psd = False
        for j in range(m):
            re, im = self.mants[j][j]
            if rng.random() < 0.9:
                re = abs(re) if re != -32768 else 32767
            self.mants[j][j] = (re, im)
            self.not_psd |= re < 0
        self.words = None

    def descriptor(self, **over):
        words = [0] * 16
        words[0] = self.m | (self.bmax << 8) | (self.sweeps << 16)
        words[1] = self.tag
        words[2] = self.frac_bits
        words[3] = self.tau_bits
        words[4] = self.r_addr
        words[5] = self.vec_addr
        words[6] = self.val_addr
        words[7] = self.rec_addr
        for index, value in over.items():
            words[int(index[1:])] = value
        self.words = words
        return b"".join(w.to_bytes(4, "little") for w in words)

    def r_image(self):
        m = self.m
        head = bytes((e & 0xFF) for e in self.exps) + bytes(64 - m)
        body = b"".join(((re & 0xFFFF) | ((im & 0xFFFF) << 16)).to_bytes(4, "little")
                        for row in self.mants for re, im in row)
        return head + body

    # the working matrix A, column j as the conjugated and scaled row j
    def loaded(self):
        emax = max(self.exps)
        cols = []
        for j in range(self.m):
            rel = self.exps[j] - emax
            col = []
            for k, (re, im) in enumerate(self.mants[j]):
                col.append((load_part(re, rel), 0.0 if k == j else -load_part(im, rel)))
            cols.append(col)
        return emax, cols


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.mem_writes = []
        self.core_jobs = []

    @classmethod
    async def create(cls, dut):
        bench = cls(dut)
        # a falling edge of rst_n before the first clock, so that state drawn at random is cleared
        # at once, as the asynchronous reset does
        dut.rst_n.value = 1
        await Timer(500, unit="ps")
        dut.rst_n.value = 0
        for name in ("jout_done", "jrot_vec_valid", "jseq_converged", "jout_rank_deficient"):
            getattr(dut, name).value = 0
        for name in ("jseq_sweeps_run", "jseq_rotations", "jseq_ratio", "jout_bout",
                     "jout_fraction", "jout_eig", "jout_vexp", "jrot_vec_data"):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk, 2)
        bench.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        bench.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                           reset_active_level=False, size=MEM_BYTES)
        bench.error_ranges = []
        bench._fail_on_errors()
        bench.ram.write(0, bytes([FILL]) * MEM_BYTES)
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        cocotb.start_soon(bench._watch_mem())
        cocotb.start_soon(bench._core())
        return bench

    def _fail_on_errors(self):
        ram = self
        write_original = self.ram.write_if._write
        read_original = self.ram.read_if._read

        def failing(address, length):
            return any(lo < address + length and address < hi for lo, hi in ram.error_ranges)

        async def write(address, data):
            if failing(address, len(data)):
                raise ValueError("write error")
            await write_original(address, data)

        async def read(address, length):
            if failing(address, length):
                raise ValueError("read error")
            return await read_original(address, length)

        self.ram.write_if._write = write
        self.ram.read_if._read = read

    async def _watch_mem(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.jdma_mem_we.value):
                self.mem_writes.append((int(dut.jdma_mem_addr.value), int(dut.jdma_mem_data.value)))

    # stands in for the sweep core: checks the load, then returns results and streams columns
    async def _core(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.jctl_run_start.value):
                continue
            job = self.core_jobs.pop(0)
            self.check_load(job)
            await ClockCycles(dut.clk, 20)
            m, bout = job.m, job.bout
            dut.jseq_sweeps_run.value = 5
            dut.jseq_rotations.value = 17
            dut.jseq_ratio.value = f32_bits(0.125)
            dut.jseq_converged.value = 1
            dut.jout_bout.value = bout
            dut.jout_fraction.value = f32_bits(0.75)
            dut.jout_rank_deficient.value = int(job.rank_deficient)
            dut.jout_eig.value = sum(b << (32 * i) for i, b in enumerate(job.eig_bits))
            dut.jout_vexp.value = sum((e & 0xFF) << (8 * i) for i, e in enumerate(job.vexp))
            dut.jout_done.value = 1
            await RisingEdge(dut.clk)
            dut.jout_done.value = 0
            while not int(dut.jdma_vec_start.value):
                await RisingEdge(dut.clk)
            credits = CREDITS
            slices = []
            for col in job.vec:
                for s in range((m + 31) // 32):
                    part = col[32 * s:32 * s + 32]
                    slices.append(sum((re | (im << 32)) << (64 * e) for e, (re, im) in enumerate(part)))
            rng = random.Random(job.tag)
            while slices:
                await ReadOnly()
                returned = int(dut.jdma_vec_credit.value)
                await RisingEdge(dut.clk)
                credits += returned
                dut.jrot_vec_valid.value = 0
                if credits and rng.random() < 0.7:
                    dut.jrot_vec_valid.value = 1
                    dut.jrot_vec_data.value = slices.pop(0)
                    credits -= 1
            await RisingEdge(dut.clk)
            dut.jrot_vec_valid.value = 0

    def check_load(self, job):
        m = job.m
        emax, cols = job.loaded()
        mprime = m + (m & 1)
        nslices = (m + 31) // 32
        expected = {}
        for c in range(mprime):
            for s in range(nslices):
                words = []
                for e in range(32):
                    k = 32 * s + e
                    re, im = cols[c][k] if (c < m and k < m) else (0.0, 0.0)
                    words.append((f32_bits(re), f32_bits(im)))
                expected[2 * c + s] = words
        writes = self.mem_writes
        self.mem_writes = []
        addrs = [a for a, _ in writes]
        assert sorted(addrs) == sorted(expected), \
            f"M={m}: load wrote slices {sorted(set(addrs) ^ set(expected))} unexpectedly or missed them"
        bad = []
        for addr, data in writes:
            for e in range(32):
                word = (data >> (64 * e)) & ((1 << 64) - 1)
                got = (bits_f32(word & 0xFFFFFFFF), bits_f32(word >> 32))
                want = tuple(bits_f32(b) for b in expected[addr][e])
                if got != want:
                    bad.append(f"col {addr >> 1} elem {32 * (addr & 1) + e}: {got} expected {want}")
        assert not bad, f"M={m}: {len(bad)} loaded elements wrong, first: " + "; ".join(bad[:4])
        job.emax = emax

    async def write_reg(self, addr, value):
        resp = await self.axil.write(addr, value.to_bytes(4, "little"))
        return resp.resp

    async def read_reg(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    def prepare(self, job, rng, **over):
        self.ram.write(job.desc_addr, job.descriptor(**over))
        self.ram.write(job.r_addr, job.r_image())
        m = job.m
        job.bout = min(job.bmax, m) if job.bmax else 1
        job.eig_bits = [f32_bits(rng.uniform(0, 4)) for _ in range(m)] + [0] * (64 - m)
        job.vec = []
        job.vexp = []
        job.rank_deficient = False
        for l in range(job.bout):
            if l == 1 and m > 4:
                col = [(0, 0)] * m
                job.rank_deficient = True
            else:
                scale = 2.0 ** rng.randint(-6, 0)
                col = [(f32_bits(rng.uniform(-1, 1) * scale), f32_bits(rng.uniform(-1, 1) * scale))
                       for _ in range(m)]
            job.vec.append(col)
            job.vexp.append(column_exponent([p for el in col for p in el]))
        job.vexp += [0] * (64 - job.bout)

    def expected_outputs(self, job):
        m, bout = job.m, job.bout
        image = {}
        for l in range(bout):
            image[job.vec_addr + l] = job.vexp[l] & 0xFF
            for k, (re, im) in enumerate(job.vec[l]):
                word = (store_part(re, job.vexp[l]) & 0xFFFF) | ((store_part(im, job.vexp[l]) & 0xFFFF) << 16)
                for b in range(4):
                    image[job.vec_addr + 64 + 4 * (l * m + k) + b] = (word >> (8 * b)) & 0xFF
        for i in range(m):
            for b in range(4):
                image[job.val_addr + 4 * i + b] = (job.eig_bits[i] >> (8 * b)) & 0xFF
        return image

    def record(self, job, status, computed=True):
        words = [0] * 16
        words[0] = status
        words[1] = job.tag
        if computed:
            words[2] = job.emax & 0xFFFFFFFF
            words[3] = 5
            words[4] = 17
            words[5] = f32_bits(0.125)
            words[6] = job.bout
            words[7] = f32_bits(0.75)
        return words

    async def wait_completion(self):
        for _ in range(WATCHDOG // 8):
            value, _ = await self.read_reg(REG_STATUS)
            if value & 0x8:
                status, _ = await self.read_reg(REG_COMP_STATUS)
                pop, _ = await self.read_reg(REG_COMP_POP)
                assert pop >> 31, "COMP_POP not valid while STATUS shows a completion"
                return pop & 0xFFFF, status
            await ClockCycles(self.dut.clk, 8)
        raise AssertionError("no completion within the watchdog")

    def check_memory(self, expected, areas):
        data = self.ram.read(0, MEM_BYTES)
        bad = []
        for lo, hi in areas:
            for a in range(lo, hi):
                want = expected.get(a, FILL)
                if data[a] != want:
                    bad.append(f"{a:#x}: {data[a]:#04x} expected {want:#04x}")
        assert not bad, f"{len(bad)} bytes wrong, first: " + "; ".join(bad[:6])


def record_bytes(words):
    return {i: (w >> (8 * (i % 4))) & 0xFF for i, w in ((4 * k + b, words[k]) for k in range(16) for b in range(4))}


async def run_job(bench, rng, job, **over):
    bench.prepare(job, rng, **over)
    bench.core_jobs.append(job)
    assert await bench.write_reg(REG_PUSH, job.desc_addr) == AxiResp.OKAY
    tag, status = await bench.wait_completion()
    return tag, status


def area_span(job):
    return [(job.desc_addr + 0x40, job.r_addr)]


@cocotb.test()
async def test_registers(dut):
    bench = await Bench.create(dut)
    assert (await bench.read_reg(REG_ID))[0] == 0x55534A45
    assert (await bench.read_reg(REG_BUILD))[0] == 0x10201040
    assert (await bench.read_reg(REG_BUILD2))[0] == 0x00004A10
    assert (await bench.read_reg(REG_STATUS))[0] == 0x4
    assert (await bench.read_reg(0x040))[1] == AxiResp.SLVERR
    # misaligned push, then sixteen pushes fill the queue and the seventeenth is refused
    assert await bench.write_reg(REG_PUSH, 0x1004) == AxiResp.SLVERR
    assert (await bench.read_reg(REG_ERROR))[0] == 0x2
    for i in range(16):
        assert await bench.write_reg(REG_PUSH, 0x1000 + 64 * i) == AxiResp.OKAY
    assert (await bench.read_reg(REG_QLEVEL))[0] == 16
    assert (await bench.read_reg(REG_STATUS))[0] == 0x2
    assert await bench.write_reg(REG_PUSH, 0x8000) == AxiResp.SLVERR
    assert (await bench.read_reg(REG_ERROR))[0] == 0x3
    assert await bench.write_reg(REG_ERROR, 0x3) == AxiResp.OKAY
    assert (await bench.read_reg(REG_ERROR))[0] == 0x0


def backpressure(bench, seed, busy=0.4):
    channels = [bench.ram.write_if.aw_channel, bench.ram.write_if.w_channel, bench.ram.write_if.b_channel,
                bench.ram.read_if.ar_channel, bench.ram.read_if.r_channel]
    for idx, channel in enumerate(channels):
        rng = random.Random(seed * 16 + idx)
        channel.set_pause_generator(itertools.cycle([rng.random() < busy for _ in range(997 + 10 * idx)]))


async def run_jobs(dut, sizes, seed, stall):
    bench = await Bench.create(dut)
    rng = random.Random(seed)
    if stall:
        backpressure(bench, seed)
    assert await bench.write_reg(REG_IRQ_EN, 1) == AxiResp.OKAY
    assert await bench.write_reg(REG_CTRL, 1) == AxiResp.OKAY
    base = 0x10000
    for m, bmax in sizes:
        job = Job(rng, m, bmax, tag=0x100 + m, base=base)
        base += 0x10000
        tag, status = await run_job(bench, rng, job)
        flags = CONVERGED | (NOT_PSD if job.not_psd else 0) | (RANK_DEFICIENT if job.rank_deficient else 0)
        assert (tag, status) == (job.tag, flags), f"M={m}: completion {tag:#x} {status:#x}, expected {flags:#x}"
        assert int(dut.irq.value) == 1
        assert await bench.write_reg(REG_IRQ_STATUS, 1) == AxiResp.OKAY
        expected = bench.expected_outputs(job)
        rec = bench.record(job, flags)
        expected.update({job.rec_addr + k: v for k, v in record_bytes(rec).items()})
        bench.check_memory(expected, area_span(job))
        dut._log.info(f"M={m} B={bmax}: load, eigenvector, eigenvalue and record stores match")


@cocotb.test()
async def test_jobs(dut):
    await run_jobs(dut, ((64, 16), (63, 5), (2, 2), (3, 1), (40, 40), (37, 33), (9, 7), (17, 17)), 7, False)


@cocotb.test()
async def test_jobs_backpressure(dut):
    await run_jobs(dut, ((64, 64), (33, 3), (5, 5), (62, 31), (31, 30)), 8, True)


@cocotb.test()
async def test_rejects_and_errors(dut):
    bench = await Bench.create(dut)
    rng = random.Random(11)
    assert await bench.write_reg(REG_CTRL, 1) == AxiResp.OKAY
    base = 0x10000
    cases = [
        (1, dict(w0=1 | (1 << 8) | (8 << 16))),
        (1, dict(w0=65 | (1 << 8) | (8 << 16))),
        (2, dict(w0=8 | (9 << 8) | (8 << 16))),
        (2, dict(w0=8 | (0 << 8) | (8 << 16))),
        (3, dict(w0=8 | (2 << 8))),
        (4, dict(w2=f32_bits(1.5))),
        (4, dict(w2=f32_bits(-0.5))),
        (5, dict(w3=f32_bits(-1.0))),
        (5, dict(w3=0x7F800000)),
        (6, dict(w4=0x4808)),
        (7, dict(w5=0x4808)),
        (8, dict(w6=0x4808)),
        (9, dict(w7=0x4808)),
    ]
    for reason, over in cases:
        job = Job(rng, 8, 2, tag=0x200 + reason, base=base)
        for key in over:
            if key in ("w4", "w5", "w6", "w7"):
                over[key] += base
        base += 0x10000
        bench.prepare(job, rng, **over)
        assert await bench.write_reg(REG_PUSH, job.desc_addr) == AxiResp.OKAY
        tag, status = await bench.wait_completion()
        assert (tag, status) == (job.tag, REJECTED | (reason << 8)), \
            f"reason {reason}: completion {tag:#x} {status:#x}"
        expected = {}
        if reason != 9:
            expected = {job.rec_addr + k: v for k, v in
                        record_bytes(bench.record(job, REJECTED | (reason << 8), computed=False)).items()}
        bench.check_memory(expected, area_span(job))
    assert not bench.mem_writes, "a rejected job wrote the column store"
    # f zero with sign and fraction bits set is zero, and accepted
    job = Job(rng, 4, 2, tag=0x300, base=base)
    base += 0x10000
    tag, status = await run_job(bench, rng, job, w2=0x807FFFFF)
    assert tag == 0x300 and status & 0xF == OK, f"f = -0: status {status:#x}"

    # descriptor read error: tag zero, no record
    job = Job(rng, 8, 2, tag=0x401, base=base)
    base += 0x10000
    bench.prepare(job, rng)
    bench.error_ranges = [(job.desc_addr, job.desc_addr + 64)]
    assert await bench.write_reg(REG_PUSH, job.desc_addr) == AxiResp.OKAY
    assert await bench.wait_completion() == (0, DESC_ERROR)
    bench.check_memory({}, area_span(job))

    # read error on R: record written, nothing computed
    job = Job(rng, 16, 2, tag=0x402, base=base)
    base += 0x10000
    bench.prepare(job, rng)
    bench.error_ranges = [(job.r_addr + 0x200, job.r_addr + 0x220)]
    assert await bench.write_reg(REG_PUSH, job.desc_addr) == AxiResp.OKAY
    assert await bench.wait_completion() == (0x402, READ_ERROR)
    expected = {job.rec_addr + k: v for k, v in record_bytes(bench.record(job, READ_ERROR, computed=False)).items()}
    bench.check_memory(expected, [(job.rec_addr, job.rec_addr + 64), (job.val_addr, job.val_addr + 256)])
    bench.mem_writes = []

    # write error on the eigenvalues: every store and the record still written
    job = Job(rng, 12, 3, tag=0x403, base=base)
    base += 0x10000
    bench.error_ranges = [(job.val_addr, job.val_addr + 32)]
    tag, status = await run_job(bench, rng, job)
    flags = CONVERGED | (NOT_PSD if job.not_psd else 0) | (RANK_DEFICIENT if job.rank_deficient else 0)
    assert (tag, status) == (0x403, WRITE_ERROR | flags), f"write error: {tag:#x} {status:#x}"
    rec = bench.record(job, WRITE_ERROR | flags)
    expected = {job.rec_addr + k: v for k, v in record_bytes(rec).items()}
    bench.check_memory(expected, [(job.rec_addr, job.rec_addr + 64)])

    # write error on the record: completion WRITE_ERROR, reason zero, status bits kept
    job = Job(rng, 8, 0, tag=0x404, base=base)
    base += 0x10000
    bench.error_ranges = [(job.rec_addr, job.rec_addr + 64)]
    bench.prepare(job, rng)
    assert await bench.write_reg(REG_PUSH, job.desc_addr) == AxiResp.OKAY
    assert await bench.wait_completion() == (0x404, WRITE_ERROR)
    bench.error_ranges = []
