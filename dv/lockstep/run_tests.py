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

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TEST_DIR = HERE / "tests"
MODEL_DIR = HERE / "model"
FILE_LIST = ROOT / "rtl" / "lockstep" / "uk_lockstep.f"
CHECKER_LIST = HERE / "sva" / "sva.f"
KNOWN_ISSUES = TEST_DIR / "known_issues.txt"
BUILD_DIR = ROOT / "build" / "lockstep"
TOP = "uk_lockstep"
SIM_SEED = 1

CORES = len(os.sched_getaffinity(0))
BUILD_JOBS = int(os.environ.get("UK_BUILD_JOBS", CORES))
TEST_JOBS = int(os.environ.get("UK_TEST_JOBS", CORES))

VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
]


def read_file_list(path):
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line and not line.startswith(("+", "-")):
            sources.append(ROOT / line)
    return sources


def design_sources():
    sources = read_file_list(FILE_LIST)
    if CHECKER_LIST.exists():
        sources += read_file_list(CHECKER_LIST)
    missing = [str(source.relative_to(ROOT)) for source in sources if not source.exists()]
    if missing:
        raise FileNotFoundError(f"missing sources: {', '.join(missing)}")
    return [str(source) for source in sources]


def test_modules():
    return sorted(path.stem for path in TEST_DIR.glob("test_*.py"))


def test_names(module):
    """Names of the cocotb tests in a module, read without importing it."""
    names = []
    for node in ast.parse((TEST_DIR / f"{module}.py").read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) in ("cocotb.test", "test"):
                    names.append(node.name)
    return names


def known_issues():
    issues = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name.strip()] = reason.strip()
    return issues


def parse_results(path, module):
    outcome = {}
    if not path.exists():
        return outcome
    for case in ElementTree.parse(path).iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcome[f"{module}.{case.get('name')}"] = "FAIL" if failed or skipped else "PASS"
    return outcome


def run_model_tests():
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", str(MODEL_DIR)]
    completed = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    text = completed.stdout + completed.stderr
    print("\n".join(text.splitlines()[-5:]))
    found = dict((word, int(number)) for number, word in re.findall(r"(\d+) (passed|failed|error)", text))
    if not found:
        print("model tests: no pytest summary, counted as one failure")
        return 0, 1
    failed = found.get("failed", 0) + found.get("error", 0)
    if completed.returncode and not failed:
        failed = 1
    return found.get("passed", 0), failed


def main():
    parser = argparse.ArgumentParser(description="Build uk_lockstep and run its top-level tests.")
    parser.add_argument("--only", action="append", default=[],
                        help="a test module (test_ls_voting) or test (test_ls_voting.test_ls_three_equal)")
    parser.add_argument("--no-build", action="store_true", help="reuse build/lockstep as it is")
    parser.add_argument("--no-model", action="store_true", help="leave out the model's pytest checks")
    args = parser.parse_args()

    selected = {}
    for module in test_modules():
        names = test_names(module)
        if args.only:
            names = [n for n in names if module in args.only or f"{module}.{n}" in args.only or n in args.only]
        if names:
            selected[module] = names
    if not selected:
        print(f"no test matches {args.only}")
        print("0 passed, 1 failed")
        return 1
    every_test = [f"{module}.{name}" for module, names in selected.items() for name in names]

    passed = failed = known_failed = 0
    if not args.only and not args.no_model:
        model_passed, model_failed = run_model_tests()
        passed += model_passed
        failed += model_failed

    # A test that cannot run, because the build failed, counts as failed.
    started = time.monotonic()
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    build_error = None
    if not args.no_build:
        try:
            cocotb_runner.Verilator().build(
                sources=design_sources(),
                hdl_toplevel=TOP,
                build_dir=BUILD_DIR,
                build_args=VERILATOR_ARGS,
                timescale=("1ns", "1ps"),
                log_file=BUILD_DIR / "build.log",
            )
        except Exception as failure:  # noqa: BLE001
            build_error = failure
    elif not (BUILD_DIR / TOP).exists():
        build_error = "no build in build/lockstep"
    if build_error is not None:
        print(f"BUILD FAILED: {build_error}")
        log = BUILD_DIR / "build.log"
        if log.is_file():
            print("\n".join(log.read_text(errors="replace").splitlines()[-30:]))
        for name in every_test:
            print(f"{'FAIL (no build)':16} {name}")
        print(f"{passed} passed, {failed + len(every_test)} failed")
        return 1
    print(f"build {time.monotonic() - started:.0f} s")

    for folder in (MODEL_DIR, TEST_DIR):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))

    def run_module(module, names):
        module_dir = BUILD_DIR / module
        module_dir.mkdir(parents=True, exist_ok=True)
        results_xml = module_dir / "results.xml"
        results_xml.unlink(missing_ok=True)
        module_started = time.monotonic()
        try:
            cocotb_runner.Verilator().test(
                test_module=module,
                hdl_toplevel=TOP,
                hdl_toplevel_lang="verilog",
                build_dir=BUILD_DIR,
                test_dir=module_dir,
                results_xml=str(results_xml),
                testcase=names if args.only else None,
                seed=SIM_SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"],
                log_file=module_dir / "sim.log",
            )
        except Exception as failure:  # noqa: BLE001
            print(f"{module}: simulator run failed: {failure}")
            log = module_dir / "sim.log"
            if log.is_file():
                print("\n".join(log.read_text(errors="replace").splitlines()[-40:]))
        outcome = parse_results(results_xml, module)
        print(f"{module}: {time.monotonic() - module_started:.0f} s")
        # A test with no result crashed or never ran.
        return {f"{module}.{name}": outcome.get(f"{module}.{name}", "FAIL (no result)") for name in names}

    results = {}
    order = sorted(selected, key=lambda module: -(TEST_DIR / f"{module}.py").stat().st_size)
    with concurrent.futures.ThreadPoolExecutor(max_workers=TEST_JOBS) as pool:
        futures = {module: pool.submit(run_module, module, selected[module]) for module in order}
        for module in selected:
            results.update(futures[module].result())

    issues = known_issues()
    for name, verdict in results.items():
        note = f"  (known issue: {issues[name]})" if name in issues else ""
        print(f"{verdict:16} {name}{note}")
        if verdict == "PASS":
            passed += 1
        elif name in issues and not args.only:
            known_failed += 1
        else:
            failed += 1
    for name in sorted(name for name in issues if results.get(name) == "PASS"):
        print(f"known issue now passes, remove it from the list: {name}")
    print(f"{known_failed} known issues failed (listed in dv/lockstep/tests/known_issues.txt, not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
