"""A wide pair on the two-chain build against the transmit model."""

import pytest

import simrun
from mtp_harness import sources

CASES = ["wide_pair_bypass", "wide_pair_cfr_and_lut"]
BUILD = "top_two_chains"


@pytest.mark.parametrize("testcase", CASES)
def test_wide_model(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / "wide_model" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_wide_model",
        sources=sources(simrun.read_filelist("mtp_dfe_2ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 2, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
