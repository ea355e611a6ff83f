"""Arbiter tests of mtp_cap against the model in arb_model."""

import simrun
from arb_model import ADAPT, EXPORT, FB, REF, ArbCfg, ArbState

SOURCES = [simrun.RTL / "pkg" / "mtp_pkg.sv"] + simrun.read_filelist("common/common.f") \
    + simrun.read_filelist("cap/cap.f")
TESTS = ["arb_random", "arb_export_share", "arb_reset", "arb_writer_tail"]


def grant_sequence(weights, requesting, cycles):
    """Round-robin grants of the model with no budget limit and no urgent writer."""
    arb = ArbState()
    cfg = ArbCfg(window=4096, weight=weights)
    grants = []
    for _ in range(cycles):
        active = requesting(grants)
        levels = [int(active[REF]), int(active[FB])]
        grant, _ = arb.step(cfg, levels, [active[ADAPT], active[EXPORT]])
        grants.append(grant)
    return grants


def test_model_round_robin_example():
    """The weighted round-robin example of the arbitration section, on the model alone."""
    everyone = lambda grants: [True] * 4
    assert grant_sequence([1, 1, 2, 2], everyone, 7) == [0, 1, 2, 3, 2, 3, 0]
    adapt_once = lambda grants: [True, True, ADAPT not in grants, True]
    assert grant_sequence([1, 1, 2, 2], adapt_once, 6) == [0, 1, 2, 3, 3, 0]


def test_cap_arb():
    simrun.run("mtp_cap", "tb_cap_arb", SOURCES, "cap_arb", testcase=TESTS, seed=7)
