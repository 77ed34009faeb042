# =============================================================================
# test_gates_top_reset.py : block netlist outputs after reset release
# =============================================================================

import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from gates_monitor import OutputMonitor

PERIOD_NS = 2
RESET_CYCLES = 16
RESET_INPUTS = ("rst_n", "por_n")


def output_line(monitor):
    """Control outputs, and payload outputs while their valid is high, as one text line."""
    fields = [str(handle.value) for _, handle in monitor.control]
    for _, handle, _, valid in monitor.payload:
        high = valid.value.is_resolvable and int(valid.value)
        fields.append(str(handle.value) if high else "-")
    return " ".join(fields)


@cocotb.test()
async def test_reset_outputs(dut):
    """Outputs after reset release with quiet inputs, written cycle by cycle to a trace."""
    inputs = os.environ["NFM_GATES_INPUTS"].split()
    cycles = int(os.environ["NFM_GATES_RESET_CYCLES"])
    trace = Path(os.environ["NFM_GATES_TRACE"])
    monitor = OutputMonitor(dut, "nfm_top")

    # Inputs are quiet from the first cycle, and every register and RAM word
    # holds the simulator's initial value.
    for name in inputs:
        if name != "clk":
            getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    cocotb.start_soon(monitor.run())
    dut._log.info(f"{len(inputs)} inputs, {len(monitor.control)} control outputs, "
                  f"{len(monitor.payload)} payload outputs")

    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    for name in RESET_INPUTS:
        getattr(dut, name).value = 1

    # One line per cycle, sampled between the clock edges
    lines = []
    ready = None
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        lines.append(f"{cycle} {output_line(monitor)}")
        if ready is None and dut.rx_mac0_tready.value.is_resolvable and int(dut.rx_mac0_tready.value):
            ready = cycle
    trace.write_text("\n".join(lines) + "\n")
    dut._log.info(f"trace of {len(lines)} cycles in {trace}, rx_mac0_tready first high "
                  f"{ready} cycles after release")

    failures = monitor.report(dut._log)
    assert monitor.cycles >= cycles - 1, f"outputs checked in {monitor.cycles} cycles only"
    assert not failures, f"{len(failures)} outputs unknown after release"
    assert ready is not None, f"rx_mac0_tready still low {cycles} cycles after release"
