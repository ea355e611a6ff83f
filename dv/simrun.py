"""Build and run one cocotb testbench on Verilator."""

import fcntl
import itertools
import os
import re
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("MTP_BUILD", ROOT / "build"))
RTL = Path(os.environ.get("MTP_RTL", ROOT / "rtl"))

# MTP_COVERAGE=1 instruments every build for line and user coverage, and each simulation writes
# its own data file under BUILD/coverage for scripts/coverage.py to merge.
COVERAGE = os.environ.get("MTP_COVERAGE", "0") not in ("", "0")
COVERAGE_DIR = BUILD / "coverage"
COVER_DIR = Path(__file__).resolve().parent / "cover"
_run_number = itertools.count()


def read_filelist(name):
    """Sources of an .f list under rtl/; a path is relative to the list's folder, or else to rtl/."""
    path = RTL / name
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith(("-F ", "-f ")):
            nested = (path.parent / line[3:].strip()).relative_to(RTL)
            files += read_filelist(str(nested))
        elif not line.startswith("-"):
            local = path.parent / line
            files.append(local if local.exists() else RTL / line)
    return files


def run(
    toplevel,
    test_module,
    sources,
    build_name,
    parameters=None,
    testcase=None,
    seed=1,
    test_dir=None,
    extra_env=None,
    defines=None,
):
    """Compile with assertions on and random initial state, run, fail on any failed test."""
    build_dir = BUILD / (build_name + "_cov" if COVERAGE else build_name)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        case = re.sub(r"[^A-Za-z0-9_]+", "_", str(testcase or "all")).strip("_")[:80]
        name = f"{build_name}-{test_module}-{case}-{os.getpid()}-{next(_run_number)}.dat"
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_DIR / name}")
        sources = list(sources) + cover_sources(sources)
    runner = get_runner("verilator")
    build_dir.mkdir(parents=True, exist_ok=True)
    try:
        # Tests that share a build folder may run in parallel, so one builds while the others wait.
        with open(build_dir / ".lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            build(runner, sources, toplevel, parameters, build_dir, defines)
    except BaseException:
        # The mutation runner tells a build failure from a caught fault by this line.
        print("MTP_BUILD_" + "FAILED")
        raise
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=test_dir or Path(test_module_dir(test_module)),
        plusargs=plusargs,
        extra_env=extra_env or {},
        results_xml=str(build_dir / f"results_{test_module}_{os.getpid()}.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"


def cover_sources(sources):
    """Bind files of the cover points, each added only when its target module is compiled."""
    names = {Path(source).stem for source in sources}
    return [path for path in sorted(COVER_DIR.glob("*_cover.sv")) if path.stem[: -len("_cover")] in names]


def test_module_dir(test_module):
    import importlib.util

    spec = importlib.util.find_spec(test_module)
    return Path(spec.origin).parent


def build(runner, sources, toplevel, parameters, build_dir, defines=None):
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_dir=build_dir,
        build_args=[
            "--assert",
            "-Wno-fatal",
            "-Wno-WIDTHEXPAND",
            "-Wno-WIDTHTRUNC",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-O2",
        ]
        + (["--coverage-line", "--coverage-user"] if COVERAGE else []),
        timescale=("1ns", "1ps"),
    )
