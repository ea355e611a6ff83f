"""Unit tests of the AXI manager."""

import simrun

HERE = simrun.ROOT / "dv" / "units" / "dma"


def sources():
    rtl = simrun.RTL
    return ([rtl / "pkg" / "mtp_pkg.sv", rtl / "common" / "mtp_fifo.sv",
             rtl / "common" / "mtp_ram_sp.sv"]
            + simrun.read_filelist("cap/cap.f") + simrun.read_filelist("dma/dma.f")
            + [HERE / "tb_dma_top.sv"])


def test_dma_export():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma",
               testcase=["dma_export_regions", "dma_export_outstanding", "dma_export_refused"])


def test_dma_errors():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma",
               testcase=["dma_export_write_error", "dma_import_read_error"])


def test_dma_import():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma", testcase="dma_import_lut")


def test_dma_import_pulse():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma",
               testcase=["dma_import_pulse", "dma_import_pulse_error"])


def test_dma_import_coef():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma", testcase="dma_import_coef")


def test_dma_reset():
    simrun.run("tb_dma_top", "tb_dma", sources(), "dma", testcase="dma_reset_mid_transfer")
