#!/usr/bin/env python3
# Usage: syn/gate_sim.py [uk_min | uk_lockstep], after syn/synth.sh GATES=1 with UNIT=uk_min
# NUM_PORTS=8 or UNIT=uk_lockstep.
import argparse
import os
import pathlib
import sys
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass

import cocotb_tools.runner as cocotb_runner

ROOT = pathlib.Path(__file__).resolve().parents[1]
GATES_DIR = ROOT / "build" / "gates"
SIM_SEED = 1


@dataclass(frozen=True)
class Block:
    design: str  # netlist folder and nickname of the synthesis run
    top: str
    sram_models: tuple
    test_module: str
    tests: tuple
    python_path: tuple

    @property
    def netlist(self):
        return GATES_DIR / self.design / "results" / "ihp-sg13g2" / self.design / "base" / "1_2_yosys.v"

    @property
    def build_dir(self):
        return GATES_DIR / "sim" / self.top


# BLOCKS
BLOCKS = {
    "uk_min": Block(
        design="uk_min_n8",
        top="uk_min",
        sram_models=("RM_IHPSG13_2P_core_behavioral_ideal.v", "RM_IHPSG13_2P_64x32_c2.v",
                     "RM_IHPSG13_2P_64x22_c2.v"),
        test_module="test_gates",
        tests=("test_gates_reset_from_x", "test_gates_recovery_link_fault"),
        python_path=("dv/model", "dv/tests/top", "syn"),
    ),
    "uk_lockstep": Block(
        design="uk_lockstep",
        top="uk_lockstep",
        sram_models=("RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v", "RM_IHPSG13_2P_1024x32_c2_bm_bist.v",
                     "RM_IHPSG13_2P_1024x16_c2_bm_bist.v"),
        test_module="test_gates_lockstep",
        tests=("test_gates_lockstep_reset_from_x", "test_gates_lockstep_three_equal"),
        python_path=("dv/lockstep/model", "dv/lockstep/tests", "syn"),
    ),
}


def cell_models(block):
    # The SRAM models are read in their functional form, because their timing form takes
    # its inputs through the specify block that -gno-specify leaves out.
    libs = pathlib.Path(os.environ.get("PDK_ROOT", "")) / "ihp-sg13g2" / "libs.ref"
    return [
        libs / "sg13g2_stdcell" / "verilog" / "sg13g2_stdcell.v",
        libs / "sg13g2_stdcell" / "verilog" / "sg13g2_udp.v",
    ] + [libs / "sg13g2_sram" / "verilog" / name for name in block.sram_models]


def report(block, outcome):
    # A test with no result crashed or never ran, so it counts as failed.
    passed = failed = 0
    for name in block.tests:
        verdict = outcome.get(name, "FAIL (no result)")
        print(f"{verdict:16} {block.test_module}.{name}")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Simulate a GATES=1 netlist in Icarus.")
    parser.add_argument("block", nargs="?", default="uk_min", help=f"one of {', '.join(BLOCKS)}")
    args = parser.parse_args()
    if args.block not in BLOCKS:
        print(f"no gate-level checks for {args.block}, only for {', '.join(BLOCKS)}")
        print("0 passed, 1 failed")
        return 1
    block = BLOCKS[args.block]

    sources = [block.netlist] + cell_models(block)
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        print("missing: " + ", ".join(missing))
        print("0 passed, 1 failed")
        return 1

    # A missing simulator ends the runner with SystemExit.
    try:
        runner = cocotb_runner.get_runner("icarus")
        runner.build(
            sources=[str(path) for path in sources],
            hdl_toplevel=block.top,
            build_dir=block.build_dir,
            build_args=["-gno-specify", "-DFUNCTIONAL"],
            timescale=("1ns", "1ps"),
        )
    except (Exception, SystemExit) as failure:  # noqa: BLE001
        print(f"build failed: {failure}")
        return report(block, {name: "FAIL (no build)" for name in block.tests})

    # The simulator gets this process's sys.path as PYTHONPATH.
    for folder in block.python_path:
        sys.path.insert(0, str(ROOT / folder))
    results_xml = block.build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    try:
        runner.test(
            test_module=block.test_module,
            hdl_toplevel=block.top,
            hdl_toplevel_lang="verilog",
            build_dir=block.build_dir,
            test_dir=block.build_dir,
            results_xml=str(results_xml),
            seed=SIM_SEED,
            log_file=block.build_dir / "sim.log",
        )
    except (Exception, SystemExit) as failure:  # noqa: BLE001
        print(f"simulator run failed: {failure}")

    outcome = {}
    if results_xml.exists():
        try:
            cases = list(ElementTree.parse(results_xml).iter("testcase"))
        except ElementTree.ParseError as failure:
            print(f"unreadable {results_xml.name}: {failure}")
            cases = []
        for case in cases:
            failed = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
            outcome[case.get("name")] = "FAIL" if failed else "PASS"
    return report(block, outcome)


if __name__ == "__main__":
    sys.exit(main())
