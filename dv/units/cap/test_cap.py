"""Unit tests of the capture memory and arbiter."""

import simrun

RTL = simrun.RTL
SOURCES = [
    RTL / "pkg" / "mtp_pkg.sv",
    RTL / "common" / "mtp_fifo.sv",
    RTL / "common" / "mtp_ram_sp.sv",
] + simrun.read_filelist("cap/cap.f")


def test_cap_memory():
    simrun.run("mtp_cap", "tb_cap", SOURCES, "cap_memory", testcase="cap_memory_ports")


def test_cap_arbiter():
    simrun.run("mtp_cap", "tb_cap", SOURCES, "cap_arbiter",
               testcase=["cap_arbiter_random_a", "cap_arbiter_random_b"])


def test_cap_full_load():
    simrun.run("mtp_cap", "tb_cap", SOURCES, "cap_full_load", testcase="cap_full_load")


def test_cap_slots():
    simrun.run("mtp_cap", "tb_cap", SOURCES, "cap_slots",
               testcase=["cap_slots_length_change", "cap_slots_random"])

