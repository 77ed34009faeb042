# =============================================================================
# test_nfm_exec_ports.py : record execution tests on the ports only
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))

from test_nfm_exec import SEED, ExecEnv, run_random  # noqa: E402

# E1 to E4 move every cycle, so an operation written in E4 in cycle W left E0
# at the end of cycle W - 4 and took the time of cycle W - 5 as its now.
WRITE_STAGES = 4


class PortExecEnv(ExecEnv):
    """The environment of the RTL tests with E0 seen from the ports. A hold in E0
    shows as an offered operation not taken, and the time of an operation
    comes from the cycle of its line write."""

    def note_e0(self):
        d = self.dut
        replay_offered = self.replay_offer is not None
        replay_refused = replay_offered and not int(d.exec_track_ready.value)
        held_refused = (self.held is not None and not replay_offered
                        and not int(d.exec_data_ready.value))
        self.e0_holds += int(replay_refused or held_refused)

    def entry_cycle(self, recorded):
        return self.cycle - WRITE_STAGES - 1


# A netlist run sets NFM_PORTS_FULL=1 and runs the operation counts of the RTL
# tests. The RTL run takes half of them.
FULL = os.environ.get("NFM_PORTS_FULL") == "1"


def operations(count):
    return count if FULL else count // 2


@cocotb.test()
async def test_ports_back_to_back_held(dut):
    await run_random(dut, SEED + 11, operations(3000), 0.95, 0.0, env_class=PortExecEnv)


@cocotb.test()
async def test_ports_replay_and_held_mixed(dut):
    """Chains on the replay port among held operations."""
    await run_random(dut, SEED + 12, operations(3000), 0.6, 0.3, env_class=PortExecEnv)


@cocotb.test()
async def test_ports_timeouts_near_threshold(dut):
    """Timeouts of a few cycles, so that a wrong now changes the decision."""
    await run_random(dut, SEED + 13, operations(3000), 0.8, 0.1, inactive=60, active=240,
                     env_class=PortExecEnv)


@cocotb.test()
async def test_ports_replay_and_held(dut):
    """Chains among held operations, second seed."""
    await run_random(dut, SEED + 14, operations(3000), 0.6, 0.3, env_class=PortExecEnv)


@cocotb.test()
async def test_ports_sparse_traffic(dut):
    await run_random(dut, SEED + 15, operations(1500), 0.3, 0.05, env_class=PortExecEnv)


@cocotb.test()
async def test_ports_back_to_back_held_second_seed(dut):
    await run_random(dut, SEED + 16, operations(3000), 0.95, 0.0, env_class=PortExecEnv)


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_exec_ports():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_exec")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_exec_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_exec",
            test_module="test_nfm_exec_ports",
            sources=sources,
            test_dir=HERE,
        )
