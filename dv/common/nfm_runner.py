# =============================================================================
# nfm_runner.py : build and run one cocotb test module on Verilator
# =============================================================================

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]

# A mutant run points this at a patched copy of rtl/
RTL = Path(os.environ.get("NFM_RTL_DIR", REPO / "rtl"))
KNOWN_FAILURES = REPO / "dv" / "known_failures.txt"

# Fixed seed so that every run of CI sees the same stimulus and initial state
DEFAULT_SEED = 20261220

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
]


def read_file_list(name):
    """Sources of one shipped or test build, from rtl/<name>.f."""
    sources = []
    for line in (RTL / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            sources.append(str((RTL / line).resolve()))
    return sources


def known_failures():
    names = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


def failed_tests(results_xml):
    import xml.etree.ElementTree as ElementTree

    failed = []
    for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    return failed


def run(toplevel, test_module, sources, test_dir, parameters=None, seed=DEFAULT_SEED,
        testcase=None, extra_env=None, build_name=None):
    """Build the model once per build name and run every test of the module."""
    build_root = Path(os.environ.get("NFM_BUILD_DIR", REPO / "build"))
    build_dir = build_root / "sim" / (build_name or toplevel)
    runner = get_runner("verilator")
    testcase = testcase or os.environ.get("NFM_TESTCASE") or None
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=BUILD_ARGS + ["-j", os.environ.get("NFM_JOBS", "2")],
            parameters=parameters or {},
            always=False,
        )
    except Exception as error:
        # The mutant flow tells a build error from a kill by this line
        raise AssertionError(f"NFM BUILD FAILED: {toplevel}") from error
    results_xml = build_dir / f"{test_module}.results.xml"
    results_xml.unlink(missing_ok=True)
    # Under pytest the runner exits on any failing test; the results file is
    # read here instead so that listed known failures can be told apart.
    try:
        runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            test_dir=str(test_dir),
            build_dir=build_dir,
            seed=seed,
            testcase=testcase,
            results_xml=str(results_xml),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed % 65536 + 1}"],
            extra_env=extra_env or {},
        )
    except SystemExit:
        pass
    assert results_xml.exists(), f"{test_module}: simulation left no results"
    total, _ = get_results(results_xml)
    assert total > 0, f"{test_module}: no test ran"
    if testcase is None:
        declared = count_tests(Path(test_dir) / f"{test_module}.py")
        assert total >= declared, f"{test_module}: {total} of {declared} tests ran"
    known = known_failures()
    failed = failed_tests(results_xml)
    unexpected = [name for name in failed if name not in known]
    assert not unexpected, f"{test_module}: failing tests {unexpected}"
    for name in failed:
        print(f"known failure: {test_module}.{name}: {known[name]}")


def count_tests(module_file):
    """Number of cocotb tests a module declares, to catch a simulation that stopped early."""
    if not module_file.exists():
        return 0
    return sum(1 for line in module_file.read_text().splitlines()
               if line.strip().startswith(("@cocotb.test", "@pyuvm.test")))
