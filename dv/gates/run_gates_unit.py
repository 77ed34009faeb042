# =============================================================================
# run_gates_unit.py : reset check and unit tests on a netlist
# =============================================================================

import argparse
import ast
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "common"))

import nfm_runner  # noqa: E402

# -----------------------------------------------------------------------------
# Units run at a size other than their default
# -----------------------------------------------------------------------------

# nfm_top runs at the layout size of syn/config.mk. nfm_rcache runs at the
# small size and on the cases its own test module gives for that size, because
# the full cache does not fit a four-state simulation here.
RUNS = {
    "nfm_top": {
        "size": "reduced",
        "test_dir": REPO / "dv" / "top",
        "test_module": "test_nfm_reduced",
    },
    "nfm_rcache": {
        "sizes": "SMALL_SIZES",
        "cases": "SMALL_CASES",
        "size_variable": "NFM_RCACHE_SIZES",
        "size_order": ["CACHE_SET_COUNT", "CACHE_WAY_COUNT", "TRACKER_COUNT", "RECORD_COUNT"],
    },
}


def test_source(unit):
    run = RUNS.get(unit, {})
    test_dir = run.get("test_dir", REPO / "dv" / "unit" / unit)
    test_module = run.get("test_module", f"test_{unit}")
    return test_dir, test_module


def module_constant(unit, name):
    """A list or dict literal assigned to name in the unit's test module."""
    test_dir, test_module = test_source(unit)
    text = (test_dir / f"{test_module}.py").read_text()
    match = re.search(rf"^\s*{name} = ([\[{{].*?[\]}}])\s*$", text, re.M | re.S)
    if not match:
        sys.exit(f"run_gates_unit.py: no {name} in {test_module}.py")
    return ast.literal_eval(match.group(1))


def parameters(unit):
    run = RUNS.get(unit, {})
    if "sizes" not in run:
        return {}
    return module_constant(unit, run["sizes"])


def top_ports(netlist, unit):
    """Input and output names of the top module."""
    text = netlist.read_text()
    start = text.find(f"\nmodule {unit}(")
    if start < 0:
        sys.exit(f"run_gates_unit.py: no module {unit} in {netlist}")
    body = text[start:text.find("\nendmodule", start)]
    ports = {"input": [], "output": []}
    for direction, name in re.findall(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?(\S+);", body, re.M):
        ports[direction].append(name)
    if not ports["output"] or "clk" not in ports["input"] or "rst_n" not in ports["input"]:
        sys.exit(f"run_gates_unit.py: cannot read the ports of {unit}")
    return ports


# -----------------------------------------------------------------------------
# One check
# -----------------------------------------------------------------------------

def run_check(unit, check, netlist, build_dir, models):
    sources = [Path(name) for name in models] + [netlist]
    for path in sources:
        if not path.exists():
            sys.exit(f"run_gates_unit.py: missing {path}")

    # Both checks run in Icarus, which keeps the netlist four-state.
    # GATES_SIMULATOR=verilator runs the unit tests in Verilator instead, which
    # is faster once built, but wrote 393 MB of C++ for the nfm_csr netlist and
    # had not compiled it after 20 minutes on a loaded machine.
    simulator = "icarus" if check == "reset" else os.environ.get("GATES_SIMULATOR", "icarus")
    build_dir = build_dir / simulator
    build_args = []
    plusargs = []
    if simulator == "icarus":
        runner = get_runner("icarus")
    else:
        runner = get_runner("verilator")
        build_args = nfm_runner.BUILD_ARGS + ["-j", os.environ.get("NFM_JOBS", "2")]
        plusargs = ["+verilator+rand+reset+2",
                    f"+verilator+seed+{nfm_runner.DEFAULT_SEED % 65536 + 1}"]
    runner.build(sources=[str(path) for path in sources], hdl_toplevel=unit,
                 build_dir=build_dir, build_args=build_args, timescale=("1ns", "1ps"),
                 always=False)

    run = RUNS.get(unit, {})
    cases = None
    extra_env = {"NFM_REPORT_DIR": str(build_dir)}
    if check == "reset":
        ports = top_ports(netlist, unit)
        test_dir = Path(__file__).resolve().parent
        test_module = "test_gates_reset"
        extra_env["NFM_GATES_INPUTS"] = " ".join(ports["input"])
        extra_env["NFM_GATES_OUTPUTS"] = " ".join(ports["output"])
    else:
        test_dir, test_module = test_source(unit)
        if "cases" in run:
            cases = module_constant(unit, run["cases"])
        if "size_variable" in run:
            sizes = parameters(unit)
            extra_env[run["size_variable"]] = ",".join(str(sizes[name]) for name in run["size_order"])

    results_xml = build_dir / f"{test_module}.results.xml"
    results_xml.unlink(missing_ok=True)
    try:
        runner.test(hdl_toplevel=unit, test_module=test_module, test_dir=str(test_dir),
                    build_dir=build_dir, seed=nfm_runner.DEFAULT_SEED, testcase=cases,
                    results_xml=str(results_xml), plusargs=plusargs, extra_env=extra_env)
    except SystemExit:
        pass

    # Every declared case must run. A failing case passes only if the RTL
    # run lists it as a known failure too.
    if not results_xml.exists():
        sys.exit(f"run_gates_unit.py: {unit} {check}: simulation left no results")
    names = [case.get("name") for case in ElementTree.parse(results_xml).getroot().iter("testcase")]
    failed = nfm_runner.failed_tests(results_xml)
    known = nfm_runner.known_failures()
    declared = len(cases) if cases else nfm_runner.count_tests(test_dir / f"{test_module}.py")
    for name in names:
        state = "pass"
        if name in failed:
            state = "known failure" if name in known else "FAIL"
        print(f"gates {unit} {check} {name}: {state}")
    unexpected = [name for name in failed if name not in known]
    print(f"gates {unit} {check}: {len(names)} of {declared} cases ran, {len(unexpected)} failed")
    if len(names) < declared or unexpected:
        sys.exit(1)
    print(f"GATES {check.upper()} PASS")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", action="store_true", help="print the NFM_SIZE of synthesis")
    parser.add_argument("--parameters", action="store_true", help="print the top parameters")
    parser.add_argument("--check", choices=["reset", "tests"])
    parser.add_argument("--netlist")
    parser.add_argument("--build")
    parser.add_argument("models", nargs="*")
    arguments = parser.parse_args()

    if arguments.size:
        print(RUNS.get(arguments.unit, {}).get("size", "full"))
    elif arguments.parameters:
        print(" ".join(f"{name} {value}" for name, value in parameters(arguments.unit).items()))
    elif arguments.check and arguments.netlist and arguments.build and arguments.models:
        run_check(arguments.unit, arguments.check, Path(arguments.netlist),
                  Path(arguments.build), arguments.models)
    else:
        parser.error("give --size, --parameters, or --check with --netlist, --build and models")


if __name__ == "__main__":
    main()
