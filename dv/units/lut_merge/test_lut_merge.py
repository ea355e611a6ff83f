"""Unit test of the top-level LUT write merge."""

import pytest

import simrun

CASES = ["merge_under_backpressure", "turns_while_one_chain_stalls"]


def sources():
    return [simrun.RTL / "pkg/mtp_pkg.sv", simrun.RTL / "top/mtp_lut_wr_merge.sv",
            simrun.ROOT / "dv/units/lut_merge/tb_lut_merge_top.sv"]


# Each seed also draws a new random initial state of the flops
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_lut_merge(seed):
    run_dir = simrun.BUILD / "lut_merge" / "run" / f"seed{seed}"
    run_dir.mkdir(parents=True, exist_ok=True)
    simrun.run("tb_lut_merge_top", "tb_lut_merge", sources(), "lut_merge", testcase=CASES, seed=seed,
               test_dir=run_dir)
