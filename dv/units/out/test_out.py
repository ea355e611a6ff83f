"""Unit tests of the output stage."""

import simrun

SOURCES = (
    [simrun.RTL / "pkg" / "mtp_pkg.sv", simrun.RTL / "common" / "mtp_delay.sv", simrun.RTL / "common" / "mtp_sync2.sv"]
    + simrun.read_filelist("out/out.f")
)


def test_out():
    simrun.run("mtp_out", "tb_out", SOURCES, "out")
