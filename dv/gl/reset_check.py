#!/usr/bin/env python3
"""Reset check of a synthesized netlist in Icarus, from unknown flop values."""

import argparse
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "syn" / "gl"))

from gl_netlist import MACRO_MODELS, check_macro_models  # noqa: E402

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(\[\d+:\d+\]\s+)?\\?(\S+?)\s*;")
MODULE = re.compile(r"^module\s+\\?([\w$]+)\s*\(")
INSTANCE = re.compile(r"^\s+\\?([\w$]+)\s+(\\?\S+)\s*\($")
MACROS = ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64")

# Control outputs of the top level, and of the units that are also checked on their own
CONTROLS = {
    "mtp_dfe": ["car_tready", "dac_valid", "pa_en", "irq", "pready", "m_axi_awvalid", "m_axi_wvalid",
                "m_axi_bready", "m_axi_arvalid", "m_axi_rready"],
    "mtp_dma": ["m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                "exp_req_valid", "exp_acquire_valid", "exp_release_valid", "lut_wr_valid",
                "pulse_wr_valid", "coef_wr_valid", "exp_busy", "imp_busy"],
    "mtp_cfg": ["pready", "pslverr", "irq", "pa_clear", "job_valid", "adapt_enable", "tx_change", "unfreeze", "strobe",
                "marker"],
    "mtp_obs": ["ref_push_valid", "fb_push_valid", "alloc_valid", "cap_end_valid", "cap_busy", "cap_done", "cap_fail",
                "cap_discard"],
    "mtp_out": ["dac_valid", "pa_en", "pa_fault_set", "out_sat_event"],
    "mtp_cap": ["alloc_ok", "slot_free", "adapt_req_ready", "adapt_rsp_valid", "exp_req_ready", "exp_rsp_valid",
                "exp_acquire_ok"],
    "mtp_align": ["job_ready", "stream_valid", "result_valid", "req_valid", "busy"],
    "mtp_coef": ["lut_wr_valid", "job_ready", "job_end_valid", "job_busy", "coef_wr_ready", "lut_write_begin",
                 "lut_write_end", "align_job_valid", "align_abort", "nmse_valid", "solve_valid", "delta_ready",
                 "adapt_abort", "slot_release_valid"],
}


# A unit's control output that only a part held unknown can drive may be left out of the
# top-level run. Each entry maps (unit, output) to (part, reason), applies only while that
# part is held unknown, and is printed with its reason.
UNIT_EXCLUSIONS = {}


def top_ports(netlists, top):
    """Direction and width of each port of top, from the netlist's own declarations."""
    ports = {}
    for netlist in netlists:
        inside = False
        with open(netlist) as handle:
            for line in handle:
                if re.match(rf"module\s+{re.escape(top)}\s*\(", line):
                    inside = True
                elif inside and line.startswith("endmodule"):
                    break
                elif inside:
                    match = PORT.match(line)
                    if match:
                        direction, width, name = match.groups()
                        ports[name] = (direction, width.strip() if width else "")
        if ports:
            return ports
    sys.exit(f"no ports of {top} found in the netlist")


def hierarchy(netlists):
    """The instances of each module, as (type, name) pairs."""
    instances = {}
    current = None
    for netlist in netlists:
        with open(netlist) as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    current = instances.setdefault(match.group(1), [])
                    continue
                match = INSTANCE.match(line)
                if match and current is not None and not match.group(1).endswith("_ASAP7_75t_R"):
                    current.append(match.groups())
    return instances


def macro_paths(instances, top):
    """Hierarchical names of every macro below the top, from inside the testbench."""
    paths = []
    pending = [("u_dut", top)]
    while pending:
        path, module = pending.pop()
        for kind, name in instances.get(module, []):
            # An escaped name ends at the space that follows it
            child = f"{path}.{name} " if name.startswith("\\") else f"{path}.{name}"
            if kind in MACROS:
                paths.append((child, kind))
            elif kind in instances:
                pending.append((child, kind))
    return sorted(paths)


def module_ports(netlists, names):
    """Direction of each port of the named modules, in one pass over the netlist."""
    ports = {}
    current = None
    for netlist in netlists:
        with open(netlist) as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    current = ports.setdefault(match.group(1), {}) if match.group(1) in names else None
                elif current is not None:
                    match = PORT.match(line)
                    if match:
                        current[match.group(3)] = match.group(1)
    return ports


def unit_instances(instances, top):
    """Hierarchical names of the units below the top that have their own control list."""
    found = []
    pending = [("u_dut", top)]
    while pending:
        path, module = pending.pop()
        for kind, name in instances.get(module, []):
            child = f"{path}.{name} " if name.startswith("\\") else f"{path}.{name}"
            if kind in CONTROLS:
                found.append((child, kind))
            if kind in instances and kind not in MACROS:
                pending.append((child, kind))
    return sorted(found)


def unit_controls(netlists, instances, top, unknown_parts):
    """The control outputs of every unit instance below the top, as hierarchical names.

    Returns the names to watch and the exclusions that apply, each with its reason.
    """
    units = unit_instances(instances, top)
    ports = module_ports(netlists, {kind for _, kind in units})
    watched, excluded = [], []
    for path, kind in units:
        missing = [name for name in CONTROLS[kind] if ports.get(kind, {}).get(name) != "output"]
        if missing:
            sys.exit(f"control outputs of {kind} not in the netlist: {', '.join(missing)}")
        for name in CONTROLS[kind]:
            part, reason = UNIT_EXCLUSIONS.get((kind, name), (None, None))
            if part is not None and part in unknown_parts:
                excluded.append((f"{path}.{name}", part, reason))
            else:
                watched.append(f"{path}.{name}")
    return watched, excluded


def hold_unknown(netlist, copy, types):
    """Copy of a logic netlist in which every part of the given types drives unknown outputs.

    A type also names its indexed groups (mtp_cfr_generator_3 for mtp_cfr_generator).
    Returns the names of the modules replaced.
    """
    pattern = re.compile(rf"(?:{'|'.join(re.escape(kind) for kind in types)})(?:_\d+)?")
    replaced = []
    skipping = header = False
    with open(netlist) as source, open(copy, "w") as target:
        for line in source:
            match = MODULE.match(line)
            if match and pattern.fullmatch(match.group(1)):
                replaced.append(match.group(1))
                skipping = True
                header = True
            if skipping and header:
                # A long port list goes on over several lines
                header = not line.rstrip().endswith(");")
                target.write(line)
                continue
            if skipping:
                port = PORT.match(line)
                if port:
                    target.write(line)
                    if port.group(1) == "output":
                        target.write(f"  assign \\{port.group(3)} = 'bx;\n")
                elif line.startswith("endmodule"):
                    skipping = False
                    target.write(line)
                continue
            target.write(line)
    return replaced


def display_name(path):
    """A hierarchical name without the escapes, as it is printed."""
    return path.replace(chr(92), "").replace(" ", "").removeprefix("u_dut.")


def testbench(top, ports, controls, macros, reset_clocks, run_clocks):
    lines = ["module mtp_gl_reset_tb;", "  logic clk = 1'b0;", "  logic rst_n = 1'b0;"]
    for name, (direction, width) in ports.items():
        if name in ("clk", "rst_n"):
            continue
        kind = "logic" if direction == "input" else "wire"
        init = " = '0" if direction == "input" else ""
        lines.append(" ".join(part for part in ("  " + kind, width, name) if part) + init + ";")
    lines.append("  int errors = 0;")
    lines.append(f"  int unknown[{len(controls)}];")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in ports))
    lines.append("  );")
    lines.append("  always #1356 clk = ~clk;")
    lines.append("  task automatic check(input int cycle);")
    for index, name in enumerate(controls):
        label = display_name(name)
        lines.append(f"    if ($isunknown({name})) begin")
        lines.append(f"      if (errors < 40) $display(\"cycle %0d: {label} = %b\", cycle, {name});")
        lines.append("      errors++;")
        lines.append(f"      unknown[{index}]++;")
        lines.append("    end")
    lines.append("  endtask")

    # A macro model skips a write whose enable or address is unknown. Once a word may hold a
    # known value, such a write could leave it known where the netlist would change it.
    lines.append("  int macro_errors = 0;")
    lines.append(f"  bit written[{max(len(macros), 1)}];")
    lines.append("  task automatic check_macros(input int cycle);")
    for index, (path, kind) in enumerate(macros):
        if kind.startswith("fakeregfile"):
            ce, we, addr = (f"{path}.{pin}" for pin in ("wen_in", "wen_in", "waddr_in"))
        else:
            ce, we, addr = (f"{path}.{pin}" for pin in ("ce_in", "we_in", "addr_in"))
        name = path.replace(chr(92), "").replace(" ", "")
        unknown = f"$isunknown({ce}) || $isunknown({we}) || $isunknown({addr})"
        lines.append(f"    if (written[{index}] && {ce} !== 1'b0 && {we} !== 1'b0 && ({unknown})) begin")
        lines.append(f"      if (macro_errors < 40) $display(\"cycle %0d: {name} enable %b %b address %h\", "
                     f"cycle, {ce}, {we}, {addr});")
        lines.append("      macro_errors++;")
        lines.append("    end")
        lines.append(f"    if ({ce} === 1'b1 && {we} === 1'b1 && !$isunknown({addr})) written[{index}] = 1'b1;")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append(f"    #1 check_macros(-{reset_clocks});")
    lines.append(f"    for (int cycle = 1 - {reset_clocks}; cycle <= {run_clocks}; cycle++) @(negedge clk) check_macros(cycle);")
    lines.append("  end")

    lines.append("  initial begin")
    lines.append(f"    repeat ({reset_clocks}) @(posedge clk);")
    lines.append("    @(negedge clk) check(0);")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (int cycle = 1; cycle <= {run_clocks}; cycle++) @(negedge clk) check(cycle);")
    lines.append("    #1;")
    for index, name in enumerate(controls):
        lines.append(f"    if (unknown[{index}] > 0) $display(\"unknown in %0d samples: {display_name(name)}\", "
                     f"unknown[{index}]);")
    lines.append(f"    $display(\"{len(controls)} control outputs watched\");")
    lines.append(f"    $display(\"{len(macros)} macros, %0d samples with a possible write of unknown enable or address\", "
                 "macro_errors);")
    lines.append("    if (errors == 0 && macro_errors == 0) $display(\"RESET_CHECK passed\");")
    lines.append("    else $display(\"RESET_CHECK failed with %0d unknown control samples and %0d macro samples\", "
                 "errors, macro_errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, nargs="+", help="one netlist, or the netlists of its modules")
    parser.add_argument("build", type=Path)
    parser.add_argument("--top", required=True, choices=sorted(CONTROLS))
    parser.add_argument("--reset-clocks", type=int, default=16)
    parser.add_argument("--run-clocks", type=int, default=200)
    parser.add_argument("--logic", action="store_true",
                        help="the netlist is the logic that syn/gl/gl_netlist.py wrote, so no cell models are read")
    parser.add_argument("--unknown-parts", nargs="+", default=[], metavar="TYPE",
                        help="parts of a logic netlist whose outputs are held unknown")
    args = parser.parse_args()
    if args.unknown_parts and not (args.logic and len(args.netlist) == 1):
        sys.exit("--unknown-parts needs one logic netlist")

    # A logic netlist needs about half the memory of the cell models in Icarus
    cell_models = []
    if not args.logic:
        flow_home = os.environ.get("FLOW_HOME")
        if not flow_home:
            sys.exit("FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
        cell_dir = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
        cell_models = sorted(cell_dir.glob("*RVT*.v")) + [cell_dir / "empty.v"]

    ports = top_ports(args.netlist, args.top)
    controls = CONTROLS[args.top]
    missing = [name for name in controls if name not in ports]
    if missing:
        sys.exit(f"control outputs not in the netlist: {', '.join(missing)}")

    check_macro_models()
    args.build.mkdir(parents=True, exist_ok=True)
    netlists = [path.resolve() for path in args.netlist]
    if args.unknown_parts:
        # A gate turns an unknown input into an unknown output or into the value it has anyway,
        # and so does a flop while its reset is known and a macro while its enable is known.
        # So a control output that is known with these parts unknown is the same with them in place.
        copy = args.build / "netlist_unknown_parts.v"
        replaced = hold_unknown(netlists[0], copy, args.unknown_parts)
        if not replaced:
            sys.exit(f"no part of the types {', '.join(args.unknown_parts)} in the netlist")
        print(f"outputs held unknown: {', '.join(replaced)}")
        netlists = [copy]
    instances = hierarchy(netlists)
    if args.unknown_parts:
        counts = {}
        pending = [args.top]
        while pending:
            module = pending.pop()
            for kind, _ in instances.get(module, []):
                if kind in instances:
                    counts[kind] = counts.get(kind, 0) + 1
                    pending.append(kind)
        print(f"{sum(counts.get(name, 0) for name in replaced)} part instances held unknown")
    macros = macro_paths(instances, args.top)

    # Each unit below the top also has its own control outputs watched
    watched, excluded = unit_controls(netlists, instances, args.top, args.unknown_parts)
    print(f"{len(controls)} control outputs of {args.top} and {len(watched)} of the units below it watched")
    for name, part, reason in excluded:
        print(f"not watched: {display_name(name)}, driven only through {part} held unknown, because {reason}")

    bench = args.build / "mtp_gl_reset_tb.sv"
    bench.write_text(testbench(args.top, ports, controls + watched, macros, args.reset_clocks, args.run_clocks))
    image = args.build / "reset_check.vvp"
    compile_cmd = ["iverilog", "-g2012", "-o", str(image), "-s", "mtp_gl_reset_tb"]
    compile_cmd += [str(path) for path in cell_models + MACRO_MODELS + netlists + [bench]]
    began = time.monotonic()
    compiler = subprocess.run(compile_cmd, capture_output=True, text=True)
    if compiler.returncode != 0:
        print("\n".join(compiler.stdout.splitlines()[:20] + compiler.stderr.splitlines()[:20]))
        sys.exit("iverilog failed")
    compiled = time.monotonic()
    compile_memory = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    print(result.stdout, end="")
    print(result.stderr, end="", file=sys.stderr)
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
    print(f"iverilog {compiled - began:.0f} s, {compile_memory / 1e6:.2f} GB; "
          f"vvp {time.monotonic() - compiled:.0f} s, peak of both {peak / 1e6:.2f} GB")
    passed = result.returncode == 0 and "RESET_CHECK passed" in result.stdout
    print(f"{int(passed)} passed, {int(not passed)} failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
