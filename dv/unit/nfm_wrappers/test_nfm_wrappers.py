# =============================================================================
# test_nfm_wrappers.py : RAM and synchronizer wrapper models
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

DEPTH = 64
WIDTH = 40


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.ram_write_enable.value = 0
    dut.ram_read_enable.value = 0
    dut.single_enable.value = 0
    dut.single_write_enable.value = 0
    dut.level_in.value = 0
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def dual_port_random(dut):
    """1R1W model: random traffic, old word on a same-address read"""
    await start(dut)
    rng = random.Random(7)
    model = {}
    expected = None
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.ram_read_data.value) == expected
        write = rng.random() < 0.6
        read_address = rng.randrange(DEPTH)
        read = read_address in model and rng.random() < 0.8
        write_address = read_address if rng.random() < 0.2 else rng.randrange(DEPTH)
        word = rng.getrandbits(WIDTH)
        dut.ram_write_enable.value = int(write)
        dut.ram_write_address.value = write_address
        dut.ram_write_data.value = word
        dut.ram_read_enable.value = int(read)
        dut.ram_read_address.value = read_address
        expected = model[read_address] if read else None
        if write:
            model[write_address] = word


@cocotb.test()
async def single_port_random(dut):
    """1RW model: a read returns the last word written to the address"""
    await start(dut)
    rng = random.Random(11)
    model = {}
    expected = None
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.single_read_data.value) == expected
        address = rng.randrange(DEPTH)
        write = address not in model or rng.random() < 0.4
        word = rng.getrandbits(WIDTH)
        dut.single_enable.value = 1
        dut.single_write_enable.value = int(write)
        dut.single_address.value = address
        dut.single_write_data.value = word
        expected = None if write else model[address]
        if write:
            model[address] = word


@cocotb.test()
async def reset_sync_release(dut):
    """Reset asserts at once and releases on the second clock edge"""
    await start(dut)
    await FallingEdge(dut.clk)
    dut.async_rst_n.value = 0
    await cocotb.triggers.Timer(100, unit="ps")
    assert int(dut.sync_rst_n.value) == 0
    await FallingEdge(dut.clk)
    dut.async_rst_n.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.sync_rst_n.value) == 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.sync_rst_n.value) == 1


@cocotb.test()
async def sync_level_edges(dut):
    """Level synchronizer: a change between edges reaches the output at the second rising edge"""
    await start(dut)
    dut.async_rst_n.value = 1
    for level in (1, 0, 1, 0):
        await FallingEdge(dut.clk)
        await Timer(700, unit="ps")
        dut.level_in.value = level
        await Timer(100, unit="ps")
        assert int(dut.level_out.value) == 1 - level
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.level_out.value) == 1 - level
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.level_out.value) == level
    # Its own reset clears it at once
    await FallingEdge(dut.clk)
    dut.level_in.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.level_out.value) == 1
    dut.async_rst_n.value = 0
    await Timer(100, unit="ps")
    assert int(dut.level_out.value) == 0
    dut.async_rst_n.value = 1


def test_nfm_wrappers():
    import sys
    from pathlib import Path

    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    import nfm_runner

    here = Path(__file__).resolve().parent
    sources = [str(nfm_runner.RTL / name) for name in ("nfm_ram_1rw.sv", "nfm_ram_1r1w.sv", "nfm_reset_sync.sv", "nfm_sync.sv")]
    sources.append(str(here / "nfm_wrappers_tb.sv"))
    nfm_runner.run("nfm_wrappers_tb", "test_nfm_wrappers", sources, here)
