"""cocotb tests of two whole CFRs linked as a wide pair: three stages and the clipper per lane,
bit-exact against the stage reference and the clipper reference."""

import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from chain_cfg import CHAIN_FIELDS

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "cfr_stage"))
sys.path.insert(0, str(HERE.parent / "cfr_store"))

import ref_cfr_stage as ref  # noqa: E402
from clip_model import clip  # noqa: E402

CLOCK_PS = 2712
STAGES = 3
LAT_STAGE = 192
LAT_CLIP = 40
LAT_CFR = STAGES * LAT_STAGE + LAT_CLIP
PULSE_WR_DATA_W = 256
PULSE_WR_ROW_W = 5
TAIL = LAT_CFR + 300


def pack_chain_cfg(settings):
    """The chain word with the given CFR fields and zeros elsewhere."""
    values = {name: 0 for name, _ in CHAIN_FIELDS}
    values.update(settings)
    word = 0
    for name, width in CHAIN_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def pack_pulse_write(bank, row, data):
    return (bank << (PULSE_WR_ROW_W + PULSE_WR_DATA_W)) | (row << PULSE_WR_DATA_W) | data


def to_word(i, q):
    return (int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Pair:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("din0", "din1", "pulse_wr_valid", "pulse_wr_half", "pulse_wr"):
            getattr(dut, name).value = 0
        dut.chain_cfg.value = pack_chain_cfg({})
        await Timer(1, unit="ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(8):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def write_bank(self, half, bank, taps):
        dut = self.dut
        for row, word in enumerate(ref.bank_rows(*taps)):
            dut.pulse_wr.value = pack_pulse_write(bank, row, word)
            dut.pulse_wr_half.value = half
            dut.pulse_wr_valid.value = 1
            for _ in range(2000):
                await ReadOnly()
                taken = int(dut.pulse_wr_ready.value)
                await FallingEdge(dut.clk)
                if taken:
                    break
            else:
                raise AssertionError(f"half {half} bank {bank} row {row} never taken")
        dut.pulse_wr_valid.value = 0

    async def commit(self, settings):
        dut = self.dut
        dut.chain_cfg.value = pack_chain_cfg(settings)
        dut.din0.value = 1 << 32
        dut.din1.value = 1 << 32
        await FallingEdge(dut.clk)
        dut.din0.value = 0
        dut.din1.value = 0

    async def load(self, banks):
        """banks[half][b]; bank 1 first, then a commit to bank 1 frees bank 0."""
        for half in (0, 1):
            await self.write_bank(half, 1, banks[half][1])
        await self.commit({"pulse_bank": 1, "pulse_half0": 127, "pulse_half1": 127})
        for _ in range(LAT_CFR + 400):
            await FallingEdge(self.dut.clk)
        for half in (0, 1):
            await self.write_bank(half, 0, banks[half][0])

    async def run(self, lanes_i, lanes_q, settings):
        """Stream both lanes with one commit at clock 0 and compare everything."""
        dut = self.dut
        count = len(lanes_i[0])
        word = pack_chain_cfg(settings)
        out = [[], []]
        miss = [[], []]
        clips = [[], []]
        for c in range(count + TAIL):
            out[0].append(int(dut.dout0.value))
            out[1].append(int(dut.dout1.value))
            miss[0].append(int(dut.miss0_event.value))
            miss[1].append(int(dut.miss1_event.value))
            clips[0].append((int(dut.clip0_event.value), int(dut.clip0_wide.value)))
            clips[1].append((int(dut.clip1_event.value), int(dut.clip1_wide.value)))
            marker = int(c == 0)
            if c == 0:
                dut.chain_cfg.value = word
            samples = [(int(lanes_i[l][c]), int(lanes_q[l][c])) if c < count else (0, 0) for l in (0, 1)]
            dut.din0.value = (marker << 32) | to_word(*samples[0])
            dut.din1.value = (marker << 32) | to_word(*samples[1])
            await FallingEdge(dut.clk)
        dut.din0.value = 0
        dut.din1.value = 0
        return out, miss, clips


def model(lanes_i, lanes_q, settings, banks):
    """Three wide stages and the per-lane clipper, with miss event clocks per stage."""
    count = len(lanes_i[0]) + TAIL
    x_i = [np.concatenate([np.asarray(v, dtype=np.int64), np.zeros(TAIL, dtype=np.int64)]) for v in lanes_i]
    x_q = [np.concatenate([np.asarray(v, dtype=np.int64), np.zeros(TAIL, dtype=np.int64)]) for v in lanes_q]
    lengths = (settings["pulse_half0"], settings["pulse_half1"])
    events = []
    for s in range(STAGES):
        enable = int(settings["stages"] > s)
        stage = (enable, settings[f"stage{s}_threshold"], settings[f"stage{s}_win_half"], settings["pulse_bank"],
                 lengths)
        x_i, x_q, result = ref.wide_stage(x_i, x_q, [stage] * count, [banks] * count)
        events.append([s * LAT_STAGE + c for c in result.miss_events])
    y = [[], []]
    clipped = [[], []]
    for lane in (0, 1):
        for m in range(count):
            i, q, event = clip(int(x_i[lane][m]), int(x_q[lane][m]), settings["clip_enable"],
                               settings["clip_threshold"])
            y[lane].append(to_word(i, q))
            if event:
                clipped[lane].append(m + LAT_CFR)
    return y, events, clipped


def wide_banks(rng):
    u = np.arange(ref.WIDE_TAPS) - ref.WIDE_CENTRE
    shape = np.sinc(u / 10.0) * (0.54 + 0.46 * np.cos(np.pi * u / (ref.WIDE_CENTRE + 1)))
    u_i = np.clip(np.round(32767 * shape).astype(np.int64), -32768, 32767)
    u_q = rng.integers(-300, 300, ref.WIDE_TAPS)
    lead0, partner0 = ref.split_wide(u_i, u_q)
    other = [(rng.integers(-32768, 32768, ref.TAPS), rng.integers(-32768, 32768, ref.TAPS)) for _ in range(2)]
    return [[lead0, other[0]], [partner0, other[1]]]


@cocotb.test()
async def wide_pair_three_stages(dut):
    """Dense noise on both lanes through three wide stages and the clipper of each lane."""
    rng = np.random.default_rng(61)
    pair = Pair(dut)
    await pair.start()
    banks = wide_banks(rng)
    await pair.load(banks)
    count = 3200
    lanes_i = [np.round(rng.normal(0, 7000, count)).clip(-32768, 32767).astype(np.int64) for _ in range(2)]
    lanes_q = [np.round(rng.normal(0, 7000, count)).clip(-32768, 32767).astype(np.int64) for _ in range(2)]
    # Each run starts with zeros longer than three pulse halves, because a pulse also cancels
    # the samples before its peak and the reference starts every run from silence
    for lane in (0, 1):
        lanes_i[lane][:400] = 0
        lanes_q[lane][:400] = 0
    for bank, lengths in ((0, (127, 30)), (1, (127, 60)), (1, (90, 127)), (0, (60, 120))):
        settings = {"wide": 1, "stages": 3, "pulse_bank": bank, "pulse_half0": lengths[0],
                    "pulse_half1": lengths[1], "clip_enable": 1, "clip_threshold": 14000,
                    "stage0_threshold": 15000, "stage0_win_half": 3,
                    "stage1_threshold": 14000, "stage1_win_half": 0,
                    "stage2_threshold": 13000, "stage2_win_half": 6}
        out, miss, clips = await pair.run(lanes_i, lanes_q, settings)
        y, events, clipped = model(lanes_i, lanes_q, settings, banks)
        total = len(out[0])
        errors = 0
        for lane in (0, 1):
            for c in range(LAT_CFR, total):
                if out[lane][c] & 0xFFFFFFFF != y[lane][c - LAT_CFR]:
                    errors += 1
                    if errors <= 6:
                        dut._log.error(f"lane {lane} sample {c - LAT_CFR}: got {out[lane][c] & 0xFFFFFFFF:08x}, "
                                       f"expected {y[lane][c - LAT_CFR]:08x}")
        assert errors == 0, f"{errors} output samples differ"
        for s in range(STAGES):
            got = [c for c in range(total) if (miss[0][c] >> s) & 1]
            want = [c for c in events[s] if c < total]
            assert got == want, f"stage {s} lead misses {got[:8]} expected {want[:8]}"
            assert not any((m >> s) & 1 for m in miss[1]), f"partner raised a stage {s} miss in wide mode"
        for lane in (0, 1):
            got = [c for c in range(total) if clips[lane][c][0]]
            want = [c for c in clipped[lane] if c < total]
            assert got == want, f"lane {lane} clips {got[:8]} expected {want[:8]}"
            assert all(clips[lane][c][1] for c in got), f"lane {lane} clip without clip_wide"
        dut._log.info(f"bank {bank}: misses per stage {[len(e) for e in events]}, "
                      f"clips per lane {[len(c) for c in clipped]}")
        assert all(events) and all(clipped)
