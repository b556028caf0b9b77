#!/usr/bin/env python3
import argparse
import ast
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

import cocotb_tools.runner as cocotb_runner

import verilator_hier

ROOT = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "unit"))
from run_units import known_issues  # noqa: E402  tests listed in dv/known_issues.txt

TEST_DIR = ROOT / "dv" / "tests" / "top"
MODEL_DIR = ROOT / "dv" / "model"
# UK_TEST_PORTS builds a smaller block for quick runs while working (tests ship at 64).
TEST_PORTS = os.environ.get("UK_TEST_PORTS")
PORT_SUFFIX = f"_n{TEST_PORTS}" if TEST_PORTS else ""
BUILD_DIR = ROOT / "build" / f"top{PORT_SUFFIX}"
COVERAGE_BUILD_DIR = ROOT / "build" / f"top_cov{PORT_SUFFIX}"
CONTROL_FILE = TEST_DIR / "uk_min_tb.vlt"
TOP = "uk_min"
SIM_SEED = 1

# The top-level build takes every core this process may run on (taskset limits them, like
# nproc) unless UK_BUILD_JOBS limits it (shared machines).
CORES = len(os.sched_getaffinity(0))
BUILD_JOBS = int(os.environ.get("UK_BUILD_JOBS", CORES))
TEST_JOBS = int(os.environ.get("UK_TEST_JOBS", CORES))

# On an 8-port build -O1 took about three times the compile time of -O0 and ran about
# seven times faster. Constructors and initial values run once, so they stay at -O0.
# The blocks are about 60 s of the C++ but take most of the simulation time. At -O2 they
# compiled in the same time and cut the CPU time of test_zero_load_latency by about 6%.
MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
BLOCK_MAKE_OPTIONS = ["OPT_FAST=-O2", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]

# Unit testbenches and the reference model's own tests, run by make test
UNIT_RUNNERS = [
    ("unit_tests", [sys.executable, "dv/unit/run_units.py"]),
    ("model_tests", [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "dv/model"]),
    ("lockstep_tests", [sys.executable, "dv/lockstep/run_tests.py"]),
]

# Verilation itself runs on one thread unless --verilate-jobs is given. The control file
# names uk_box, uk_ni_tx and uk_ni_rx as hierarchical blocks, so each of them is verilated
# and compiled once (one library per block) instead of 224 boxes and 128 interfaces being
# inlined into the top.
VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--verilate-jobs", str(BUILD_JOBS),
] + verilator_hier.ARGUMENTS + ([f"+define+UK_NUM_PORTS={TEST_PORTS}"] if TEST_PORTS else [])


class TopRunner(verilator_hier.HierarchicalVerilator):
    make_options = MAKE_OPTIONS
    block_make_options = BLOCK_MAKE_OPTIONS
    jobs = BUILD_JOBS


def read_file_list(path):
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line and not line.startswith(("+", "-")):
            # Entries are relative to the repository root, as the Makefile reads them.
            sources.append(ROOT / line)
    return sources


def design_sources():
    sources = read_file_list(ROOT / "rtl" / "uk_min.f")
    checkers = ROOT / "dv" / "sva" / "sva.f"
    if checkers.exists():
        sources += read_file_list(checkers)
    return [str(source) for source in sources]


def test_modules():
    return sorted(path.stem for path in TEST_DIR.glob("test_*.py"))


def test_names(module):
    """Names of the cocotb tests in a module, read without importing it."""
    tree = ast.parse((TEST_DIR / f"{module}.py").read_text())
    names = []
    for node in tree.body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) in ("cocotb.test", "test"):
                    names.append(node.name)
    return names


def parse_results(path, module):
    outcome = {}
    if not path.exists():
        return outcome
    for case in ElementTree.parse(path).iter("testcase"):
        name = case.get("name")
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcome[f"{module}.{name}"] = "FAIL" if failed or skipped else "PASS"
    return outcome


def main():
    parser = argparse.ArgumentParser(description="Build uk_min once and run the top-level tests.")
    parser.add_argument("--only", action="append", default=[],
                        help="a test module (test_traffic) or test (test_traffic.test_self_addressed)")
    parser.add_argument("--no-build", action="store_true", help="reuse build/top as it is")
    parser.add_argument("--coverage", action="store_true",
                        help="line, branch and cover-point coverage, built in build/top_cov")
    args = parser.parse_args()
    build_dir = COVERAGE_BUILD_DIR if args.coverage else BUILD_DIR

    selected = {}
    for module in test_modules():
        names = test_names(module)
        if args.only:
            wanted = [n for n in names if module in args.only or f"{module}.{n}" in args.only or n in args.only]
        else:
            wanted = names
        if wanted:
            selected[module] = wanted
    if not selected:
        print(f"no test matches {args.only}")
        print("0 passed, 1 failed")
        return 1

    # Unit testbenches build and run beside the top-level build, each in its own folder.
    unit_runs = []
    if not args.only:
        (ROOT / "build").mkdir(exist_ok=True)
        for name, command in UNIT_RUNNERS:
            if args.coverage and name == "unit_tests":
                command = command + ["--coverage"]
            log = open(ROOT / "build" / f"{name}.log", "w")
            unit_runs.append((name, log, subprocess.Popen(command, cwd=ROOT, stdout=log,
                                                          stderr=subprocess.STDOUT)))

    # Data of an earlier run must not stand for this one, even if this build fails.
    if args.coverage and not args.only:
        for old_data in COVERAGE_BUILD_DIR.glob("*/coverage.dat"):
            old_data.unlink()

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    runner = TopRunner()
    started = time.monotonic()
    if not args.no_build:
        try:
            runner.build(
                sources=[cocotb_runner.VerilatorControlFile(CONTROL_FILE)] + design_sources(),
                hdl_toplevel=TOP,
                build_dir=build_dir,
                build_args=VERILATOR_ARGS + (verilator_hier.COVERAGE_ARGS if args.coverage else []),
                timescale=("1ns", "1ps"),
            )
        except Exception as failure:  # noqa: BLE001
            print(f"BUILD FAILED: {failure}")
            print("0 passed, 1 failed")
            return 1
    build_seconds = time.monotonic() - started
    build_cpu = runner.cpu_seconds

    # The runner hands its own sys.path to the simulator as PYTHONPATH.
    for folder in (MODEL_DIR, TEST_DIR):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    results = {}
    timings = {}
    cpu = {}

    def run_module(module, names):
        """One simulator process per test module, all on the shared build."""
        module_started = time.monotonic()
        module_dir = build_dir / module
        module_dir.mkdir(parents=True, exist_ok=True)
        results_xml = module_dir / "results.xml"
        if results_xml.exists():
            results_xml.unlink()
        (module_dir / "coverage.dat").unlink(missing_ok=True)
        module_runner = TopRunner()
        try:
            module_runner.test(
                test_module=module,
                hdl_toplevel=TOP,
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=module_dir,
                results_xml=str(results_xml),
                testcase=names if args.only else None,
                seed=SIM_SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}",
                          f"+verilator+coverage+file+{module_dir / 'coverage.dat'}"],
                log_file=module_dir / "sim.log",
            )
        except Exception as failure:  # noqa: BLE001
            print(f"{module}: simulator run failed: {failure}")
            log = module_dir / "sim.log"
            if log.is_file():
                print("\n".join(log.read_text(errors="replace").splitlines()[-40:]))
        outcome = parse_results(results_xml, module)
        timings[module] = time.monotonic() - module_started
        cpu[module] = module_runner.cpu_seconds
        # A test with no result crashed or never ran, so it counts as failed.
        return {f"{module}.{name}": outcome.get(f"{module}.{name}", "FAIL (no result)") for name in names}

    # Modules run side by side, longest first by file size, one per core.
    order = sorted(selected, key=lambda module: -(TEST_DIR / f"{module}.py").stat().st_size)
    with concurrent.futures.ThreadPoolExecutor(max_workers=TEST_JOBS) as pool:
        futures = {module: pool.submit(run_module, module, selected[module]) for module in order}
        for module in selected:
            results.update(futures[module].result())

    issues = known_issues()
    passed = blocking = known_failed = 0
    print(f"\nbuild {build_seconds:.0f} s, {build_cpu:.0f} s CPU")
    for module, seconds in timings.items():
        print(f"{module}: {seconds:.0f} s, {cpu[module]:.0f} s CPU")
    for name, verdict in results.items():
        note = f"  (known issue: {issues[name]})" if name in issues else ""
        print(f"{verdict:16} {name}{note}")
        if verdict == "PASS":
            passed += 1
        elif name in issues and not args.only:
            known_failed += 1
        else:
            # With --only the caller wants the verdict of exactly these tests, known issues included.
            blocking += 1
    stale = sorted(name for name in issues if results.get(name) == "PASS")
    for name in stale:
        print(f"known issue now passes, remove it from the list: {name}")
    for name, log, process in unit_runs:
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        log.close()
        print(f"{name}: {usage.ru_utime + usage.ru_stime:.0f} s CPU")
        text = (ROOT / "build" / f"{name}.log").read_text()
        counts = re.findall(r"^(\d+) passed, (\d+) failed", text, re.MULTILINE)
        if not counts:
            # pytest closes with "N failed, N passed in ..." or "N passed in ..."
            summary = re.findall(r"^=*\s*((?:\d+ \w+, )*\d+ \w+) in [\d.]+s", text, re.MULTILINE)
            if summary:
                found = dict((word, int(number)) for number, word in
                             re.findall(r"(\d+) (passed|failed|error)", summary[-1]))
                counts = [(found.get("passed", 0), found.get("failed", 0) + found.get("error", 0))]
        if not counts:
            # cocotb's own makefile flow prints only its summary box
            counts = [(ok, bad) for _, ok, bad in
                      re.findall(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+)", text)]
        known = re.findall(r"^(\d+) known issues failed", text, re.MULTILINE)
        print(text if process.returncode else "\n".join(text.splitlines()[-40:]))
        if not counts:
            print(f"{name}: no summary line, counted as one failure")
            blocking += 1
            continue
        passed += int(counts[-1][0])
        blocking += int(counts[-1][1])
        known_failed += int(known[-1]) if known else 0
        if process.returncode and int(counts[-1][1]) == 0:
            print(f"{name}: exit status {process.returncode} with no failure counted, one failure")
            blocking += 1
    print(f"{known_failed} known issues failed (listed in dv/known_issues.txt, not counted below)")
    print(f"{passed} passed, {blocking} failed")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
