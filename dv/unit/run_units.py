#!/usr/bin/env python3

import ast
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[2]
UNIT_DIR = Path(__file__).resolve().parent
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
BUILD_THREADS = 2


def known_issues():
    """Tests that fail against the current RTL, by module.test, with their reasons."""
    issues = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name.strip()] = reason.strip()
    return issues


def test_names(path):
    """Names of the cocotb tests in a module, read without importing it."""
    names = []
    for node in ast.parse(path.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) == "cocotb.test":
                    names.append(node.name)
    return names


def rtl_files(*patterns):
    """Package files first, then every other file matching the patterns, in name order."""
    files = []
    for pattern in patterns:
        files += sorted((ROOT / "rtl").glob(pattern))
    unique = list(dict.fromkeys(files))
    return [f for f in unique if f.stem.endswith("_pkg")] + [
        f for f in unique if not f.stem.endswith("_pkg")]


UNITS = {
    "box": {
        "sources": lambda: [ROOT / "rtl/uk_pkg.sv", ROOT / "rtl/uk_fifo.sv",
                            ROOT / "rtl/uk_rr_arb.sv"] + rtl_files("uk_box.sv", "uk_box_*.sv")
        + [ROOT / "dv/sva/uk_box_chk.sv", UNIT_DIR / "box/uk_box_tb.sv"],
        "toplevel": "uk_box_tb",
        "module": "test_box",
        "parameters": {},
    },
    "ni_tx": {
        "sources": lambda: [ROOT / "rtl/uk_pkg.sv", ROOT / "rtl/uk_ram_2p.sv",
                            ROOT / "rtl/uk_fifo.sv", ROOT / "rtl/uk_rr_arb.sv"]
        + rtl_files("uk_ni_tx.sv", "uk_ni_tx_*.sv") + [ROOT / "dv/sva/uk_ni_tx_chk.sv"],
        "toplevel": "uk_ni_tx",
        "module": "test_ni_tx",
        "parameters": {},
    },
}


def run_unit(name, testcase=None):
    """Builds one unit and runs its tests. Returns {module.test: verdict}."""
    unit = UNITS[name]
    module = unit["module"]
    names = [f"{module}.{test}" for test in test_names(UNIT_DIR / name / f"{module}.py")]
    if testcase:
        names = [n for n in names if n.split(".")[1] in testcase]
    build_dir = ROOT / "build" / f"unit_{name}"
    sources = unit["sources"]()
    missing = [str(path.relative_to(ROOT)) for path in sources if not path.is_file()]
    if missing:
        print(f"unit {name}: cannot build, missing {', '.join(missing)}")
        return {n: "FAIL (no build)" for n in names}
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_THREADS
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=unit["toplevel"],
            build_dir=build_dir,
            parameters=unit["parameters"],
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                        "-Wno-fatal", "-j", str(BUILD_THREADS)],
            always=True,
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"unit {name}: build failed: {error}")
        return {n: "FAIL (no build)" for n in names}
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    # The runner hands sys.path to the simulator as PYTHONPATH.
    for folder in (str(UNIT_DIR), str(UNIT_DIR / name)):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=unit["toplevel"],
            build_dir=build_dir,
            test_dir=build_dir,
            results_xml=str(results),
            testcase=testcase,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"unit {name}: simulation did not finish: {error}")
    outcome = {}
    if results.exists():
        for case in ElementTree.parse(results).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            outcome[f"{case.get('classname')}.{case.get('name')}"] = "FAIL" if failed else "PASS"
    # A test with no result crashed or never ran, so it counts as failed.
    return {n: outcome.get(n, "FAIL (no result)") for n in names}


def run_units(units=None):
    """Runs every unit testbench. Returns (passed, failed); listed known issues are left out."""
    issues = known_issues()
    passed = failed = known = 0
    for name in units or UNITS:
        for test, verdict in run_unit(name).items():
            note = f"  (known issue: {issues[test]})" if test in issues else ""
            print(f"{verdict:16} {test}{note}")
            if verdict == "PASS":
                passed += 1
                if test in issues:
                    print(f"known issue now passes, remove it from the list: {test}")
            elif test in issues:
                known += 1
            else:
                failed += 1
    print(f"{known} known issues failed (listed in dv/known_issues.txt, not counted below)")
    return passed, failed


if __name__ == "__main__":
    chosen = sys.argv[1:] or None
    total_passed, total_failed = run_units(chosen)
    print(f"{total_passed} passed, {total_failed} failed")
    sys.exit(1 if total_failed else 0)
