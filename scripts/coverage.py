#!/usr/bin/env python3
"""Merge the coverage data of an instrumented test run and check it against the targets."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from functools import lru_cache
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.tsv"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
TARGET = 90.0

# Arms of a decision: Verilator marks a plain if and a ?: as branch points, and the arms of an
# if/else-if chain and the items of a case as line points with these comments.
ARM_COMMENTS = {"if", "else", "elsif", "case"}


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith(("-F ", "-f ")):
            files += read_filelist(path.parent / line[3:].strip())
        elif line and not line.startswith("-"):
            local = path.parent / line
            files.append((local if local.exists() else RTL / line).resolve())
    return files


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{path.name}:{number}: cannot parse coverage line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def find_line(file, source, text, number):
    hits = [index for index, code in enumerate(source, 1) if text in code]
    if len(hits) != 1:
        raise SystemExit(f"{EXCLUSIONS.name}:{number}: '{text}' is on {len(hits)} lines of {file}")
    return hits[0]


def read_exclusions():
    """Rows of file, first line, last line and reason.

    The first line is given by a text found on exactly one line of the file, and the last by
    the next line from there that holds its text, or - for the first line alone.
    """
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = [cell.strip() for cell in line.split("\t")]
        if len(cells) != 4 or not all(cells):
            raise SystemExit(f"{EXCLUSIONS.name}:{number}: expected file, first, last and reason")
        file, first, last, reason = cells
        source = (RTL / file).read_text().splitlines()
        start = find_line(file, source, first, number)
        end = start
        if last != "-":
            after = [index for index in range(start, len(source) + 1) if last in source[index - 1]]
            if not after:
                raise SystemExit(f"{EXCLUSIONS.name}:{number}: '{last}' is not after line {start} of {file}")
            end = after[0]
        rows.append({"file": file, "lines": range(start, end + 1), "reason": reason, "used": 0})
    return rows


def read_cover_table():
    """Cover point names from the first column of the table under the Cover points heading."""
    text = TEST_PLAN.read_text()
    match = re.search(r"^Cover points\n[-~^=]+\n(.*?)(?=^\S[^\n]*\n[-~^=]+\n|\Z)", text, re.M | re.S)
    if not match:
        raise SystemExit(f"{TEST_PLAN.name} has no Cover points section")
    names = re.findall(r"^\s+\* - ``(c_\w+)``", match.group(1), re.M)
    if not names:
        raise SystemExit(f"{TEST_PLAN.name}: the Cover points table lists no point")
    return names


@lru_cache(maxsize=None)
def resolve(name):
    return Path(name).resolve()


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="simulation build folder that holds coverage/")
    parser.add_argument("--missed", action="store_true", help="list every missed line and branch")
    args = parser.parse_args()

    data = sorted((args.build / "coverage").glob("*.dat"))
    if not data:
        raise SystemExit(f"no coverage data under {args.build / 'coverage'}")
    report = args.build / "coverage_report"
    report.mkdir(parents=True, exist_ok=True)
    merged = report / "merged.dat"
    subprocess.run(
        ["verilator_coverage", "--write", str(merged), "--write-info", str(report / "merged.info")]
        + [str(path) for path in data],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    design = {path: path.relative_to(RTL).as_posix() for path in read_filelist(RTL / "mtp_dfe.f")}
    exclusions = read_exclusions()
    excluded_lines = {(row["file"], line): row for row in exclusions for line in row["lines"]}

    # Points of every instance and test fold onto their place in the source
    counts = defaultdict(int)
    spans = {}
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        if fields.get("t") == "user":
            covers[fields["o"]] += count
            continue
        file = design.get(resolve(fields["f"]))
        if file is None:
            continue
        key = (file, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        counts[key] += count
        spans[key] = parse_lines(fields.get("S", ""))

    missed = []
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for key, count in counts.items():
        file, line, _, kind, comment = key
        row = excluded_lines.get((file, line))
        if row:
            row["used"] += 1
            continue
        unit = file.split("/")[0]
        for number in spans[key]:
            lines[unit][(file, number)] = lines[unit].get((file, number), False) or count > 0
        if kind == "branch" or comment in ARM_COMMENTS:
            branches[unit][0] += count > 0
            branches[unit][1] += 1
        if args.missed and count == 0:
            missed.append(f"{file}:{line}: {comment}")

    for entry in sorted(missed, key=lambda text: (text.split(":")[0], int(text.split(":")[1]))):
        print(f"missed {entry}")

    # Figures
    failures = []
    print(f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(set(lines) | set(branches)):
        line_hit = sum(lines[unit].values())
        line_all = len(lines[unit])
        branch_hit, branch_all = branches[unit]
        total = [a + b for a, b in zip(total, (line_hit, line_all, branch_hit, branch_all))]
        print(f"{unit:8} {line_hit:>7}/{line_all:<7} {percent(line_hit, line_all):6.1f} "
              f"{branch_hit:>7}/{branch_all:<7} {percent(branch_hit, branch_all):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':8} {total[0]:>7}/{total[1]:<7} {line_total:6.1f} "
          f"{total[2]:>7}/{total[3]:<7} {branch_total:6.1f}")
    print(f"{len(data)} coverage files merged")
    for row in exclusions:
        print(f"excluded {row['file']}:{row['lines'].start}-{row['lines'].stop - 1}: {row['used']} points")

    # A unit with procedural code but no data was left out of the run
    for unit in sorted({file.split("/")[0] for file in design.values()} - set(lines)):
        if any("always" in (RTL / file).read_text() for file in design.values() if file.startswith(unit + "/")):
            failures.append(f"unit {unit} has no coverage data")
    if line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f}% is below {TARGET}%")
    if branch_total < TARGET:
        failures.append(f"branch coverage {branch_total:.1f}% is below {TARGET}%")
    for row in exclusions:
        if not row["used"]:
            failures.append(f"exclusion at {row['file']}:{row['lines'].start} matches no coverage point")

    # Cover points
    try:
        table = read_cover_table()
    except SystemExit as error:
        failures.append(str(error))
        table = []
    for name in table:
        if name not in covers:
            failures.append(f"cover point {name} is not in the coverage data")
        elif covers[name] == 0:
            failures.append(f"cover point {name} was never hit")
        else:
            print(f"cover {name}: {covers[name]}")
    for name in sorted(set(covers) - set(table)):
        failures.append(f"cover point {name} has no row in the test plan")

    for failure in failures:
        print(f"FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
