#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Mutants are deliberate test bugs. Each row of dv/mutants/mutants.tsv is
applied to a copy of rtl/ and run against the test named in the row; the
product RTL is never changed.

  mutants.py draw COUNT --units U,U,...     weights from the units' line counts
  mutants.py draw COUNT --weights U=W,...   fixed weights
  mutants.py run [ID ...]                   run rows, fail on anything but a kill
"""

import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.txt"
KNOWN_FAILURES = REPO / "dv" / "known_failures.txt"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
WAIVER_LIMIT = 2

# Wall-clock limit of one mutant run. A run that reaches it is an error,
# never a kill, so the limit is set well above the slowest unit test on one
# loaded core.
TIMEOUT_SECONDS = int(os.environ.get("NFM_MUTANT_TIMEOUT", "2400"))

# Edits above a drawn line move it; the row follows its old text this far
MOVE_WINDOW = 64

# Fixed operator list: (name, class, pattern, replacement)
OPERATORS = [
    ("negate-if", "control", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("eq-to-ne", "control", r" == ", " != "),
    ("ne-to-eq", "control", r" != ", " == "),
    ("and-to-or", "control", r" && ", " || "),
    ("or-to-and", "control", r" \|\| ", " && "),
    ("lt-to-le", "control", r" < ", " <= "),
    ("ge-to-gt", "control", r" >= ", " > "),
    ("true-to-false", "control", r"1'b1", "1'b0"),
    ("false-to-true", "control", r"1'b0", "1'b1"),
    ("plus-to-minus", "data", r" \+ ", " - "),
    ("minus-to-plus", "data", r" - ", " + "),
    ("bitand-to-bitor", "data", r" & ", " | "),
    ("bitor-to-bitand", "data", r" \| ", " & "),
    ("xor-to-or", "data", r" \^ ", " | "),
    ("drop-invert", "data", r"~(\w)", r"\1"),
    ("one-to-two", "data", r"'d1\b", "'d2"),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|valid|ready|state|enable|full|empty|grant|stall|busy|pending")
SKIP = re.compile(r"^\s*(//|`|logic\b|localparam\b|parameter\b|input\b|output\b|import\b|typedef\b|module\b|for\b)")

# Messages by which a failing test is told from a simulator that stopped on
# its own. A checker assertion stops Verilator with $stop, before cocotb
# writes its results file, so the log is read as well.
SIMULATOR_STOPPED = re.compile(r"SimFailure|simulation ended prematurely")
ASSERTION_FIRED = re.compile(r"%Error: \S+\.sv:\d+: Assertion failed in ([^:\s]+)")
TEST_FAILED = re.compile(r"cocotb\.regression\s+\S*?(\w+) failed$", re.MULTILINE)
LATENCY_ONLY = re.compile(r"(\d+) check\(s\) failed, (\d+) of them completion latency")


# =============================================================================
# Table and waivers
# =============================================================================

def read_table(table):
    if not table.exists():
        return []
    with table.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def append_rows(table, rows):
    """Rows are only ever added at the end, so earlier rows keep their ids and text."""
    if not table.exists():
        with table.open("w") as handle:
            handle.write("# Deliberate test bugs: each row is applied to a copy of rtl/, never to the product.\n")
            handle.write("\t".join(FIELDS) + "\n")
    with table.open("a") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writerows(rows)


def read_waivers():
    waived, problems = {}, []
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                number, _, reason = line.partition(" ")
                if not reason.strip():
                    problems.append(f"waiver of row {number} has no reason")
                waived[number] = reason.strip()
    if len(waived) > WAIVER_LIMIT:
        problems.append(f"{len(waived)} waivers, at most {WAIVER_LIMIT} are allowed")
    return waived, problems


def known_failures():
    """Listed names with their scope, which is empty for a whole test."""
    names = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, scope = line.split()[0].partition(":")
                names[name] = scope
    return names


def within_scope(scope, message):
    """A listed test with a latency scope is a known failure only while its
    completion latency checks are all that failed, so another failing check
    is still a kill."""
    if not scope:
        return True
    counts = LATENCY_ONLY.search(message) if scope == "latency" else None
    return counts is not None and counts.group(1) == counts.group(2)


# =============================================================================
# Drawing
# =============================================================================

def unit_files(unit):
    return sorted((REPO / "rtl").glob(f"{unit}*.sv"))


def line_count(unit):
    """Lines of a unit's files that hold code, the default drawing weight."""
    count = 0
    for path in unit_files(unit):
        count += sum(1 for text in path.read_text().splitlines()
                     if text.strip() and not text.strip().startswith("//"))
    return count


def candidates(unit):
    found = {"control": [], "data": []}
    for path in unit_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or "//" in text:
                continue
            line_class = "control" if CONTROL_WORDS.search(text) else "data"
            if any(re.search(op[2], text) for op in OPERATORS):
                found[line_class].append(f"{path.relative_to(REPO)}:{number}")
    return found


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile("w") as source:
        source.write(seed * 4096)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items),
                                capture_output=True, text=True, check=True)
    return [item for item in result.stdout.splitlines() if item]


def apportion(count, weights):
    """Largest-remainder split of count over the units, then half of it in control lines."""
    total = sum(weights.values())
    exact = {unit: count * weight / total for unit, weight in weights.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    by_remainder = sorted(weights, key=lambda unit: (share[unit] - exact[unit], -weights[unit], unit))
    for unit in by_remainder[:count - sum(share.values())]:
        share[unit] += 1

    control = {unit: share[unit] // 2 for unit in share}
    odd = sorted((unit for unit in share if share[unit] % 2), key=lambda unit: (-weights[unit], unit))
    for unit in odd[:(count + 1) // 2 - sum(control.values())]:
        control[unit] += 1
    return {unit: {"control": control[unit], "data": share[unit] - control[unit]} for unit in share}


def file_list_for(unit, file_name):
    """The unit's own build if it holds the file, else the first build that does."""
    name = Path(file_name).name
    lists = [REPO / "rtl" / f"{unit}.f"] + sorted((REPO / "rtl").glob("*.f"))
    for path in lists:
        if path.exists() and name in path.read_text().split():
            return path
    return REPO / "rtl" / "nfm_top.f"


def builds(unit, file_name, number, new_text):
    """Verilator elaborates the unit's build with the mutant applied."""
    with tempfile.TemporaryDirectory() as work:
        copy = Path(work) / "rtl"
        shutil.copytree(REPO / "rtl", copy)
        target = Path(work) / file_name
        lines = target.read_text().splitlines(keepends=True)
        lines[number - 1] = new_text + "\n"
        target.write_text("".join(lines))
        file_list = file_list_for(unit, file_name)
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                 "-F", str(copy / file_list.name), "--top-module", file_list.stem],
                                capture_output=True, text=True)
    return result.returncode == 0


def default_test(unit):
    path = REPO / "dv" / "unit" / unit / f"test_{unit}.py"
    return str(path.relative_to(REPO)) if path.exists() else None


def draw(args):
    table = Path(args.table)
    if args.weights:
        weights = {}
        for item in args.weights.split(","):
            unit, _, weight = item.partition("=")
            weights[unit] = float(weight)
    else:
        weights = {unit: line_count(unit) for unit in args.units.split(",")}
    tests = {unit: default_test(unit) for unit in weights}
    for item in args.test or []:
        unit, _, test = item.partition("=")
        tests[unit] = test

    problems = []
    for unit, weight in weights.items():
        if not unit_files(unit):
            problems.append(f"{unit}: no rtl/{unit}*.sv files")
        if weight <= 0:
            problems.append(f"{unit}: weight {weight}")
        if not tests.get(unit) or not (REPO / tests[unit].split("::")[0]).exists():
            problems.append(f"{unit}: no test, give one with --test {unit}=PATH")
    if problems:
        print("\n".join(f"draw: {problem}" for problem in problems))
        return 1

    rows = read_table(table)
    used = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    quotas = apportion(args.count, weights)
    drawn = []
    for unit in weights:
        found = candidates(unit)
        for line_class in ("control", "data"):
            quota = quotas[unit][line_class]
            for place in shuffled(found[line_class], f"{args.seed}-{unit}-{line_class}"):
                if quota == 0:
                    break
                file_name, number = place.rsplit(":", 1)
                text = (REPO / file_name).read_text().splitlines()[int(number) - 1]
                if (file_name, number) in used or (file_name, text.strip()) in used:
                    continue
                choices = [op for op in OPERATORS if re.search(op[2], text)]
                preferred = [op for op in choices if op[1] == line_class] or choices
                name = shuffled([op[0] for op in preferred], place)[0]
                operator = next(op for op in OPERATORS if op[0] == name)
                new_text = re.sub(operator[2], operator[3], text, count=1)
                if not builds(unit, file_name, int(number), new_text):
                    print(f"draw: {place} {name} does not build, next line taken")
                    continue
                drawn.append({"id": str(next_id), "unit": unit, "file": file_name, "line": number,
                              "class": line_class, "operator": name, "old": text.strip(),
                              "new": new_text.strip(), "test": tests[unit]})
                used |= {(file_name, number), (file_name, text.strip())}
                next_id += 1
                quota -= 1
            if quota:
                problems.append(f"{unit}: {quota} {line_class} lines short")
    if problems:
        print("\n".join(f"draw: {problem}, nothing written" for problem in problems))
        return 1

    append_rows(table, drawn)
    for unit in weights:
        print(f"draw: {unit:<12} weight {weights[unit]:>8g}  control {quotas[unit]['control']:>2}  "
              f"data {quotas[unit]['data']:>2}  test {tests[unit]}")
    print(f"draw: {len(drawn)} rows appended to {table}, ids {drawn[0]['id']} to {drawn[-1]['id']}"
          if drawn else "draw: no rows")
    return 0


# =============================================================================
# Running
# =============================================================================

def moved_line(lines, index, old):
    """The row's line, or the nearest line within MOVE_WINDOW that still holds its old text."""
    places = [number for number, text in enumerate(lines)
              if text.strip() == old and abs(number - index) <= MOVE_WINDOW]
    return min(places, key=lambda number: abs(number - index)) if places else None


def failing_tests(build_dir, log):
    """Failing test cases and checker assertions of the mutant's simulations,
    less the known failures, which are returned apart with the listed tests
    that passed.

    A case that failed only because the simulator stopped counts when the log
    shows a checker assertion, and is a crash otherwise.
    """
    known = known_failures()
    failures = [name for name in TEST_FAILED.findall(log) if name not in known]
    failures += [f"assertion {name}" for name in ASSERTION_FIRED.findall(log)]
    crashes = []
    accepted = {"failed": set(), "passed": set()}
    for results in sorted(build_dir.glob("sim/*/*.results.xml")):
        for case in ElementTree.parse(results).getroot().iter("testcase"):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            ran = problem is None or problem.get("type") not in ("RegressionTerminated", "SimFailure")
            message = "" if problem is None else " ".join(
                [problem.get("type") or "", problem.get("message") or "", problem.text or ""])
            name = case.get("name")
            listed = name in known and within_scope(known[name], message)
            if listed and case.find("skipped") is None and ran:
                accepted["failed" if problem is not None else "passed"].add(name)
            if problem is None or listed:
                continue
            if problem.get("type") == "RegressionTerminated":
                continue
            if SIMULATOR_STOPPED.search(message) and not ASSERTION_FIRED.search(log):
                crashes.append(case.get("name"))
            else:
                failures.append(case.get("name"))
    return failures, crashes, accepted


def selection(test_file, testcase, env):
    """Pytest items of a row. A top-level test named in the row is its own
    parametrized item, and a unit test file runs whole with NFM_TESTCASE set."""
    if not testcase:
        return [test_file]
    listing = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider",
                              test_file], cwd=REPO, env=env, capture_output=True, text=True)
    items = [line.strip() for line in listing.stdout.splitlines() if line.strip().endswith(f"[{testcase}]")]
    return items or [test_file]


def attempt(command, env, log_path):
    """Run one pytest session, return its exit code (None on a time-out) and
    the processor time of the session and its simulations."""
    # The simulator is a grandchild, so a time-out ends the whole session
    with log_path.open("w") as log_file:
        process = subprocess.Popen(command, cwd=REPO, env=env, stdout=log_file, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = time.monotonic() + TIMEOUT_SECONDS
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.5)
        process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def verdict(row, work, log, returncode, note):
    """Only a failing test, a watchdog in a test or a checker assertion is a kill."""
    if "AssertionError: NFM BUILD FAILED" in log:
        return "build-error", note
    failures, crashes, accepted = failing_tests(work / "build", log)
    for name in sorted(accepted["failed"]):
        print(f"mutant {row['id']:>3} known failure {name}: failed, not counted", flush=True)
    for name in sorted(accepted["passed"]):
        print(f"mutant {row['id']:>3} known failure {name}: passed", flush=True)
    if failures:
        return "killed", " ".join(filter(None, [note, failures[0]]))
    if crashes:
        return "crashed", " ".join(filter(None, [note, crashes[0]]))
    if returncode == 0:
        return "survived", note
    return "error", note


def run_one(row):
    """Run one row. Its copy of rtl/ and its build are removed once the
    verdict is read (NFM_MUTANT_KEEP=1 keeps them); the logs stay. Sixty
    builds of nfm_top would otherwise fill a small disk."""
    work = Path(os.environ.get("NFM_BUILD_DIR", REPO / "build")) / "mutants" / row["id"]
    try:
        return run_row(row, work)
    except OSError as error:
        # A full disk or a lost file is this row's error, never a kill
        return row["id"], "error", f"{type(error).__name__}: {error}", 0, 0
    finally:
        if os.environ.get("NFM_MUTANT_KEEP", "0") != "1":
            for folder in ("rtl", "build"):
                shutil.rmtree(work / folder, ignore_errors=True)


def run_row(row, work):
    start = time.monotonic()
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = moved_line(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return row["id"], "line-gone", "", 0, 0
    note = f"line {index + 1}" if index != int(row["line"]) - 1 else ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # One core for each mutant, which has its own copy of rtl/ and its own build
    test_file, _, testcase = row["test"].partition("::")
    env = dict(os.environ, NFM_RTL_DIR=str(work / "rtl"), NFM_BUILD_DIR=str(work / "build"),
               NFM_JOBS="1", NFM_MAKE_JOBS="1", NFM_COVERAGE="0")
    env.pop("PYTEST_XDIST_WORKER_COUNT", None)
    env.setdefault("CCACHE_DIR", str(work.parents[1] / "ccache"))
    if testcase:
        env["NFM_TESTCASE"] = testcase
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider"]
    command += selection(test_file, testcase, env)

    # A simulation stops at its first failing test, which is the kill. The
    # known failures of the test file would fail first, so the first run
    # leaves them out, and a mutant that it does not kill runs them alone,
    # where only a checker assertion or a watchdog can kill it.
    test_text = (REPO / test_file).read_text()
    listed = [name for name in known_failures() if re.search(rf"\b{re.escape(name)}\b", test_text)]
    runs = [dict(env, COCOTB_MAX_FAILURES=str(len(listed) + 1))]
    if listed and not testcase:
        runs = [dict(env, COCOTB_MAX_FAILURES="1", NFM_EXCLUDE_TESTS=",".join(listed)),
                dict(env, COCOTB_MAX_FAILURES=str(len(listed)), NFM_ONLY_TESTS=",".join(listed))]
    processor = 0.0
    for number, run_env in enumerate(runs):
        for results in (work / "build").glob("sim/*/*.results.xml"):
            results.unlink()
        log_path = work / f"pytest{number or ''}.log"
        returncode, seconds = attempt(command, run_env, log_path)
        processor += seconds
        if returncode is None:
            return row["id"], "timeout", note, time.monotonic() - start, processor
        status, detail = verdict(row, work, log_path.read_text(errors="replace"), returncode, note)
        if status != "survived":
            break
    return row["id"], status, detail, time.monotonic() - start, processor


def build_size(test):
    """Bytes of RTL in the build a test compiles, nfm_top for a top-level test."""
    path = Path(test.split("::")[0])
    build = path.parent.name if path.parent.parent.name == "unit" else "nfm_top"
    file_list = REPO / "rtl" / f"{build}.f"
    if not file_list.exists():
        return 0
    names = [line.split("//")[0].strip() for line in file_list.read_text().splitlines()]
    return sum((REPO / "rtl" / name).stat().st_size for name in names if name)


def run(args):
    rows = [row for row in read_table(Path(args.table)) if not args.ids or row["id"] in args.ids]
    if not rows:
        print("no mutant rows")
        return 1
    missing = set(args.ids) - {row["id"] for row in rows}
    waived, problems = read_waivers()
    problems += [f"no row {number}" for number in sorted(missing)]

    # Rows start in parallel, one core each. The rows on the biggest test
    # build start first, so that none of them is left to run alone at the end.
    jobs = int(os.environ.get("NFM_MUTANT_JOBS", len(os.sched_getaffinity(0))))
    order = sorted(rows, key=lambda row: (-build_size(row["test"]), int(row["id"])))
    print(f"mutants: {len(rows)} rows, {jobs} in parallel")
    results = {}
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for future in as_completed([pool.submit(run_one, row) for row in order]):
            number, status, note, seconds, processor = future.result()
            results[number] = (status, note, seconds, processor)
            print(f"mutants: row {number} {status} after {seconds:.0f} s, {len(results)} of {len(rows)} done",
                  flush=True)

    failed = 0
    for row in rows:
        status, note, seconds, processor = results[row["id"]]
        if status == "survived" and row["id"] in waived:
            note = f"waived: {waived[row['id']]}"
        elif status != "killed":
            failed += 1
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['operator']:<16} {status:<12} "
              f"{seconds:6.0f} s {processor:6.0f} s processor  {note}")
    print(f"mutants: {sum(result[3] for result in results.values()):.0f} s processor")
    for number in sorted(waived):
        if number in results and results[number][0] == "killed":
            print(f"mutants: row {number} is killed, so its waiver is no longer needed")
    for problem in problems:
        print(f"mutants: {problem}")
    summary = {number: results[number][0] for number in results}
    log_dir = Path(os.environ.get("NFM_BUILD_DIR", REPO / "build")) / "mutants"
    log_dir.mkdir(parents=True, exist_ok=True)
    (log_dir / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print(f"{len(rows) - failed} passed, {failed + len(problems)} failed")
    return 1 if failed or problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--table", default=str(TABLE), help="mutant table (default %(default)s)")

    drawing = commands.add_parser("draw", parents=[common], help="append COUNT rows drawn across units")
    drawing.add_argument("count", type=int)
    weighting = drawing.add_mutually_exclusive_group(required=True)
    weighting.add_argument("--units", help="units weighted by their line counts, comma separated")
    weighting.add_argument("--weights", help="fixed weights, UNIT=WEIGHT comma separated")
    drawing.add_argument("--test", action="append", metavar="UNIT=PATH",
                         help="test of a unit (default dv/unit/UNIT/test_UNIT.py)")
    drawing.add_argument("--seed", default="nfm", help="text that seeds shuf (default %(default)s)")

    running = commands.add_parser("run", parents=[common], help="run rows, fail on anything but a kill")
    running.add_argument("ids", nargs="*")

    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
