"""Unit test of the adaptation engine."""

import pytest

import simrun

CASES = [
    "nmse_first_cycle_after_reset",
    "solve_nr_captures",
    "every_size_and_branch_pattern",
    "single_tone_and_silence_rejected",
    "abort_in_every_step",
    "reset_mid_solve",
    "ready_low_during_reset",
    "abort_with_delta_held",
    "layout_out_of_range",
    "tight_regularized_solves",
    "gram_bit_exact",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}


def sources():
    rtl = simrun.RTL
    files = [rtl / "pkg/mtp_pkg.sv"] + simrun.read_filelist("common/common.f") + simrun.read_filelist("adapt/adapt.f")
    unique = []
    for path in files:
        if path.resolve() not in [p.resolve() for p in unique]:
            unique.append(path)
    unique.append(simrun.ROOT / "dv" / "units" / "adapt" / "tb_adapt_top.sv")
    return unique


def test_adapt():
    simrun.run("tb_adapt_top", "tb_adapt", sources(), "adapt", testcase=[c for c in CASES if c not in KNOWN])


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_adapt_known_issue(testcase):
        simrun.run("tb_adapt_top", "tb_adapt", sources(), "adapt", testcase=testcase)
