#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Mutants are deliberate test bugs. Each row of dv/mutants/mutants.tsv is
applied to a copy of rtl/ and run against the test named in the row; the
product RTL is never changed.

  mutants.py draw UNIT COUNT TEST   add COUNT rows for UNIT (half control)
  mutants.py run [ID ...]           run rows, fail on an unwaived survivor
"""

import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.txt"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
TIMEOUT_SECONDS = 1200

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


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of rtl/, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def candidates(unit):
    found = {"control": [], "data": []}
    for path in sorted((REPO / "rtl").glob(f"{unit}*.sv")):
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


def draw(unit, count, test):
    rows = read_table()
    used = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    found = candidates(unit)
    quota = {"control": (count + 1) // 2, "data": count // 2}
    for line_class in ("control", "data"):
        for place in shuffled(found[line_class], f"nfm-{unit}-{line_class}"):
            if quota[line_class] == 0:
                break
            file_name, number = place.rsplit(":", 1)
            if (file_name, number) in used:
                continue
            text = (REPO / file_name).read_text().splitlines()[int(number) - 1]
            choices = [op for op in OPERATORS if re.search(op[2], text)]
            preferred = [op for op in choices if op[1] == line_class] or choices
            name = shuffled([op[0] for op in preferred], place)[0]
            operator = next(op for op in OPERATORS if op[0] == name)
            new_text = re.sub(operator[2], operator[3], text, count=1)
            rows.append({"id": str(next_id), "unit": unit, "file": file_name, "line": number,
                         "class": line_class, "operator": name, "old": text.strip(),
                         "new": new_text.strip(), "test": test})
            used.add((file_name, number))
            next_id += 1
            quota[line_class] -= 1
    write_table(rows)


def run_one(row):
    work = Path(os.environ.get("NFM_BUILD_DIR", REPO / "build")) / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line-gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    test_file, _, testcase = row["test"].partition("::")
    # One core for each mutant, which has its own copy of rtl/ and its own build
    env = dict(os.environ, NFM_RTL_DIR=str(work / "rtl"), NFM_BUILD_DIR=str(work / "build"),
               NFM_JOBS="1", NFM_MAKE_JOBS="1", NFM_COVERAGE="0")
    if testcase:
        env["NFM_TESTCASE"] = testcase
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", test_file],
                                cwd=REPO, env=env, capture_output=True, text=True, timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    (work / "pytest.log").write_text(result.stdout + result.stderr)
    if "AssertionError: NFM BUILD FAILED" in result.stdout + result.stderr:
        return row["id"], "build-error"
    return row["id"], "killed" if result.returncode != 0 else "survived"


def run(ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                number, _, reason = line.partition(" ")
                waived[number] = reason
    if not rows:
        print("no mutant rows")
        return 1
    jobs = int(os.environ.get("NFM_MUTANT_JOBS", os.cpu_count() or 2))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = dict(pool.map(run_one, rows))
    failed = 0
    for row in rows:
        status = results[row["id"]]
        note = ""
        if status != "killed":
            if status == "survived" and row["id"] in waived:
                note = f"waived: {waived[row['id']]}"
            else:
                failed += 1
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['operator']:<16} {status:<12} {note}")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(set(sys.argv[2:])))
    else:
        print(__doc__)
        sys.exit(2)
