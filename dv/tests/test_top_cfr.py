"""Top-level CFR tests on the full design."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "two_carriers_bit_exact",
    "par_and_evm_targets",
    "layout_change_with_new_pulse",
    "latency_stage_counts",
]

BUILD = "top_cfr"


@pytest.mark.parametrize("testcase", CASES)
def test_cfr(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_cfr",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
