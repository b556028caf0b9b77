#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

Killed: the test fails (its own checks or the cycle watchdog). Survived: it passes.
A build error or a wall-clock time-out is reported as such and never counts as a kill.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"
WAIVED = pathlib.Path(__file__).with_name("waived.tsv")


# Smoke rows name the unit; each is a bench of the unit runner.
SMOKE = {
    "box": "box_smoke",
    "ni_tx": "ni_tx_smoke",
    "fabric": "fabric_smoke",
    "ctrl": "ctrl_smoke",
    "ni_rx": "ni_rx_smoke",
    "fault": "fault_smoke",
    "part": "part_smoke",
}


def command_for(test):
    kind, name = test.split(":")[:2]
    if kind == "unit":
        return [sys.executable, "dv/unit/run_units.py", name]
    if kind == "smoke":
        return [sys.executable, "dv/unit/run_units.py", SMOKE[name]]
    return [sys.executable, "dv/run_tests.py", "--only", name]


def run_one(row, timeout):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "build"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved keeps its mutant when its text is still there exactly once.
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    # A third field names the test of the bench that kills the row; only that test runs.
    selected = row["test"].split(":")[2:]
    environment = dict(os.environ)
    if selected:
        environment["COCOTB_TEST_FILTER"] = rf"\.{selected[0]}$"
    try:
        result = subprocess.run(command_for(row["test"]), cwd=copy, env=environment,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout (no kill)"
    (copy / "run.log").write_text(result.stdout + result.stderr)
    output = result.stdout + result.stderr
    if "BUILD FAILED" in output or "build failed" in output:
        return row["id"], "build error (no kill)"
    # With one named test the verdict is that test's own; the bench counts the tests it
    # did not run as failures.
    if selected:
        if re.search(rf"\.{re.escape(selected[0])} failed", output):
            return row["id"], "killed"
        if re.search(rf"\.{re.escape(selected[0])} passed", output):
            return row["id"], "survived"
        return row["id"], "no result (no kill)"
    # The verdict comes from the test's own failure count; a run without one is no kill.
    counts = re.findall(r"^(\d+) passed, (\d+) failed", output, re.MULTILINE)
    failures = [int(bad) for _, bad in counts[-1:]]
    if not failures:
        failures = [int(bad) for bad in re.findall(r"TESTS=\d+ PASS=\d+ FAIL=(\d+)", output)[-1:]]
    if not failures:
        return row["id"], "no result (no kill)"
    if failures[0] > 0:
        return row["id"], "killed"
    if result.returncode == 0:
        return row["id"], "survived"
    return row["id"], "no result (no kill)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", help="only rows of these units")
    parser.add_argument("--only", action="append", help="only these rows, by id")
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    waived = set()
    if WAIVED.exists():
        waived = {line.split("\t")[0] for line in WAIVED.read_text().splitlines()[1:] if line}

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(pool.map(lambda row: run_one(row, args.timeout), rows))

    killed = survived = other = 0
    for row in rows:
        verdict = results[row["id"]]
        if verdict == "survived" and row["id"] in waived:
            verdict = "survived, waived"
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}")
        killed += verdict == "killed"
        survived += verdict == "survived"
        other += verdict not in ("killed", "survived", "survived, waived")
    print(f"{killed} passed, {survived + other} failed")
    return 0 if survived + other == 0 else 1


if __name__ == "__main__":
    raise SystemExit(main())
