"""Unit test of the coefficient manager."""

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_fifo.sv",
    "common/mtp_ram_1r1w.sv",
    "common/mtp_delay.sv",
    "common/mtp_fp_round.sv",
    "common/mtp_fp_add.sv",
    "common/mtp_fp_mul.sv",
    "common/mtp_fp_f2i16.sv",
]


def test_coef():
    rtl = simrun.RTL
    sources = [rtl / f for f in SOURCES] + simrun.read_filelist("coef/coef.f")
    simrun.run("mtp_coef", "tb_coef", sources, "coef")
