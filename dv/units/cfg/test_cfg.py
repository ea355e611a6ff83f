"""Unit tests of rtl/cfg."""

import simrun

SOURCES = [simrun.RTL / "pkg" / "mtp_pkg.sv"] + simrun.read_filelist("cfg/cfg.f")


def test_cfg():
    simrun.run("mtp_cfg", "tb_cfg", SOURCES, "cfg4", parameters={"NumChains": 4})


def test_cfg_one_chain():
    simrun.run("mtp_cfg", "tb_cfg", SOURCES, "cfg1", parameters={"NumChains": 1})


def test_cfg_sched():
    simrun.run("mtp_cfg", "tb_cfg_sched", SOURCES, "cfg4", parameters={"NumChains": 4})


def test_cfg_sched_one_chain():
    simrun.run("mtp_cfg", "tb_cfg_sched", SOURCES, "cfg1", parameters={"NumChains": 1})


def test_cfg_commit():
    simrun.run("mtp_cfg", "tb_cfg_commit", SOURCES, "cfg4", parameters={"NumChains": 4})


def test_cfg_commit_one_chain():
    simrun.run("mtp_cfg", "tb_cfg_commit", SOURCES, "cfg1", parameters={"NumChains": 1})


def test_cfg_wide():
    simrun.run("mtp_cfg", "tb_cfg_wide", SOURCES, "cfg4", parameters={"NumChains": 4})


def test_cfg_wide_two_chains():
    simrun.run("mtp_cfg", "tb_cfg_wide", SOURCES, "cfg2", parameters={"NumChains": 2})


def test_cfg_wide_one_chain():
    simrun.run("mtp_cfg", "tb_cfg_wide", SOURCES, "cfg1", parameters={"NumChains": 1},
               testcase=["pair_register", "mode_change_refusals"])
