"""Build and run one cocotb testbench on Verilator."""

import fcntl
import hashlib
import itertools
import os
import re
import shutil
import time
from pathlib import Path
from xml.etree import ElementTree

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

# Verilator emits long stretches of logic as one C++ function, and g++ took over 17 minutes on
# one such function of the four-chain top. Functions are split at 2,000 statements.
BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-WIDTHEXPAND",
    "-Wno-WIDTHTRUNC",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
    "--output-split-cfuncs",
    "2000",
]

# The cocotb runner makes every signal public, which keeps Verilator from optimizing and made
# the top-level simulations several times slower. A testbench sees the signals of its top and
# those listed here. The unit tests of these tops read deeper into the hierarchy, so their
# builds keep every signal public. The packages stay public too, because Verilator drops the
# line coverage of a package function that it can fold.
VISIBLE = {
    "mtp_tb": [("mtp_align", "*"), ("mtp_coef", "*"), ("mtp_cfg", "*"), ("mtp_ram_sp", "words")],
    "tb_cfr_stage_top": [("mtp_cfr_stage", "alloc"), ("mtp_cfr_generator", "play_q")],
}
ALL_PUBLIC = {"mtp_cfr", "mtp_coef", "tb_solve_top"}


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
    testcase = narrowed(test_module, testcase)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        case = re.sub(r"[^A-Za-z0-9_]+", "_", str(testcase or "all")).strip("_")[:80]
        name = f"{build_name}-{test_module}-{case}-{os.getpid()}-{next(_run_number)}.dat"
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_DIR / name}")
        sources = list(sources) + cover_sources(sources)
    build_dir = shared_build_dir(build_name, toplevel, sources, parameters, defines)
    build_dir.mkdir(parents=True, exist_ok=True)
    if toplevel not in ALL_PUBLIC:
        sources = [visible_config(build_dir, toplevel)] + list(sources)
    runner = get_runner("verilator")
    start = time.monotonic()
    try:
        # Tests that share a build folder may run in parallel, so one builds while the others wait.
        with open(build_dir / ".lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            locked = time.monotonic()
            build(runner, sources, toplevel, parameters, build_dir, defines)
    except BaseException:
        # The mutation runner tells a build failure from a caught fault by this line.
        print("MTP_BUILD_" + "FAILED")
        raise
    built = time.monotonic()
    results = build_dir / f"results_{test_module}_{os.getpid()}_{next(_run_number)}.xml"
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=test_dir or Path(test_module_dir(test_module)),
            plusargs=plusargs,
            extra_env=extra_env or {},
            results_xml=str(results),
        )
    finally:
        log_times(build_dir, test_module, testcase, locked - start, built - locked,
                  time.monotonic() - built, results)
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"
    if testcase is not None:
        # cocotb passes the names on as a filter, which drops a misspelled one without a word.
        names = [testcase] if isinstance(testcase, str) else list(testcase)
        names = [name.strip() for entry in names for name in entry.split(",") if name.strip()]
        ran = [case.get("name") for case in ElementTree.parse(results).getroot().iter("testcase")]
        missing = sorted(set(names) - set(ran))
        assert not missing, f"requested cocotb tests did not run: {', '.join(missing)}"
        assert total == len(names), f"{total} cocotb tests ran for {len(names)} requested: {', '.join(ran)}"


def narrowed(test_module, testcase):
    """The cases of MTP_CASES (module.case, comma separated) that this run would have run.

    The mutant runner sets it to the cases that caught a mutant. A run that holds none of
    them runs as it stands, so a narrowed selection never turns into an empty one.
    """
    wanted = [entry.strip() for entry in os.environ.get("MTP_CASES", "").split(",") if entry.strip()]
    names = [name.split(".", 1)[1] for name in wanted if name.startswith(test_module + ".")]
    if not names:
        return testcase
    if testcase is None:
        return names
    requested = [testcase] if isinstance(testcase, str) else list(testcase)
    requested = [name.strip() for entry in requested for name in entry.split(",") if name.strip()]
    kept = [name for name in requested if name in names]
    return kept or testcase


def shared_build_dir(build_name, toplevel, sources, parameters, defines):
    """The build folder of the first test that asked for this top, source list, parameters and
    defines, so that tests with the same build share it whatever name they give."""
    key = repr((toplevel, [str(Path(source).resolve()) for source in sources],
                sorted((parameters or {}).items()), sorted((defines or {}).items()), BUILD_ARGS, COVERAGE))
    digest = hashlib.sha1(key.encode()).hexdigest()[:12]
    suffix = "_cov" if COVERAGE else ""
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / ".builds.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        registry = BUILD / "builds.tsv"
        folders = {}
        if registry.exists():
            folders = dict(line.split("\t") for line in registry.read_text().splitlines() if line)
        if digest not in folders:
            folder = build_name + suffix
            if folder in folders.values():
                folder = f"{build_name}_{digest[:8]}{suffix}"
            with open(registry, "a") as handle:
                handle.write(f"{digest}\t{folder}\n")
            folders[digest] = folder
    return BUILD / folders[digest]


def visible_config(build_dir, toplevel):
    """Verilator configuration file that makes the signals the tests read public."""
    path = build_dir / "visible.vlt"
    signals = [(toplevel, "*"), ("*_pkg", "*")] + VISIBLE.get(toplevel, [])
    text = "`verilator_config\n" + "".join(
        f'public_flat_rw -module "{module}" -var "{variable}"\n' for module, variable in signals)
    if not path.exists() or path.read_text() != text:
        with open(build_dir / ".lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            path.write_text(text)
    return path


def log_times(build_dir, test_module, testcase, wait, build_seconds, run_seconds, results):
    """One line per run in BUILD/times.tsv: lock wait, build and run seconds, simulated
    microseconds and the cocotb results file."""
    simulated = 0.0
    try:
        for case in ElementTree.parse(results).getroot().iter("testcase"):
            for item in case.iter("property"):
                if item.get("name") == "sim_time_duration":
                    simulated += float(item.get("value"))
    except (OSError, ElementTree.ParseError, TypeError, ValueError):
        simulated = -1.0
    node = os.environ.get("PYTEST_CURRENT_TEST", "-").rsplit(" (", 1)[0]
    case = testcase if isinstance(testcase, str) or testcase is None else ",".join(testcase)
    line = (f"{node}\t{build_dir.name}\t{test_module}\t{case or 'all'}\t{wait:.1f}"
            f"\t{build_seconds:.1f}\t{run_seconds:.1f}\t{simulated / 1e3:.1f}\t{results.name}\n")
    with open(BUILD / "times.tsv", "a") as handle:
        handle.write(line)


def cover_sources(sources):
    """Bind files of the cover points, each added only when its target module is compiled."""
    names = {Path(source).stem for source in sources}
    return [path for path in sorted(COVER_DIR.glob("*_cover.sv")) if path.stem[: -len("_cover")] in names]


def test_module_dir(test_module):
    import importlib.util

    spec = importlib.util.find_spec(test_module)
    return Path(spec.origin).parent


def build(runner, sources, toplevel, parameters, build_dir, defines=None):
    # Every build compiles the same Verilator runtime files, which ccache then keeps
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_dir=build_dir,
        build_args=BUILD_ARGS
        + (["--coverage-line", "--coverage-user"] if COVERAGE else [])
        + ([] if toplevel in ALL_PUBLIC else ["--no-public-flat-rw"]),
        timescale=("1ns", "1ps"),
    )
