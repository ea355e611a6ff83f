"""Unit tests of the DUC, alone and as the two halves of a wide pair."""

from pathlib import Path

import simrun

HERE = Path(__file__).resolve().parent
SOURCES = [simrun.RTL / "pkg/mtp_pkg.sv", simrun.RTL / "pkg/mtp_coef_pkg.sv"]
SOURCES += simrun.read_filelist("duc/duc.f")


def test_duc():
    build = simrun.BUILD / "duc"
    build.mkdir(parents=True, exist_ok=True)
    simrun.run("mtp_duc", "tb_duc", SOURCES, "duc", extra_env={"DUC_FIGURES": str(build)})


def test_duc_pair():
    build = simrun.BUILD / "duc_pair"
    build.mkdir(parents=True, exist_ok=True)
    simrun.run("tb_duc_pair_top", "tb_duc_pair", SOURCES + [HERE / "tb_duc_pair_top.sv"], "duc_pair",
               extra_env={"DUC_FIGURES": str(build)})
