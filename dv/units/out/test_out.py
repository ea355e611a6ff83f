"""Unit tests of the output stage."""

import simrun

HERE = simrun.ROOT / "dv" / "units" / "out"
SOURCES = (
    [simrun.RTL / "pkg" / "mtp_pkg.sv", simrun.RTL / "common" / "mtp_delay.sv", simrun.RTL / "common" / "mtp_sync2.sv"]
    + simrun.read_filelist("out/out.f")
)


def test_out():
    simrun.run("mtp_out", "tb_out", SOURCES, "out")


def test_out_pair():
    simrun.run("tb_out_pair_top", "tb_out_pair", SOURCES + [HERE / "tb_out_pair_top.sv"], "out_pair")
