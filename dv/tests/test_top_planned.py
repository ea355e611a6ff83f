"""Review cases of the adaptation and capture at the top level, on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "delay_step_without_baseline",
    "noisy_unchanged_bank_held",
    "noisy_worse_bank_rolled_back",
    "commit_marker_across_capture_with_trial",
    "capture_length_change_during_solve",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

BUILD = "top_adapt"


def run(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_planned",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in CASES if c not in KNOWN])
def test_top_planned(testcase):
    run(testcase)


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_top_planned_known_issue(testcase):
        run(testcase)
