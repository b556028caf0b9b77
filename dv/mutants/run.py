#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

Killed: the test fails (its own checks or the cycle watchdog). Survived: it passes.
A build error or a time-out is reported as such and never counts as a kill.
"""
import argparse
import csv
import os
import re
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "unit"))
from run_units import known_issues  # noqa: E402  tests that fail on the unchanged RTL

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"
WAIVED = pathlib.Path(__file__).with_name("waived.tsv")
CPU_SECONDS = {}  # row id: CPU seconds of its build and test


# A cocotb test's verdict line, as the simulator prints it
TEST_FAILED = re.compile(r"cocotb\.regression\s+(\S+) failed\s*$")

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


def bench_of(row):
    """Rows with the same command build the same testbench."""
    return " ".join(command_for(row["test"])[1:])


def run_rows(rows, jobs, timeout):
    """Runs the rows on jobs workers. Returns {id: (verdict, seconds)}.

    Rows of one bench differ in one module, so they share the bench's other objects
    through ccache. The first row of each bench therefore builds before any other row of
    that bench starts; two cold builds of one bench side by side would both miss.
    """
    pending = list(rows)
    first = {}
    for row in pending:
        first.setdefault(bench_of(row), row["id"])
    built = set()
    results = {}
    lock = threading.Condition()

    # The first rows go before the others, so that every cold build starts early and no
    # row waits at the end for the build of its bench.
    def take():
        for ready in (lambda row: first[bench_of(row)] == row["id"],
                      lambda row: bench_of(row) in built):
            for row in pending:
                if ready(row):
                    pending.remove(row)
                    return row
        return None

    def worker():
        while True:
            with lock:
                row = take()
                while row is None and pending:
                    lock.wait()
                    row = take()
            if row is None:
                return
            started = time.monotonic()
            try:
                verdict = run_one(row, timeout)[1]
            except Exception as error:  # noqa: BLE001
                verdict = f"runner error (no kill): {error}"
            with lock:
                results[row["id"]] = (verdict, time.monotonic() - started)
                built.add(bench_of(row))
                lock.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    return results


class Finished:
    def __init__(self, output, returncode, stopped, cpu_seconds):
        self.output = output
        self.returncode = returncode
        self.stopped = stopped
        self.cpu_seconds = cpu_seconds


def group_cpu(group):
    """CPU seconds of the live processes of a process group, with their reaped children."""
    seconds = 0.0
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            seconds += sum(int(value) for value in fields[11:15]) / os.sysconf("SC_CLK_TCK")
    return seconds


def watch(command, folder, environment, timeout, stop, ignore):
    """Runs one row's command. Returns None on a time-out (CPU seconds).

    With stop, the first failed test not in ignore ends the run at once, and
    Finished.stopped names it.
    """
    process = subprocess.Popen(command, cwd=folder, env=environment, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    lines = []
    stopped = []
    killed_cpu = []

    def read():
        for line in process.stdout:
            lines.append(line)
            failed = TEST_FAILED.search(line)
            if stop and failed and not stopped and failed.group(1) not in ignore:
                stopped.append(failed.group(1))
                # The simulator is a grandchild, so the whole group goes. Its CPU time is
                # read first, because a killed grandchild is never reaped by this process.
                killed_cpu.append(group_cpu(process.pid))
                os.killpg(process.pid, signal.SIGKILL)

    reader = threading.Thread(target=read)
    reader.start()
    # The limit is on CPU time, because the rows run at a low priority beside the
    # top-level tests and may wait for a core far longer than they run. A row that hangs
    # without using the CPU is stopped at six times the limit in wall time.
    started = time.monotonic()
    checked = started
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        now = time.monotonic()
        if now - checked >= 5:
            checked = now
            if group_cpu(process.pid) > timeout or now - started > 6 * timeout:
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                reader.join()
                return None
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    cpu_seconds = killed_cpu[0] if killed_cpu else usage.ru_utime + usage.ru_stime
    return Finished("".join(lines), process.returncode, stopped[0] if stopped else None, cpu_seconds)


def run_one(row, timeout):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "sw"):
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
    # A whole bench kills the row with its first failure, so it stops there. The tests
    # before it ran as in a full run, and the ones after it cannot change the verdict.
    environment["PYTHONUNBUFFERED"] = "1"
    result = watch(command_for(row["test"]), copy, environment, timeout,
                   stop=not selected, ignore=known_issues())
    if result is None:
        return row["id"], "timeout (no kill)"
    CPU_SECONDS[row["id"]] = result.cpu_seconds
    if result.stopped:
        (copy / "run.log").write_text(result.output + f"stopped: {result.stopped} failed\n")
        return row["id"], "killed"
    (copy / "run.log").write_text(result.output)
    output = result.output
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
    # Each row's build runs two compiler threads, so half the cores this process may use
    # (taskset limits them), and two on a two-core machine so that neither idles at the end.
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="CPU seconds of one row")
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

    results = run_rows(rows, args.jobs, args.timeout)

    killed = survived = other = 0
    for row in rows:
        verdict, seconds = results[row["id"]]
        if verdict == "survived" and row["id"] in waived:
            verdict = "survived, waived"
        cpu = CPU_SECONDS.get(row["id"], 0.0)
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{seconds:.0f} s\t{cpu:.0f} s CPU")
        killed += verdict == "killed"
        survived += verdict == "survived"
        other += verdict not in ("killed", "survived", "survived, waived")
    print(f"{killed} passed, {survived + other} failed")
    return 0 if survived + other == 0 else 1


if __name__ == "__main__":
    raise SystemExit(main())
