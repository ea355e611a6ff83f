#!/usr/bin/env python3
"""Run an existing cocotb test on a flattened gate-level netlist in Verilator."""

import argparse
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for sub in ("", "model", "harness", "tests", "units/dma"):
    sys.path.insert(0, str(DV / sub))

import simrun  # noqa: E402
from mtp_harness import sources as harness_sources  # noqa: E402

MACRO_MODELS = [simrun.RTL / "common" / "macros" / f"{name}.sv"
                for name in ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64")]

# Each check names the testbench top, the cocotb module and cases, and the parameters the
# netlist was synthesized with.
CHECKS = {
    "transmit": {
        "toplevel": "mtp_tb",
        "module": "tb_transmit",
        "cases": ["one_carrier_bypass"],
        "parameters": {"NumChains": 1, "SelfTest": 0},
    },
    "dma": {
        "toplevel": "tb_dma_top",
        "module": "tb_dma",
        "cases": ["dma_export_regions", "dma_import_lut", "dma_reset_mid_transfer"],
        "parameters": {"NumChains": 4},
    },
}


def check_sources(name, netlist):
    design = [netlist] + MACRO_MODELS
    if name == "transmit":
        return harness_sources(design)
    # The capture memory around the AXI manager stays RTL
    rtl = [simrun.RTL / "pkg" / "mtp_pkg.sv", simrun.RTL / "common" / "mtp_fifo.sv",
           simrun.RTL / "common" / "mtp_ram_sp.sv"] + simrun.read_filelist("cap/cap.f")
    return rtl + design + [DV / "units" / "dma" / "tb_dma_top.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("check", choices=sorted(CHECKS))
    parser.add_argument("netlist", type=Path, help="netlist written by syn/gl/gl_netlist.py")
    args = parser.parse_args()

    check = CHECKS[args.check]
    build_name = f"gl_{args.check}"
    run_dir = simrun.BUILD / build_name / "run"
    run_dir.mkdir(parents=True, exist_ok=True)
    # One build and one simulator run for all cases, because a gate-level build is slow
    try:
        simrun.run(
            toplevel=check["toplevel"],
            test_module=check["module"],
            sources=check_sources(args.check, args.netlist.resolve()),
            build_name=build_name,
            parameters=check["parameters"],
            testcase=check["cases"],
            test_dir=run_dir,
        )
    except AssertionError as error:
        print(f"{args.check}: {error}")
        return 1
    print(f"{len(check['cases'])} passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
