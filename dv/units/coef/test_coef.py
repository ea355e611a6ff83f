"""Unit test of the coefficient manager."""

import pytest

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_fifo.sv",
    "common/mtp_ram_1r1w.sv",
    "common/mtp_delay.sv",
    "common/mtp_fp_round.sv",
    "common/mtp_fp_add.sv",
    "common/mtp_fp_mul.sv",
    "common/mtp_fp_f2i16.sv",
]


CASES = [
    "first_access_after_reset",
    "judge_cases",
    "formation_boundary",
    "judge_boundary",
    "damping_and_lut_exact",
    "rejects_freeze_unfreeze",
    "mode_change_clear",
    "aborts_in_every_step",
    "abort_while_alignment_drains",
    "judge_abort_then_fast_job",
    "tx_change_at_accept",
    "tx_change_before_accept",
    "tx_change_while_queued",
    "pa_fault_cleared_before_accept",
    "enable_toggled_before_accept",
    "pa_fault_clears_hold",
    "identity_update",
    "commit_change_rolls_back",
    "import_and_readback",
    "import_during_job",
    "reset_in_mid_job",
    "random_jobs",
    "judge_sweep_chains",
]

# Known issues, each with its reason; these run on their own and are expected to fail
KNOWN = {}


def test_coef():
    rtl = simrun.RTL
    sources = [rtl / f for f in SOURCES] + simrun.read_filelist("coef/coef.f")
    simrun.run("mtp_coef", "tb_coef", sources, "coef", testcase=[c for c in CASES if c not in KNOWN])


if KNOWN:

    @pytest.mark.parametrize("testcase", [pytest.param(c, marks=pytest.mark.xfail(strict=True, reason=r))
                                          for c, r in KNOWN.items()])
    def test_coef_known_issue(testcase):
        rtl = simrun.RTL
        sources = [rtl / f for f in SOURCES] + simrun.read_filelist("coef/coef.f")
        simrun.run("mtp_coef", "tb_coef", sources, "coef", testcase=testcase)
