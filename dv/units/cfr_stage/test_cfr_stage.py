"""Unit test of one CFR cancellation stage with a behavioural pulse memory."""

import pytest

import simrun

SOURCES = [
    "pkg/mtp_pkg.sv",
    "common/mtp_delay.sv",
    "common/mtp_ram_1r1w.sv",
    "common/mtp_mag.sv",
    "common/mtp_recip.sv",
]


def sources():
    files = [simrun.RTL / f for f in SOURCES] + simrun.read_filelist("cfr/cfr.f")
    files.append(simrun.ROOT / "dv" / "units" / "cfr_stage" / "tb_cfr_stage_top.sv")
    return files


def test_cfr_stage():
    simrun.run("tb_cfr_stage_top", "tb_cfr_stage", sources(), "cfr_stage")


# Known issue: seven back-to-back pulses on one generator that all fetch their own row 0
# outrun its read slot. They need a bank switch between every two pulses, which commits
# that are at least one CFR depth apart never give.
@pytest.mark.xfail(
    strict=True,
    reason="known issue: the row fetch falls behind after seven back-to-back pulses that each fetch their own first row",
)
def test_cfr_stage_miss_chain_7():
    simrun.run("tb_cfr_stage_top", "tb_cfr_stage_chain", sources(), "cfr_stage")
