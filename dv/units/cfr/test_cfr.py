"""Unit tests of the CFR main path."""

import simrun

SOURCES = [
    simrun.RTL / "pkg" / "mtp_pkg.sv",
    simrun.RTL / "common" / "mtp_delay.sv",
    simrun.RTL / "common" / "mtp_ram_1r1w.sv",
] + simrun.read_filelist("cfr/cfr.f")


def test_cfr():
    simrun.run("mtp_cfr", "tb_cfr", SOURCES, "cfr")
