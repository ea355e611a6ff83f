"""Adaptation captures, alignment and a 24-coefficient job against the model on the four-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = ["four_chain_captures_against_streams", "cross_term_job_24_coefficients"]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

# Shares the build of the four-chain adaptation test, which uses the same top and parameters
BUILD = "top_adapt_four"


def run(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / "model" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_adapt_model",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in CASES if c not in KNOWN])
def test_top_adapt_model(testcase):
    run(testcase)


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_top_adapt_model_known_issue(testcase):
        run(testcase)
