#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge RTL coverage and check the targets
# =============================================================================

import itertools
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
EXCLUSIONS = REPO / "dv" / "coverage_exclusions.txt"
KNOWN_FAILURES = REPO / "dv" / "known_failures.txt"
TEST_PLAN = REPO / "doc" / "test_plan.rst"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Arms of if, case and the conditional operator
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

UNITS = ["nfm_rx", "nfm_parse", "nfm_pbuf", "nfm_exact", "nfm_cmd", "nfm_rcache", "nfm_exec",
         "nfm_export", "nfm_out", "nfm_csr", "nfm_top"]
UNIT_OF_PREFIX = {"nfm_wild": "nfm_exact", "nfm_hash_table": "nfm_exact"}


def unit_of(path):
    name = Path(path).stem
    for prefix, unit in UNIT_OF_PREFIX.items():
        if name.startswith(prefix):
            return unit
    for unit in UNITS:
        if name == unit or name.startswith(unit + "_"):
            return unit
    # Package, RAM and reset wrappers
    return "nfm_top"


def rtl_file(path):
    """Path relative to the repository for counted RTL, None for checkers and testbenches."""
    try:
        relative = Path(path).resolve().relative_to(REPO)
    except ValueError:
        return None
    if relative.parts[0] != "rtl" or len(relative.parts) != 2:
        return None
    return str(relative)


def merge(directory):
    inputs = sorted(directory.glob("*.dat"))
    if not inputs:
        sys.exit(f"coverage: no coverage data in {directory}")
    merged = directory / "merged" / "merged.dat"
    merged.parent.mkdir(exist_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in inputs], check=True)
    info = merged.with_suffix(".info")
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(merged.parent / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: merged {len(inputs)} data files")
    return merged, info


def read_points(merged):
    """Branch arms by source place, counted over every build and instance."""
    arms = defaultdict(int)
    ordinal = defaultdict(int)
    for text in merged.read_text().splitlines():
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            sys.exit(f"coverage: unparsed line in {merged}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        path = rtl_file(fields["f"])
        if path is None or fields["o"] not in ARMS:
            continue
        # Two arms of one kind can start on one line, as in a nested conditional. A
        # parameter set of a module has its own page, so it counts them apart.
        place = (path, int(fields["l"]), fields["o"], fields.get("S", ""))
        instance = place + (fields["h"], fields.get("page", ""))
        arms[place + (ordinal[instance],)] += int(match.group(2))
        ordinal[instance] += 1
    return arms


def read_lines(info):
    lines = defaultdict(int)
    path = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            path = rtl_file(text[3:])
        elif text.startswith("DA:") and path:
            number, count = text[3:].split(",")[:2]
            lines[(path, int(number))] += int(count)
        elif not re.match(r"(TN:|DA:|BRDA:|BRF:|BRH:|LF:|LH:|FN|end_of_record|$)", text):
            sys.exit(f"coverage: unparsed line in {info}: {text[:80]}")
    return lines


def apply_exclusions(lines, arms, errors):
    rules = []
    for text in EXCLUSIONS.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text.strip())
        if not match:
            errors.append(f"exclusion without a place and a reason: {text}")
            continue
        first = int(match.group(2))
        rules.append((match.group(1), first, int(match.group(3) or first), text.strip()))
    for path, first, last, text in rules:
        line_keys = [key for key in lines if key[0] == path and first <= key[1] <= last]
        arm_keys = [key for key in arms if key[0] == path and first <= key[1] <= last]
        if not line_keys and not arm_keys:
            errors.append(f"exclusion matches no coverage point: {text}")
        reached = [key for key in arm_keys if arms[key]] + [key for key in line_keys if lines[key]]
        if reached:
            errors.append(f"excluded code was reached by a test: {text}")
        for key in line_keys:
            del lines[key]
        for key in arm_keys:
            del arms[key]
    return len(rules)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def uncovered_ranges(lines):
    ranges = []
    for path in sorted({key[0] for key in lines}):
        missed = sorted(number for (name, number), count in lines.items() if name == path and not count)
        for _, group in itertools.groupby(enumerate(missed), lambda pair: pair[1] - pair[0]):
            group = [number for _, number in group]
            ranges.append((len(group), path, group[0], group[-1]))
    return sorted(ranges, key=lambda item: (-item[0], item[1], item[2]))


def report_units(lines, arms, directory):
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        totals[unit_of(path)][0] += bool(count)
        totals[unit_of(path)][1] += 1
    for key, count in arms.items():
        totals[unit_of(key[0])][2] += bool(count)
        totals[unit_of(key[0])][3] += 1
    block = [sum(column) for column in zip(*totals.values())]

    print(f"{'unit':<12} {'lines':>16} {'':>7} {'branches':>16} {'':>7}")
    for unit in UNITS + ["block"]:
        line_hit, line_total, arm_hit, arm_total = block if unit == "block" else totals[unit]
        print(f"{unit:<12} {line_hit:>7} / {line_total:<6} {percent(line_hit, line_total):6.1f}% "
              f"{arm_hit:>7} / {arm_total:<6} {percent(arm_hit, arm_total):6.1f}%")

    ranges = uncovered_ranges(lines)
    with open(directory / "merged" / "uncovered.txt", "w") as handle:
        for size, path, first, last in ranges:
            handle.write(f"{path}:{first}-{last} {size}\n")
        for key, count in sorted(arms.items()):
            if not count:
                handle.write(f"{key[0]}:{key[1]} {key[2]} arm\n")
    print("largest uncovered line ranges:")
    for size, path, first, last in ranges[:20]:
        print(f"  {path}:{first}-{last} ({size} lines)")
    print("uncovered branch arms:")
    for key in [key for key, count in sorted(arms.items()) if not count][:40]:
        print(f"  {key[0]}:{key[1]} {key[2]}")
    return totals, block


def expand(pattern):
    match = re.search(r"\{([^{}]*)\}", pattern)
    if not match:
        return [pattern]
    choices = match.group(1).split(",")
    if re.fullmatch(r"\d+\.\.\d+", match.group(1)):
        low, high = map(int, match.group(1).split(".."))
        choices = [str(number) for number in range(low, high + 1)]
    return [name for choice in choices
            for name in expand(pattern[:match.start()] + choice + pattern[match.end():])]


def plan_points():
    text = TEST_PLAN.read_text()
    section = re.search(r"\n[\d.]+ Cover Points\n-+\n(.*?)\n\d[^\n]*\n[=-]+\n", text, re.S)
    if not section:
        sys.exit("coverage: no cover point section in the test plan")
    # First cell of each table row, with its continuation lines
    points = []
    for cell in re.findall(r"^   \* - (.*\n(?:       \S.*\n)*)", section.group(1), re.M):
        for pattern in re.findall(r"``([^`]+)``", cell):
            points += expand(pattern)
    if not points:
        sys.exit("coverage: no cover point listed in the test plan")
    return points


def read_cover_hits(directory):
    results = directory.parent / "nfm_top_results.txt"
    if not results.exists():
        sys.exit(f"coverage: no top-level results in {results}")
    hits = defaultdict(int)
    runs = 0
    for text in results.read_text().splitlines():
        if text.startswith("  cover"):
            runs += 1
            for item in text.split()[1:]:
                name, _, count = item.rpartition("=")
                hits[name] += int(count)
    if not runs:
        sys.exit(f"coverage: no cover point line in {results}")
    return hits, runs


def known_misses():
    names = {}
    if KNOWN_FAILURES.exists():
        for text in KNOWN_FAILURES.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                name, _, reason = text.strip().partition(" ")
                names[name] = reason.strip()
    return names


def main(build):
    directory = Path(build).resolve() / "coverage"
    errors = []
    merged, info = merge(directory)
    lines = read_lines(info)
    arms = read_points(merged)
    excluded = apply_exclusions(lines, arms, errors)
    print(f"coverage: {excluded} exclusions from {EXCLUSIONS.relative_to(REPO)}")
    totals, block = report_units(lines, arms, directory)
    for unit in UNITS:
        if not totals[unit][1]:
            errors.append(f"no coverage data for {unit}")

    misses = []
    line_figure = percent(block[0], block[1])
    branch_figure = percent(block[2], block[3])
    if line_figure < LINE_TARGET:
        misses.append(("coverage.lines", f"block lines {line_figure:.1f}% below {LINE_TARGET}%"))
    if branch_figure < BRANCH_TARGET:
        misses.append(("coverage.branches", f"block branches {branch_figure:.1f}% below {BRANCH_TARGET}%"))

    hits, runs = read_cover_hits(directory)
    points = plan_points()
    print(f"cover points of the test plan ({runs} top-level tests):")
    for name in points:
        print(f"  {name:<32} {hits.get(name, 0)}")
        if not hits.get(name):
            misses.append((f"cover.{name}", f"cover point {name} never hit"))
    extra = sorted(set(hits) - set(points))
    if extra:
        print("recorded but not in the test plan: " + " ".join(extra))

    known = known_misses()
    for name, message in misses:
        if name in known:
            print(f"known failure: {name}: {message}: {known[name]}")
        else:
            errors.append(message)
    met = {"coverage.lines", "coverage.branches"} | {f"cover.{name}" for name in points}
    for name in sorted((set(known) & met) - {name for name, _ in misses}):
        print(f"known failure passed: {name} is met: {known[name]}")

    for message in errors:
        print(f"coverage: FAILED: {message}")
    print(f"coverage: block lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"target {LINE_TARGET:.0f}% each, {'failed' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else REPO / "build"))
