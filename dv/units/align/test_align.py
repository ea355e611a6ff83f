"""Unit test of the alignment unit."""

import pytest

import simrun

CASES = [
    "first_cycle_job_and_clock_count",
    "integer_delays_full_range",
    "fractional_phases",
    "lag_ranges",
    "rejected_captures",
    "abort_in_every_phase",
    "abort_with_grants_withheld",
    "reset_mid_alignment",
    "stream_backpressure_and_replay",
    "two_jobs",
    "ready_low_during_reset",
    "longer_captures",
]

# Corners of the fine score comparison, run on their own because the abort sweeps are long
CORNER_CASES = [
    "fine_search_zero_energy",
    "abort_in_score_comparison",
    "abort_with_zero_energy_best",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}


def sources():
    rtl = simrun.RTL
    files = [rtl / "pkg/mtp_pkg.sv"] + simrun.read_filelist("common/common.f") + simrun.read_filelist("align/align.f")
    unique = []
    for path in files:
        if path.resolve() not in [p.resolve() for p in unique]:
            unique.append(path)
    unique.append(simrun.ROOT / "dv" / "units" / "align" / "tb_align_top.sv")
    return unique


def test_align():
    simrun.run("tb_align_top", "tb_align", sources(), "align", testcase=[c for c in CASES if c not in KNOWN])


def test_align_corners():
    simrun.run("tb_align_top", "tb_align", sources(), "align", testcase=[c for c in CORNER_CASES if c not in KNOWN])


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_align_known_issue(testcase):
        simrun.run("tb_align_top", "tb_align", sources(), "align", testcase=testcase)
