"""Unit test of the DUC."""

import simrun

SOURCES = [simrun.RTL / "pkg/mtp_pkg.sv", simrun.RTL / "pkg/mtp_coef_pkg.sv"]
SOURCES += simrun.read_filelist("duc/duc.f")


def test_duc():
    build = simrun.BUILD / "duc"
    build.mkdir(parents=True, exist_ok=True)
    simrun.run("mtp_duc", "tb_duc", SOURCES, "duc", extra_env={"DUC_FIGURES": str(build)})
