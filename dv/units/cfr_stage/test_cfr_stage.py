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


def test_cfr_stage_switch_spacing(capfd):
    """Bank switches 255 samples apart, which would starve a generator's row queue after seven
    pulses, trip the stage's input check on the second switch."""
    with pytest.raises(Exception):
        simrun.run("tb_cfr_stage_top", "tb_cfr_stage_chain", sources(), "cfr_stage")
    out, err = capfd.readouterr()
    assert "a_bank_switch_spacing" in out + err, "the input check did not fire"
    assert "a_row_ready" not in out + err


def pair_sources():
    files = [simrun.RTL / f for f in SOURCES] + simrun.read_filelist("cfr/cfr.f")
    files.append(simrun.ROOT / "dv" / "units" / "cfr_stage" / "tb_cfr_stage_pair_top.sv")
    return files


def test_cfr_stage_wide_pair():
    simrun.run("tb_cfr_stage_pair_top", "tb_cfr_stage_wide", pair_sources(), "cfr_stage_pair")
