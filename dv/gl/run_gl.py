#!/usr/bin/env python3
"""Run an existing cocotb test on a gate-level netlist in Verilator."""

import argparse
import os
import re
import resource
import sys
import time
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for sub in ("", "model", "harness", "tests", "units/dma"):
    sys.path.insert(0, str(DV / sub))
sys.path.insert(0, str(DV.parent / "syn" / "gl"))

import cocotb_tools.runner  # noqa: E402
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import simrun  # noqa: E402
from gl_netlist import UNITS  # noqa: E402
from mtp_harness import sources as harness_sources  # noqa: E402

MACRO_MODELS = [simrun.RTL / "common" / "macros" / f"{name}.sv"
                for name in ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64")]

ALIGN_PROBE = {"mtp_align": ["job_valid", "job_ready", "job", "result_valid", "result", "stream_start", "stream_valid",
                             "stream_ready", "stream"],
               "mtp_ram_sp": ["words"]}

# Each check names the testbench top, its cases with their cocotb modules, the parameters
# the netlist was synthesized with, and the RTL file list of the same build.
CHECKS = {
    "transmit": {
        "toplevel": "mtp_tb",
        "cases": [("tb_transmit", "one_carrier_bypass")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
    },
    # The alignment and engine cases read the ports of the alignment unit and the capture
    # memory of the RTL, so the capture unit stays RTL in these two
    "align": {
        "toplevel": "mtp_tb",
        "cases": [("tb_top_align", "align_job_under_full_load")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
        "public": ALIGN_PROBE,
    },
    "adapt": {
        "toplevel": "mtp_tb",
        "cases": [("tb_top_features", "coefficient_import_seeds_update")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
        "public": ALIGN_PROBE,
    },
    "duc": {
        "toplevel": "mtp_tb",
        "cases": [("tb_top_jesd", "two_carriers_over_lanes")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
    },
    "cfr": {
        "toplevel": "mtp_tb",
        "cases": [("tb_top_features", "cfr_miss_into_clipper")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
    },
    "dpd_capture": {
        "toplevel": "mtp_tb",
        "cases": [("tb_top_reset", "reset_reasserted_during_release"), ("tb_one_chain", "capture_loopback_export")],
        "parameters": {"NumChains": 1, "SelfTest": 0},
        "filelist": "mtp_dfe_1ch.f",
    },
    "dma": {
        "toplevel": "tb_dma_top",
        "cases": [("tb_dma", "dma_export_regions"), ("tb_dma", "dma_import_lut"),
                  ("tb_dma", "dma_reset_mid_transfer")],
        "parameters": {"NumChains": 4},
        "filelist": None,
    },
}

PART_PREFIX = "gl_"

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
    # The cocotb runner marks every net public, which keeps Verilator from optimizing the
    # gates and makes the C++ compile much slower. Only the testbench top stays visible,
    # through the configuration file written next to the build.
    "--no-public-flat-rw",
]


def netlist_modules(netlist):
    """Modules the netlist defines, and the modules it instantiates without defining them."""
    defined, instanced = set(), set()
    with open(netlist) as handle:
        for line in handle:
            if line.startswith("module"):
                defined.add(re.match(r"module\s+\\?([\w$]+)", line).group(1))
            elif line.startswith("  mtp_"):
                instanced.add(line.split()[0])
    return defined, instanced - defined


def rtl_around(filelist, gate_modules):
    """RTL files of the build, less those of the units the netlist defines."""
    return [path for path in simrun.read_filelist(filelist) if path.stem not in gate_modules & UNITS]


def rtl_parameters(path, parameters):
    """The parameters of the check that the RTL module in path declares."""
    header = path.read_text().split(");", 1)[0]
    return {name: value for name, value in parameters.items()
            if re.search(rf"parameter\s+(?:int\s+unsigned\s+|int\s+|bit\s+)?{name}\s*=", header)}


def netlist_beside_rtl(netlist, copy, design_rtl, parameters):
    """A copy of the netlist that can be compiled with the RTL of the units it lacks.

    The parts are renamed, because an RTL unit may use the RTL module of the same name with
    other parameters. An RTL unit gets the build's parameters that it declares, which the
    top would have passed to it.
    """
    stand_ins = {path.stem: rtl_parameters(path, parameters) for path in design_rtl if path.stem in UNITS}
    definition = re.compile(r"^module\s+\\?(mtp_\w+)")
    instance = re.compile(r"^(\s+)\\?(mtp_\w+)(\s+\S+\s*\($)")
    with open(netlist) as source, open(copy, "w") as target:
        for line in source:
            match = definition.match(line)
            if match and match.group(1) not in UNITS:
                line = f"module {PART_PREFIX}{match.group(1)}{line[match.end():]}"
            match = instance.match(line)
            if match:
                indent, kind, rest = match.groups()
                if kind not in UNITS:
                    line = f"{indent}{PART_PREFIX}{kind}{rest}{line[match.end():]}"
                elif stand_ins.get(kind):
                    values = ", ".join(f".{name}({value})" for name, value in stand_ins[kind].items())
                    line = f"{indent}{kind} #({values}){rest}{line[match.end():]}"
            target.write(line)


def check_sources(check, netlist, design_rtl):
    design = design_rtl + [netlist] + MACRO_MODELS
    if check["toplevel"] == "mtp_tb":
        return harness_sources(design)
    # The capture memory around the AXI manager stays RTL
    rtl = [simrun.RTL / "pkg" / "mtp_pkg.sv", simrun.RTL / "common" / "mtp_fifo.sv",
           simrun.RTL / "common" / "mtp_ram_sp.sv"] + simrun.read_filelist("cap/cap.f")
    return rtl + design + [DV / "units" / "dma" / "tb_dma_top.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("check", choices=sorted(CHECKS))
    parser.add_argument("netlist", type=Path, help="netlist written by syn/gl/gl_netlist.py")
    parser.add_argument("--with-rtl", action="store_true",
                        help="take the modules that the netlist does not define from the RTL of the build")
    parser.add_argument("--jobs", type=int, default=2, help="C++ compile jobs")
    # The C++ compile is the long part of a gate-level run, so the model is not optimized
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the model")
    args = parser.parse_args()

    check = CHECKS[args.check]
    netlist = args.netlist.resolve()
    gate_modules, missing = netlist_modules(netlist)
    print(f"gate level: {', '.join(sorted(gate_modules & UNITS))}, and {len(gate_modules - UNITS)} parts")
    design_rtl = []
    if missing and not args.with_rtl:
        sys.exit(f"not in the netlist: {', '.join(sorted(missing))} (--with-rtl takes them from the RTL)")

    build_name = f"gl_{args.check}"
    build_dir = simrun.BUILD / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    if missing:
        if check["filelist"] is None:
            sys.exit(f"{args.check} has no RTL file list to fill in from")
        design_rtl = rtl_around(check["filelist"], gate_modules)
        print(f"RTL units: {', '.join(sorted(missing))}")
        copy = build_dir / "netlist_beside_rtl.v"
        netlist_beside_rtl(netlist, copy, design_rtl, check["parameters"])
        netlist = copy
    config = build_dir / "gl_public.vlt"
    public = [f'public_flat_rw -module "{check["toplevel"]}" -var "*"']
    for module, names in check.get("public", {}).items():
        public += [f'public_flat_rw -module "{module}" -var "{name}"' for name in names]
    config.write_text("`verilator_config\n" + "\n".join(public) + "\n")

    # The runner starts make with its own job count, and make takes OPT_FAST from MAKEFLAGS
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
    os.environ["MAKEFLAGS"] = f"OPT_FAST={args.opt}"

    runner = get_runner("verilator")
    began = time.monotonic()
    build_log = build_dir / "build.log"
    print(f"building, log in {build_log}", flush=True)
    try:
        runner.build(
            sources=check_sources(check, netlist, design_rtl) + [config],
            hdl_toplevel=check["toplevel"],
            parameters=check["parameters"],
            build_dir=build_dir,
            build_args=BUILD_ARGS,
            timescale=("1ns", "1ps"),
            log_file=build_log,
        )
    except Exception as error:
        print(f"build failed ({error}), see {build_log}")
        print("0 passed, 1 failed")
        return 1
    built = time.monotonic()
    build_memory = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
    print(f"build {built - began:.0f} s, peak {build_memory / 1e6:.1f} GB", flush=True)

    # A port of a different width between the netlist and an RTL unit, such as one left at
    # its default parameters, is only a warning to Verilator
    widths = [line.strip() for line in build_log.read_text(errors="replace").splitlines()
              if re.match(rf"%Warning-WIDTH\w*: {re.escape(str(netlist))}:", line)]
    if widths:
        print("\n".join(widths[:20]))
        print(f"{len(widths)} width warnings in the netlist")
        print("0 passed, 1 failed")
        return 1

    # One simulator run per case, each from power-up, on the one build
    total = failed = 0
    for module, case in check["cases"]:
        run_dir = build_dir / "run" / case
        run_dir.mkdir(parents=True, exist_ok=True)
        started = time.monotonic()
        results = runner.test(
            test_module=module,
            hdl_toplevel=check["toplevel"],
            hdl_toplevel_lang="verilog",
            testcase=case,
            seed=1,
            build_dir=build_dir,
            test_dir=run_dir,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
            results_xml=str(run_dir / "results.xml"),
        )
        ran, bad = get_results(results)
        if ran == 0:
            ran = bad = 1
            print(f"{case}: no cocotb test ran")
        total += ran
        failed += bad
        print(f"{case}: {'failed' if bad else 'passed'} in {time.monotonic() - started:.0f} s", flush=True)
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
    print(f"build {built - began:.0f} s, peak {build_memory / 1e6:.1f} GB; simulation {time.monotonic() - built:.0f} s, "
          f"peak of build and simulation {peak / 1e6:.1f} GB")
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
