"""Random reads and writes on every RAM wrapper shape against a Python array."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 2.5
CYCLES = 3000

ONE_PORT = {
    "p128x48": (128, 48, "g_macro.g_row[0].g_col[0].g_128x64.u_macro"),
    "p512x40": (512, 40, "g_macro.g_row[3].g_col[0].g_128x64.u_macro"),
    "p256x32": (256, 32, "g_macro.g_row[0].g_col[0].g_256x32.u_macro"),
    "p64x48": (64, 48, "g_flop"),
}
ONE_READ = {
    "r128x64": (128, 64, "g_macro.g_row[0].g_col[0].g_128x64.u_macro"),
    "r64x100": (64, 100, "g_macro.g_row[0].g_col[1].g_64x64.u_macro"),
    "r96x46": (96, 46, "g_macro.g_row[2].g_col[0].g_32x46.u_macro"),
    "r16x64": (16, 64, "g_flop"),
}
# flop arrays that register the read address, with their read ports
ADDR_REG = {
    "a24x40": ("rd",),
    "e32x48": ("rd0", "rd1"),
}
ADDR_REG_SHAPE = {"a24x40": (24, 40), "e32x48": (32, 48)}


def handle(dut, path):
    node = dut
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            node = getattr(node, name)[int(index)]
        else:
            node = getattr(node, part)
    return node


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ONE_PORT:
        getattr(dut, f"{name}_en").value = 0
        getattr(dut, f"{name}_we").value = 0
        getattr(dut, f"{name}_addr").value = 0
        getattr(dut, f"{name}_wdata").value = 0
    for name in list(ONE_READ) + ["d32x48"]:
        getattr(dut, f"{name}_wr_en").value = 0
        getattr(dut, f"{name}_wr_addr").value = 0
        getattr(dut, f"{name}_wr_data").value = 0
    for name in ONE_READ:
        getattr(dut, f"{name}_rd_en").value = 0
        getattr(dut, f"{name}_rd_addr").value = 0
    for port in ("rd0", "rd1"):
        getattr(dut, f"d32x48_{port}_en").value = 0
        getattr(dut, f"d32x48_{port}_addr").value = 0
    for name, ports in ADDR_REG.items():
        getattr(dut, f"{name}_wr_en").value = 0
        getattr(dut, f"{name}_wr_addr").value = 0
        getattr(dut, f"{name}_wr_data").value = 0
        for port in ports:
            getattr(dut, f"{name}_{port}_en").value = 0
            getattr(dut, f"{name}_{port}_addr").value = 0
    dut.rst_in_n.value = 1
    await FallingEdge(dut.clk)


@cocotb.test()
async def test_mapping(dut):
    """Each shape lands on the macro or flops that the area rule picks."""
    await start(dut)
    for name, (_, _, path) in {**ONE_PORT, **ONE_READ}.items():
        handle(getattr(dut, f"u_{name}"), path)
    for name, path in (("p128x48", "g_flop"), ("r16x64", "g_macro"), ("p256x32", "g_macro.g_row[1]")):
        try:
            handle(getattr(dut, f"u_{name}"), path)
        except (AttributeError, IndexError):
            continue
        assert False, f"u_{name} unexpectedly has {path}"


@cocotb.test()
async def test_one_port(dut):
    """One-port wrappers: registered read one cycle later, held until the next read."""
    await start(dut)
    rng = random.Random(11)
    arrays = {name: [None] * depth for name, (depth, _, _) in ONE_PORT.items()}
    expect = {name: None for name in ONE_PORT}
    checks = 0
    for _ in range(CYCLES):
        for name, (depth, width, _) in ONE_PORT.items():
            if expect[name] is not None:
                got = getattr(dut, f"{name}_rdata").value
                assert got.is_resolvable, f"{name}: unresolved read data"
                assert int(got) == expect[name], f"{name}: read {int(got):x} expected {expect[name]:x}"
                checks += 1
            en = rng.random() < 0.8
            we = rng.random() < 0.5
            addr = rng.randrange(depth)
            data = rng.getrandbits(width)
            if en and not we and arrays[name][addr] is None:
                we = True
            getattr(dut, f"{name}_en").value = int(en)
            getattr(dut, f"{name}_we").value = int(we)
            getattr(dut, f"{name}_addr").value = addr
            getattr(dut, f"{name}_wdata").value = data
            if en and we:
                arrays[name][addr] = data
                expect[name] = None
            elif en:
                expect[name] = arrays[name][addr]
        await FallingEdge(dut.clk)
    assert checks > CYCLES


@cocotb.test()
async def test_one_read_one_write(dut):
    """1R1W wrappers: a read in the cycle of a write to the same address returns the old word."""
    await start(dut)
    rng = random.Random(12)
    arrays = {name: [None] * depth for name, (depth, _, _) in ONE_READ.items()}
    expect = {name: None for name in ONE_READ}
    checks = collisions = 0
    for _ in range(CYCLES):
        for name, (depth, width, _) in ONE_READ.items():
            if expect[name] is not None:
                got = getattr(dut, f"{name}_rd_data").value
                assert got.is_resolvable, f"{name}: unresolved read data"
                assert int(got) == expect[name], f"{name}: read {int(got):x} expected {expect[name]:x}"
                checks += 1
            wr_en = rng.random() < 0.6
            wr_addr = rng.randrange(depth)
            wr_data = rng.getrandbits(width)
            rd_en = rng.random() < 0.6
            rd_addr = wr_addr if rng.random() < 0.3 else rng.randrange(depth)
            if arrays[name][rd_addr] is None:
                rd_en = False
            getattr(dut, f"{name}_wr_en").value = int(wr_en)
            getattr(dut, f"{name}_wr_addr").value = wr_addr
            getattr(dut, f"{name}_wr_data").value = wr_data
            getattr(dut, f"{name}_rd_en").value = int(rd_en)
            getattr(dut, f"{name}_rd_addr").value = rd_addr
            if rd_en:
                expect[name] = arrays[name][rd_addr]
                if wr_en and wr_addr == rd_addr:
                    collisions += 1
            if wr_en:
                arrays[name][wr_addr] = wr_data
        await FallingEdge(dut.clk)
    assert checks > CYCLES and collisions > 100


@cocotb.test()
async def test_two_read_one_write(dut):
    """2R1W flop wrapper: both reads independent, old data on a same-address write."""
    await start(dut)
    rng = random.Random(13)
    array = [None] * 32
    expect = {"rd0": None, "rd1": None}
    checks = 0
    for _ in range(CYCLES):
        for port in expect:
            if expect[port] is not None:
                got = getattr(dut, f"d32x48_{port}_data").value
                assert got.is_resolvable and int(got) == expect[port], f"{port}: read mismatch"
                checks += 1
        wr_en = rng.random() < 0.6
        wr_addr = rng.randrange(32)
        wr_data = rng.getrandbits(48)
        dut.d32x48_wr_en.value = int(wr_en)
        dut.d32x48_wr_addr.value = wr_addr
        dut.d32x48_wr_data.value = wr_data
        for port in expect:
            addr = wr_addr if rng.random() < 0.3 else rng.randrange(32)
            en = rng.random() < 0.7 and array[addr] is not None
            getattr(dut, f"d32x48_{port}_en").value = int(en)
            getattr(dut, f"d32x48_{port}_addr").value = addr
            if en:
                expect[port] = array[addr]
        if wr_en:
            array[wr_addr] = wr_data
        await FallingEdge(dut.clk)
    assert checks > CYCLES


@cocotb.test()
async def test_sync_reset(dut):
    """Reset asserts without a clock edge and releases on the second edge."""
    await start(dut)
    for _ in range(3):
        await RisingEdge(dut.clk)
    await Timer(0.7, unit="ns")
    dut.rst_in_n.value = 0
    await Timer(0.1, unit="ns")
    assert int(dut.rst_out_n.value) == 0, "reset did not assert asynchronously"
    await FallingEdge(dut.clk)
    dut.rst_in_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(0.1, unit="ns")
    assert int(dut.rst_out_n.value) == 0, "reset released after one edge"
    await RisingEdge(dut.clk)
    await Timer(0.1, unit="ns")
    assert int(dut.rst_out_n.value) == 1, "reset not released after two edges"


@cocotb.test()
async def test_address_registered(dut):
    """ADDR_REG: the data follow the word last read, including a write in the cycle of the read."""
    await start(dut)
    rng = random.Random(14)
    arrays = {name: [None] * depth for name, (depth, _) in ADDR_REG_SHAPE.items()}
    last = {(name, port): None for name, ports in ADDR_REG.items() for port in ports}
    checks = collisions = followed = 0
    for _ in range(CYCLES):
        for (name, port), addr in last.items():
            if addr is None:
                continue
            got = getattr(dut, f"{name}_{port}_data").value
            expect = arrays[name][addr]
            assert got.is_resolvable, f"{name} {port}: unresolved read data"
            assert int(got) == expect, f"{name} {port}: read {int(got):x} expected {expect:x}"
            checks += 1
        for name, ports in ADDR_REG.items():
            depth, width = ADDR_REG_SHAPE[name]
            wr_en = rng.random() < 0.6
            wr_addr = rng.randrange(depth)
            wr_data = rng.getrandbits(width)
            getattr(dut, f"{name}_wr_en").value = int(wr_en)
            getattr(dut, f"{name}_wr_addr").value = wr_addr
            getattr(dut, f"{name}_wr_data").value = wr_data
            if wr_en:
                arrays[name][wr_addr] = wr_data
            for port in ports:
                addr = wr_addr if rng.random() < 0.3 else rng.randrange(depth)
                en = rng.random() < 0.5 and arrays[name][addr] is not None
                getattr(dut, f"{name}_{port}_en").value = int(en)
                getattr(dut, f"{name}_{port}_addr").value = addr
                if en:
                    last[(name, port)] = addr
                    collisions += wr_en and wr_addr == addr
                elif wr_en and last[(name, port)] == wr_addr:
                    followed += 1
        await FallingEdge(dut.clk)
    assert checks > 2 * CYCLES and collisions > 100 and followed > 50
