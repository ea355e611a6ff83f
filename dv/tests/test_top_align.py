"""Alignment at the top level, on the one-chain build, under full capture load."""

import pytest

import simrun
from mtp_harness import sources

CASES = ["align_job_under_full_load", "align_job_under_full_load_window_4096"]
UNITS = ("mtp_align", "mtp_adapt", "mtp_coef")

# Shares the build of the closed-loop tests, which use the same top and parameters
BUILD = "top_adapt"


@pytest.mark.parametrize("testcase", CASES)
def test_top_align(testcase):
    names = {path.stem for path in simrun.read_filelist("mtp_dfe_1ch.f")}
    missing = [unit for unit in UNITS if unit not in names]
    if missing:
        pytest.fail(f"{testcase} cannot run: mtp_dfe_1ch.f does not contain {', '.join(missing)} yet", pytrace=False)
    run_dir = simrun.BUILD / BUILD / "run" / "align" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_align",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
