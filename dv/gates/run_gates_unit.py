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
sys.path.insert(0, str(REPO / "dv" / "gates"))

import gates_ports  # noqa: E402
import nfm_runner  # noqa: E402

# -----------------------------------------------------------------------------
# Units run at a size other than their default or on other tests
# -----------------------------------------------------------------------------

# A netlist runs the unit's tests that drive and read ports only.
# NFM_GATES_MODULE names another port-only module of the unit, and
# NFM_GATES_CASES (comma separated) a subset of its tests. nfm_exec and
# nfm_csr have a port-only test module beside the RTL-only one. nfm_rcache
# runs at the small size of its own test module, because the full cache does
# not fit a four-state simulation here. The settings under "env" select the
# longer runs of a port-only module that only a netlist run takes. The unit
# tests of nfm_rx drive it through nfm_pbuf, so it has a reset check only.
# nfm_top has a flow of its own in run_gates_top.py.
RUNS = {
    "nfm_exec": {
        "test_module": "test_nfm_exec_ports",
        "env": {"NFM_PORTS_FULL": "1"},
    },
    "nfm_csr": {
        "test_module": "test_nfm_csr_ports",
    },
    "nfm_out": {
        "test_module": "test_nfm_out_ports",
        "env": {"NFM_PORTS_FULL": "1"},
    },
    "nfm_rx": {
        "test_module": None,
    },
    "nfm_rcache": {
        "sizes": "SMALL_SIZES",
        "sizes_module": "test_nfm_rcache",
        "test_module": "test_nfm_rcache_ports",
        "size_variable": "NFM_RCACHE_SIZES",
        "size_order": ["CACHE_SET_COUNT", "CACHE_WAY_COUNT", "TRACKER_COUNT", "RECORD_COUNT"],
    },
}


def test_source(unit):
    run = RUNS.get(unit, {})
    test_dir = run.get("test_dir", REPO / "dv" / "unit" / unit)
    test_module = run.get("test_module", f"test_{unit}")
    return test_dir, test_module


def module_constant(unit, name, test_module=None):
    """A list or dict literal assigned to name in the unit's test module."""
    test_dir, unit_module = test_source(unit)
    test_module = test_module or unit_module
    text = (test_dir / f"{test_module}.py").read_text()
    match = re.search(rf"^\s*{name} = ([\[{{].*?[\]}}])\s*$", text, re.M | re.S)
    if not match:
        sys.exit(f"run_gates_unit.py: no {name} in {test_module}.py")
    return ast.literal_eval(match.group(1))


def parameters(unit):
    run = RUNS.get(unit, {})
    if "sizes" not in run:
        return {}
    return module_constant(unit, run["sizes"], run.get("sizes_module"))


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

    # Both checks run in Icarus, which keeps the netlist four-state. A
    # two-state simulator would hide every unknown value the checks look for.
    runner = get_runner("icarus")
    build_dir = (build_dir / "icarus").resolve()
    runner.build(sources=[str(path) for path in sources], hdl_toplevel=unit,
                 build_dir=build_dir, timescale=("1ns", "1ps"), always=False)

    run = RUNS.get(unit, {})
    ports = top_ports(netlist, unit)
    gates_dir = Path(__file__).resolve().parent
    cases = None
    extra_env = {
        "NFM_REPORT_DIR": str(build_dir),
        "NFM_GATES_UNIT": unit,
        "NFM_GATES_INPUTS": " ".join(ports["input"]),
        "NFM_GATES_OUTPUTS": " ".join(ports["output"]),
    }
    if check == "reset":
        test_module = "test_gates_reset"
        declared = nfm_runner.declared_tests(gates_dir / f"{test_module}.py")
    else:
        unit_dir, unit_module = test_source(unit)
        unit_module = os.environ.get("NFM_GATES_MODULE", unit_module)
        if unit_module is None:
            sys.exit(f"run_gates_unit.py: {unit} has no port-only test module")
        unit_file = unit_dir / f"{unit_module}.py"
        if not unit_file.exists():
            sys.exit(f"run_gates_unit.py: {unit} has no port-only test module {unit_file}")
        test_module = "gates_unit"
        extra_env["NFM_GATES_TEST_DIR"] = str(unit_dir)
        extra_env["NFM_GATES_TEST_MODULE"] = unit_module
        declared = nfm_runner.declared_tests(unit_file)
        if "cases" in run:
            cases = module_constant(unit, run["cases"])
            declared = cases
        if os.environ.get("NFM_GATES_CASES"):
            cases = os.environ["NFM_GATES_CASES"].split(",")
            declared = cases
        extra_env.update(run.get("env", {}))
        if "size_variable" in run:
            sizes = parameters(unit)
            extra_env[run["size_variable"]] = ",".join(str(sizes[name]) for name in run["size_order"])

    results_xml = build_dir / f"{check}.results.xml"
    results_xml.unlink(missing_ok=True)
    try:
        runner.test(hdl_toplevel=unit, test_module=test_module, test_dir=str(gates_dir),
                    build_dir=build_dir, seed=nfm_runner.DEFAULT_SEED, testcase=cases,
                    results_xml=str(results_xml), extra_env=extra_env)
    except SystemExit:
        pass

    # Every declared case must run. A failing case passes only if the RTL
    # run lists it as a known failure too.
    if not results_xml.exists():
        sys.exit(f"run_gates_unit.py: {unit} {check}: simulation left no results")
    names = [case.get("name") for case in ElementTree.parse(results_xml).getroot().iter("testcase")]
    failed = nfm_runner.failed_tests(results_xml)
    known = nfm_runner.known_failures()
    for name in names:
        state = "pass"
        if name in failed:
            state = "known failure" if name in known else "FAIL"
        print(f"gates {unit} {check} {name}: {state}")
    missing = [name for name in declared if name not in names]
    unexpected = [name for name in failed if name not in known]
    print(f"gates {unit} {check}: {len(names)} of {len(declared)} cases ran, "
          f"{len(unexpected)} failed")
    if missing:
        print(f"gates {unit} {check}: not run {missing}")
    if missing or unexpected:
        sys.exit(1)
    print(f"GATES {check.upper()} PASS")


def rtl_outputs(unit):
    """Output names of the unit's RTL module, in port order."""
    text = (REPO / "rtl" / f"{unit}.sv").read_text()
    header = text[text.index(f"module {unit}"):]
    header = header[:header.index(");")]
    names = []
    for line in header.splitlines():
        line = re.sub(r"\[[^\]]*\]", " ", line.split("//")[0])
        if re.match(r"\s*output\b", line):
            names.append(re.findall(r"\w+", line)[-1])
    return names


def print_classes(unit):
    """Control and payload outputs of one unit, for the gate-level section of the README."""
    control, payload = gates_ports.port_classes(unit, rtl_outputs(unit))
    print(f"{unit} control: {', '.join(control)}")
    by_valid = {}
    for name, valid in payload.items():
        by_valid.setdefault(valid, []).append(name)
    for valid, names in by_valid.items():
        print(f"{unit} payload of {valid}: {', '.join(names)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", action="store_true", help="print the NFM_SIZE of synthesis")
    parser.add_argument("--parameters", action="store_true", help="print the top parameters")
    parser.add_argument("--classes", action="store_true", help="print the control and payload outputs")
    parser.add_argument("--check", choices=["reset", "tests"])
    parser.add_argument("--netlist")
    parser.add_argument("--build")
    parser.add_argument("models", nargs="*")
    arguments = parser.parse_args()

    if arguments.size:
        print(RUNS.get(arguments.unit, {}).get("size", "full"))
    elif arguments.parameters:
        print(" ".join(f"{name} {value}" for name, value in parameters(arguments.unit).items()))
    elif arguments.classes:
        print_classes(arguments.unit)
    elif arguments.check and arguments.netlist and arguments.build and arguments.models:
        run_check(arguments.unit, arguments.check, Path(arguments.netlist),
                  Path(arguments.build), arguments.models)
    else:
        parser.error("give --size, --parameters, --classes, or --check with --netlist, --build and models")


if __name__ == "__main__":
    main()
