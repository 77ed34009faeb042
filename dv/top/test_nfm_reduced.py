# =============================================================================
# test_nfm_reduced.py : nfm_top at the layout size, RTL or netlist
# =============================================================================

import os
import random
import re
import sys
from pathlib import Path

import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import nfm_stimulus as stim  # noqa: E402
import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
SEED = 20261220


def reduced_sizes():
    """Size parameters of the layout runs, as make pnr passes them."""
    text = (REPO / "syn" / "config.mk").read_text()
    block = re.search(r"^NFM_REDUCED_PARAMS\s*=((?:.*\\\n)*.*)$", text, re.MULTILINE)
    assert block, "syn/config.mk: no NFM_REDUCED_PARAMS"
    words = block.group(1).replace("\\", " ").split()
    assert len(words) % 2 == 0 and len(words) > 0, "NFM_REDUCED_PARAMS is not name and value pairs"
    return {name: int(value) for name, value in zip(words[0::2], words[1::2])}


SIZES = reduced_sizes()
HASH_W = 14

# The model and testbench are changed in the simulation only, because pytest
# imports this module beside the model's own tests.
if "COCOTB_TEST_MODULES" in os.environ:
    # The exact table clears one entry of every way per cycle after reset
    tb.EXACT_CLEAR_CYCLES = SIZES["EXACT_WAY_DEPTH"]

    # The model follows the reduced table and record range. A way of 2^n slots
    # takes the top n bits of the 14-bit hash instead of (5 * h) >> 3.
    m.EXACT_WAY_ENTRIES = SIZES["EXACT_WAY_DEPTH"]
    m.STASH_ENTRIES = SIZES["EXACT_STASH_DEPTH"]
    m.RECORDS = SIZES["RECORD_COUNT"]
    INDEX_SHIFT = HASH_W - (SIZES["EXACT_WAY_DEPTH"].bit_length() - 1)
    m.ExactHash.index = lambda self, key_value, way: self.hash(key_value, way) >> INDEX_SHIFT

# =============================================================================
# One port end to end
# =============================================================================


@pyuvm.test()
class ReducedOnePort(NfmBaseTest):
    """Parse, exact lookup, a NetFlow record with its export, and a whole delivery on port 0."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 40)
        await env.configure(rings=(1, 2, m.COMPLETION_RING))
        record_channel = 1
        whole_channel = 2
        record = 5

        # Records hold unknown data until software invalidates them
        for index in range(8):
            env.dram.write_record(index, bytes(rng.randrange(256) for _ in range(64)))
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, 0, 8))

        counted = Flow(0, 1, kind=0)
        delivered = Flow(0, 2, kind=1)
        await env.add_exact(counted.key(), record_action(record, record_channel))
        await env.add_exact(delivered.key(), delivery_action(m.ACT_WHOLE, whole_channel))

        sent = [stim.random_frame(rng, rng.choice((counted, delivered)), small_share=0.8)
                for _ in range(24)]
        await env.rx[0].send_paced(sent, env, rate=0.5)
        await env.drain()
        await env.fence()
        await env.export_records(record, 1)
        await env.finish()
        aggregated = env.model.counters[m.CNT_AGGREGATED]
        whole = env.model.counters[m.CNT_DELIVERED + whole_channel]
        env.check(aggregated > 0 and whole > 0,
                  f"{aggregated} aggregated and {whole} delivered frames, both must be above 0")

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:

    def cell_models():
        """ASAP7 cell models of the flow and the project's RAM macro models."""
        stdcell = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"
        files = sorted(stdcell.glob("asap7sc7p5t_*_RVT_*.v")) + [stdcell / "empty.v"]
        files.append(REPO / "dv" / "gates" / "nfm_fakeram_models.v")
        for path in files:
            assert path.exists(), f"missing cell model {path}"
        return [str(path) for path in files]

    def test_nfm_reduced():
        import nfm_runner

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_REPORT_DIR": str(build_root)}
        netlist = os.environ.get("NFM_GATE_NETLIST")
        if netlist:
            # The netlist carries its sizes and has no checkers to bind
            assert Path(netlist).exists(), f"missing netlist {netlist}"
            nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_reduced",
                           sources=cell_models() + [netlist],
                           test_dir=Path(__file__).resolve().parent, build_name="nfm_top_gates",
                           extra_env=environment)
            return
        files = nfm_runner.read_file_list("nfm_top")
        names = {Path(name).name for name in files}
        for checker in sorted((nfm_runner.RTL / "check").glob("*_checker.sv")):
            if checker.name.replace("_checker", "") in names:
                files.append(str(checker))
        # Model code at -O0, because the run is a few seconds and the compile
        # at -O1 costs about 20 s of processor time more than it saves
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_reduced", sources=files,
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_reduced",
                       parameters=reduced_sizes(), extra_env=environment,
                       model_make_flags="OPT_FAST=-O0")
