# =============================================================================
# test_nfm_csr_ports.py : counter tests on the ports only
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))

from test_nfm_csr import (  # noqa: E402
    COUNTERS,
    SEED,
    H,
    RegisterModel,
    counter_bench,
    read_counter,
    run_with_watchdog,
)

TRAFFIC_CYCLES = 150
TRAFFIC_READS = 12
CLEARED_STEP = 4


@cocotb.test()
async def test_ports_counter_sums_and_reset(dut):
    """Increments from all five sources summed per counter, reads in traffic
    between the totals before and after the read, exact totals once quiet,
    and every fourth counter cleared by a reset. Two register writes after the
    reset give the write response channel some traffic."""
    env, driver = await counter_bench(dut, SEED + 21)

    async def body():
        # Reads in traffic: a read may see an increment of its own cycle or not
        driver.running = True
        start = env.cycle
        reads = 0
        while env.cycle - start < TRAFFIC_CYCLES or reads < TRAFFIC_READS:
            index = env.rng.randrange(COUNTERS)
            first = env.cycle
            value = await read_counter(env, index)
            low_bound = driver.totals_at(first - 4)[index]
            high_bound = driver.totals_at(env.cycle)[index]
            assert low_bound <= value <= high_bound, \
                f"counter {index}: {value} outside [{low_bound}, {high_bound}]"
            reads += 1
        traffic_cycles = env.cycle - start

        # Exact totals once quiet
        driver.running = False
        await ClockCycles(dut.clk, 5)
        for index in range(COUNTERS):
            got = await read_counter(env, index)
            assert got == driver.totals[index], \
                f"counter {index}: {got} expected {driver.totals[index]}"
        assert min(driver.totals) > 0, "a counter saw no increment"
        assert max(driver.totals) > traffic_cycles, "no counter summed several sources"

        # Reset clears every counter
        await env.reset()
        for index in range(0, COUNTERS, CLEARED_STEP):
            got = await read_counter(env, index)
            assert got == 0, f"counter {index}: {got} after reset"

        model = RegisterModel()
        for name in ("SCAN_FIRST", "IRQ_ENABLE"):
            offset = H[f"NFM_REG_{name}"]
            value = env.rng.getrandbits(32)
            await env.write(offset, value)
            model.write(offset, value)
            got = await env.read(offset)
            assert got == model.read(offset), f"{name}: {got:#x} expected {model.read(offset):#x}"

    await run_with_watchdog(body(), 20_000)


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_csr_ports():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_csr")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_csr_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_csr",
            test_module="test_nfm_csr_ports",
            sources=sources,
            test_dir=HERE,
        )
