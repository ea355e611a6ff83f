"""Closed-loop adaptation on the four-chain build."""

import simrun
from mtp_harness import sources

BUILD = "top_adapt_four"


def test_four_chains_round_robin_under_export():
    run_dir = simrun.BUILD / BUILD / "run"
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run(
        toplevel="mtp_tb",
        test_module="tb_top_adapt_four",
        sources=sources(simrun.read_filelist("mtp_dfe.f")),
        build_name=BUILD,
        parameters={"NumChains": 4, "SelfTest": 0},
        testcase="four_chains_round_robin_under_export",
        test_dir=run_dir,
    )
