"""Closed-loop adaptation corner cases on the one-chain build."""

import pytest

import simrun
from mtp_harness import sources

CASES = [
    "constant_envelope_pivot_freezes",
    "fully_dropped_capture_rejected",
    "layout_commit_marker_not_straddled",
    "writeback_reaches_pending_commit",
    "writeback_same_clock_as_commit",
    "adaptation_start_on_invalid_bank_refused",
    "owned_bank_after_bypass_cleared",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}

BUILD = "top_adapt"


def run(testcase):
    run_dir = simrun.BUILD / BUILD / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_adapt_corners",
        sources=sources(simrun.read_filelist("mtp_dfe_1ch.f")),
        build_name=BUILD,
        parameters={"NumChains": 1, "SelfTest": 0},
        testcase=testcase,
        test_dir=run_dir,
    )


@pytest.mark.parametrize("testcase", [c for c in CASES if c not in KNOWN])
def test_adapt_corners(testcase):
    run(testcase)


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_adapt_corners_known_issue(testcase):
        run(testcase)
