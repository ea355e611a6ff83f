#!/usr/bin/env python3
"""Flatten a synthesized ASAP7 netlist into plain logic for Verilator."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACROS = ["fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter the testbench sets on the top, declared with the value it was built for")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found")
    lib_dir = Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"

    # The cell functions come from the Liberty files and the macros stay black boxes,
    # to be filled by their simulation models.
    args.output.parent.mkdir(parents=True, exist_ok=True)
    script = [f"read_liberty -ignore_miss_func {lib_dir / name}" for name in CELL_LIBS]
    script += [f"read_liberty -lib {lib_dir / (macro + '.lib')}" for macro in MACROS]
    script += [
        f"read_verilog {args.netlist}",
        f"hierarchy -check -top {args.top}",
        "flatten",
        "opt_clean -purge",
        f"write_verilog -noattr {args.output}",
    ]
    log = args.output.with_suffix(".yosys.log")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(script)],
                            env={**os.environ, "TMPDIR": "/tmp"})
    if result.returncode != 0:
        sys.exit(f"yosys failed, see {log}")

    if args.parameter:
        text = args.output.read_text()
        header = re.search(rf"^module {re.escape(args.top)}\(.*?\);\n", text, re.S | re.M)
        if header is None:
            sys.exit(f"module {args.top} not found in {args.output}")
        declarations = "".join(f"  parameter {pair.split('=', 1)[0]} = {pair.split('=', 1)[1]};\n"
                               for pair in args.parameter)
        text = text[:header.end()] + declarations + text[header.end():]
        args.output.write_text(text)


if __name__ == "__main__":
    main()
