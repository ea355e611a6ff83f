"""Top-level PA protection tests on the full design."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "pin_fault_mid_traffic",
    "peak_over_power",
    "average_over_power",
    "ramp_steps_at_enable",
    "reset_with_latched_fault",
]

# One four-chain build serves every top-level test file
BUILD = "top_tests"


@pytest.mark.parametrize("testcase", CASES)
def test_pa(testcase):
    # Cases share one build and may run in parallel, so each gets its own folder for the
    # harness files.
    run_dir = simrun.BUILD / BUILD / "run" / "pa" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_pa",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
