# =============================================================================
# test_nfm_out_ports.py : ring writer tests on the ports only
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, Timer

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))

from nfm_out_model import ACT_HEADER, CHANNELS, CNT_RING_FULL, COMPLETION_RING  # noqa: E402
from test_nfm_out import Env, offer_random, start  # noqa: E402

# Traffic cycles of each test. A netlist run sets NFM_PORTS_FULL=1 and runs the
# length of the RTL tests.
CYCLES = 2500 if os.environ.get("NFM_PORTS_FULL") == "1" else 700


class PortEnv(Env):
    """The environment of the RTL tests with the reservation ready read from
    its port. The ready is a register, so each cycle is driven just after the
    clock edge, once the ready of the coming cycle is on the port."""

    async def run(self, cycles, offer=None, watchdog=None):
        end = self.cycle + cycles
        while self.cycle < end:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.observe()
            if offer is not None:
                offer(self)
            await Timer(1, unit="ps")
            self.drive_cycle()

    def reserve_ready(self):
        dut = self.dut
        ready = int(dut.out_export_reserve_ready.value)
        assert int(dut.out_cmd_reserve_ready.value) == ready, "issuer readies differ"
        return ready

    def check_design_reservations(self):
        pass

    def debug(self):
        return ""


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ports_entry_types(dut):
    """Every entry type on several rings under random backpressure, with exports."""
    env = await start(dut, 31, backpressure=0.3, b_delay=0.5, frame_gap=0.3, env_class=PortEnv)
    env.enable_rings(list(range(CHANNELS - 1)) + [COMPLETION_RING])
    env.reserve_rate = 0.05
    await env.run(CYCLES, offer_random(list(range(CHANNELS)), 0.4, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    kinds = {kind for kind, _ in env.fates_expected.values()}
    assert kinds == {"free", "read"}, f"frame fates {kinds}"
    assert env.claim_grants > 0 and env.returns > 0, "no export granted or returned"
    assert env.expected_counters[CNT_RING_FULL + CHANNELS - 1] > 0, "disabled ring took no drop"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ports_claims_race_deliveries(dut):
    """Export claims on small rings that header deliveries are filling."""
    env = await start(dut, 33, ring_sizes=[12] * 17, backpressure=0.1, b_delay=0.2,
                      env_class=PortEnv)
    env.enable_rings([0, 1, 2, COMPLETION_RING])
    env.drain_delay = [(50, 400)] * 17
    env.reserve_rate = 0.3

    def offer(env):
        if env.rng.random() < 0.5 and len(env.deliveries) < 4:
            env.offer(env.new_delivery(env.rng.choice([0, 1, 2]), kind=ACT_HEADER))
    await env.run(CYCLES, offer)
    await env.drain(40000)
    env.check_final()
    await env.quiesce()
    assert sum(env.expected_counters[CNT_RING_FULL + c] for c in range(3)) > 0, "no ring filled"
    assert env.claim_grants > 0 and env.claim_refusals > 0, "claims not both granted and refused"


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_out_ports():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_out")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_out_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_out",
            test_module="test_nfm_out_ports",
            sources=sources,
            test_dir=HERE,
        )
