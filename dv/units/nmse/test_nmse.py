"""Unit test of the NMSE task."""

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_fp_round.sv",
    "common/mtp_fp_add.sv",
    "common/mtp_fp_mul.sv",
    "common/mtp_fp_rsqrt_table.sv",
    "common/mtp_fp_rsqrt.sv",
    "common/mtp_fp_i2f.sv",
    "adapt/mtp_adapt_nmse.sv",
]


def test_nmse():
    sources = [simrun.RTL / f for f in SOURCES]
    sources.append(simrun.ROOT / "dv" / "units" / "nmse" / "tb_nmse_top.sv")
    simrun.run("tb_nmse_top", "tb_nmse", sources, "nmse")
