#!/usr/bin/env python3
# Usage: syn/gate_sim.py, after syn/synth.sh GATES=1 UNIT=uk_min NUM_PORTS=8.
import os
import pathlib
import sys
import xml.etree.ElementTree as ElementTree

import cocotb_tools.runner as cocotb_runner

ROOT = pathlib.Path(__file__).resolve().parents[1]
NUM_PORTS = 8
DESIGN = f"uk_min_n{NUM_PORTS}"
NETLIST = ROOT / "build" / "gates" / DESIGN / "results" / "ihp-sg13g2" / DESIGN / "base" / "1_2_yosys.v"
BUILD_DIR = ROOT / "build" / "gates" / "sim"
TEST_MODULE = "test_gates"
SIM_SEED = 1


def cell_models():
    # The SRAM models are read in their functional form, because their timing form takes
    # its inputs through the specify block that -gno-specify leaves out.
    libs = pathlib.Path(os.environ.get("PDK_ROOT", "")) / "ihp-sg13g2" / "libs.ref"
    return [
        libs / "sg13g2_stdcell" / "verilog" / "sg13g2_stdcell.v",
        libs / "sg13g2_stdcell" / "verilog" / "sg13g2_udp.v",
        libs / "sg13g2_sram" / "verilog" / "RM_IHPSG13_2P_core_behavioral_ideal.v",
        libs / "sg13g2_sram" / "verilog" / "RM_IHPSG13_2P_64x32_c2.v",
        libs / "sg13g2_sram" / "verilog" / "RM_IHPSG13_2P_64x22_c2.v",
    ]


def main():
    sources = [NETLIST] + cell_models()
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        print("missing: " + ", ".join(missing))
        print("0 passed, 1 failed")
        return 1

    runner = cocotb_runner.get_runner("icarus")
    runner.build(
        sources=[str(path) for path in sources],
        hdl_toplevel="uk_min",
        build_dir=BUILD_DIR,
        build_args=["-gno-specify", "-DFUNCTIONAL"],
        timescale=("1ns", "1ps"),
    )

    # The simulator gets this process's sys.path as PYTHONPATH.
    for folder in (ROOT / "dv" / "model", ROOT / "dv" / "tests" / "top", ROOT / "syn"):
        sys.path.insert(0, str(folder))
    results_xml = BUILD_DIR / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    try:
        runner.test(
            test_module=TEST_MODULE,
            hdl_toplevel="uk_min",
            hdl_toplevel_lang="verilog",
            build_dir=BUILD_DIR,
            test_dir=BUILD_DIR,
            results_xml=str(results_xml),
            seed=SIM_SEED,
            log_file=BUILD_DIR / "sim.log",
        )
    except Exception as failure:  # noqa: BLE001
        print(f"simulator run failed: {failure}")

    # A test with no result crashed or never ran, so it counts as failed.
    expected = ["test_gates_reset_from_x", "test_gates_recovery_link_fault"]
    outcome = {}
    if results_xml.exists():
        for case in ElementTree.parse(results_xml).iter("testcase"):
            failed = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
            outcome[case.get("name")] = "FAIL" if failed else "PASS"
    passed = failed = 0
    for name in expected:
        verdict = outcome.get(name, "FAIL (no result)")
        print(f"{verdict:16} {TEST_MODULE}.{name}")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
