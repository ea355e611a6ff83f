"""Cells, area and macros per unit, reset nets and worst setup paths of one synth build."""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
WORST_LISTED = 10


def module_table(build):
    """Own cells, area, macros, synthesis time and submodule counts of each module."""
    rows = {}
    for line in (build / "modules.txt").read_text().splitlines():
        module, directory = line.split()
        directory = Path(directory)
        stat = json.loads((directory / "stat.json").read_text())
        modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
        if module not in modules:
            raise SystemExit(f"no statistics of {module} in {directory}")
        data = modules[module]
        cells = macros = 0
        children = {}
        for cell_type, count in data.get("num_cells_by_type", {}).items():
            cell_type = cell_type.lstrip("\\")
            # Units and parts below a module are counted in their own rows
            if cell_type.startswith("mtp_"):
                children[cell_type] = count
                continue
            if cell_type.startswith(MACRO_PREFIXES):
                macros += count
            cells += count
        seconds = int((directory / "seconds").read_text())
        rows[module] = {"cells": cells, "macros": macros, "area": float(data.get("area", 0.0)),
                        "seconds": seconds, "children": children}
    return rows


def instance_counts(rows, top="mtp_dfe"):
    """Number of instances of every module in the build."""
    counts = {module: 0 for module in rows}

    def visit(module, count):
        if module not in rows:
            raise SystemExit(f"no netlist of {module}, which the build instantiates")
        counts[module] += count
        for child, number in rows[module]["children"].items():
            visit(child, count * number)

    visit(top, 1)
    return counts


def parts_below(rows, parts, module):
    """Distinct parts inside a module, nested ones included."""
    found = set()
    for child in rows[module]["children"]:
        if child in parts:
            found |= {child} | parts_below(rows, parts, child)
    return found


def with_parts(rows, parts, module):
    """Cells, macros and area of a module with the parts inside it, and the synthesis time
    of the module and of each distinct part once."""
    row = rows[module]
    total = [row["cells"], row["macros"], row["area"], row["seconds"]]
    for child, number in row["children"].items():
        if child in parts:
            cells, macros, area, _ = with_parts(rows, parts, child)
            total[0] += cells * number
            total[1] += macros * number
            total[2] += area * number
    total[3] += sum(rows[part]["seconds"] for part in parts_below(rows, parts, module))
    return total


def unit_of(name):
    """Unit of an instance path from a timing report, with the chain for chain units."""
    parts = name.replace("\\", "").split("/")
    if len(parts) == 1:
        return "top level"
    if match := re.match(r"g_chain\[(\d+)\]\.u_chain$", parts[0]):
        if len(parts) >= 3 and parts[1].startswith("u_"):
            return f"{parts[1][2:]} {match.group(1)}"
        return f"chain {match.group(1)}"
    return parts[0][2:] if parts[0].startswith("u_") else parts[0]


def read_timing(build):
    """Reset nets, worst path per endpoint and the totals, from the OpenSTA log."""
    log = build / "sta.log"
    if not log.exists():
        return None
    section = None
    resets = []
    paths = []
    totals = {}
    start = end = None
    for line in log.read_text().splitlines():
        if match := re.match(r"^== (reset nets|data paths)$", line):
            section = match.group(1)
        elif section == "reset nets" and line.startswith("reset net"):
            match = re.match(r"^reset net (\S+) (\S+) reset_pins (\d+) other_pins (\d+) units (\S+)$", line)
            if not match:
                raise SystemExit(f"unparsed reset net line in {log}: {line}")
            flop, driver, reset_pins, other_pins, units = match.groups()
            resets.append((flop, driver, int(reset_pins), int(other_pins), units))
        elif match := re.match(r"^Startpoint: (\S+)", line):
            start = match.group(1)
        elif match := re.match(r"^Endpoint: (\S+)", line):
            end = match.group(1)
        elif match := re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line):
            if section != "data paths" or start is None or end is None:
                raise SystemExit(f"unparsed path in {log}")
            paths.append((float(match.group(1)), start, end))
            start = end = None
        elif match := re.match(r"^(tns|wns) max (-?[\d.]+)", line):
            totals[match.group(1)] = float(match.group(2))
    if not resets:
        raise SystemExit(f"no reset net listed in {log}")
    if not paths:
        raise SystemExit(f"no timed data path in {log}")
    if set(totals) != {"tns", "wns"}:
        raise SystemExit(f"no total or worst negative slack in {log}")
    return resets, paths, totals


def main():
    build = Path(sys.argv[1])
    rows = module_table(build)
    parts_file = build / "split" / "parts.txt"
    parts = set(parts_file.read_text().split()) if parts_file.exists() else set()
    counts = instance_counts(rows)

    print(f"{'unit':<10} {'instances':>9} {'cells':>10} {'macros':>6} {'area_um2':>12} {'synth_s':>8}")
    totals = [0, 0, 0.0]
    for module in rows:
        if module in parts:
            continue
        count = counts[module]
        cells, macros, area, seconds = with_parts(rows, parts, module)
        name = {"mtp_chain": "chain glue", "mtp_dfe": "top level"}.get(module, module[4:])
        print(f"{name:<10} {count:>9} {cells * count:>10,} {macros * count:>6} "
              f"{area * count:>12,.1f} {seconds:>8}")
        totals[0] += cells * count
        totals[1] += macros * count
        totals[2] += area * count
    synth_seconds = sum(row["seconds"] for row in rows.values())
    print(f"{'total':<10} {'':>9} {totals[0]:>10,} {totals[1]:>6} {totals[2]:>12,.1f} "
          f"{synth_seconds:>8}")
    for part in sorted(parts):
        row = rows[part]
        units = [module[4:] for module in rows
                 if module not in parts and part in parts_below(rows, parts, module)]
        print(f"  part {part[4:]}: {counts[part]} instances of {row['cells']:,} cells, "
              f"{row['macros']} macros and {row['area']:,.1f} um2 (own, without the parts "
              f"inside), synthesized once in {row['seconds']} s, counted in {', '.join(units)}")
    print(f"synthesis time of every module once: {synth_seconds} s")

    timing = read_timing(build)
    if timing is None:
        print("timing not run")
        return
    resets, paths, slack_totals = timing

    print("reset nets, not timed before layout (recovery and removal are checked after "
          "the reset buffers are placed)")
    print(f"  {'flop':<34} {'driver':<10} {'reset pins':>10} {'data pins':>9}  units")
    for flop, driver, reset_pins, other_pins, units in resets:
        print(f"  {flop:<34} {driver:<10} {reset_pins:>10,} {other_pins:>9,}  {units}")
    mixed = [reset for reset in resets if reset[2] > 0 and reset[3] > 0]
    for flop, driver, reset_pins, other_pins, units in mixed:
        print(f"reset used as data: {flop} drives {other_pins} data pins beside {reset_pins} reset pins")

    worst = min(paths)
    print(f"data paths timed: {len(paths)} endpoints reported, "
          f"wns {slack_totals['wns']:.1f} ps, tns {slack_totals['tns']:.1f} ps")
    print(f"worst data path slack {worst[0]:.1f} ps: {worst[1]} -> {worst[2]}")
    crossing = [path for path in paths if unit_of(path[1]) != unit_of(path[2])]
    if crossing:
        slack, start, end = min(crossing)
        print(f"worst reported data path between units {slack:.1f} ps: "
              f"{unit_of(start)} -> {unit_of(end)}, {start} -> {end}")
    else:
        print("no reported data path between units")
    for slack, start, end in sorted(paths)[:WORST_LISTED]:
        state = "VIOLATED" if slack < 0 else "met"
        print(f"  {state:<8} {slack:>8.1f}  {unit_of(start)} -> {unit_of(end)}: {start} -> {end}")
    failing = [path for path in paths if path[0] < 0]
    if failing:
        print(f"{len(failing)} of the reported endpoints fail")
        sys.exit(1)


if __name__ == "__main__":
    main()
