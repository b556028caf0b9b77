"""Builds uk_ni_tx in Verilator and runs the smoke tests."""

import os
import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
SOURCES = [
    "rtl/uk_pkg.sv",
    "rtl/uk_ni_tx_pkg.sv",
    "rtl/uk_fifo.sv",
    "rtl/uk_ram_2p.sv",
    "rtl/uk_ni_tx_ingress.sv",
    "rtl/uk_ni_tx_path.sv",
    "rtl/uk_ni_tx_purge.sv",
    "rtl/uk_ni_tx_slots.sv",
    "rtl/uk_ni_tx_send.sv",
    "rtl/uk_ni_tx_link.sv",
    "rtl/uk_ni_tx_mcast.sv",
    "rtl/uk_ni_tx.sv",
    "dv/sva/uk_ni_tx_chk.sv",
]


def main():
    ports = os.environ.setdefault("NI_TX_PORTS", "64")
    build_dir = ROOT / "build" / "ni_tx_smoke"
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="uk_ni_tx",
        defines={"UK_NUM_PORTS": int(ports)},
        build_dir=build_dir,
        build_args=["-j", "2", "--assert", "--public-flat-rw", "--x-assign", "unique",
                    "--x-initial", "unique", "-Wno-fatal"],
        always=True,
    )
    results = runner.test(
        hdl_toplevel="uk_ni_tx",
        test_module="test_ni_tx_smoke",
        test_dir=Path(__file__).resolve().parent,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11"],
    )
    # A missing or empty result file means the simulation did not finish, which fails
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failures = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    print(f"{len(cases) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures or not cases else 0


if __name__ == "__main__":
    sys.exit(main())
