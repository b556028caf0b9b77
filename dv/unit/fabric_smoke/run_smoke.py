"""Builds uk_fabric with its boxes and bound checkers in Verilator and runs the smoke tests."""

import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_runner

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

ROOT = Path(__file__).resolve().parents[3]

# The flat 64-port fabric build did not finish its C++ within 20 minutes, so this bench
# still runs at 8 ports until the build is cut down (a listed known issue).
FABRIC_PORTS = 8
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


def main():
    build_dir = ROOT / "build" / "fabric_smoke"
    missing = [source for source in SOURCES if not (ROOT / source).is_file()]
    if missing:
        print(f"cannot build, missing {', '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    runner = get_runner("verilator")
    runner.build(
        sources=[cocotb_runner.VerilatorControlFile(Path(__file__).with_name("uk_fabric_smoke.vlt"))]
        + [ROOT / source for source in SOURCES],
        hdl_toplevel="uk_fabric",
        parameters={"NumPorts": FABRIC_PORTS},
        build_dir=build_dir,
        # The tests spend their time in Python, so the C++ is compiled at -O1, which
        # follows and overrides the default -Os.
        build_args=["-j", "2", "--assert", "-Wno-fatal", "--x-assign", "unique",
                    "--x-initial", "unique", "-CFLAGS", "-O1"],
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
    sys.exit(main())
