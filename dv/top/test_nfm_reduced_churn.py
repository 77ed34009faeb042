# =============================================================================
# test_nfm_reduced_churn.py : rule update latency at the layout size
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

# The reduced module sets the model and testbench to the layout size on import
# in the simulation, so it is imported before the modules that build on them.
from test_nfm_reduced import reduced_sizes  # noqa: E402
from nfm_stimulus import m  # noqa: E402
from test_nfm_commands import HASH_BITS  # noqa: E402
from test_nfm_search_latency import SearchChurn, setting  # noqa: E402

SEED = 20261230
LONG = os.environ.get("NFM_LONG") == "1"

SHORT_CYCLES = 5000
LONG_CYCLES = "10000"

# =============================================================================
# Adds and deletes every 16 cycles on the reduced table at 85 % load
# =============================================================================


@pyuvm.test()
class ReducedSearchChurn(SearchChurn):
    """SearchChurn on the exact table of the layout runs, four ways of 256 slots and a stash
    of four entries, filled to 85 % (870 rules) with random IPv4 keys. At this size the
    stash fills without a closed slot tuple, so none is added."""

    seed = setting("NFM_CHURN_SEED", SEED)
    cycles = SHORT_CYCLES
    hash_bits = HASH_BITS
    closed_stash = 0

    def table_slots(self, hash_bits):
        return m.EXACT_WAYS * m.EXACT_WAY_ENTRIES

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:

    def run_churn(extra_env=None):
        import nfm_runner
        from test_nfm_top import sources

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_REPORT_DIR": str(build_root)}
        environment.update(extra_env or {})
        # Same sources, sizes and flags as test_nfm_reduced, so that the two share one build
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_reduced_churn", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_reduced",
                       parameters=reduced_sizes(), testcase=["ReducedSearchChurn"],
                       extra_env=environment, model_make_flags="OPT_FAST=-O0")

    def test_nfm_reduced_churn():
        run_churn()

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    def test_nfm_reduced_churn_long():
        run_churn({"NFM_TARGET_CYCLES": LONG_CYCLES})
