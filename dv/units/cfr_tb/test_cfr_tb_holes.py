"""CFR testbench cases for what the coverage run found unexercised."""

import simrun
from test_cfr_tb import SOURCES


def test_cfr_one_stage():
    simrun.run("mtp_cfr", "tb_cfr_tb_holes", SOURCES, "cfr_tb", testcase="one_stage")
