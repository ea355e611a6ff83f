"""Top-level tests on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

# The cases of tb_control and tb_transmit named here take the chain count from the harness
# and use chain 0 only, so they run unchanged on this build.
CASES = [
    ("tb_control", "register_reset_values"),
    ("tb_control", "register_access_types"),
    ("tb_control", "unmapped_and_read_only_errors"),
    ("tb_one_chain", "absent_chains_unmapped"),
    ("tb_one_chain", "absent_chain_underflow_bits"),
    ("tb_one_chain", "absent_chain_import_refused"),
    ("tb_transmit", "one_carrier_bypass"),
    ("tb_transmit", "one_carrier_identity_lut"),
    ("tb_transmit", "out_sat_counts_samples"),
    ("tb_transmit", "out_sat_counts_both_samples"),
    ("tb_transmit", "out_sat_after_chain_disable"),
    ("tb_control", "reset_mid_traffic"),
    ("tb_one_chain", "reset_mid_traffic_then_first_cycle_write"),
    ("tb_one_chain", "capture_loopback_export"),
]

BUILD = "top_one_chain"


@pytest.mark.parametrize("module, testcase", CASES, ids=[case for _, case in CASES])
def test_one_chain(module, testcase):
    # Cases share one build and may run in parallel, so each gets its own folder for the
    # harness files.
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module=module,
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
