"""Builds uk_fault_mgr at 64 ports with its bound checker in Verilator and runs the smoke tests."""

import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_fault_mgr_count.sv",
    "rtl/uk_fault_mgr_pick.sv",
    "rtl/uk_fault_mgr_table.sv",
    "rtl/uk_fault_mgr_criterion.sv",
    "rtl/uk_fault_mgr.sv",
    "dv/sva/uk_fault_mgr_chk.sv",
]
TEST_MODULE = "test_fault_smoke"


def main():
    build_dir = ROOT / "build" / "fault_smoke"
    expected = (HERE / f"{TEST_MODULE}.py").read_text().count("@cocotb.test(")
    missing = [source for source in SOURCES if not (ROOT / source).is_file()]
    if missing:
        print(f"cannot build, missing {', '.join(missing)}")
        print(f"0 passed, {expected} failed")
        return 1
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="uk_fault_mgr",
        defines={"UK_NUM_PORTS": 64},
        build_dir=build_dir,
        build_args=["-j", "2", "--assert", "-Wno-fatal", "--x-assign", "unique",
                    "--x-initial", "unique"],
        always=True,
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    # An assertion stops the simulator. The tests that did not finish are missing from
    # the results and count as failed.
    try:
        runner.test(
            hdl_toplevel="uk_fault_mgr",
            test_module=TEST_MODULE,
            test_dir=HERE,
            build_dir=build_dir,
            results_xml=str(results),
            seed=1,
            extra_env={"UK_MODEL_PATH": str(ROOT / "dv" / "model")},
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"simulation did not finish: {error}")
    cases = []
    if results.is_file():
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failures = [case for case in cases
                if case.find("failure") is not None or case.find("error") is not None]
    failed = len(failures) + max(expected - len(cases), 0)
    print(f"{len(cases) - len(failures)} passed, {failed} failed")
    return 1 if failed or not cases else 0


if __name__ == "__main__":
    sys.exit(main())
