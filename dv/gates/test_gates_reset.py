# =============================================================================
# test_gates_reset.py : unit netlist reset from unknown state
# =============================================================================

import os
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

PERIOD_NS = 2
RESET_CYCLES = 16
CHECK_CYCLES = 200
REPORT_LIMIT = 20

SEQUENTIAL_CELLS = ("DFF", "ASYNC_DFF", "SDF", "DHL", "DLL")
RESET_INPUTS = ("rst_n", "por_n")


def flop_outputs(dut):
    """Name, output and reset pin presence of every flip-flop and latch cell."""
    outputs = []
    for name, child in dut._items():
        if isinstance(child, cocotb.handle.HierarchyObject) \
                and child._def_name.startswith(SEQUENTIAL_CELLS):
            pins = set(child._keys())
            pin = "QN" if "QN" in pins else "Q"
            outputs.append((name, getattr(child, pin), "RESETN" in pins or "SETN" in pins))
    return outputs


def registers_of(names):
    """Bit count per RTL register, from cell names such as count_q[3]$_DFFE_PP_."""
    registers = {}
    for name in names:
        register = re.sub(r"(\[\d+\])*\$.*$", "", name)
        registers[register] = registers.get(register, 0) + 1
    return registers


def unknown(handles):
    return [name for name, handle, *_ in handles if not handle.value.is_resolvable]


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Every output and flop is known after reset release with quiet inputs."""
    inputs = os.environ["NFM_GATES_INPUTS"].split()
    outputs = [(name, getattr(dut, name)) for name in os.environ["NFM_GATES_OUTPUTS"].split()]

    # Inputs are quiet from the first cycle and flops and RAM words start
    # unknown, which is the cell models' own initial state.
    for name in inputs:
        if name != "clk":
            getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    flops = flop_outputs(dut)
    assert flops, "no flip-flop cells found in the netlist"
    reset_flops = {name for name, _, has_reset in flops if has_reset}
    dut._log.info(f"{len(inputs)} inputs, {len(outputs)} outputs, {len(flops)} flip-flops")

    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut._log.info(f"in reset: {len(unknown(flops))} unknown flip-flops, "
                  f"{len(unknown(outputs))} unknown outputs")
    for name in RESET_INPUTS:
        if name in inputs:
            getattr(dut, name).value = 1

    # Outputs every cycle, flops on the first edge after release and at the end
    output_failures = {}
    flop_failures = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in unknown(outputs):
            if name not in output_failures:
                value = str(getattr(dut, name).value)
                unknown_bits = sum(1 for bit in value if bit not in "01")
                output_failures[name] = (cycle, unknown_bits, len(value))
        if cycle in (0, CHECK_CYCLES - 1):
            names = unknown(flops)
            flop_failures[cycle] = names
            with_reset = len(set(names) & reset_flops)
            dut._log.info(f"cycle {cycle} after release: {len(names)} unknown flip-flops, "
                          f"{with_reset} of them with a reset pin")

    for name, (cycle, unknown_bits, width) in output_failures.items():
        dut._log.error(f"output {name} has {unknown_bits} of {width} bits unknown "
                       f"from cycle {cycle} after release")
    for cycle, names in flop_failures.items():
        registers = registers_of(names)
        for register, bits in list(registers.items())[:REPORT_LIMIT]:
            dut._log.error(f"register {register} ({bits} bits) unknown at cycle {cycle} after release")
        if len(registers) > REPORT_LIMIT:
            dut._log.error(f"and {len(registers) - REPORT_LIMIT} more registers at cycle {cycle}")
    assert not output_failures, f"{len(output_failures)} outputs unknown after release"
    assert not any(flop_failures.values()), \
        f"unknown flip-flops after release: {[len(names) for names in flop_failures.values()]}"
