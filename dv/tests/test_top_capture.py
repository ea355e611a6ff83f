"""Top-level capture, export and import tests on the full design."""

import pytest

import simrun
from mtp_harness import sources

CAPTURE_UNITS = ("mtp_cfg", "mtp_obs", "mtp_cap", "mtp_dma")
IMPORT_UNITS = ("mtp_cfg", "mtp_dma", "mtp_dpd")

TESTS = {
    "capture_export_bit_exact": CAPTURE_UNITS,
    "full_load_window_256": CAPTURE_UNITS,
    "full_load_window_4096": CAPTURE_UNITS,
    "writer_budget_zero": CAPTURE_UNITS,
    "axi_backpressure_and_errors": CAPTURE_UNITS + ("mtp_dpd",),
    "lut_import_then_dpd_path": IMPORT_UNITS,
    "dr2_commit_during_slow_import": IMPORT_UNITS,
    "r2_5_commit_before_import_writes": IMPORT_UNITS,
    "dr7_length_change_with_owned_slots": CAPTURE_UNITS,
    "reset_mid_capture_and_export": CAPTURE_UNITS,
    "reference_after_reset_is_zero": ("mtp_cfg", "mtp_obs", "mtp_cap"),
    "screening_saturated_dropped_flatline": CAPTURE_UNITS,
    "commit_marker_discards_capture": CAPTURE_UNITS,
}

# One four-chain build serves every top-level test file
BUILD = "top_tests"


def missing_units(units):
    """Units whose module file is not in the top's file list yet."""
    names = {path.stem for path in simrun.read_filelist("mtp_dfe.f")}
    return [unit for unit in units if unit not in names]


@pytest.mark.parametrize("testcase", list(TESTS))
def test_capture(testcase):
    missing = missing_units(TESTS[testcase])
    if missing:
        pytest.fail(f"{testcase} cannot run: the top-level file list (mtp_dfe.f) does not contain "
                    f"{', '.join(missing)} yet", pytrace=False)
    # Cases share one build and may run in parallel, so each gets its own folder for the
    # harness files.
    run_dir = simrun.BUILD / BUILD / "run" / "capture" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_capture",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )
