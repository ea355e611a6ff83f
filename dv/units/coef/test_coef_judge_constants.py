"""Unit test of the judge's 1 dB and 2 dB constants in the coefficient manager."""

import simrun
from test_coef import SOURCES


def test_coef_judge_constants():
    rtl = simrun.RTL
    sources = [rtl / f for f in SOURCES] + simrun.read_filelist("coef/coef.f")
    simrun.run("mtp_coef", "tb_coef_judge_constants", sources, "coef")
