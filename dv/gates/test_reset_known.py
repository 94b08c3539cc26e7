"""After reset from an unknown start state, every control output is 0 or 1."""
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from gate_ports import quiet_inputs

RESET_CYCLES = 8
SETTLE_CYCLES = 16


def unknown(ports):
    return [name for name, port in ports if not port.value.is_resolvable]


# AXI handshakes and the interrupt are low while reset is asserted
def held_low(name):
    return name.startswith(("m_axi_", "s_axil_")) or name == "irq"


@cocotb.test()
async def test_reset_known(dut):
    names = os.environ["UST_CONTROL_PORTS"].split()
    assert names, "no control ports named"
    ports = [(name, getattr(dut, name)) for name in names]

    quiet_inputs(dut, os.environ["UST_NETLIST"], os.environ["COCOTB_TOPLEVEL"])
    dut.rst_n.value = 1
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut._log.info("%d of %d control outputs unknown before reset", len(unknown(ports)), len(ports))

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    during = unknown(ports)
    assert not during, f"unknown during reset: {during}"
    raised = [name for name, port in ports if held_low(name) and int(port.value) != 0]
    assert not raised, f"asserted during reset: {raised}"

    dut.rst_n.value = 1
    for cycle in range(SETTLE_CYCLES):
        await FallingEdge(dut.clk)
        after = unknown(ports)
        assert not after, f"unknown {cycle + 1} cycles after reset: {after}"
    dut._log.info("%d control outputs known through reset and %d cycles after", len(ports), SETTLE_CYCLES)
