#!/usr/bin/env python3
"""Build the control-unit wrapper once with Verilator and run its cocotb tests."""

import sys
from pathlib import Path

import cocotb_tools.runner as runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
BUILD = ROOT / "build" / "ctrl_smoke"

SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_csr_event_record.sv",
    "rtl/uk_csr_port_status.sv",
    "rtl/uk_csr.sv",
    "rtl/uk_fault_mgr_count.sv",
    "rtl/uk_fault_mgr_pick.sv",
    "rtl/uk_fault_mgr_table.sv",
    "rtl/uk_fault_mgr_criterion.sv",
    "rtl/uk_fault_mgr.sv",
    "rtl/uk_part_ctl_token.sv",
    "rtl/uk_part_ctl.sv",
    "dv/sva/uk_csr_chk.sv",
    "dv/sva/uk_fault_mgr_chk.sv",
    "dv/sva/uk_part_ctl_chk.sv",
    "dv/unit/ctrl_smoke/uk_ctrl_smoke_top.sv",
]


def test_count(path: Path) -> int:
    """Number of cocotb tests declared in a test module."""
    return path.read_text().count("@cocotb.test(")


def main() -> int:
    runner.MAX_PARALLEL_BUILD_JOBS = 2
    num_ports = int(sys.argv[1]) if len(sys.argv) > 1 else 64
    test_module = sys.argv[2] if len(sys.argv) > 2 else "test_ctrl_smoke"
    sim = runner.get_runner("verilator")
    build_dir = BUILD / f"n{num_ports}"
    sim.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="uk_ctrl_smoke_top",
        defines={"UK_NUM_PORTS": num_ports},
        build_args=["--assert", "-Wno-UNUSEDPARAM", "--x-assign", "unique",
                    "--x-initial", "unique"],
        build_dir=build_dir,
    )
    (build_dir / "results.xml").unlink(missing_ok=True)
    # An assertion stops the simulator with an error, which the runner raises. The
    # tests that did not finish are then missing from the results and count as failed.
    try:
        sim.test(
            test_module=test_module,
            hdl_toplevel="uk_ctrl_smoke_top",
            test_dir=HERE,
            build_dir=build_dir,
            extra_env={"UK_NUM_PORTS": str(num_ports)},
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            results_xml=str(build_dir / "results.xml"),
        )
    except (SystemExit, Exception) as error:  # noqa: BLE001
        print(f"simulation did not finish: {error}")
    results = build_dir / "results.xml"
    text = results.read_text() if results.exists() else ""
    expected = test_count(HERE / f"{test_module}.py")
    tests = text.count("<testcase")
    skipped = text.count("<skipped")
    xml_failures = text.count("<failure") + text.count("<error")
    failures = xml_failures + max(expected - tests, 0)
    print(f"{tests - xml_failures - skipped} passed, {failures} failed, {skipped} skipped")
    return 1 if failures or tests == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
