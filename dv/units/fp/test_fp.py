"""Unit tests of the floating-point units."""

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_fp_round.sv",
    "common/mtp_fp_add.sv",
    "common/mtp_fp_mul.sv",
    "common/mtp_fp_rsqrt_table.sv",
    "common/mtp_fp_rsqrt.sv",
    "common/mtp_fp_i2f.sv",
    "common/mtp_fp_f2i16.sv",
]


def test_fp():
    sources = [simrun.RTL / f for f in SOURCES]
    sources.append(simrun.ROOT / "dv" / "units" / "fp" / "tb_fp_top.sv")
    simrun.run("tb_fp_top", "tb_fp", sources, "fp")
