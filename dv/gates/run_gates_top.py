# =============================================================================
# run_gates_top.py : top-level test and reset check on the block netlist
# =============================================================================

import argparse
import os
import resource
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
GATES = Path(__file__).resolve().parent
sys.path.insert(0, str(REPO / "dv" / "common"))
sys.path.insert(0, str(GATES))

import nfm_runner  # noqa: E402
from run_gates_unit import top_ports  # noqa: E402

RAMS = ("nfm_ram_1rw", "nfm_ram_1r1w")

# Verilator has no unknown value, so the reset check runs from several random
# initial states and requires the same outputs from each.
RESET_SEEDS = (1, 2, 3, 4, 5)

# Every port must be ready within 300 cycles of the release, so the trace
# covers the end of initialization.
RESET_CYCLES = 400

# The model is compiled at -O0 from small functions, because one file of the
# flat netlist at -O1 took gcc past 13 GB. Each process of a build or
# simulation is held below NFM_GATES_MEMORY_GB, so that one that grows fails
# on its own.
BUILD_ARGS = ["--output-split", "5000", "--output-split-cfuncs", "1000"]
MAKE_FLAGS = "OPT_FAST=-O0 OPT_SLOW=-O0"
MEMORY_GB = 7


class PortVerilator(cocotb_tools.runner.Verilator):
    """Verilator with only the top ports visible to the testbench. Every net
    of the flat netlist made public took 6.6 GB to verilate into 716 MB of C++."""

    up_to_date = False

    def _build_command(self):
        if self.up_to_date:
            return []
        commands = super()._build_command()
        commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
        return commands


def sources(netlist):
    files = [Path(netlist)] + [REPO / "rtl" / f"{name}.sv" for name in RAMS]
    for path in files:
        if not path.exists():
            sys.exit(f"run_gates_top.py: missing {path}")
    return [str(path) for path in files]


def port_config(netlist, build_dir):
    """Verilator control file that makes each port of nfm_top public."""
    ports = top_ports(Path(netlist), "nfm_top")
    lines = ["`verilator_config"]
    lines += [f'public_flat_rw -module "nfm_top" -var "{name}"' for name in ports["input"] + ports["output"]]
    build_dir.mkdir(parents=True, exist_ok=True)
    path = build_dir / "nfm_top_ports.vlt"
    text = "\n".join(lines) + "\n"
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return str(path)


def processor_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


def build(simulator, netlist, build_dir):
    """One model of the netlist per simulator, built again only when a source
    is newer. The cocotb runner would run Verilator on every call."""
    started = processor_seconds()
    limit = int(float(os.environ.get("NFM_GATES_MEMORY_GB", MEMORY_GB)) * 2**30)
    resource.setrlimit(resource.RLIMIT_AS, (limit, limit))
    if simulator == "verilator":
        runner = PortVerilator()
        files = [port_config(netlist, build_dir)] + sources(netlist)
        model = build_dir / "nfm_top"
        runner.up_to_date = model.exists() and all(model.stat().st_mtime > Path(name).stat().st_mtime
                                                   for name in files)
        if runner.up_to_date:
            print(f"gates nfm_top verilator build: {model} is up to date")
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = nfm_runner.make_jobs()
        nfm_runner.use_compiler_cache(build_dir.parent)
        os.environ["MAKEFLAGS"] = f"{os.environ.get('MAKEFLAGS', '')} {MAKE_FLAGS}".strip()
        runner.build(sources=files, hdl_toplevel="nfm_top", build_dir=build_dir,
                     build_args=nfm_runner.BUILD_ARGS + BUILD_ARGS, always=False)
    else:
        runner = get_runner(simulator)
        runner.build(sources=sources(netlist), hdl_toplevel="nfm_top", build_dir=build_dir,
                     build_args=["-g2012"], timescale=("1ns", "1ps"), always=False)
    print(f"gates nfm_top {simulator} build: {processor_seconds() - started:.0f} processor s")
    return runner


def outcomes(results_xml):
    if not results_xml.exists():
        sys.exit(f"run_gates_top.py: simulation left no results in {results_xml}")
    names = [case.get("name") for case in ElementTree.parse(results_xml).getroot().iter("testcase")]
    return names, nfm_runner.failed_tests(results_xml)


def environment(netlist, build_dir):
    ports = top_ports(Path(netlist), "nfm_top")
    return {
        "NFM_REPORT_DIR": str(build_dir),
        "NFM_GATES_UNIT": "nfm_top",
        "NFM_GATES_INPUTS": " ".join(ports["input"]),
        "NFM_GATES_OUTPUTS": " ".join(ports["output"]),
    }


# -----------------------------------------------------------------------------
# Top-level tests with the output monitor
# -----------------------------------------------------------------------------

def run_tests(netlist, build_dir, cases):
    runner = build("verilator", netlist, build_dir)
    extra_env = environment(netlist, build_dir)
    extra_env.update({"NFM_GATES_TEST_DIR": str(REPO / "dv" / "top"),
                      "NFM_GATES_TEST_MODULE": "test_nfm_top"})
    declared = nfm_runner.declared_tests(REPO / "dv" / "top" / "test_nfm_top.py")
    unknown = [name for name in cases if name not in declared]
    if unknown:
        sys.exit(f"run_gates_top.py: test_nfm_top declares no {unknown}")
    results_xml = build_dir / "tests.results.xml"
    results_xml.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{nfm_runner.DEFAULT_SEED % 65536 + 1}"]
    try:
        runner.test(hdl_toplevel="nfm_top", test_module="gates_unit", test_dir=str(GATES),
                    build_dir=build_dir, seed=nfm_runner.DEFAULT_SEED, testcase=cases,
                    plusargs=plusargs, results_xml=str(results_xml), extra_env=extra_env)
    except SystemExit:
        pass
    names, failed = outcomes(results_xml)
    known = nfm_runner.known_failures()
    for name in names:
        state = "pass"
        if name in failed:
            state = "known failure" if name in known else "FAIL"
        print(f"gates nfm_top tests {name}: {state}")
    missing = [name for name in cases if name not in names]
    unexpected = [name for name in failed if name not in known]
    print(f"gates nfm_top tests: {len(names)} of {len(cases)} cases ran, {len(unexpected)} failed")
    if missing:
        print(f"gates nfm_top tests: not run {missing}")
    return not missing and not unexpected


# -----------------------------------------------------------------------------
# Reset check
# -----------------------------------------------------------------------------

def run_reset(simulator, netlist, build_dir, seeds, cycles):
    # Icarus starts from the unknown state, which no seed changes
    if simulator == "icarus":
        seeds = seeds[:1]
    runner = build(simulator, netlist, build_dir)
    traces = {}
    passed = True
    for seed in seeds:
        trace = build_dir / f"reset_trace.{seed}.txt"
        trace.unlink(missing_ok=True)
        results_xml = build_dir / f"reset.{seed}.results.xml"
        results_xml.unlink(missing_ok=True)
        extra_env = environment(netlist, build_dir)
        extra_env.update({"NFM_GATES_TRACE": str(trace), "NFM_GATES_RESET_CYCLES": str(cycles)})
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] if simulator == "verilator" else []
        try:
            runner.test(hdl_toplevel="nfm_top", test_module="test_gates_top_reset",
                        test_dir=str(GATES), build_dir=build_dir, seed=seed, plusargs=plusargs,
                        results_xml=str(results_xml), extra_env=extra_env)
        except SystemExit:
            pass
        names, failed = outcomes(results_xml)
        ran = names == ["test_reset_outputs"] and not failed and trace.exists()
        print(f"gates nfm_top reset {simulator} seed {seed}: {'pass' if ran else 'FAIL'}")
        passed &= ran
        if trace.exists():
            traces[seed] = trace.read_text().splitlines()

    # Every initial state must give the same outputs in every cycle
    if simulator == "verilator":
        if len(traces) < 2:
            print(f"gates nfm_top reset: {len(traces)} traces, at least 2 needed")
            return False
        first_seed, first = next(iter(traces.items()))
        for seed, lines in traces.items():
            if len(lines) != cycles:
                print(f"gates nfm_top reset seed {seed}: {len(lines)} of {cycles} cycles traced")
                passed = False
            for line, other in zip(first, lines):
                if line != other:
                    cycle = line.split()[0]
                    print(f"gates nfm_top reset: seeds {first_seed} and {seed} differ at cycle {cycle}")
                    passed = False
                    break
        print(f"gates nfm_top reset: {len(traces)} initial states, {cycles} cycles each, "
              f"{'same outputs' if passed else 'outputs differ'}")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", choices=["tests", "reset"], required=True)
    parser.add_argument("--simulator", choices=["verilator", "icarus"], default="verilator")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--cases", default=os.environ.get("NFM_GATES_CASES", "AxiErrorResponses"))
    parser.add_argument("--seeds", default=",".join(str(seed) for seed in RESET_SEEDS))
    parser.add_argument("--cycles", type=int, default=RESET_CYCLES)
    arguments = parser.parse_args()

    build_dir = (Path(arguments.build) / arguments.simulator).resolve()
    if arguments.check == "tests":
        passed = run_tests(arguments.netlist, build_dir, arguments.cases.split(","))
    else:
        seeds = [int(seed) for seed in arguments.seeds.split(",")]
        passed = run_reset(arguments.simulator, arguments.netlist, build_dir, seeds, arguments.cycles)
    if not passed:
        sys.exit(1)
    print(f"GATES {arguments.check.upper()} PASS")


if __name__ == "__main__":
    main()
