"""Clock, reset, stream buffers and feedback source of the top-level testbench (mtp_tb)."""

import os
from dataclasses import dataclass
from enum import IntEnum
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from apb import ApbDriver
from axi_memory import AxiMemory

ROOT = Path(__file__).resolve().parents[2]
HARNESS = Path(__file__).resolve().parent
CLOCK_PS = 2712
DEPTH = 65536
FILE_NAME_BYTES = 256
RING_DEPTH = 2048
FEEDBACK_BITS = 14


class Command(IntEnum):
    NONE = 0
    PLAY_LOAD = 1
    GAP_LOAD = 2
    PLAY_START = 3
    RECORD_START = 4
    RECORD_DUMP = 5
    FEEDBACK_LOAD = 6
    NOISE_LOAD = 7
    DROP_LOAD = 8
    FEEDBACK_START = 9
    LOOP = 10


class FeedbackMode(IntEnum):
    OFF = 0
    FILE = 1
    FILE_LOOP = 2
    LOOPBACK = 3


def sources(design=()):
    """Package, design files, then the testbench files; design=() builds the stand-in only."""
    harness = ["mtp_tb_player.sv", "mtp_tb_recorder.sv", "mtp_tb_feedback.sv", "mtp_tb_pa_loop.sv", "mtp_tb.sv"]
    return (
        [ROOT / "rtl/pkg/mtp_pkg.sv"]
        + [Path(path) for path in design if Path(path).name != "mtp_pkg.sv"]
        + [HARNESS / "selftest/mtp_dfe_selftest.sv"]
        + [HARNESS / name for name in harness]
    )


def sign_extend(values, bits):
    values = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


@dataclass
class Recording:
    """One recorder dump; index k was sampled at harness cycle first_cycle + k unless a reset intervened."""

    first_cycle: int
    rst_n: np.ndarray
    valid: np.ndarray
    i0: np.ndarray
    q0: np.ndarray
    i1: np.ndarray
    q1: np.ndarray

    def samples(self, valid_only=True):
        """Complex samples in time order, sample 0 of each clock first."""
        pairs = np.stack([self.i0 + 1j * self.q0, self.i1 + 1j * self.q1], axis=1)
        if valid_only:
            pairs = pairs[self.valid.astype(bool)]
        return pairs.reshape(-1)


class Harness:
    def __init__(self, dut, workdir=None, seed=1):
        self.dut = dut
        self.clk = dut.clk
        self.recorders = len(dut.tb_rec_busy)
        self.chains = self.recorders - 1
        self.ports = len(dut.tb_play_busy)
        self.feedback_recorder = self.chains
        self.workdir = Path(workdir or os.getcwd()) / "harness_files"
        self.workdir.mkdir(parents=True, exist_ok=True)
        self.apb = ApbDriver(dut, seed=seed)
        self.axi = AxiMemory(dut, seed=seed + 1)
        dut.rst_n.value = 0
        dut.tb_cmd.value = Command.NONE
        dut.tb_cmd_mask.value = 0
        dut.tb_cmd_arg.value = 0
        dut.tb_cmd_flag.value = 0
        dut.tb_file.value = 0
        dut.pa_fault.value = 0
        dut.tb_loop_in.value = 0
        dut.tb_loop_in_count.value = 0
        self.set_loopback(delay=0, gain=1 << 14, shift=16)

    # Clock and reset

    def start_clock(self):
        return cocotb.start_soon(Clock(self.clk, CLOCK_PS, unit="ps").start())

    async def start(self, reset_cycles=8):
        """Start the clock and the AXI memory, switch the feedback source off, and reset."""
        # An asynchronous reset acts on its falling edge in simulation, and a random initial
        # rst_n may already be low at time 0. Make the edge before the first clock, so every
        # flop is in reset from the start, as a level-sensitive reset would be in silicon.
        self.dut.rst_n.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ps")
        self.start_clock()
        self.axi.start()
        await self.start_feedback(FeedbackMode.OFF)
        await self.reset(reset_cycles)

    async def reset(self, cycles=8, asynchronous=False):
        """Hold rst_n low for the given clocks and release it just after a rising edge.

        The caller's next APB access then starts its setup phase in the first
        clock out of reset. With asynchronous=True, rst_n falls mid-cycle.
        """
        await (FallingEdge(self.clk) if asynchronous else RisingEdge(self.clk))
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.clk)
        self.dut.rst_n.value = 1

    async def wait_cycles(self, cycles):
        """Wait about this many clocks with one timer and return just after a rising edge."""
        if cycles > 1:
            await Timer((cycles - 1) * CLOCK_PS + CLOCK_PS // 4, unit="ps")
        await RisingEdge(self.clk)

    def cycle(self):
        return int(self.dut.tb_cycle.value)

    # Commands

    def _file(self, name):
        path = self.workdir / name
        encoded = str(path).encode()
        if len(encoded) > FILE_NAME_BYTES:
            raise ValueError(f"harness file name longer than {FILE_NAME_BYTES} bytes: {path}")
        return path, int.from_bytes(encoded, "big")

    async def command(self, command, mask=0, arg=0, flag=0, file_value=0):
        dut = self.dut
        dut.tb_cmd.value = int(command)
        dut.tb_cmd_mask.value = mask
        dut.tb_cmd_arg.value = arg
        dut.tb_cmd_flag.value = flag
        dut.tb_file.value = file_value
        # Return after the falling edge, so the file work of the command edge has run.
        await RisingEdge(self.clk)
        await FallingEdge(self.clk)
        dut.tb_cmd.value = Command.NONE

    async def _load(self, command, name, lines, mask=0, arg=0):
        path, value = self._file(name)
        path.write_text("\n".join(lines) + "\n")
        await self.command(command, mask=mask, arg=arg, file_value=value)

    def _unpack(self, signal, index, width=32):
        return (int(signal.value) >> (width * index)) & ((1 << width) - 1)

    # Carrier players

    async def load_player(self, port, i, q, gaps=None):
        """Load port chain*2+carrier with samples; gaps[k]=1 lets one tready pass before sample k."""
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        if len(i) != len(q) or not 0 < len(i) <= DEPTH:
            raise ValueError(f"player needs 1 to {DEPTH} samples with I and Q of equal length")
        gaps = np.zeros(len(i), dtype=np.int64) if gaps is None else np.asarray(gaps, dtype=np.int64)
        if len(gaps) != len(i):
            raise ValueError("one gap bit per sample")
        words = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
        await self._load(Command.PLAY_LOAD, f"player{port}.hex", (f"{w:08x}" for w in words), 1 << port, len(i))
        await self._load(Command.GAP_LOAD, f"gaps{port}.hex", (f"{g & 1:x}" for g in gaps), 1 << port)

    async def start_players(self, ports, repeat=False):
        """Start the players; with repeat they go back to sample 0 after the last one."""
        mask = 0
        for port in ports:
            mask |= 1 << port
        await self.command(Command.PLAY_START, mask=mask, flag=int(repeat))

    def player_status(self, port):
        """(busy, accepted transfers, cycle of the first accepted transfer)."""
        busy = (int(self.dut.tb_play_busy.value) >> port) & 1
        return (
            bool(busy),
            self._unpack(self.dut.tb_play_accepted, port),
            self._unpack(self.dut.tb_play_first, port),
        )

    async def wait_players(self, ports, max_cycles, step=4096):
        waited = 0
        while any(self.player_status(port)[0] for port in ports):
            if waited >= max_cycles:
                raise TimeoutError(f"players {list(ports)} still busy after {waited} clocks")
            await self.wait_cycles(step)
            waited += step

    # Recorders

    async def start_recorders(self, indices, count, on_valid=False):
        """Record count clocks, from the next clock or from the first clock with valid high."""
        if not 0 < count <= DEPTH:
            raise ValueError(f"recorders hold 1 to {DEPTH} clocks")
        mask = 0
        for index in indices:
            mask |= 1 << index
        await self.command(Command.RECORD_START, mask=mask, arg=count, flag=int(on_valid))

    def recorder_status(self, index):
        """(busy, clocks recorded, cycle of the first recorded clock)."""
        busy = (int(self.dut.tb_rec_busy.value) >> index) & 1
        return (
            bool(busy),
            self._unpack(self.dut.tb_rec_recorded, index),
            self._unpack(self.dut.tb_rec_first, index),
        )

    async def wait_recorders(self, indices, max_cycles, step=4096):
        waited = 0
        while any(self.recorder_status(index)[0] for index in indices):
            if waited >= max_cycles:
                raise TimeoutError(f"recorders {list(indices)} still busy after {waited} clocks")
            await self.wait_cycles(step)
            waited += step

    async def dump_recorder(self, index):
        busy, recorded, first = self.recorder_status(index)
        if busy:
            raise RuntimeError(f"recorder {index} is still recording")
        path, value = self._file(f"recorder{index}.hex")
        path.unlink(missing_ok=True)
        await self.command(Command.RECORD_DUMP, mask=1 << index, file_value=value)
        words = []
        if recorded:
            for number, line in enumerate(path.read_text().splitlines()):
                text = line.strip()
                if not text:
                    continue
                try:
                    words.append(int(text, 16))
                except ValueError:
                    raise ValueError(f"{path.name} line {number + 1} is not a hex word: {line!r}") from None
            if len(words) != recorded:
                raise ValueError(f"{path.name} holds {len(words)} words, the recorder took {recorded}")

        # DAC words are {rst_n, valid, Q1, I1, Q0, I0} of 16 bits, feedback words the same of 14 bits
        bits = FEEDBACK_BITS if index == self.feedback_recorder else 16
        mask = (1 << bits) - 1
        fields = [sign_extend([(w >> (bits * k)) & mask for w in words], bits) for k in range(4)]
        flags = np.array([w >> (4 * bits) for w in words], dtype=np.int64)
        return Recording(
            first_cycle=first,
            rst_n=(flags >> 1) & 1,
            valid=flags & 1,
            i0=fields[0],
            q0=fields[1],
            i1=fields[2],
            q1=fields[3],
        )

    # Feedback source

    def set_loopback(self, delay, gain, shift):
        """Delay in samples (0 to 2047), complex Q2.14 gain, right shift with rounding."""
        gain = complex(gain)
        if not 0 <= delay < RING_DEPTH or not 0 <= shift < 40:
            raise ValueError("loopback delay or shift out of range")
        self.dut.tb_lb_delay.value = delay
        self.dut.tb_lb_gain_i.value = int(gain.real) & 0xFFFF
        self.dut.tb_lb_gain_q.value = int(gain.imag) & 0xFFFF
        self.dut.tb_lb_shift.value = shift
        self.loopback = dict(delay=delay, gain_i=int(gain.real), gain_q=int(gain.imag), shift=shift)

    async def load_feedback_words(self, i0, q0, i1, q1, valid):
        """Words played one per clock in the file modes."""
        mask = (1 << FEEDBACK_BITS) - 1
        columns = [np.asarray(x, dtype=np.int64) & mask for x in (i0, q0, i1, q1)]
        valid = np.asarray(valid, dtype=np.int64) & 1
        if not 0 < len(valid) <= DEPTH or any(len(c) != len(valid) for c in columns):
            raise ValueError(f"feedback file needs 1 to {DEPTH} words of equal length")
        lines = []
        for k in range(len(valid)):
            word = int(valid[k]) << 56
            for n, column in enumerate(columns):
                word |= int(column[k]) << (FEEDBACK_BITS * n)
            lines.append(f"{word:015x}")
        await self._load(Command.FEEDBACK_LOAD, "feedback.hex", lines, arg=len(valid))

    async def load_noise(self, i0, q0, i1, q1):
        """Loopback noise per rail, 16-bit signed, repeating; an empty array switches it off."""
        columns = [np.asarray(x, dtype=np.int64) & 0xFFFF for x in (i0, q0, i1, q1)]
        count = len(columns[0])
        if count > DEPTH or any(len(c) != count for c in columns):
            raise ValueError(f"noise holds up to {DEPTH} words of equal length")
        words = [sum(int(c[k]) << (16 * n) for n, c in enumerate(columns)) for k in range(count)]
        lines = [f"{w:016x}" for w in words] or ["0"]
        await self._load(Command.NOISE_LOAD, "noise.hex", lines, arg=count)

    async def load_drops(self, drops):
        """Loopback drop mask, one bit per clock, repeating; an empty array switches it off."""
        drops = np.asarray(drops, dtype=np.int64) & 1
        if len(drops) > DEPTH:
            raise ValueError(f"drop mask holds up to {DEPTH} bits")
        lines = [f"{d:x}" for d in drops] or ["0"]
        await self._load(Command.DROP_LOAD, "drops.hex", lines, arg=len(drops))

    async def start_feedback(self, mode):
        await self.command(Command.FEEDBACK_START, arg=int(mode))

    def feedback_first_cycle(self):
        return int(self.dut.tb_fb_first.value)
