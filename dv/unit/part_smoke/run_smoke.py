"""Builds uk_part_ctl at 64 ports with its bound checker in Verilator and runs the smoke tests."""

import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[3]
SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_part_ctl_token.sv",
    "rtl/uk_part_ctl.sv",
    "dv/sva/uk_part_ctl_chk.sv",
]


def main():
    build_dir = ROOT / "build" / "part_smoke"
    missing = [source for source in SOURCES if not (ROOT / source).is_file()]
    if missing:
        print(f"cannot build, missing {', '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    arguments = sys.argv[1:]
    rebuild = "--no-build" not in arguments
    testcase = [argument for argument in arguments if not argument.startswith("--")] or None
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="uk_part_ctl",
        defines={"UK_NUM_PORTS": 64},
        build_dir=build_dir,
        build_args=["-j", "2", "--assert", "-Wno-fatal", "--x-assign", "unique",
                    "--x-initial", "unique"],
        always=rebuild,
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    # An assertion stops the simulator, and the runner raises. Tests that did not finish
    # are then missing from the results and count as failed below.
    try:
        runner.test(
            hdl_toplevel="uk_part_ctl",
            test_module="test_part_smoke",
            test_dir=Path(__file__).resolve().parent,
            build_dir=build_dir,
            results_xml=str(results),
            testcase=testcase,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"simulation did not finish: {error}")
    source = (Path(__file__).resolve().parent / "test_part_smoke.py").read_text()
    expected = len(testcase) if testcase else source.count("@cocotb.test(")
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
