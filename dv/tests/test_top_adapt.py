"""Closed-loop adaptation tests on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "loop_delay_and_uncorrected_aclr",
    "no_job_before_request",
    "predistortion_target",
    "robustness_noise_and_impairments",
    "progress_under_noise",
    "singular_gram_freezes",
    "single_tone_rejected",
    "pa_fault_mid_adaptation",
    "flatline_and_saturation_capture",
    "layout_change_mid_stream",
    "gain_commit_during_correlation",
    "adaptation_off_during_bank_write",
    "over_power_during_trial",
    "failed_captures_during_trial",
    "reset_mid_job",
]

BUILD = "top_adapt"


@pytest.mark.parametrize("testcase", CASES)
def test_adapt(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_adapt",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
