"""Top-level directed tests of the job scheduler and the adaptation registers."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "adaptation_reset_state",
    "rejects_freeze_and_unfreeze",
    "capture_length_gate",
]

BUILD = "top_sched"


@pytest.mark.parametrize("testcase", CASES)
def test_sched(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_sched",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
