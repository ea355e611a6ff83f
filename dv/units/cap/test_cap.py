"""Unit tests of the capture memory and arbiter."""

import os
import subprocess
from pathlib import Path

import simrun

HERE = Path(__file__).resolve().parent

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


def test_cap_arb_formal():
    """Deadline and no-overflow proof of the arbiter with SymbiYosys."""
    work = simrun.BUILD / "cap_arb_formal"
    work.parent.mkdir(parents=True, exist_ok=True)
    result = subprocess.run(
        ["sby", "-f", "-d", str(work), str(HERE / "cap_arb.sby")],
        cwd=HERE, capture_output=True, text=True, env={**os.environ, "TMPDIR": "/tmp"}, check=False,
    )
    assert result.returncode == 0 and "DONE (PASS" in result.stdout, result.stdout[-3000:]
