"""Top-level transmit and control tests on the full design."""

import pytest

import simrun
from mtp_harness import sources

TRANSMIT = [
    "one_carrier_bypass",
    "one_carrier_identity_lut",
    "four_chains_random_seed1",
    "four_chains_random_seed2",
    "four_chains_random_lut",
    "carrier_underflow",
    "latency_carriers_and_chains",
    "latency_cfr_stage_counts",
    "latency_lut_modes",
    "layout_change",
    "quick_commits_dr3",
    "image_rejection_and_nco_spurs",
    "out_sat_counts_samples",
    "out_sat_counts_both_samples",
    "out_sat_after_chain_disable",
]

CONTROL = [
    "register_reset_values",
    "register_access_types",
    "unmapped_and_read_only_errors",
    "reset_mid_traffic",
    "apb_in_first_cycle_after_reset",
]

BUILD = "top_tests"


def run(module, testcase):
    # Cases share one build and may run in parallel, so each gets its own folder for the
    # harness files.
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module=module,
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", TRANSMIT)
def test_transmit(testcase):
    run("tb_transmit", testcase)


@pytest.mark.parametrize("testcase", CONTROL)
def test_control(testcase):
    run("tb_control", testcase)
