"""Unit tests of the observation path on the capture memory."""

from pathlib import Path

import simrun

HERE = Path(__file__).resolve().parent


def sources():
    return ([simrun.RTL / "pkg" / "mtp_pkg.sv",
             simrun.RTL / "common" / "mtp_fifo.sv",
             simrun.RTL / "common" / "mtp_ram_sp.sv"]
            + simrun.read_filelist("cap/cap.f")
            + simrun.read_filelist("obs/obs.f")
            + [HERE / "tb_obs_top.sv"])


def run(testcase):
    simrun.run("tb_obs_top", "tb_obs", sources(), "obs", testcase=testcase)


def test_obs_words():
    run(["obs_basic", "obs_long_slow_writers", "obs_max_length"])


def test_obs_screening():
    run(["obs_dc_marks", "obs_flatline", "obs_ratio"])


def test_obs_control():
    run(["obs_marker", "obs_no_slot", "obs_reset"])
