"""Judge outcomes at 30 dB feedback SNR at the top level, on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "unchanged_bank_seed_81",
    "unchanged_bank_seed_82",
    "unchanged_bank_until_hold_seed_92",
    "slightly_worse_bank_seed_83",
    "slightly_worse_bank_seed_84",
    "worse_bank_seed_85",
    "worse_bank_seed_86",
    "worse_bank_long_captures_seed_89",
    "much_worse_bank_long_captures_seed_91",
    "better_bank_seed_87",
    "better_bank_seed_88",
    "better_bank_long_captures_seed_90",
    "just_worse_bank_seed_93",
    "just_worse_bank_long_captures_seed_94",
    "worse_bank_dropped_samples_seed_95",
    "hold_released_by_job_and_commit_seed_96",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

BUILD = "top_adapt"


def run(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_judge",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in CASES if c not in KNOWN])
def test_top_judge(testcase):
    run(testcase)


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_top_judge_known_issue(testcase):
        run(testcase)
