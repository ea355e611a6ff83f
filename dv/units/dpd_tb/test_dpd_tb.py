"""Predistorter testbench: mtp_dpd against the stream model."""


import simrun

SOURCES = ([simrun.RTL / "pkg" / "mtp_pkg.sv", simrun.RTL / "pkg" / "mtp_coef_pkg.sv"]
           + simrun.read_filelist("common/common.f")
           + simrun.read_filelist("dpd/dpd.f"))


def run(testcase):
    simrun.run("mtp_dpd", "tb_dpd_tb", SOURCES, "dpd_tb", testcase=testcase)


def test_dpd_random_luts():
    run("random_luts_bypass_and_lut_modes")


def test_dpd_bank_swaps():
    run("bank_swaps_under_writes")


def test_dpd_latency():
    run("latency_every_mode")


def test_dpd_reset():
    run("reset_mid_traffic")


def test_dpd_write_in_first_clock_after_reset():
    run("write_in_first_clock_after_reset")


def run_pair(testcase):
    sources = SOURCES + [simrun.ROOT / "dv" / "units" / "dpd_tb" / "tb_dpd_pair.sv"]
    simrun.run("tb_dpd_pair", "tb_dpd_wide_tb", sources, "dpd_pair_tb", testcase=testcase)


def test_dpd_wide_owned_swaps():
    run_pair("wide_owned_swaps_under_writes")


def test_dpd_wide_reset():
    run_pair("wide_reset_mid_traffic")
