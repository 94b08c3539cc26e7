"""Random slice traffic on every ust_mem port against a Python model of the regions."""

import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
RD_LAT = 2
VEXP_LAT = 4
ROOT = Path(__file__).resolve().parents[3]

RGN_H, RGN_V, RGN_G, RGN_GRAM, RGN_HVS = range(5)
RGN_NAMES = {RGN_H: "H", RGN_V: "V", RGN_G: "G", RGN_GRAM: "GRAM", RGN_HVS: "HVS"}
FP24_REGIONS = (RGN_H, RGN_V, RGN_G)
PH_IDLE = 0
PH_HV = 4

# port name, signal prefix, regions it reads, regions it writes
PORTS = {
    "dma": ("dma_mem", (), (RGN_H, RGN_V)),
    "dmar": ("dma_memr", (RGN_V,), ()),
    "mema": ("mac_mema", (RGN_H, RGN_V, RGN_G), ()),
    "mems": ("mac_mems", (RGN_H, RGN_G), ()),
    "memw": ("mac_memw", (), (RGN_V, RGN_G, RGN_GRAM, RGN_HVS)),
    "user": ("user_mem", (RGN_HVS,), ()),
    "chol": ("chol_mem", (RGN_GRAM,), ()),
}
READ_PORTS = ("dmar", "mema", "mems", "user", "chol")
WRITE_PORTS = ("dma", "memw")

# pairs of ports that may share a region (and buffer) in one cycle
SHARED = {
    (RGN_V, frozenset(("mema", "memw"))),
    (RGN_G, frozenset(("mema", "mems"))),
    (RGN_HVS, frozenset(("user", "memw"))),
}


def build_params(lanes):
    for build in ("large", "small"):
        text = (ROOT / "rtl" / "build" / build / "ust_build.vh").read_text()
        params = {k: int(v) for k, v in re.findall(r"localparam (UST_\w+) = (\d+);", text)}
        if params["UST_LANES"] == lanes:
            return params
    raise AssertionError(f"no build has {lanes} lanes")


# fp24 conversions, written from the number format rules
def narrow(wide):
    sign = wide >> 31
    exp = (wide >> 23) & 0xFF
    if exp == 0:
        return 0
    if exp == 255:
        return (sign << 23) | (255 << 15)
    mant = (1 << 23) | (wide & 0x7FFFFF)
    kept, dropped = divmod(mant, 1 << 8)
    if dropped > 128 or (dropped == 128 and kept & 1):
        kept += 1
    if kept == 1 << 16:
        kept >>= 1
        exp += 1
    if exp > 254:
        return (sign << 23) | (255 << 15)
    return (sign << 23) | (exp << 15) | (kept & 0x7FFF)


def widen(fp24):
    sign = fp24 >> 23
    exp = (fp24 >> 15) & 0xFF
    if exp == 0:
        return 0
    if exp == 255:
        return (sign << 31) | (255 << 23)
    return fp24 << 8


def random_wide(rng, top=254):
    kind = rng.random()
    sign = rng.getrandbits(1)
    frac = rng.getrandbits(23)
    if top < 254:
        exp = rng.randrange(0, top + 1)
    elif kind < 0.08:
        exp = 0
    elif kind < 0.14:
        exp = 255
    elif kind < 0.30:
        exp = rng.randrange(1, 255)
        frac = (frac & ~0xFF) | 0x80
    elif kind < 0.40:
        exp = rng.choice((254, rng.randrange(1, 254)))
        frac = 0x7FFF80 | rng.getrandbits(7)
    else:
        exp = rng.randrange(1, 255)
    return (sign << 31) | (exp << 23) | frac


def lane_values(handle, lanes):
    bits = str(handle.value)
    out = []
    for lane in range(lanes):
        chunk = bits[len(bits) - 64 * (lane + 1) : len(bits) - 64 * lane]
        out.append(None if any(c not in "01" for c in chunk) else int(chunk, 2))
    return out


class MemModel:
    def __init__(self, params):
        self.lanes = params["UST_LANES"]
        n, m, l = params["UST_N_MAX"], params["UST_M_MAX"], params["UST_L_MAX"]
        self.l_max = l
        self.shape = {RGN_H: (n, m), RGN_V: (m, l), RGN_G: (l, m), RGN_GRAM: (l, l), RGN_HVS: (n, l)}
        self.data = {}
        for region, (rows, cols) in self.shape.items():
            for buf in (0, 1) if region in (RGN_H, RGN_V) else (0,):
                self.data[(region, buf)] = [[None] * cols for _ in range(rows)]
        self.vexp = [[0] * l for _ in range(2)]

    def key(self, region, buf):
        return (region, buf if region in (RGN_H, RGN_V) else 0)

    def span(self, op):
        rows, cols = self.shape[op["region"]]
        return (rows, cols) if op["col"] else (cols, rows)

    def cells(self, op):
        length, _ = self.span(op)
        for lane in range(self.lanes):
            along = op["minor"] + lane
            if along < length:
                yield lane, ((along, op["major"]) if op["col"] else (op["major"], along))

    def read(self, op):
        table = self.data[self.key(op["region"], op["buf"])]
        expect = [None] * self.lanes
        for lane, (row, col) in self.cells(op):
            stored = table[row][col]
            if stored is None:
                continue
            if op["region"] in FP24_REGIONS:
                expect[lane] = (widen(stored >> 24) << 32) | widen(stored & 0xFFFFFF)
            else:
                expect[lane] = stored
        return expect

    def write(self, op):
        table = self.data[self.key(op["region"], op["buf"])]
        written = 0
        for lane, (row, col) in self.cells(op):
            if not (op["mask"] >> lane) & 1:
                continue
            word = op["wdata"][lane]
            if op["region"] in FP24_REGIONS:
                re_part, im_part = narrow(word & 0xFFFFFFFF), narrow(word >> 32)
                table[row][col] = (im_part << 24) | re_part
                if op["region"] == RGN_V:
                    top = max((re_part >> 15) & 0xFF, (im_part >> 15) & 0xFF)
                    self.vexp[op["buf"]][col] = max(self.vexp[op["buf"]][col], top)
            else:
                table[row][col] = word
            written += 1
        return written


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = len(dut.mac_memw_mask)
        self.params = build_params(self.lanes)
        self.model = MemModel(self.params)
        self.pending = deque()
        self.vexp_history = deque()
        self.stats = {}

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.ctl_phase.value = PH_IDLE
        dut.ctl_mem_vexp_clear.value = 0
        dut.ctl_mem_vexp_buf.value = 0
        self.idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert all(v == 0 for v in self.read_vexp()), "vexp trackers not cleared by reset"
        dut.ctl_phase.value = PH_HV

    def idle(self):
        for prefix, _, writes in PORTS.values():
            for field in ("req", "region", "buf", "col", "major", "minor"):
                getattr(self.dut, f"{prefix}_{field}").value = 0
            if writes:
                getattr(self.dut, f"{prefix}_we").value = 0
                getattr(self.dut, f"{prefix}_mask").value = 0
                getattr(self.dut, f"{prefix}_wdata").value = 0

    def read_vexp(self):
        raw = int(self.dut.mem_vexp.value)
        l_max = self.model.l_max
        return [(raw >> (8 * (buf * l_max + col))) & 0xFF for buf in (0, 1) for col in range(l_max)]

    def random_op(self, port):
        rng = self.rng
        _, reads, writes = PORTS[port]
        choices = [(r, False) for r in reads] + [(r, True) for r in writes]
        region, we = rng.choice(choices)
        op = {"port": port, "region": region, "we": we, "buf": rng.getrandbits(1), "col": rng.getrandbits(1)}
        length, span = self.model.span(op)
        op["major"] = rng.randrange(span)
        pick = rng.random()
        if pick < 0.2:
            op["minor"] = 0
        elif pick < 0.8:
            op["minor"] = rng.randrange(length)
        else:
            op["minor"] = rng.randrange(64)
        if we:
            op["mask"] = (1 << self.lanes) - 1 if rng.random() < 0.7 else rng.getrandbits(self.lanes)
            # a low exponent ceiling on most V writes keeps the trackers off their top value
            top = rng.randrange(1, 254) if region == RGN_V and rng.random() < 0.8 else 254
            op["wdata"] = [(random_wide(rng, top) << 32) | random_wide(rng, top) if region in FP24_REGIONS
                           else rng.getrandbits(64) for _ in range(self.lanes)]
        return op

    @staticmethod
    def resource(op):
        return (op["region"], op["buf"] if op["region"] in (RGN_H, RGN_V) else 0)

    def compatible(self, op, others):
        for other in others:
            if self.resource(op) != self.resource(other):
                continue
            if (op["region"], frozenset((op["port"], other["port"]))) not in SHARED:
                return False
        return True

    def drive(self, ops):
        self.idle()
        for op in ops:
            prefix = PORTS[op["port"]][0]
            dut = self.dut
            getattr(dut, f"{prefix}_req").value = 1
            getattr(dut, f"{prefix}_region").value = op["region"]
            getattr(dut, f"{prefix}_buf").value = op["buf"]
            getattr(dut, f"{prefix}_col").value = op["col"]
            getattr(dut, f"{prefix}_major").value = op["major"]
            getattr(dut, f"{prefix}_minor").value = op["minor"]
            if op["port"] in WRITE_PORTS:
                getattr(dut, f"{prefix}_we").value = int(op["we"])
                if op["we"]:
                    getattr(dut, f"{prefix}_mask").value = op["mask"]
                    word = 0
                    for lane, value in enumerate(op["wdata"]):
                        word |= value << (64 * lane)
                    getattr(dut, f"{prefix}_wdata").value = word

    def check_reads(self):
        if len(self.pending) < RD_LAT:
            return
        expected = self.pending[-RD_LAT]
        for port, expect in expected.items():
            got = lane_values(getattr(self.dut, f"mem_{PORTS[port][0]}_rdata"), self.lanes)
            for lane, value in enumerate(expect):
                if value is None:
                    continue
                assert got[lane] == value, f"{port} lane {lane}: read {got[lane]} expected {value:#x}"
                self.count("lanes checked")

    def check_vexp(self):
        if len(self.vexp_history) < VEXP_LAT:
            return
        want = self.vexp_history[-VEXP_LAT]
        got = self.read_vexp()
        assert got == want, f"vexp {got} expected {want}"
        self.count("vexp checks")

    async def cycle(self, ops, clear=None):
        """Drive one cycle of requests, then check what is due at the next falling edge."""
        self.drive(ops)
        self.dut.ctl_mem_vexp_clear.value = int(clear is not None)
        self.dut.ctl_mem_vexp_buf.value = clear or 0
        expected = {}
        for op in ops:
            if not op["we"]:
                expected[op["port"]] = self.model.read(op)
        if clear is not None:
            self.model.vexp[clear] = [0] * self.model.l_max
        for op in ops:
            if op["we"]:
                written = self.model.write(op)
                self.count("lanes written", written)
                length, _ = self.model.span(op)
                if op["minor"] + self.lanes > length:
                    self.count("writes past the end")
                if op["mask"] != (1 << self.lanes) - 1:
                    self.count("masked writes")
        self.pending.append(expected)
        snapshot = [v for buf in self.model.vexp for v in buf]
        if self.vexp_history and snapshot != self.vexp_history[-1]:
            self.count("vexp changes")
        self.vexp_history.append(snapshot)
        await FallingEdge(self.dut.clk)
        self.check_reads()
        self.check_vexp()
        while len(self.pending) > RD_LAT:
            self.pending.popleft()
        while len(self.vexp_history) > VEXP_LAT:
            self.vexp_history.popleft()

    async def prefill(self):
        """Write every element once, so every read lane has a known value."""
        jobs = {"dma": [], "memw": []}
        for region, (rows, cols) in self.model.shape.items():
            port = "dma" if region in (RGN_H, RGN_V) else "memw"
            for buf in (0, 1) if region in (RGN_H, RGN_V) else (0,):
                for row in range(rows):
                    for minor in range(0, cols, self.lanes):
                        op = {"port": port, "region": region, "we": True, "buf": buf, "col": 0,
                              "major": row, "minor": minor, "mask": (1 << self.lanes) - 1}
                        op["wdata"] = [(random_wide(self.rng) << 32) | random_wide(self.rng)
                                       if region in FP24_REGIONS else self.rng.getrandbits(64)
                                       for _ in range(self.lanes)]
                        jobs[port].append(op)
        while jobs["dma"] or jobs["memw"]:
            ops = [jobs[port].pop() for port in jobs if jobs[port]]
            await self.cycle(ops)


async def run_traffic(dut, seed, cycles):
    bench = Bench(dut, seed)
    await bench.reset()
    await bench.prefill()
    for _ in range(cycles):
        ops = []
        order = list(PORTS)
        bench.rng.shuffle(order)
        for port in order:
            if bench.rng.random() < 0.75:
                op = bench.random_op(port)
                if bench.compatible(op, ops):
                    ops.append(op)
        clear = None
        if bench.rng.random() < 0.08:
            clear = bench.rng.getrandbits(1)
            if any(op["we"] and op["region"] == RGN_V and op["buf"] == clear for op in ops):
                bench.count("clears with a write")
        for op in ops:
            bench.count(f"{op['port']} {'write' if op['we'] else 'read'} {RGN_NAMES[op['region']]}"
                        f" {'col' if op['col'] else 'row'}")
        shared = [a for a in ops for b in ops if a is not b and bench.resource(a) == bench.resource(b)]
        if shared:
            bench.count("shared cycles")
        await bench.cycle(ops, clear)
    for _ in range(VEXP_LAT + 1):
        await bench.cycle([])
    return bench


@cocotb.test()
async def test_random_traffic(dut):
    """Every port, both directions and buffers, random offsets and masks, with vexp clears."""
    bench = await run_traffic(dut, seed=21, cycles=8000)
    for name in sorted(bench.stats):
        dut._log.info("%-28s %d", name, bench.stats[name])
    for port, (_, reads, writes) in PORTS.items():
        for kind, regions in (("read", reads), ("write", writes)):
            for region in regions:
                for direction in ("row", "col"):
                    name = f"{port} {kind} {RGN_NAMES[region]} {direction}"
                    assert bench.stats.get(name, 0) > 10, f"too few {name}"
    for name in ("clears with a write", "writes past the end", "masked writes", "shared cycles"):
        assert bench.stats.get(name, 0) > 5, f"too few {name}"
    assert bench.stats["vexp checks"] > 8000
    assert bench.stats["vexp changes"] > 500


# write port, region, read port, and whether the two may meet in one cycle
BESIDE_CASES = (
    ("memw", RGN_V, "mema", True),
    ("memw", RGN_HVS, "user", True),
    ("memw", RGN_G, "mema", False),
    ("memw", RGN_G, "mems", False),
    ("memw", RGN_GRAM, "chol", False),
    ("dma", RGN_V, "dmar", False),
    ("dma", RGN_V, "mema", False),
    ("dma", RGN_H, "mema", False),
    ("dma", RGN_H, "mems", False),
)


@cocotb.test()
async def test_read_beside_write(dut):
    """A read in the cycle of a write to its elements returns the old words, one cycle later the new ones."""
    bench = Bench(dut, seed=5)
    await bench.reset()
    await bench.prefill()
    for _ in range(12):
        for write_port, region, read_port, together in BESIDE_CASES:
            write = bench.random_op(write_port)
            while write["region"] != region:
                write = bench.random_op(write_port)
            read = dict(write, port=read_port, we=False)
            read.pop("mask")
            read.pop("wdata")
            if together:
                bench.count("reads beside a write")
                await bench.cycle([write, read])
            else:
                await bench.cycle([write])
            bench.count("reads after a write")
            await bench.cycle([read])
            await bench.cycle([])
    for _ in range(RD_LAT):
        await bench.cycle([])
    assert bench.stats["reads beside a write"] == 24
    assert bench.stats["reads after a write"] == 12 * len(BESIDE_CASES)
    assert bench.stats["lanes checked"] > 12 * len(BESIDE_CASES) * bench.lanes // 2
