"""Builds uk_box with its bound checker once in Verilator and runs the smoke tests at four stages."""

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
# stages 0 and 5 random traffic. The stage and box number are ports, so one build serves all.
RUNS = [
    ("stage2", {"Stage": 2, "BoxIndex": 5}, "test_box_smoke"),
    ("stage_m", {"Stage": 6, "BoxIndex": 21}, "test_box_stage_m"),
    ("stage0", {"Stage": 0, "BoxIndex": 2}, "test_box_generic"),
    ("stage5", {"Stage": 5, "BoxIndex": 6}, "test_box_generic"),
]
BUILD_DIR = ROOT / "build" / "box_smoke"

# The runner hands its own sys.path to the simulator as PYTHONPATH.
sys.path.insert(0, str(Path(__file__).resolve().parent))


def build():
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="uk_box",
        build_dir=BUILD_DIR,
        build_args=["-j", "2", "--assert", "--public-flat-rw", "-Wno-fatal"],
        always=True,
    )
    return runner


def run(runner, name, settings, module):
    """Returns (passed, failed). A simulator that stops counts as a failure."""
    test_dir = BUILD_DIR / name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    stopped = False
    try:
        runner.test(
            hdl_toplevel="uk_box",
            test_module=module,
            test_dir=test_dir,
            build_dir=BUILD_DIR,
            results_xml=str(results),
            extra_env={"BOX_PORTS": "64",
                       "BOX_STAGE": str(settings["Stage"]),
                       "BOX_INDEX": str(settings["BoxIndex"])},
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
    try:
        runner = build()
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"build failed: {error}")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    for name, settings, module in RUNS:
        run_passed, run_failed = run(runner, name, settings, module)
        passed += run_passed
        failed += run_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
