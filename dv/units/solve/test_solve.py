"""Unit test of the Cholesky solver of the adaptation engine."""

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_ram_1r1w.sv",
    "common/mtp_fp_round.sv",
    "common/mtp_fp_add.sv",
    "common/mtp_fp_mul.sv",
    "common/mtp_fp_rsqrt_table.sv",
    "common/mtp_fp_rsqrt.sv",
    "adapt/mtp_adapt_solve_mem.sv",
    "adapt/mtp_adapt_solve_mac.sv",
    "adapt/mtp_adapt_solve_setup.sv",
    "adapt/mtp_adapt_solve.sv",
]


def test_solve():
    sources = [simrun.RTL / f for f in SOURCES]
    sources.append(simrun.ROOT / "dv" / "units" / "solve" / "tb_solve_top.sv")
    simrun.run("tb_solve_top", "tb_solve", sources, "solve")
