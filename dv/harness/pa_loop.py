"""Closed loop through the PA model: DAC blocks in, feedback blocks out, with impairments."""

from dataclasses import dataclass

import cocotb
import numpy as np

from mtp_harness import Command
from mtp_model import pa

BLOCK = 128
FIXED = 4
LOOP_DELAY_CLOCKS = BLOCK + FIXED
OUT_BYTES = 9
FEEDBACK_BITS = 14


@dataclass
class Episode:
    """An impairment over loop clocks first .. last (inclusive).

    With a period, it acts only in the first `width` clocks of every `period` clocks.
    """

    kind: str
    first: int
    last: int
    value: float = 0.0
    period: int = 0
    width: int = 1


class PaLoop:
    """Answers every block of the testbench loop with the PA output of the observed chain.

    Noise, saturation, dropped clocks, a flatline and extra delay are applied to the feedback
    only. The clean PA output is kept for the figures. The loop counts clocks from its start,
    so clock c of the loop is DAC pair c and feedback pair c + LOOP_DELAY_CLOCKS.
    """

    def __init__(self, dut, seed=1, chains=1):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.models = [pa.PaModel() for _ in range(chains)]
        self.snr_db = None
        self.noise_power = 0.0
        self.drive_gain = 1.0
        self.episodes = []
        self.blocks = 0
        self.clock = 0
        self.delay_samples = 0
        self.history = np.zeros(4096, dtype=complex)
        self.logs = []
        self.task = None

    # Control

    async def start(self, harness):
        self.task = cocotb.start_soon(self._serve())
        await harness.command(Command.LOOP, arg=1)
        self.start_cycle = harness.cycle()

    async def stop(self, harness):
        await harness.command(Command.LOOP, arg=0)
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def set_noise(self, snr_db, signal_power):
        """Noise at snr_db below signal_power, in 14-bit codes squared per complex sample."""
        self.snr_db = snr_db
        self.noise_power = 0.0 if snr_db is None else signal_power * 10 ** (-snr_db / 10)

    def add_episode(self, kind, first, clocks, value=0.0, period=0, width=1):
        self.episodes.append(Episode(kind, first, first + clocks - 1, value, period, width))

    def log(self, clocks):
        """Keep the next clocks of DAC pairs and clean PA output; returns the log to read later."""
        entry = {"first": self.clock, "clocks": clocks, "dac": [], "clean": [], "valid": []}
        self.logs.append(entry)
        return entry

    @staticmethod
    def complete(entry, clock):
        return clock >= entry["first"] + entry["clocks"]

    # Block service

    async def _serve(self):
        dut = self.dut
        while True:
            await dut.tb_loop_count.value_change
            count = int(dut.tb_loop_count.value)
            raw = dut.tb_loop_out.value.to_unsigned().to_bytes(OUT_BYTES * BLOCK, "little")
            table = np.frombuffer(raw, dtype=np.uint8).reshape(BLOCK, OUT_BYTES)
            words = table[:, :8].copy().view("<u8").reshape(BLOCK).astype(np.int64)
            valid = (table[:, 8] & 1).astype(bool)
            chain = int((table[0, 8] >> 1) & 3)
            # The newest pair of the block was on the DAC port in the cycle before this one.
            answer = self.process(words, valid, chain, int(dut.tb_cycle.value) - BLOCK)
            dut.tb_loop_in.value = int.from_bytes(answer.astype("<u8").tobytes(), "little")
            dut.tb_loop_in_count.value = count

    def process(self, words, valid, chain, first_cycle=0):
        """Feedback words {valid, Q1, I1, Q0, I0} for one block of DAC words.

        first_cycle is the tb_cycle of the block's first pair, as the recorders stamp it.
        """
        # Rails I0, Q0, I1, Q1 are the signed 16-bit fields of each word, low field first
        rails = np.ascontiguousarray(words, dtype="<i8").view("<i2").reshape(BLOCK, 4)
        dac = rails.astype(float).view(complex).reshape(-1)
        clean = self.models[min(chain, len(self.models) - 1)].run(dac)
        first = self.clock
        clocks = first + np.arange(BLOCK)
        self.clock += BLOCK
        self.blocks += 1
        for entry in self.logs:
            if entry["first"] <= clocks[-1] and not self.complete(entry, first):
                take = (clocks >= entry["first"]) & (clocks < entry["first"] + entry["clocks"])
                if not entry["dac"]:
                    entry["first_cycle"] = first_cycle + int(np.flatnonzero(take)[0])
                entry["dac"].append(dac.reshape(BLOCK, 2)[take].reshape(-1))
                entry["clean"].append(clean.reshape(BLOCK, 2)[take].reshape(-1))
                entry["valid"].append(valid[take])

        # Impairments on the feedback only
        output = clean * self.drive_gain
        delay = np.zeros(2 * BLOCK, dtype=np.int64) + self.delay_samples
        drop = np.zeros(BLOCK, dtype=bool)
        flat = np.zeros(BLOCK, dtype=bool)
        scale = np.ones(2 * BLOCK)
        for episode in self.episodes:
            inside = (clocks >= episode.first) & (clocks <= episode.last)
            if episode.period:
                inside &= (clocks - episode.first) % episode.period < episode.width
            if not inside.any():
                continue
            samples = np.repeat(inside, 2)
            if episode.kind == "drop":
                drop |= inside
            elif episode.kind == "flat":
                flat |= inside
            elif episode.kind == "gain":
                scale[samples] = episode.value
            elif episode.kind == "delay":
                delay[samples] += int(episode.value)
        self.history = np.concatenate([self.history[2 * BLOCK :], output * scale])
        index = len(self.history) - 2 * BLOCK + np.arange(2 * BLOCK) - delay
        delayed = self.history[index]
        noise = None
        if self.noise_power > 0:
            noise = np.sqrt(self.noise_power / 2) * (
                self.rng.standard_normal(2 * BLOCK) + 1j * self.rng.standard_normal(2 * BLOCK))
        code_i, code_q = pa.to_feedback(delayed, noise)
        code_i = code_i.reshape(BLOCK, 2)
        code_q = code_q.reshape(BLOCK, 2)
        if flat.any():
            code_i[flat] = 1234
            code_q[flat] = -321
        mask = (1 << FEEDBACK_BITS) - 1
        fields = [code_i[:, 0], code_q[:, 0], code_i[:, 1], code_q[:, 1]]
        answer = np.zeros(BLOCK, dtype=np.int64)
        for k, field in enumerate(fields):
            answer |= (field & mask) << (FEEDBACK_BITS * k)
        answer |= (~drop).astype(np.int64) << (4 * FEEDBACK_BITS)
        return answer


def log_samples(entry):
    """(DAC samples, clean PA output) of a finished log."""
    if not entry["dac"]:
        return np.zeros(0, dtype=complex), np.zeros(0, dtype=complex)
    return np.concatenate(entry["dac"]), np.concatenate(entry["clean"])
