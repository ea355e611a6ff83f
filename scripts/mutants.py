#!/usr/bin/env python3
"""Draw, run and count the one-line RTL mutants listed in dv/mutants.tsv."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
NODES = ROOT / "dv" / "mutants_nodes.tsv"
RESULTS = ROOT / "build" / "mutants" / "results.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed list of operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r">>>", ">>"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=[\s(])!(?=[\w(])", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"'0", "'1"),
    (r"(?<=\s)\+ 1\b", "+ 2"),
]

# Rows that left the table because their line was deleted; their numbers are not reused
RETIRED = ["06", "07", "16", "26", "28", "33", "47", "48"]

CONTROL = re.compile(
    r"\b(if|case|valid|ready|state|count|enable|marker|strobe|bank|pointer|ptr|busy|pending|"
    r"grant|request|urgent|blocked|credit|window|slot|owner|phase|start|done|error|last)\w*",
    re.IGNORECASE,
)


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    header = (
        "# Deliberate test bugs: each row is a one-line fault applied to a copy of rtl/ and run\n"
        "# against its catching test, which must fail. Rows are only added, never edited.\n"
    )
    with TABLE.open("w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(unit, since):
    """Line numbers of each file of a unit that are new since a revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", since, "--", f"rtl/{unit}"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout
    added = {}
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and current:
            span = re.search(r"\+(\d+)(?:,(\d+))?", line.split("@@")[1])
            first, count = int(span.group(1)), int(span.group(2) or "1")
            added.setdefault(current, set()).update(range(first, first + count))
    return added


def candidate_lines(unit, since=None):
    """Statement lines of a unit's RTL outside assertions and comments, or only those new since a revision."""
    found = []
    added = added_lines(unit, since) if since else None
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        in_checks = False
        source = path.read_text().splitlines()
        for number, text in enumerate(source, start=1):
            stripped = text.strip()
            # An elaboration check is an assertion too
            if number < len(source) and source[number].strip().startswith(("$error", "$fatal")):
                continue
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            code = stripped.split("//")[0]
            if not code or code.startswith(("import", "module", "endmodule", "localparam", "parameter")):
                continue
            if not any(token in code for token in ("<=", "=", "if (", "case")):
                continue
            if operator_for(code) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            if added is not None and number not in added.get(path.relative_to(ROOT).as_posix(), ()):
                continue
            found.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return found


def operator_for(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return pattern, replacement
    return None


def shuf(items, count):
    if count <= 0 or not items:
        return []
    numbered = "\n".join(str(index) for index in range(len(items)))
    picked = subprocess.run(
        ["shuf", "-n", str(count)], input=numbered, capture_output=True, text=True, check=True
    ).stdout.split()
    return [items[int(index)] for index in picked]


def draw(unit, share, test, replace=False, since=None, file_tests=()):
    rows = read_table()
    if any(row["unit"] == unit for row in rows) and not (replace or since):
        sys.exit(f"{unit} already has rows; use --replace to draw for rows whose line is gone")
    lines = candidate_lines(unit, since)
    control = [line for line in lines if line[2] == "control"]
    data = [line for line in lines if line[2] == "data"]
    chosen = shuf(control, (share + 1) // 2) + shuf(data, share // 2)
    used = [int(row["id"][1:]) for row in rows] + [int(text) for text in RETIRED]
    next_id = 1 + max(used, default=0)
    for file, number, kind, text in chosen:
        pattern, replacement = operator_for(text)
        new = re.sub(pattern, replacement, text, count=1)
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "file": file,
                "line": str(number),
                "kind": kind,
                "old": text.strip(),
                "new": new.strip(),
                "test": next((target for name, target in file_tests if file.endswith(name)), test),
                "waiver": "",
            }
        )
        next_id += 1
    write_table(rows)


def folded(text):
    """Text with each run of white space made one space, so a line that the formatter realigned still matches."""
    return " ".join(text.split())


def locate(lines, index, old, reach=200):
    """The drawn line, or the nearest line with the same text if edits above it moved it."""
    matches = [number for number, text in enumerate(lines) if folded(text) == folded(old)]
    near = [number for number in matches if abs(number - index) <= reach]
    return min(near, key=lambda number: abs(number - index)) if near else None


def read_nodes():
    """Test case that catches each mutant, its seconds and the cocotb cases that caught it."""
    if not NODES.exists():
        return {}
    nodes = {}
    for line in NODES.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        identifier, node, seconds, cases = (line.split("\t") + [""])[:4]
        if identifier != "id":
            nodes[identifier] = (node, float(seconds), "" if cases == "-" else cases)
    return nodes


def prepare(row):
    """A copy of rtl/ with the mutant applied, or None when its line is gone."""
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None
    line = lines[index]
    if row["old"] in line:
        lines[index] = line.replace(row["old"], row["new"], 1)
    else:
        indent = line[: len(line) - len(line.lstrip())]
        lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work


def pytest(work, python, targets, options, timeout=1200, cases=""):
    env = dict(os.environ, MTP_RTL=str(work / "rtl"), MTP_BUILD=str(work / "build"))
    env.pop("MTP_COVERAGE", None)
    env.pop("MTP_CASES", None)
    if cases:
        env["MTP_CASES"] = cases
    # Its own process group, so that a time-out also ends the simulator
    process = subprocess.Popen(
        [python, "-m", "pytest", "-q", "-p", "no:cacheprovider", *options, *targets],
        cwd=ROOT,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    return process.returncode, output


def outcome_of(returncode, log):
    if "MTP_BUILD_FAILED" in log:
        return "build error"
    # pytest also exits with 1 when it cannot start, so a kill needs a failed test in its summary
    if returncode == 1 and re.search(r"\b\d+ failed\b", log):
        return "killed"
    if returncode == 0:
        return "survived"
    return f"error {returncode}"


def run_one(row, python, node=None, cases=""):
    try:
        return try_one(row, python, node, cases)
    except Exception as error:  # a mutant that cannot run fails
        return row["id"], f"error: {error}"


def try_one(row, python, node=None, cases=""):
    work = prepare(row)
    if work is None:
        return row["id"], "gone"
    # The case that caught the mutant when the node table was made runs first, narrowed to the
    # cocotb cases that failed then. Where it no longer fails, or has left the row's test
    # file, the whole file runs as the row says.
    targets = [(row["test"], "")]
    if node and node.startswith(row["test"] + "::"):
        targets.insert(0, (node, cases))
    logs = []
    try:
        for target, selection in targets:
            returncode, log = pytest(work, python, [target], ["-x"], cases=selection)
            logs.append(f"target {target}" + (f" cases {selection}" if selection else "") + f"\n{log}")
            outcome = outcome_of(returncode, log)
            if outcome in ("killed", "build error"):
                break
    except subprocess.TimeoutExpired:
        outcome = "timeout"
    (work / "pytest.log").write_text("\n".join(logs))
    return row["id"], outcome


def job_limit(jobs, jobs_file):
    """Mutants to run at once. CI raises the number in jobs_file once the tests end."""
    try:
        return max(1, int(jobs_file.read_text().split()[0]))
    except (AttributeError, OSError, ValueError, IndexError):
        return jobs


def run(jobs, only=None, jobs_file=None):
    rows = [row for row in read_table() if not only or row["id"] in only]
    nodes = read_nodes()
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    RESULTS.unlink(missing_ok=True)
    # Longest first, so the last mutants to start are short ones
    pending = sorted(rows, key=lambda row: -nodes.get(row["id"], ("", 1e6))[1])
    outcomes = {}
    running = set()
    with ThreadPoolExecutor(max_workers=max(jobs, os.cpu_count() or 1)) as pool:
        while pending or running:
            while pending and len(running) < job_limit(jobs, jobs_file):
                row = pending.pop(0)
                node, _, cases = nodes.get(row["id"], ("", 0.0, ""))
                running.add(pool.submit(run_one, row, sys.executable, node, cases))
            done, running = wait(running, timeout=10, return_when=FIRST_COMPLETED)
            for future in done:
                identifier, outcome = future.result()
                outcomes[identifier] = outcome
    with RESULTS.open("w") as handle:
        for row in rows:
            handle.write(f"{row['id']}\t{outcomes[row['id']]}\t{row['waiver']}\n")
            print(f"{row['id']} {row['unit']:6} {outcomes[row['id']]}")


def failing_cases(junit, times):
    """Failed test cases of a JUnit file, each with the seconds of its build and its runs, and
    the files of their cocotb results."""
    builds, runs, folders, results = {}, {}, {}, {}
    if times.exists():
        for line in times.read_text().splitlines():
            fields = line.split("\t")
            node, folder, _, _, _, build, run = fields[:7]
            builds[folder] = max(builds.get(folder, 0.0), float(build))
            runs[node] = runs.get(node, 0.0) + float(run)
            folders.setdefault(node, set()).add(folder)
            if len(fields) > 8:
                results.setdefault(node, []).append(times.parent / folder / fields[8])
    failed = {}
    for case in ElementTree.parse(junit).getroot().iter("testcase"):
        if any(child.tag in ("failure", "error") for child in case):
            node = case.get("classname").replace(".", "/") + ".py::" + case.get("name")
            if node in runs:
                failed[node] = runs[node] + sum(builds[folder] for folder in folders[node])
            else:
                failed[node] = float(case.get("time", 0))
    return failed, results


def failed_cocotb_cases(paths):
    """The quickest failed cocotb case (module.case) of the results files, with its seconds."""
    found = []
    for path in paths:
        try:
            root = ElementTree.parse(path).getroot()
        except (OSError, ElementTree.ParseError):
            continue
        for case in root.iter("testcase"):
            if any(child.tag in ("failure", "error") for child in case):
                found.append((float(case.get("time", 0)), f"{case.get('classname')}.{case.get('name')}"))
    return min(found)[1] if found else ""


def find_node(row, python):
    """Every case of the row's test file on the mutant; the quickest failing case and its seconds."""
    work = prepare(row)
    if work is None:
        return row["id"], None, "gone"
    junit = work / "junit.xml"
    try:
        returncode, log = pytest(work, python, [row["test"]], [f"--junitxml={junit}"], timeout=3600)
    except subprocess.TimeoutExpired:
        return row["id"], None, "timeout"
    (work / "pytest.log").write_text(log)
    outcome = outcome_of(returncode, log)
    if outcome != "killed":
        return row["id"], None, outcome
    failed, results = failing_cases(junit, work / "build" / "times.tsv")
    node = min(failed, key=failed.get)
    cases = narrow(row, python, work, node, failed_cocotb_cases(results.get(node, [])))
    return row["id"], (node, failed[node], cases), f"killed by {len(failed)} cases"


def narrow(row, python, work, node, cases):
    """The cocotb cases, where on their own they pass on the design and fail on the mutant."""
    if not cases:
        return ""
    clean = ROOT / "build" / "mutants" / f"{row['id']}_clean"
    if clean.exists():
        shutil.rmtree(clean)
    shutil.copytree(ROOT / "rtl", clean / "rtl")
    try:
        returncode, log = pytest(clean, python, [node], [], cases=cases)
        (clean / "pytest.log").write_text(log)
        if outcome_of(returncode, log) != "survived":
            return ""
        returncode, log = pytest(work, python, [node], [], cases=cases)
        (work / "narrowed.log").write_text(log)
    except subprocess.TimeoutExpired:
        return ""
    return cases if outcome_of(returncode, log) == "killed" else ""


def write_nodes(jobs, only=None):
    rows = [row for row in read_table() if not only or row["id"] in only]
    nodes = read_nodes()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        found = list(pool.map(lambda row: find_node(row, sys.executable), rows))
    for identifier, node, outcome in found:
        print(f"{identifier} {outcome}" + (f", quickest {node[0]} ({node[1]:.0f} s)" if node else "")
              + (f", narrowed to {node[2]}" if node and node[2] else ""))
        if node:
            nodes[identifier] = node
        else:
            nodes.pop(identifier, None)
    with NODES.open("w") as handle:
        handle.write(
            "# Generated by scripts/mutants.py nodes: the quickest case of each mutant's test file\n"
            "# that fails on the mutant, and its seconds there, which only order the runs. Cases\n"
            "# names the quickest cocotb case that failed in it, where alone it also passes on the\n"
            "# design and fails on the mutant, and the run is narrowed to it. A mutant without a\n"
            "# row, or whose case no longer fails, runs its whole test file.\n"
            "id\tnode\tseconds\tcases\n"
        )
        for identifier in sorted(nodes):
            node, seconds, cases = nodes[identifier]
            handle.write(f"{identifier}\t{node}\t{seconds:.1f}\t{cases or '-'}\n")


def count():
    rows = {row["id"]: row for row in read_table()}
    if not rows:
        print(0, 0)
        return
    if not RESULTS.exists():
        print(0, len(rows))
        return
    killed = failed = 0
    seen = set()
    for line in RESULTS.read_text().splitlines():
        identifier, outcome, waiver = (line.split("\t") + ["", ""])[:3]
        seen.add(identifier)
        if outcome == "killed" or (outcome == "survived" and waiver):
            killed += 1
        else:
            failed += 1
    failed += len(set(rows) - seen)
    print(killed, failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="draw a unit's share of mutants")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("share", type=int)
    draw_parser.add_argument("test", help="pytest node that must catch them")
    draw_parser.add_argument(
        "--replace", action="store_true", help="add rows in place of rows whose line is gone"
    )
    draw_parser.add_argument("--since", help="draw only from lines added since this revision")
    draw_parser.add_argument(
        "--file-test", action="append", default=[], metavar="FILE=TEST",
        help="the test for rows drawn in this file, in place of the unit's test",
    )
    run_parser = sub.add_parser("run", help="apply each mutant to a copy and run its test")
    run_parser.add_argument("--ci", action="store_true", help="use every core")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--jobs-file", type=Path, help="file whose number, when present, replaces --jobs")
    run_parser.add_argument("ids", nargs="*", help="run only these rows")
    nodes_parser = sub.add_parser("nodes", help="find the quickest catching test case of each mutant")
    nodes_parser.add_argument("--jobs", type=int, default=2)
    nodes_parser.add_argument("ids", nargs="*", help="search only for these rows")
    sub.add_parser("count", help="print killed and failed counts")
    args = parser.parse_args()
    if args.command == "draw":
        file_tests = [tuple(pair.split("=", 1)) for pair in args.file_test]
        draw(args.unit, args.share, args.test, args.replace, args.since, file_tests)
    elif args.command == "run":
        run(os.cpu_count() if args.ci else args.jobs, args.ids, args.jobs_file)
    elif args.command == "nodes":
        write_nodes(args.jobs, args.ids)
    else:
        count()


if __name__ == "__main__":
    main()
