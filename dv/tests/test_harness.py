"""Harness self-test against the mtp_dfe stand-in."""

import simrun
from mtp_harness import sources


def test_harness():
    simrun.run(
        "mtp_tb",
        "tb_harness",
        sources(),
        "harness",
        parameters={"NumChains": 4, "SelfTest": 1},
        test_dir=simrun.BUILD / "harness",
    )
