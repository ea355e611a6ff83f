"""Unit tests of rtl/common."""

from pathlib import Path

import simrun
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
PKG = simrun.RTL / "pkg" / "mtp_pkg.sv"
# The floating-point units in the list import the package
COMMON = [PKG] + simrun.read_filelist("common/common.f")
MACROS = simrun.read_filelist("common/macros/macros.f")


def run_macro_view(toplevel, parameters, build_name, testcase):
    """Build with SYNTHESIS defined so that the RAM wrappers use their macros."""
    build_dir = simrun.BUILD / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=COMMON + MACROS,
        hdl_toplevel=toplevel,
        parameters=parameters,
        defines={"SYNTHESIS": 1},
        build_dir=build_dir,
        build_args=["--x-assign", "unique", "--x-initial", "unique", "-O2", "-Wno-fatal"],
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_common",
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=1,
        build_dir=build_dir,
        test_dir=HERE,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        results_xml=str(build_dir / "results_tb_common.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"


def test_fifo_depth5():
    simrun.run("tb_common_fifo", "tb_common", COMMON + [HERE / "tb_common_fifo.sv"], "fifo5",
               parameters={"Depth": 5}, testcase=["fifo_random", "fifo_full_throughput"])


def test_fifo_depth2():
    simrun.run("tb_common_fifo", "tb_common", COMMON + [HERE / "tb_common_fifo.sv"], "fifo2",
               parameters={"Depth": 2}, testcase=["fifo_random", "fifo_full_throughput"])


def test_ram_sp():
    simrun.run("mtp_ram_sp", "tb_common", COMMON, "ram_sp",
               parameters={"Width": 40, "Depth": 100}, testcase="ram_sp_random")


def test_ram_sp_macro_256x256():
    run_macro_view("mtp_ram_sp", {"Width": 256, "Depth": 256}, "ram_sp_256x256", "ram_sp_random")


def test_ram_sp_macro_256x64():
    run_macro_view("mtp_ram_sp", {"Width": 256, "Depth": 64}, "ram_sp_256x64", "ram_sp_random")


def test_ram_1r1w():
    simrun.run("mtp_ram_1r1w", "tb_common", COMMON, "ram_1r1w",
               parameters={"Width": 64, "Depth": 128}, testcase="ram_1r1w_random")


def test_ram_1r1w_macro():
    run_macro_view("mtp_ram_1r1w", {"Width": 64, "Depth": 128}, "ram_1r1w_128x64", "ram_1r1w_random")


def test_sync():
    simrun.run("tb_common_sync", "tb_common", COMMON + [HERE / "tb_common_sync.sv"], "sync",
               testcase="sync_and_reset")


def test_rst_tree():
    simrun.run("tb_common_rst_tree", "tb_common", COMMON + [HERE / "tb_common_rst_tree.sv"], "rst_tree",
               testcase="rst_tree_release")


def test_delay():
    simrun.run("tb_common_delay", "tb_common", COMMON + [HERE / "tb_common_delay.sv"], "delay",
               testcase="delay_lines")


def test_mag():
    simrun.run("mtp_mag", "tb_common", COMMON, "mag", testcase="mag_exact")


def test_recip():
    simrun.run("mtp_recip", "tb_common", COMMON, "recip", testcase="recip_exact")
