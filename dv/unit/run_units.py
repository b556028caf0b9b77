#!/usr/bin/env python3
"""Builds each unit testbench in Verilator and runs its cocotb tests.

With no bench named, every bench runs in its own process, several side by side, and the
closing line sums them. A test with no result (a crash, an assertion that stopped the
simulator, a skip) counts as failed.
"""

import argparse
import ast
import concurrent.futures
import os
import re
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[2]
UNIT_DIR = Path(__file__).resolve().parent
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
BUILD_THREADS = 2

sys.path.insert(0, str(ROOT / "dv"))

import verilator_hier  # noqa: E402

CHECKS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
SEEDED = ["+verilator+rand+reset+2", "+verilator+seed+7"]
PORTS = {"UK_NUM_PORTS": 64}

# Every bench clears its coverage counts at the first reset (a no-op without coverage).
COVERAGE_START = "dv/sva/uk_cov_start.sv"

# RTL, checker and cover files of each unit, package files first
BOX = ["rtl/uk_pkg.sv", "rtl/uk_fifo.sv", "rtl/uk_rr_arb.sv", "rtl/uk_box_in.sv",
       "rtl/uk_box_out.sv", "rtl/uk_box.sv", "dv/sva/uk_box_chk.sv", "dv/sva/uk_box_watch.sv",
       "dv/formal/uk_box_contract.sv", "dv/sva/uk_box_inv_chk.sv", "dv/formal/uk_box_watch_contract.sv",
       "dv/sva/uk_box_watch_chk.sv", "dv/sva/uk_box_cov.sv"]
NI_TX = ["rtl/uk_pkg.sv", "rtl/uk_ni_tx_pkg.sv", "rtl/uk_fifo.sv", "rtl/uk_ram_2p.sv",
         "rtl/uk_rr_arb.sv", "rtl/uk_ni_tx_ingress.sv", "rtl/uk_ni_tx_path.sv",
         "rtl/uk_ni_tx_purge.sv", "rtl/uk_ni_tx_slots.sv", "rtl/uk_ni_tx_buffer.sv",
         "rtl/uk_ni_tx_send.sv", "rtl/uk_ni_tx_link.sv", "rtl/uk_ni_tx_mcast.sv", "rtl/uk_ni_tx.sv",
         "dv/sva/uk_ni_tx_chk.sv", "dv/sva/uk_ni_tx_cov.sv"]
FAULT_MGR = ["rtl/uk_fault_mgr_count.sv", "rtl/uk_fault_mgr_pick.sv",
             "rtl/uk_fault_mgr_table.sv", "rtl/uk_fault_mgr_criterion.sv",
             "rtl/uk_fault_mgr_update.sv", "rtl/uk_fault_mgr.sv", "dv/sva/uk_fault_mgr_chk.sv",
             "dv/sva/uk_fault_mgr_cov.sv"]
PART_CTL = ["rtl/uk_part_ctl_token.sv", "rtl/uk_part_ctl.sv", "dv/sva/uk_part_ctl_chk.sv"]


def bench(folder, sources, toplevel, runs, build_args=(), defines=None, environment=None,
          hierarchical=False, control=None):
    """One build; each run is (name, test module, extra environment, plusargs)."""
    return {"folder": folder, "sources": sources, "toplevel": toplevel, "runs": runs,
            "build_args": list(build_args), "defines": defines or {},
            "environment": environment or {}, "hierarchical": hierarchical, "control": control}


# The box smoke bench runs the directed tests at stage 2, the stage-m path bit and source
# check at stage 6, and random traffic at stages 0 and 5. The stage and box number are
# ports, so one build serves all four.
BENCHES = {
    "box": bench("box", BOX + ["dv/unit/box/uk_box_tb.sv"], "uk_box_tb",
                 [("box", "test_box", {}, SEEDED)], CHECKS + ["-Wno-fatal"]),
    "ni_tx": bench("ni_tx", NI_TX, "uk_ni_tx", [("ni_tx", "test_ni_tx", {}, SEEDED)],
                   CHECKS + ["-Wno-fatal"]),
    "box_smoke": bench(
        "box_smoke", BOX, "uk_box",
        [("stage2", "test_box_smoke", {"BOX_STAGE": "2", "BOX_INDEX": "5"}, []),
         ("stage_m", "test_box_stage_m", {"BOX_STAGE": "6", "BOX_INDEX": "21"}, []),
         ("stage0", "test_box_generic", {"BOX_STAGE": "0", "BOX_INDEX": "2"}, []),
         ("stage5", "test_box_generic", {"BOX_STAGE": "5", "BOX_INDEX": "6"}, [])],
        ["--assert", "--public-flat-rw", "-Wno-fatal"], environment={"BOX_PORTS": "64"}),
    "ni_tx_smoke": bench(
        "ni_tx_smoke", NI_TX, "uk_ni_tx",
        [("ni_tx_smoke", "test_ni_tx_smoke", {}, ["+verilator+rand+reset+2", "+verilator+seed+11"])],
        CHECKS + ["--public-flat-rw", "-Wno-fatal"], PORTS, {"NI_TX_PORTS": "64"}),
    "fabric_smoke": bench(
        "fabric_smoke",
        BOX + ["rtl/uk_fabric_switch.sv", "rtl/uk_fabric_status.sv", "rtl/uk_fabric_report.sv",
               "rtl/uk_fabric.sv", "dv/sva/uk_fabric_chk.sv", "dv/sva/uk_fabric_cov.sv"],
        "uk_fabric", [("fabric_smoke", "test_fabric_smoke", {}, SEEDED)],
        CHECKS + ["-Wno-fatal"] + verilator_hier.ARGUMENTS, PORTS, {"UK_FABRIC_PORTS": "64"},
        hierarchical=True, control="dv/unit/fabric_smoke/uk_fabric_smoke.vlt"),
    "ctrl_smoke": bench(
        "ctrl_smoke",
        ["rtl/uk_pkg.sv", "rtl/uk_csr_pkg.sv", "rtl/uk_csr_event_record.sv",
         "rtl/uk_csr_port_status.sv", "rtl/uk_csr_decode.sv", "rtl/uk_csr.sv"]
        + FAULT_MGR + PART_CTL
        + ["dv/sva/uk_csr_chk.sv", "dv/unit/ctrl_smoke/uk_ctrl_smoke_top.sv"],
        "uk_ctrl_smoke_top", [("ctrl_smoke", "test_ctrl_smoke", {}, SEEDED)],
        CHECKS + ["-Wno-UNUSEDPARAM"], PORTS, {"UK_NUM_PORTS": "64"}),
    "part_smoke": bench(
        "part_smoke", ["rtl/uk_pkg.sv"] + PART_CTL, "uk_part_ctl",
        [("part_smoke", "test_part_smoke", {}, SEEDED)], CHECKS + ["-Wno-fatal"], PORTS),
    "fault_smoke": bench(
        "fault_smoke", ["rtl/uk_pkg.sv"] + FAULT_MGR, "uk_fault_mgr",
        [("fault_smoke", "test_fault_smoke", {}, SEEDED)], CHECKS + ["-Wno-fatal"], PORTS,
        {"UK_MODEL_PATH": str(ROOT / "dv" / "model")}),
    "ni_rx_smoke": bench(
        "ni_rx_smoke",
        ["rtl/uk_pkg.sv", "rtl/uk_fifo.sv", "rtl/uk_ni_rx.sv", "dv/sva/uk_ni_rx_chk.sv"],
        "uk_ni_rx", [("ni_rx_smoke", "test_ni_rx_smoke", {}, SEEDED)],
        CHECKS + ["-Wno-fatal", "-Wno-lint", "-Wno-style"], PORTS,
        {"NI_RX_PORTS": "64", "NI_RX_INDEX": "37"}),
}

# The runner hands its own sys.path to the simulator as PYTHONPATH. Helper module names
# differ between benches, so one path serves them all.
for folder in [UNIT_DIR] + [UNIT_DIR / spec["folder"] for spec in BENCHES.values()]:
    if str(folder) not in sys.path:
        sys.path.insert(1, str(folder))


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
                if ast.unparse(target) in ("cocotb.test", "test"):
                    names.append(node.name)
    return names


def build(name, coverage):
    spec = BENCHES[name]
    build_dir = ROOT / "build" / ("unit_cov" if coverage else "unit") / name
    sources = [ROOT / source for source in spec["sources"] + [COVERAGE_START]]
    missing = [str(path.relative_to(ROOT)) for path in sources if not path.is_file()]
    if missing:
        raise RuntimeError(f"missing {', '.join(missing)}")
    arguments = list(spec["build_args"])
    if coverage:
        arguments += verilator_hier.COVERAGE_ARGS
    if spec["control"]:
        sources = [cocotb_runner.VerilatorControlFile(ROOT / spec["control"])] + sources
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_THREADS
    if spec["hierarchical"]:
        runner = verilator_hier.HierarchicalVerilator()
        runner.make_options = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
        runner.jobs = BUILD_THREADS
    else:
        runner = verilator_hier.CountedVerilator()
        arguments += ["-j", str(BUILD_THREADS)]
    runner.build(sources=sources, hdl_toplevel=spec["toplevel"], build_dir=build_dir,
                 defines=spec["defines"], build_args=arguments, always=True)
    return runner, build_dir


def run_bench(name, coverage=False, testcase=None):
    """Builds one bench and runs its tests. Returns [(label, module.test, verdict)]."""
    spec = BENCHES[name]
    expected = []
    for run, module, _, _ in spec["runs"]:
        label = name if len(spec["runs"]) == 1 else f"{name}/{run}"
        for test in test_names(UNIT_DIR / spec["folder"] / f"{module}.py"):
            if not testcase or test in testcase:
                expected.append((run, label, f"{module}.{test}"))
    # Data of an earlier run must not stand for this one, even if this build fails.
    for old_data in (ROOT / "build" / "unit_cov" / name).glob("*/coverage.dat"):
        old_data.unlink()
    try:
        runner, build_dir = build(name, coverage)
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"{name}: build failed: {error}")
        return [(label, test, "FAIL (no build)") for _, label, test in expected]
    print(f"{name}: build {runner.cpu_seconds:.0f} s CPU")

    verdicts = []
    for run, module, environment, plusargs in spec["runs"]:
        before = runner.cpu_seconds
        test_dir = build_dir / run
        test_dir.mkdir(parents=True, exist_ok=True)
        results = test_dir / "results.xml"
        results.unlink(missing_ok=True)
        (test_dir / "coverage.dat").unlink(missing_ok=True)
        if coverage:
            plusargs = plusargs + [f"+verilator+coverage+file+{test_dir / 'coverage.dat'}"]
        # An assertion stops the simulator and the runner raises. The tests that did not
        # finish are then missing from the results.
        try:
            runner.test(test_module=module, hdl_toplevel=spec["toplevel"], build_dir=build_dir,
                        test_dir=test_dir, results_xml=str(results), testcase=testcase,
                        seed=1, plusargs=plusargs,
                        extra_env={**spec["environment"], **environment})
        except (SystemExit, Exception) as error:  # noqa: BLE001
            print(f"{name}/{run}: simulation did not finish: {error}")
        print(f"{name}/{run}: tests {runner.cpu_seconds - before:.0f} s CPU")
        outcome = {}
        if results.exists():
            for case in ElementTree.parse(results).iter("testcase"):
                bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
                outcome[f"{module}.{case.get('name')}"] = "FAIL" if bad else "PASS"
        verdicts += [(label, test, outcome.get(test, "FAIL (no result)"))
                     for expected_run, label, test in expected if expected_run == run]
    return verdicts


def count(verdicts):
    """Prints one line per test. Returns (passed, failed, known issues failed)."""
    issues = known_issues()
    passed = failed = known = 0
    for label, test, verdict in verdicts:
        note = f"  (known issue: {issues[test]})" if test in issues else ""
        print(f"{verdict:16} {label}: {test}{note}")
        if verdict == "PASS":
            passed += 1
            if test in issues:
                print(f"known issue now passes, remove it from the list: {test}")
        elif test in issues:
            known += 1
        else:
            failed += 1
    return passed, failed, known


def run_all(names, coverage, jobs):
    """Each bench in its own process, so their simulator environments stay apart."""
    logs = ROOT / "build" / "unit_logs"
    logs.mkdir(parents=True, exist_ok=True)

    def one(name):
        command = [sys.executable, __file__, name] + (["--coverage"] if coverage else [])
        with open(logs / f"{name}.log", "w") as log:
            code = subprocess.call(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        return name, code

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, code in pool.map(one, names):
            text = (logs / f"{name}.log").read_text(errors="replace")
            lines = [line for line in text.splitlines()
                     if re.match(r"(PASS|FAIL)", line) or "known issue" in line
                     or "build failed" in line or "did not finish" in line
                     or line.endswith(" s CPU")]
            print("\n".join(lines))
            totals = re.findall(r"^(\d+) passed, (\d+) failed", text, re.MULTILINE)
            known_line = re.findall(r"^(\d+) known issues failed", text, re.MULTILINE)
            if not totals:
                print(f"{name}: no summary line, counted as one failure "
                      f"(log in build/unit_logs/{name}.log)")
                failed += 1
                continue
            passed += int(totals[-1][0])
            failed += int(totals[-1][1])
            known += int(known_line[-1]) if known_line else 0
            if code and not int(totals[-1][1]):
                print(f"{name}: exit status {code} with no failure counted, one failure")
                failed += 1
    return passed, failed, known


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("benches", nargs="*", help=f"benches to run: {', '.join(BENCHES)}")
    parser.add_argument("--coverage", action="store_true",
                        help="line, branch and cover-point coverage, built in build/unit_cov")
    parser.add_argument("--test", action="append", help="only this test of the bench")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get(
        "UK_TEST_JOBS", max(1, len(os.sched_getaffinity(0)) // 2))))
    args = parser.parse_args()
    unknown = [name for name in args.benches if name not in BENCHES]
    if unknown:
        print(f"no bench named {', '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1

    if len(args.benches) == 1:
        passed, failed, known = count(run_bench(args.benches[0], args.coverage, args.test))
    else:
        passed, failed, known = run_all(args.benches or list(BENCHES), args.coverage, args.jobs)
    print(f"{known} known issues failed (listed in dv/known_issues.txt, not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
