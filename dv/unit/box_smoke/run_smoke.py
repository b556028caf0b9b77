"""Builds one uk_box with its bound checker in Verilator and runs the smoke tests."""

import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[3]
SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_fifo.sv",
    "rtl/uk_rr_arb.sv",
    "rtl/uk_box_in.sv",
    "rtl/uk_box_out.sv",
    "rtl/uk_box.sv",
    "dv/sva/uk_box_chk.sv",
]


# Stage 2 carries the directed tests, stage 6 the stage-m path bit and source check, and
# stages 0 and 5 random traffic.
BUILDS = [
    ("stage2", {"NumPorts": 64, "Stage": 2, "BoxIndex": 5}, "test_box_smoke"),
    ("stage_m", {"NumPorts": 64, "Stage": 6, "BoxIndex": 21}, "test_box_stage_m"),
    ("stage0", {"NumPorts": 64, "Stage": 0, "BoxIndex": 2}, "test_box_generic"),
    ("stage5", {"NumPorts": 64, "Stage": 5, "BoxIndex": 6}, "test_box_generic"),
]


def run_build(name, parameters, module):
    """Returns (passed, failed). A build error or a simulator that stops counts as a failure."""
    build_dir = ROOT / "build" / "box_smoke" / name
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.build(
            sources=[ROOT / source for source in SOURCES],
            hdl_toplevel="uk_box",
            parameters={key: value for key, value in parameters.items() if key != "BoxIndex"},
            build_dir=build_dir,
            build_args=["-j", "2", "--assert", "--public-flat-rw", "-Wno-fatal"],
            always=True,
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"{name}: build failed: {error}")
        return 0, 1
    stopped = False
    try:
        runner.test(
            hdl_toplevel="uk_box",
            test_module=module,
            test_dir=Path(__file__).resolve().parent,
            build_dir=build_dir,
            results_xml=str(results),
            extra_env={"BOX_PORTS": str(parameters["NumPorts"]),
                       "BOX_STAGE": str(parameters["Stage"]),
                       "BOX_INDEX": str(parameters["BoxIndex"])},
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"{name}: simulator stopped: {error}")
        stopped = True
    if not results.is_file():
        return 0, 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = sum(1 for case in cases
                 if case.find("failure") is not None or case.find("error") is not None)
    if stopped or not cases:
        failed = max(failed, 1)
    return len(cases) - failed, failed


def main():
    passed = failed = 0
    for name, parameters, module in BUILDS:
        build_passed, build_failed = run_build(name, parameters, module)
        passed += build_passed
        failed += build_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
