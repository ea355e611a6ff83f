"""Unit test of the half-band interpolator and predistorter."""

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "pkg/mtp_coef_pkg.sv",
    "common/mtp_delay.sv",
    "common/mtp_mag.sv",
]


def test_dpd():
    rtl = simrun.RTL
    sources = [rtl / f for f in SOURCES] + simrun.read_filelist("dpd/dpd.f")
    sources.append(simrun.ROOT / "dv" / "units" / "dpd" / "tb_dpd_top.sv")
    simrun.run("tb_dpd_top", "tb_dpd", sources, "dpd")
