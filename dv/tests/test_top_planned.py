"""Review cases of the adaptation and capture at the top level, most of them on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "delay_step_without_baseline",
    "noisy_unchanged_bank_held",
    "noisy_worse_bank_rolled_back",
    "commit_marker_across_capture_with_trial",
    "capture_length_change_during_solve",
    "commit_late_in_capture",
    "pin_fault_cleared_before_take",
]

# A job queues only behind another chain's job, so this case runs on the four-chain build
FOUR_CHAIN_CASES = [
    "commit_while_job_queued",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

BUILD = "top_adapt"
BUILD_FOUR = "top_tests"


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


def run_four(testcase):
    run_dir = simrun.BUILD / BUILD_FOUR / "run" / "planned" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_planned",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD_FOUR,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in CASES if c not in KNOWN])
def test_top_planned(testcase):
    run(testcase)


if any(c in KNOWN for c in CASES):

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items() if c in CASES])
    def test_top_planned_known_issue(testcase):
        run(testcase)


@pytest.mark.parametrize("testcase", [c for c in FOUR_CHAIN_CASES if c not in KNOWN])
def test_top_planned_four(testcase):
    run_four(testcase)


if any(c in KNOWN for c in FOUR_CHAIN_CASES):

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=KNOWN[c]))
                                          for c in FOUR_CHAIN_CASES if c in KNOWN])
    def test_top_planned_four_known_issue(testcase):
        run_four(testcase)
