#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal and check that its test bug is caught."""

import argparse
import configparser
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FORMAL = ROOT / "dv" / "formal"


def read_sby(path):
    """Sections of an sby file as lists of lines."""
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line.strip())
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is not None and line.strip() and not line.strip().startswith("#"):
            sections[current].append(line.strip())
    return sections


def describe(sby):
    """Engine and depth of a proof as the sby file states them."""
    sections = read_sby(sby)
    if "tasks" in sections:
        raise ValueError(f"{sby.name}: one task per sby file, [tasks] is not supported")
    options = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    engines = sections.get("engines", [])
    if len(engines) != 1:
        raise ValueError(f"{sby.name}: exactly one engine line is expected")
    engine = engines[0]
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "prove":
        reach = "unbounded" if engine.startswith("abc pdr") else f"unbounded (k={depth})"
    elif mode == "bmc":
        reach = f"bounded {depth}"
    else:
        raise ValueError(f"{sby.name}: mode {mode or 'missing'} is not a proof mode")
    return engine, reach


def run_sby(sby, workdir, limit):
    """Run one sby task; return its status word, seconds and log tail."""
    workdir.parent.mkdir(parents=True, exist_ok=True)
    env = {**os.environ, "TMPDIR": "/tmp"}
    start = time.monotonic()
    # Each sby gets its own process group, so a time-out ends its engines too.
    process = subprocess.Popen(
        ["sby", "-f", "-d", str(workdir), sby.name],
        cwd=sby.parent, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return "TIMEOUT", time.monotonic() - start, output
    seconds = time.monotonic() - start
    found = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = found[-1] if found else "ERROR"
    if status == "PASS" and process.returncode != 0:
        status = "ERROR"
    return status, seconds, output


def counterexample(workdir):
    """Counterexample traces of a run, leaving out failed induction steps."""
    return [path for path in workdir.glob("engine_*/trace*.vcd") if "induct" not in path.name]


def failing_check(output):
    """Name and step of the first failed assertion, where the engine reports them."""
    match = re.search(r"failed assertion (\S+) at \S+ step (\d+)", output)
    if match:
        return match.group(1).split(".", 1)[-1].replace("\\", ""), match.group(2)
    match = re.search(r"failed at step (\d+)", output) or re.search(r"frame (\d+)", output)
    return "?", match.group(1) if match else "?"


def bug_rows(proof_dir):
    """Rows of bug.tsv, each a deliberate test bug: file, line, old text, new text."""
    rows = [line for line in (proof_dir / "bug.tsv").read_text().splitlines() if line.strip()]
    if not rows:
        raise ValueError(f"{proof_dir.name}/bug.tsv holds no row")
    for row in rows:
        if len(row.split("\t")) != 4:
            raise ValueError(f"{proof_dir.name}/bug.tsv: expected file, line, old text, new text")
    return [row.split("\t") for row in rows]


def apply_bug(copy_root, proof_dir, fields):
    """Edit the copy as one row of bug.tsv says; return a description of the edit."""
    name, line, old, new = fields
    target = copy_root / name
    if not target.is_relative_to(copy_root / "rtl") and not target.is_relative_to(copy_root / "dv"):
        raise ValueError(f"{proof_dir.name}/bug.tsv: {name} is outside rtl/ and dv/")
    lines = target.read_text().splitlines(keepends=True)
    index = int(line) - 1
    if not 0 <= index < len(lines) or old not in lines[index]:
        raise ValueError(f"{proof_dir.name}/bug.tsv: '{old}' is not on line {line} of {name}")
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    return f"{name}:{line}"


def proof_name(sby):
    """Folder name of a proof, with the task name where it differs."""
    folder = sby.parent.name
    return folder if sby.stem == folder else f"{folder}/{sby.stem}"


def prove(sby, build, limit):
    proof = proof_name(sby)
    engine, reach = describe(sby)
    status, seconds, output = run_sby(sby, build / proof / "proof", limit)
    (build / proof / "proof.log").write_text(output)
    detail = "" if status == "PASS" else f"sby status {status}"
    return [proof, "proof", "PASS" if status == "PASS" else "FAIL", engine, reach,
            f"{seconds:.1f}", detail]


def bug_label(index, count):
    """Run name of a test bug: bug for a single row, bug1, bug2 and so on for several."""
    return "bug" if count == 1 else f"bug{index + 1}"


def try_bug(sby, build, limit, index=0):
    proof = proof_name(sby)
    engine, _ = describe(sby)
    rows = bug_rows(sby.parent)
    label = bug_label(index, len(rows))
    scratch = build / proof / label
    if scratch.exists():
        shutil.rmtree(scratch)
    shutil.copytree(ROOT / "rtl", scratch / "rtl")
    shutil.copytree(FORMAL, scratch / "dv" / "formal")
    where = apply_bug(scratch, sby.parent, rows[index])
    copy = scratch / "dv" / "formal" / sby.parent.name / sby.name
    workdir = scratch / "run"
    status, seconds, output = run_sby(copy, workdir, limit)
    (build / proof / f"{label}.log").write_text(output)
    traces = counterexample(workdir)
    caught = status == "FAIL" and bool(traces)
    if caught:
        check, step = failing_check(output)
        detail = f"{where} caught by {check}"
        reach = f"counterexample at step {step}"
    else:
        detail = f"{where} not caught, sby status {status}" + ("" if traces else ", no trace")
        reach = "-"
    return [proof, label, "PASS" if caught else "FAIL", engine, reach, f"{seconds:.1f}", detail]


def guarded(function, sby, build, limit, kind, *extra):
    try:
        return function(sby, build, limit, *extra)
    except Exception as error:  # a proof that cannot run fails
        return [proof_name(sby), kind, "FAIL", "-", "-", "0.0", f"could not run: {error}"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"), help="output folder")
    parser.add_argument("--jobs", type=int, default=2, help="sby runs in parallel")
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="wall-clock limit of one sby run in seconds")
    parser.add_argument("--only", nargs="*", default=[], help="proof folders to run")
    parser.add_argument("--no-bugs", action="store_true",
                        help="run the proofs only (the run then fails, because no bug was tried)")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    proofs = sorted(FORMAL.glob("*/*.sby"))
    if args.only:
        proofs = [sby for sby in proofs if sby.parent.name in args.only]
        missing = set(args.only) - {sby.parent.name for sby in proofs}
        if missing:
            print(f"no proof folder for: {' '.join(sorted(missing))}")
            return 1
    if not proofs:
        print("no proofs found under dv/formal")
        return 1
    if shutil.which("sby") is None:
        print("sby is not on the PATH")
        return 1

    work = [(prove, sby, "proof", ()) for sby in proofs]
    if not args.no_bugs:
        for sby in proofs:
            try:
                count = len(bug_rows(sby.parent))
            except Exception:  # reported by the run of the first row
                count = 1
            work += [(try_bug, sby, bug_label(index, count), (index,)) for index in range(count)]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(guarded, function, sby, build, args.timeout, kind, *extra)
                   for function, sby, kind, extra in work]
        rows = [future.result() for future in futures]

    rows.sort(key=lambda row: (row[0], row[1] != "proof", row[1]))
    header = ["proof", "run", "result", "engine", "depth", "seconds", "detail"]
    with open(build / "summary.tsv", "w") as summary:
        summary.write("\t".join(header) + "\n")
        for row in rows:
            summary.write("\t".join(row) + "\n")
    for row in rows:
        print(f"{row[2]:4}  {row[0]:16} {row[1]:5}  {row[3]:14} {row[4]:32} {row[5]:>7} s  {row[6]}")

    failed = [row for row in rows if row[2] != "PASS"]
    if args.no_bugs:
        print("test bugs were not run (--no-bugs)")
        return 1
    print(f"{len(rows) - len(failed)} of {len(rows)} runs passed, summary in {build / 'summary.tsv'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
