# =============================================================================
# nfm_runner.py : build and run one cocotb test module on Verilator
# =============================================================================

import fcntl
import os
import re
import shutil
from pathlib import Path

import cocotb_tools.runner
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

# Line and branch points for make coverage
COVERAGE_ARGS = ["--coverage-line"]

# Model code at -O1 in place of Verilator's -Os: a third less compile time
# for nfm_top, and the same simulation time, because the testbench dominates
MODEL_MAKE_FLAGS = "OPT_FAST=-O1"


def coverage_enabled():
    return os.environ.get("NFM_COVERAGE") == "1"


def mutant_make_flags():
    """Model code at -O0 in a build without coverage, for a unit whose mutants
    are killed within seconds of simulation, so that -O1 would cost more to
    compile than it saves."""
    return MODEL_MAKE_FLAGS if coverage_enabled() else "OPT_FAST=-O0"


def make_jobs():
    """Compile jobs of one model build, so that parallel builds share the cores."""
    if "NFM_MAKE_JOBS" in os.environ:
        return max(1, int(os.environ["NFM_MAKE_JOBS"]))
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    return max(2, len(os.sched_getaffinity(0)) // workers)


def use_compiler_cache(build_root):
    """Every build compiles the same Verilator runtime files, and every mutant
    build the same unit files but one, so builds share one ccache folder."""
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(build_root / "ccache"))


def read_file_list(name):
    """Sources of one shipped or test build, from rtl/<name>.f."""
    sources = []
    for line in (RTL / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            sources.append(str((RTL / line).resolve()))
    return sources


# A listed name may carry a scope, as in "Name:latency", which accepts a failure
# of the completion latency bounds alone. The top-level testbench counts those
# checks in the first line of its failure message.
LATENCY_ONLY = re.compile(r"^(\d+) check\(s\) failed, (\d+) of them completion latency", re.MULTILINE)


def known_entries():
    """Listed names with their scope (empty for a whole test) and reason."""
    entries = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                listed, _, reason = line.partition(" ")
                name, _, scope = listed.partition(":")
                entries[name] = (scope, reason.strip())
    return entries


def known_failures():
    return {name: reason for name, (_, reason) in known_entries().items()}


def accepted_failure(name, message, entries=None):
    """Whether a failed case is a listed known failure, within its scope."""
    entries = known_entries() if entries is None else entries
    if name not in entries:
        return False
    scope = entries[name][0]
    if not scope:
        return True
    counts = LATENCY_ONLY.search(message or "") if scope == "latency" else None
    return counts is not None and counts.group(1) == counts.group(2)


def case_outcomes(results_xml, messages=False):
    """Failed and passed test names of one results file, each failure with its
    message when asked."""
    import xml.etree.ElementTree as ElementTree

    failed, passed = [], []
    for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None:
            message = (problem.get("message") or "") + "\n" + (problem.text or "")
            failed.append((case.get("name"), message) if messages else case.get("name"))
        elif case.find("skipped") is None:
            passed.append(case.get("name"))
    return failed, passed


def failed_tests(results_xml):
    return case_outcomes(results_xml)[0]


# Listed known failures that passed in this process, for the pytest report
KNOWN_PASSES = []


def take_known_passes():
    names = list(KNOWN_PASSES)
    KNOWN_PASSES.clear()
    return names


def run(toplevel, test_module, sources, test_dir, parameters=None, seed=DEFAULT_SEED,
        testcase=None, extra_env=None, build_name=None, model_make_flags=MODEL_MAKE_FLAGS):
    """Build the model once per build name and run every test of the module."""
    build_root = Path(os.environ.get("NFM_BUILD_DIR", REPO / "build"))
    build_dir = build_root / "sim" / (build_name or toplevel)
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    testcase = testcase or os.environ.get("NFM_TESTCASE") or None

    # The second run of a mutant that its first run left alive holds only
    # the listed known failures
    only = [name for name in os.environ.get("NFM_ONLY_TESTS", "").split(",") if name]
    if only:
        if testcase is None:
            names = declared_tests(Path(test_dir) / f"{test_module}.py")
        else:
            names = [testcase] if isinstance(testcase, str) else list(testcase)
        testcase = [name for name in only if name in names]
        if not testcase:
            import pytest

            pytest.skip("none of its tests is a listed known failure")
    build_args = BUILD_ARGS + ["-j", os.environ.get("NFM_JOBS", "2")]
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed % 65536 + 1}"]
    run_name = test_module
    if testcase:
        cases = [testcase] if isinstance(testcase, str) else list(testcase)
        run_name += "." + "-".join(sorted(cases))
    coverage_file = build_root / "coverage" / f"{build_dir.name}.{run_name}.dat"
    if coverage_enabled():
        build_args += COVERAGE_ARGS
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        coverage_file.parent.mkdir(parents=True, exist_ok=True)
        coverage_file.unlink(missing_ok=True)
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = make_jobs()
    use_compiler_cache(build_root)

    # Two test modules may share one build, so one builds while the other waits
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        make_flags = os.environ.get("MAKEFLAGS")
        os.environ["MAKEFLAGS"] = f"{make_flags or ''} {model_make_flags}".strip()
        try:
            runner.build(
                sources=sources,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                build_args=build_args,
                parameters=parameters or {},
                always=False,
            )
        except Exception as error:
            # The mutant flow tells a build error from a kill by this line
            raise AssertionError(f"NFM BUILD FAILED: {toplevel}") from error
        finally:
            if make_flags is None:
                del os.environ["MAKEFLAGS"]
            else:
                os.environ["MAKEFLAGS"] = make_flags

    # A mutant run leaves the listed known failures out, so that the
    # simulation stops at its first failing test
    excluded = []
    test_filter = None
    if testcase is None and os.environ.get("NFM_EXCLUDE_TESTS"):
        names = declared_tests(Path(test_dir) / f"{test_module}.py")
        excluded = [name for name in os.environ["NFM_EXCLUDE_TESTS"].split(",") if name in names]
        if excluded:
            test_filter = r"^(?!.*\.(?:" + "|".join(re.escape(name) for name in excluded) + r")$)"

    results_xml = build_dir / f"{run_name}.results.xml"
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
            test_filter=test_filter,
            results_xml=str(results_xml),
            plusargs=plusargs,
            extra_env=extra_env or {},
        )
    except SystemExit:
        pass
    assert results_xml.exists(), f"{test_module}: simulation left no results"
    total, _ = get_results(results_xml)
    assert total > 0, f"{test_module}: no test ran"
    if testcase is None:
        declared = count_tests(Path(test_dir) / f"{test_module}.py") - len(excluded)
        assert total >= declared, f"{test_module}: {total} of {declared} tests ran"
    else:
        assert total >= len(cases), f"{run_name}: {total} of {len(cases)} tests ran"
    if coverage_enabled():
        assert coverage_file.exists(), f"{run_name}: simulation wrote no coverage data"
    entries = known_entries()
    known = known_failures()
    failures, passed = case_outcomes(results_xml, messages=True)
    unexpected = [name for name, message in failures if not accepted_failure(name, message, entries)]
    assert not unexpected, f"{test_module}: failing tests {unexpected}"
    KNOWN_PASSES.extend(f"{test_module}.{name}" for name in passed if name in known)

    # Every other test of the module passed, so the pytest item is an xfail
    if failures:
        import pytest

        pytest.xfail("; ".join(f"{test_module}.{name} ({len(passed)} other tests passed): {known[name]}"
                               for name, _ in failures))


def count_tests(module_file):
    """Number of cocotb tests a module declares, to catch a simulation that stopped early."""
    if not module_file.exists():
        return 0
    return sum(1 for line in module_file.read_text().splitlines()
               if line.strip().startswith(("@cocotb.test", "@pyuvm.test")))


def declared_tests(module_file):
    """Names of the cocotb tests of a module, so that each can run in a simulation of its own."""
    names = []
    lines = Path(module_file).read_text().splitlines()
    for index, line in enumerate(lines):
        if line.strip().startswith(("@cocotb.test", "@pyuvm.test")):
            following = next(text for text in lines[index + 1:] if not text.strip().startswith("@"))
            names.append(re.match(r"\s*(?:async\s+def|def|class)\s+(\w+)", following).group(1))
    return names
