"""Top-level tests of the 400 MHz mode on the two-chain and the four-chain builds."""

import pytest

import simrun
from mtp_harness import sources

# The two-chain build holds one pair, and the four-chain build serves the mixed pairs
TWO_CHAINS = [
    "wide_pair_bypass_smoke",
    "wide_cfr_random_lut_bit_exact",
    "wide_par_and_evm_targets",
    "latency_wide_and_normal",
    "wide_image_rejection_and_nco_spurs",
    "wide_layout_change",
    "mode_change_rules",
    "mode_change_starts_clean",
    "bank_switches_and_imports_in_traffic",
    "pa_fault_lead_pin",
    "over_power_each_half",
    "partner_pin_ignored",
    "reset_in_wide_traffic",
    "queue_full_miss_w2",
    "mode_change_in_flight_w3",
    "partner_lut_import_refused_w4",
    "partner_pulse_import_in_use_refused",
    "average_block_sum_w9",
    "window_zero_w8",
    "wide_pulse_halves_w10",
    "wide_lead_adapt_refused_w6",
    "wide_out_sat_counts_samples",
]
FOUR_CHAINS = [
    "mixed_pairs_latency",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

BUILDS = {
    "two": ("mtp_dfe_2ch.f", 2, "top_two_chain"),
    # One four-chain build serves every top-level test file
    "four": ("mtp_dfe.f", 4, "top_tests"),
}


def run(testcase):
    filelist, chains, build = BUILDS["four" if testcase in FOUR_CHAINS else "two"]
    # Cases share one build and may run in parallel, so each gets its own folder for the
    # harness files.
    run_dir = simrun.BUILD / build / "run" / "wide" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_wide",
        sources=sources(simrun.read_filelist(filelist)),
        build_name=build,
        parameters={"NumChains": chains, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in TWO_CHAINS + FOUR_CHAINS if c not in KNOWN])
def test_top_wide(testcase):
    run(testcase)


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_top_wide_known_issue(testcase):
        run(testcase)
