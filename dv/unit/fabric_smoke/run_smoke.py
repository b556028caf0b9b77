"""Builds uk_fabric with its boxes and bound checkers in Verilator and runs the smoke tests."""

import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools import runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

import verilator_hier  # noqa: E402

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
FABRIC_PORTS = 64
SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_fifo.sv",
    "rtl/uk_rr_arb.sv",
    "rtl/uk_box_in.sv",
    "rtl/uk_box_out.sv",
    "rtl/uk_box.sv",
    "rtl/uk_fabric_switch.sv",
    "rtl/uk_fabric_status.sv",
    "rtl/uk_fabric.sv",
    "dv/sva/uk_box_chk.sv",
    "dv/sva/uk_fabric_chk.sv",
]


def main(tests):
    build_dir = ROOT / "build" / "fabric_smoke"
    missing = [source for source in SOURCES if not (ROOT / source).is_file()]
    if missing:
        print(f"cannot build, missing {', '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    runner = verilator_hier.HierarchicalVerilator()
    runner.make_options = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
    runner.build(
        sources=[cocotb_runner.VerilatorControlFile(Path(__file__).with_name("uk_fabric_smoke.vlt"))]
        + [ROOT / source for source in SOURCES],
        hdl_toplevel="uk_fabric",
        defines={"UK_NUM_PORTS": FABRIC_PORTS},
        build_dir=build_dir,
        # The boxes are one hierarchical block, compiled once.
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                    "--x-initial", "unique"] + verilator_hier.ARGUMENTS,
        always=True,
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    runner.test(
        hdl_toplevel="uk_fabric",
        test_module="test_fabric_smoke",
        test_dir=Path(__file__).resolve().parent,
        build_dir=build_dir,
        results_xml=str(results),
        testcase=tests or None,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={"UK_FABRIC_PORTS": str(FABRIC_PORTS)},
    )
    if not results.is_file():
        print("0 passed, 1 failed")
        return 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failures = [case for case in cases
                if case.find("failure") is not None or case.find("error") is not None]
    print(f"{len(cases) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures or not cases else 0


if __name__ == "__main__":
    # Test names on the command line run only those tests.
    sys.exit(main(sys.argv[1:]))
