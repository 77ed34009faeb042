# =============================================================================
# test_gates_reset.py : unit netlist reset from unknown state
# =============================================================================

import os
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from gates_monitor import OutputMonitor

PERIOD_NS = 2
RESET_CYCLES = 16
CHECK_CYCLES = 200
REPORT_LIMIT = 20

SEQUENTIAL_CELLS = ("DFF", "ASYNC_DFF", "SDF", "DHL", "DLL")
RESET_PINS = ("RESETN", "SETN")
RESET_INPUTS = ("rst_n", "por_n")


def flop_outputs(dut):
    """Name, output and reset pin presence of every flip-flop and latch cell."""
    outputs = []
    for name, child in dut._items():
        if isinstance(child, cocotb.handle.HierarchyObject) \
                and child._def_name.startswith(SEQUENTIAL_CELLS):
            pins = set(child._keys())
            pin = "QN" if "QN" in pins else "Q"
            outputs.append((name, getattr(child, pin), any(reset in pins for reset in RESET_PINS)))
    return outputs


def registers_of(names):
    """Bit count per RTL register, from cell names such as count_q[3]$_DFFE_PP_."""
    registers = {}
    for name in names:
        register = re.sub(r"(\[\d+\])*\$.*$", "", name)
        registers[register] = registers.get(register, 0) + 1
    return registers


def unknown(flops):
    return [name for name, handle, _ in flops if not handle.value.is_resolvable]


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Flip-flops with a reset and control outputs are known after reset release
    with quiet inputs, and payload outputs while their valid is high."""
    inputs = os.environ["NFM_GATES_INPUTS"].split()
    unit = os.environ["NFM_GATES_UNIT"]
    monitor = OutputMonitor(dut, unit)

    # Inputs are quiet from the first cycle and flops and RAM words start
    # unknown, which is the cell models' own initial state.
    for name in inputs:
        if name != "clk":
            getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    cocotb.start_soon(monitor.run())
    flops = flop_outputs(dut)
    assert flops, "no flip-flop cells found in the netlist"
    reset_flops = [flop for flop in flops if flop[2]]
    data_flops = [flop for flop in flops if not flop[2]]
    dut._log.info(f"{len(inputs)} inputs, {len(monitor.control)} control outputs, "
                  f"{len(monitor.payload)} payload outputs, {len(flops)} flip-flops, "
                  f"{len(reset_flops)} with a reset pin")

    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut._log.info(f"in reset: {len(unknown(reset_flops))} unknown flip-flops with a reset, "
                  f"{len(unknown(data_flops))} unknown without")
    for name in RESET_INPUTS:
        if name in inputs:
            getattr(dut, name).value = 1

    # Flip-flops with a reset on the first edge after release and at the end.
    # Data flip-flops are only counted, since they stay unknown until written.
    flop_failures = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        if cycle in (0, CHECK_CYCLES - 1):
            names = unknown(reset_flops)
            flop_failures[cycle] = names
            dut._log.info(f"cycle {cycle} after release: {len(names)} unknown flip-flops with "
                          f"a reset, {len(unknown(data_flops))} unknown without")

    output_failures = monitor.report(dut._log)
    for cycle, names in flop_failures.items():
        registers = registers_of(names)
        for register, bits in list(registers.items())[:REPORT_LIMIT]:
            dut._log.error(f"register {register} ({bits} bits, with reset) unknown at cycle "
                           f"{cycle} after release")
        if len(registers) > REPORT_LIMIT:
            dut._log.error(f"and {len(registers) - REPORT_LIMIT} more registers at cycle {cycle}")
    assert monitor.cycles >= CHECK_CYCLES - 1, f"outputs checked in {monitor.cycles} cycles only"
    assert not output_failures, f"{len(output_failures)} outputs unknown after release"
    assert not any(flop_failures.values()), \
        f"unknown flip-flops with a reset: {[len(names) for names in flop_failures.values()]}"
