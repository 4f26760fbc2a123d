#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from jobserver import JOBS  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WORK = ROOT / "build" / "mutants"
# the copies use this tree's generated cases, which do not depend on the RTL
CASE_CACHE = ROOT / "build" / "case_cache"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
TIMEOUT_S = 1800
PROOF_PREFIX = "formal-"
# failures that say nothing about the design: the cycle watchdog, a simulator
# that stopped without a summary, wall-clock limits and a case script that
# failed before the design ran
NO_VERDICT = ("watchdog:", "no summary line", "ran longer than", "wall-clock", "case script")


def read_rows():
    lines = TABLE.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def enabled_units():
    units = set()
    for line in ENABLED.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


def run_row(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the drawn line may have moved; it is gone only when its text is not
        # found exactly once in the file
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "gone", "line no longer holds the drawn text"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    build = subprocess.run(["make", "-s", "lint-verilator", "LINT_WARNINGS=-Wno-fatal"], cwd=copy,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "error", "did not build"

    entries = row["test"].split("+")
    tests = [entry for entry in entries if not entry.startswith(PROOF_PREFIX)]
    proofs = [entry for entry in entries if entry.startswith(PROOF_PREFIX)]
    tail = ""

    # the tests run one at a time and the first that fails on a check kills the row
    environment = dict(os.environ, DGN_CASE_CACHE=str(CASE_CACHE))
    deadline = time.monotonic() + TIMEOUT_S
    unsettled = []
    for test in tests:
        try:
            result = subprocess.run(
                [sys.executable, "dv/tests/run_suite.py", "--jobs", "1", "--only", test],
                cwd=copy, env=environment, capture_output=True, text=True,
                timeout=max(deadline - time.monotonic(), 1))
        except subprocess.TimeoutExpired:
            return row, "error", f"wall-clock time-out after {TIMEOUT_S} s"
        log = (result.stdout + result.stderr).strip().splitlines()
        tail = log[-1] if log else ""
        if result.returncode == 2:
            return row, "error", tail
        if result.returncode == 3:
            return row, "error", "a test ran into its wall-clock time-out: " + tail
        if result.returncode != 0:
            failures = [line for line in log if line.startswith("FAIL")]
            checked = [line for line in failures
                       if not any(mark in line for mark in NO_VERDICT)]
            if checked:
                shutil.rmtree(copy)
                return row, "killed", checked[0]
            unsettled.append(tail)
    if unsettled:
        return row, "error", "no test failed on a check: " + unsettled[0]

    # an equivalence proof runs on the mutated copy and passes only if the
    # mutant cannot be told from the design
    if proofs:
        for proof in proofs:
            result = subprocess.run(["make", "-s", "-f", "dv/formal/formal.mk", proof],
                                    cwd=copy, capture_output=True, text=True)
            log = (result.stdout + result.stderr).strip().splitlines()
            tail = log[-1] if log else ""
            if result.returncode != 0:
                return row, "survived", tail
        shutil.rmtree(copy)
        return row, "proved", tail
    return row, "survived", tail


def timed_row(row):
    with JOBS.slot():
        start = time.monotonic()
        row, verdict, detail = run_row(row)
        return row, verdict, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("units", nargs="*",
                        help="units to run, by default those of enabled.txt")
    args = parser.parse_args()

    # without the simulator every test fails, which would read as every mutant killed
    if not os.environ.get("DGN_SIM"):
        print("mutants: DGN_SIM is not set; run them through make mutants")
        sys.exit(2)

    rows = read_rows()
    units = set(args.units) if args.units else enabled_units()
    unknown = units - {row["unit"] for row in rows}
    if unknown:
        print(f"mutants: no rows of {' '.join(sorted(unknown))}")
        sys.exit(2)
    rows = [r for r in rows if r["unit"] in units]
    WORK.mkdir(parents=True, exist_ok=True)
    outcome = {"killed": 0, "proved": 0, "survived": 0, "waived": 0, "gone": 0, "error": 0}
    # rows expected to survive run every test, so they start first
    rows.sort(key=lambda row: row["waiver"] == "-")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail, seconds in pool.map(timed_row, rows):
            if verdict == "survived" and row["waiver"] != "-":
                verdict = "waived"
            outcome[verdict] += 1
            print(f"{row['id']:>3} {row['unit']:<12} {verdict:<8} {seconds:6.0f} s "
                  f"{row['file']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}'  [{row['test']}] {detail}", flush=True)

    print(f"units: {' '.join(sorted(units)) or 'none'}")
    print(f"mutants: {outcome['killed']} killed, {outcome['proved']} proved equivalent, "
          f"{outcome['survived']} survived, "
          f"{outcome['waived']} waived, {outcome['gone']} gone, {outcome['error']} not built")
    bad = outcome["survived"] + outcome["gone"] + outcome["error"]
    if not rows:
        print("no mutant rows are enabled")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
