# =============================================================================
# run_gates_test.py : reduced top-level test on the netlist in Icarus
# =============================================================================

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
TEST_DIR = REPO / "dv" / "top"
TEST_MODULE = "test_nfm_reduced"
SEED = 20261220


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("models", nargs="+")
    arguments = parser.parse_args()

    sources = [Path(name) for name in arguments.models + [arguments.netlist]]
    for path in sources:
        if not path.exists():
            sys.exit(f"run_gates_test.py: missing {path}")

    # Icarus keeps the netlist four-state, so an unknown value that reaches a
    # port the testbench reads stops the test, which Verilator would hide
    # behind its random initial values.
    build_dir = Path(arguments.build)
    runner = get_runner("icarus")
    runner.build(sources=[str(path) for path in sources], hdl_toplevel="nfm_top",
                 build_dir=build_dir, timescale=("1ns", "1ps"), always=True)

    results_xml = build_dir / f"{TEST_MODULE}.results.xml"
    results_xml.unlink(missing_ok=True)
    try:
        runner.test(hdl_toplevel="nfm_top", test_module=TEST_MODULE, test_dir=str(TEST_DIR),
                    build_dir=build_dir, seed=SEED, results_xml=str(results_xml),
                    extra_env={"NFM_REPORT_DIR": str(build_dir)})
    except SystemExit:
        pass

    if not results_xml.exists():
        sys.exit("run_gates_test.py: simulation left no results")
    total, failed = get_results(results_xml)
    print(f"gate-level {TEST_MODULE}: {total} tests, {failed} failed")
    if total == 0 or failed:
        sys.exit(1)
    print("GATES TEST PASS")


if __name__ == "__main__":
    main()
