#!/usr/bin/env python3
"""Turn a synthesized ASAP7 netlist into plain logic for Verilator, one module at a time."""

import argparse
import os
import re
import resource
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACROS = ["fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64"]
# The modules that make synth keeps apart; every other module of a netlist is a part of one
UNITS = {"mtp_dfe", "mtp_chain", "mtp_cfg", "mtp_obs", "mtp_cap", "mtp_dma", "mtp_out", "mtp_coef", "mtp_align",
         "mtp_adapt", "mtp_duc", "mtp_cfr", "mtp_dpd"}
MACRO_MODELS = [ROOT / "rtl" / "common" / "macros" / f"{name}.sv" for name in MACROS]
MODULE = re.compile(r"^module\s+\\?(\S+?)\s*\(.*?^endmodule\b", re.S | re.M)
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(\[\d+:\d+\]\s+)?\\?(\S+?)\s*;", re.M)
CELL = re.compile(r"^\s+(\w+_ASAP7_75t_R|fakeram7_\w+|fakeregfile_\w+)\s", re.M)
INSTANCE = re.compile(r"^\s+\\?([\w$]+)\s+\\?\S+\s*\($", re.M)


def lib_dir():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found")
    return Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"


def liberty_pins(path):
    """Direction and width of each pin and bus of a macro's Liberty file."""
    text = path.read_text()
    widths = {name: abs(int(high) - int(low)) + 1 for name, high, low in re.findall(
        r"type\s*\(\s*(\w+)\s*\)\s*\{[^}]*?bit_from\s*:\s*(\d+)\s*;\s*bit_to\s*:\s*(\d+)", text, re.S)}
    pins = {}
    for kind, name, body in re.findall(r"\b(pin|bus)\s*\(\s*(\w+)\s*\)\s*\{(?=(.{0,600}))", text, re.S):
        direction = re.search(r"direction\s*:\s*(\w+)", body)
        bus_type = re.search(r"bus_type\s*:\s*\"?(\w+)", body)
        width = widths[bus_type.group(1)] if kind == "bus" and bus_type else 1
        pins[name] = (direction.group(1) if direction else "", width)
    return pins


def model_ports(path):
    ports = {}
    for direction, high, low, name in re.findall(
            r"(input|output)\s+logic\s+(?:\[\s*(\d+)\s*:\s*(\d+)\s*\]\s*)?(\w+)", path.read_text()):
        ports[name] = (direction, abs(int(high) - int(low)) + 1 if high else 1)
    return ports


def check_macro_models():
    """Stop when a macro model's ports differ from the pins of its Liberty view."""
    problems = []
    for name, model in zip(MACROS, MACRO_MODELS):
        pins = liberty_pins(lib_dir() / f"{name}.lib")
        ports = model_ports(model)
        if pins != ports:
            problems.append(f"{name}: Liberty {sorted(pins.items())}, model {sorted(ports.items())}")
    if problems:
        sys.exit("macro models do not match their Liberty pins:\n" + "\n".join(problems))


def split_modules(paths):
    modules = {}
    for path in paths:
        for match in MODULE.finditer(path.read_text()):
            if match.group(1) in modules:
                sys.exit(f"module {match.group(1)} is defined twice")
            modules[match.group(1)] = match.group(0)
    if not modules:
        sys.exit("no module found in the netlist")
    return modules


def stub(name, body):
    """Ports of a module only, so that Yosys keeps its instances as they are."""
    header = body[:body.index(";") + 1]
    ports = "".join(f"  {direction} {width or ''}\\{port} ;\n" for direction, width, port in PORT.findall(body))
    return f"(* blackbox *)\n{header}\n{ports}endmodule\n"


def select(modules, top, units):
    """The named units and every module below them, so that the rest can come from RTL."""
    if top not in units:
        sys.exit(f"the units kept must include the top {top}")
    unknown = sorted(set(units) - set(modules))
    if unknown:
        sys.exit(f"not in the netlist: {', '.join(unknown)}")
    kept = set()
    pending = list(units)
    while pending:
        name = pending.pop()
        if name in kept:
            continue
        kept.add(name)
        pending += [kind for kind in INSTANCE.findall(modules[name]) if kind in modules and kind not in UNITS]
    return {name: body for name, body in modules.items() if name in kept}


def instance_counts(modules, top):
    """How many times each module is instanced below the top, the top once."""
    children = {name: INSTANCE.findall(body) for name, body in modules.items()}
    counts = {}

    def visit(name, copies):
        counts[name] = counts.get(name, 0) + copies
        for kind in children[name]:
            if kind in modules:
                visit(kind, copies)

    visit(top, 1)
    return counts


def expand(name, work, libs):
    """Replace the cells of one module by their Liberty functions; other modules stay instances."""
    script = [f"read_liberty -ignore_miss_func {lib}" for lib in libs["cells"]]
    script += [f"read_liberty -lib {lib}" for lib in libs["macros"]]
    script += [
        f"read_verilog -lib {work / 'stubs' / (name + '.v')}",
        f"read_verilog {work / 'modules' / (name + '.v')}",
        f"hierarchy -top {name}",
        "flatten",
        # Constants and duplicate gates are folded with unknown values kept as they are,
        # which takes about a third of the nets out and a quarter of the Icarus memory.
        "opt_expr -keepdc",
        "opt_merge",
        "opt_clean -purge",
        f"write_verilog -noattr {work / 'expanded' / (name + '.v')}",
    ]
    log = work / "logs" / f"{name}.log"
    begin = time.monotonic()
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(script)],
                            env={**os.environ, "TMPDIR": "/tmp"}, stdout=subprocess.DEVNULL,
                            stderr=subprocess.STDOUT)
    return name, result.returncode, time.monotonic() - begin, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, nargs="+", help="one netlist, or the netlists of its modules")
    parser.add_argument("output", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter the testbench sets on the top, declared with the value it was built for")
    parser.add_argument("--units", nargs="+", metavar="MODULE",
                        help="keep only these modules and the parts below them, the top among them")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    began = time.monotonic()
    check_macro_models()
    libs = {"cells": [lib_dir() / name for name in CELL_LIBS],
            "macros": [lib_dir() / f"{name}.lib" for name in MACROS]}
    modules = split_modules(args.netlist)
    if args.top not in modules:
        sys.exit(f"module {args.top} not found in the netlist")
    stubs = {name: stub(name, body) for name, body in modules.items()}
    if args.units:
        modules = select(modules, args.top, args.units)

    # One Yosys run per module keeps the memory to that of the largest unit
    work = args.output.with_suffix(".work")
    for sub in ("modules", "stubs", "expanded", "logs"):
        (work / sub).mkdir(parents=True, exist_ok=True)
    for name, body in modules.items():
        (work / "modules" / f"{name}.v").write_text(body + "\n")
        (work / "stubs" / f"{name}.v").write_text("".join(text for other, text in stubs.items() if other != name))
    cells = {name: len(CELL.findall(body)) for name, body in modules.items()}
    instanced = {kind for body in modules.values() for kind in INSTANCE.findall(body)}
    copies = instance_counts(modules, args.top)
    absent = sorted(kind for kind in instanced
                    if kind not in modules and kind not in MACROS and not kind.endswith("_ASAP7_75t_R"))
    del modules

    largest_first = sorted(cells, key=cells.get, reverse=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        finished = list(pool.map(lambda name: expand(name, work, libs), largest_first))
    failed = [f"{name} (see {log})" for name, code, _, log in finished if code != 0]
    if failed:
        sys.exit("yosys failed on " + ", ".join(failed))

    # Parameters the testbench sets on the top
    top_text = (work / "expanded" / f"{args.top}.v").read_text()
    if args.parameter:
        header = re.search(rf"^module {re.escape(args.top)}\(.*?\);\n", top_text, re.S | re.M)
        if header is None:
            sys.exit(f"module {args.top} not found in the expanded netlist")
        declarations = "".join(f"  parameter {pair.split('=', 1)[0]} = {pair.split('=', 1)[1]};\n"
                               for pair in args.parameter)
        top_text = top_text[:header.end()] + declarations + top_text[header.end():]

    with open(args.output, "w") as output:
        for name in largest_first:
            output.write(top_text if name == args.top else (work / "expanded" / f"{name}.v").read_text())

    seconds = {name: spent for name, _, spent, _ in finished}
    for name in largest_first:
        print(f"{name}: {cells[name]} cells, {copies.get(name, 0)} instances, {seconds[name]:.0f} s")
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1e6
    total = sum(cells[name] * copies.get(name, 0) for name in cells)
    print(f"{len(cells)} modules, {sum(cells.values())} cells, {total} cells with every instance counted, "
          f"in {time.monotonic() - began:.0f} s, largest Yosys run {peak:.1f} GB, written to {args.output}")
    if absent:
        print(f"instanced but not in the netlist: {', '.join(absent)}")


if __name__ == "__main__":
    main()
