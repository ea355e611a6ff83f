"""CFR testbench: mtp_cfr with its pulse store against the CFR model."""

import simrun

SOURCES = ([simrun.RTL / "pkg" / "mtp_pkg.sv"]
           + simrun.read_filelist("common/common.f")
           + simrun.read_filelist("cfr/cfr.f"))


def run(testcase):
    simrun.run("mtp_cfr", "tb_cfr_tb", SOURCES, "cfr_tb", testcase=testcase)


def test_cfr_random_configs():
    run("random_configs_and_commits")


def test_cfr_generators_run_out():
    run("generators_run_out")


def test_cfr_two_nr_carriers():
    run("two_nr_carriers")


def test_cfr_bank_switches_straddled():
    run("bank_switches_straddled")


def test_cfr_bank_rewritten_after_switch():
    run("bank_rewritten_after_switch")


def test_cfr_wide_pair():
    sources = SOURCES + [simrun.ROOT / "dv" / "units" / "cfr_tb" / "tb_cfr_pair_top.sv"]
    simrun.run("tb_cfr_pair_top", "tb_cfr_tb_wide", sources, "cfr_tb_pair")
