import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, ValueChange
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam, AxiResp

CLOCK_NS = 2.5
MEM_BYTES = 1 << 22

# register offsets, the same in both blocks
REG_ID = 0x000
REG_BUILD = 0x004
REG_BUILD2 = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_PUSH = 0x018
REG_QLEVEL = 0x01C
REG_COMP_STATUS = 0x020
REG_COMP_POP = 0x024
REG_IRQ_EN = 0x028
REG_IRQ_STATUS = 0x02C
REG_ERROR = 0x030

RESET_LOW = (
    "s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq",
)


def irq_levels(cycles, enable, status, writes, completions):
    """irq in each of the cycles by the interface rule, from IRQ_EN[0] and IRQ_STATUS[0] in the first
    of them. writes holds (cycle it acts in, register, value). A write or a completion changes its
    register from the next cycle, and a completion wins over a write of one to IRQ_STATUS[0]."""
    levels = {}
    for cycle in cycles:
        levels[cycle] = enable & status
        for acts, addr, value in writes:
            if acts == cycle and addr == REG_IRQ_EN:
                enable = value & 1
            elif acts == cycle and addr == REG_IRQ_STATUS:
                status &= ~value & 1
        if cycle in completions:
            status = 1
    return levels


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


def bit(signal):
    text = str(signal.value)
    return int(text) if text in ("0", "1") else None


def value_of(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


# AXI memory that keeps the address of every byte written through its port and answers SLVERR on
# chosen ranges
class LoggedRam(AxiRam):

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.written = set()
        self.error_ranges = []
        write_original = self.write_if._write
        read_original = self.read_if._read

        def failing(address, length):
            return any(lo < address + length and address < hi for lo, hi in self.error_ranges)

        # a raised exception makes the memory model answer SLVERR for that beat
        async def write(address, data):
            address %= self.size
            self.written.update(range(address, address + len(data)))
            if failing(address, len(data)):
                raise ValueError(f"write error at {address:#x}")
            await write_original(address, data)

        async def read(address, length):
            if failing(address % self.size, length):
                raise ValueError(f"read error at {address:#x}")
            return await read_original(address, length)

        self.write_if._write = write
        self.read_if._read = read


# clock, ports, reset, register access and memory stalls of a bench that has dut, axil and ram
class RegisterPort:

    # starts the clock in reset and attaches the register master and a memory of ram_class
    async def connect(self, ram_class):
        dut = self.dut
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk, 2)
        # the register master has no reset of its own, so that a request can be valid from the
        # first cycle after rst_n rises
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        self.ram = ram_class(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                             reset_active_level=False, size=MEM_BYTES)

    # random stalls on every channel of the memory port (and of the register port), or none when
    # seed is None
    def backpressure(self, seed, busy=0.4, registers=False):
        channels = [self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
                    self.ram.read_if.ar_channel, self.ram.read_if.r_channel]
        if registers:
            channels += [self.axil.write_if.b_channel, self.axil.read_if.r_channel]
        for idx, channel in enumerate(channels):
            if seed is None:
                channel.clear_pause_generator()
            else:
                rng = random.Random(seed * 16 + idx)
                pattern = [rng.random() < busy for _ in range(997 + 10 * idx)]
                channel.set_pause_generator(itertools.cycle(pattern))

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    async def read_ok(self, addr):
        value, resp = await self.read(addr)
        assert resp == AxiResp.OKAY, f"read {addr:#05x} answered {resp}"
        return value

    async def write(self, addr, value):
        resp = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return resp.resp

    async def write_ok(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == AxiResp.OKAY, f"write {addr:#05x} answered {resp}"

    # a write at an aligned address with a partial strobe, driven on the channels directly
    async def write_strobed(self, addr, value, strobe):
        port = self.axil.write_if
        aw = port.aw_channel._transaction_obj()
        aw.awaddr = addr
        aw.awprot = 0
        w = port.w_channel._transaction_obj()
        w.wdata = value
        w.wstrb = strobe
        await port.aw_channel.send(aw)
        await port.w_channel.send(w)
        b = await port.b_channel.recv()
        return AxiResp(int(b.bresp))

    async def start(self):
        await self.write_ok(REG_IRQ_EN, 1)
        await self.write_ok(REG_CTRL, 1)
