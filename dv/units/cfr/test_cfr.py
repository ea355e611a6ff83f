"""Unit tests of the CFR main path."""

import simrun

SOURCES = (
    [simrun.RTL / "pkg" / "mtp_pkg.sv"]
    + simrun.read_filelist("common/common.f")
    + simrun.read_filelist("cfr/cfr.f")
)


def test_cfr():
    simrun.run("mtp_cfr", "tb_cfr", SOURCES, "cfr")
