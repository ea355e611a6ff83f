"""Unit test of the half-band interpolator and predistorter."""

import pytest

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "pkg/mtp_coef_pkg.sv",
    "common/mtp_delay.sv",
    "common/mtp_mag.sv",
]

WIDE_CASES = [
    "wide_bypass_and_identity",
    "wide_cross_terms",
    "wide_bank_swaps_under_writes",
    "mode_changes_in_traffic",
    "wide_halfband_response",
]


def sources(top):
    rtl = simrun.RTL
    files = [rtl / f for f in SOURCES] + simrun.read_filelist("dpd/dpd.f")
    files.append(simrun.ROOT / "dv" / "units" / "dpd" / f"{top}.sv")
    return files


def test_dpd():
    simrun.run("tb_dpd_top", "tb_dpd", sources("tb_dpd_top"), "dpd")


@pytest.mark.parametrize("case", WIDE_CASES)
def test_dpd_wide(case):
    simrun.run("tb_dpd_pair_top", "tb_dpd_wide", sources("tb_dpd_pair_top"), "dpd_pair", testcase=case)
