"""Unit tests of one CFR stage for cases that the coverage run found unexercised."""

import simrun
from test_cfr_stage import sources


def test_cfr_stage_holes():
    simrun.run("tb_cfr_stage_top", "tb_cfr_stage_holes", sources(), "cfr_stage")
