"""Unit tests of the CFR pulse store and the hard clipper."""

import simrun

HERE = simrun.ROOT / "dv" / "units" / "cfr_store"
PKG = simrun.RTL / "pkg" / "mtp_pkg.sv"
COMMON = simrun.read_filelist("common/common.f")


def test_cfr_clip():
    cfr = [simrun.RTL / "cfr" / name for name in ("mtp_cfr_marker.sv", "mtp_cfr_clip.sv")]
    simrun.run("tb_cfr_clip_top", "tb_cfr_store", [PKG] + COMMON + cfr + [HERE / "tb_cfr_clip_top.sv"],
               "cfr_clip", testcase=["clip_exact", "clip_reset"])


def test_cfr_pulse_store():
    sources = [PKG] + COMMON + [simrun.RTL / "cfr" / "mtp_cfr_pulse_store.sv"]
    simrun.run("mtp_cfr_pulse_store", "tb_cfr_store", sources, "cfr_pulse_store",
               testcase=["pulse_store_rows", "pulse_store_fill"])


def test_cfr_chain_pulse_write():
    sources = [PKG] + COMMON + simrun.read_filelist("cfr/cfr.f")
    simrun.run("mtp_cfr", "tb_cfr_store", sources, "cfr_chain", testcase="chain_pulse_write")
