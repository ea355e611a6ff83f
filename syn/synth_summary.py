"""Per-unit cell count and area, macro count and worst setup paths of one synth build."""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")


def unit_of(module, units):
    name = module.split("$", 1)[0]
    return name if name in units else "top level"


def area_table(build, units):
    stat = json.loads((build / "stat.json").read_text())
    modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
    cells = defaultdict(int)
    area = defaultdict(float)
    instances = defaultdict(int)
    macros = defaultdict(int)
    for module, data in modules.items():
        unit = unit_of(module, units)
        instances[unit] += 1
        # The area of a module includes its submodules, so theirs is taken off here
        own_area = float(data.get("area", 0.0))
        for cell_type, count in data.get("num_cells_by_type", {}).items():
            cell_type = cell_type.lstrip("\\")
            if cell_type in modules:
                own_area -= count * float(modules[cell_type].get("area", 0.0))
                continue
            if cell_type.startswith(MACRO_PREFIXES):
                macros[unit] += count
            cells[unit] += count
        area[unit] += own_area
    return cells, area, instances, macros


def timing(build):
    """Worst path per endpoint as (slack, start, end), for the reset and the data section."""
    log = build / "sta.log"
    if not log.exists():
        return None
    sections = {}
    paths = None
    start = end = None
    for line in log.read_text().splitlines():
        if match := re.match(r"^== (\w+) paths", line):
            paths = sections.setdefault(match.group(1), [])
        elif match := re.match(r"^Startpoint: (\S+)", line):
            start = match.group(1)
        elif match := re.match(r"^Endpoint: (\S+)", line):
            end = match.group(1)
        elif match := re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line):
            if start is None or end is None or paths is None:
                raise SystemExit(f"unparsed path in {log}")
            paths.append((float(match.group(1)), start, end))
            start = end = None
    for name in ("reset", "data"):
        if not sections.get(name):
            raise SystemExit(f"no timed {name} path in {log}")
    return sections


def instance_unit(pin):
    head = pin.split("/", 1)[0] if "/" in pin else ""
    for part in reversed(head.split(".")):
        if part.startswith("u_"):
            return part[2:]
    return "top level"


def main():
    build = Path(sys.argv[1])
    units = set(sys.argv[2:])
    cells, area, instances, macros = area_table(build, units)
    print(f"{'unit':<12} {'instances':>9} {'cells':>9} {'macros':>6} {'area_um2':>12}")
    for unit in sorted(cells, key=lambda name: (name == "top level", name)):
        print(f"{unit:<12} {instances[unit]:>9} {cells[unit]:>9} {macros[unit]:>6} "
              f"{area[unit]:>12.1f}")
    print(f"{'total':<12} {'':>9} {sum(cells.values()):>9} {sum(macros.values()):>6} "
          f"{sum(area.values()):>12.1f}")

    sections = timing(build)
    if sections is None:
        print("timing not run")
        return
    failing = []
    for name in ("data", "reset"):
        paths = sections[name]
        worst = min(paths)
        print(f"worst {name} path slack {worst[0]:.1f} ps: {worst[1]} -> {worst[2]}")
        crossing = [path for path in paths if instance_unit(path[1]) != instance_unit(path[2])]
        if name == "data" and crossing:
            slack, start, end = min(crossing)
            print(f"worst reported data path between units {slack:.1f} ps: {start} -> {end}")
        failing += [(name,) + path for path in paths if path[0] < 0]
    for name, slack, start, end in sorted(failing, key=lambda item: item[1]):
        print(f"VIOLATED {name} {slack:.1f} {start} -> {end}")
    if failing:
        sys.exit(1)


if __name__ == "__main__":
    main()
