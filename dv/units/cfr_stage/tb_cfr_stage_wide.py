"""cocotb tests of a lead and a partner stage linked as a wide pair, bit-exact against ref_cfr_stage."""

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import ref_cfr_stage as ref
from tb_cfr_stage import (
    DEPTH,
    TAIL,
    cfg,
    drive_cfg,
    held_settings,
    make_banks,
    noise,
    pulse_reset,
    release_reset,
    switch_to_bank1,
)


class PairBench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = None
        self.result = None

    async def start(self, banks):
        """banks[half][b] is bank b of the lead (half 0) or the partner (half 1)."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("in_marker", "in0_i", "in0_q", "in1_i", "in1_q", "cfg_wide", "cfg_stages", "cfg_threshold",
                     "cfg_win_half", "cfg_pulse_bank", "mem_wr_en", "mem_wr_half", "mem_wr_bank", "mem_wr_row",
                     "mem_wr_data"):
            getattr(dut, name).value = 0
        dut.cfg_pulse_half0.value = 127
        dut.cfg_pulse_half1.value = 127
        await release_reset(dut)
        self.banks = banks
        for half in (0, 1):
            await self.write_rows(half, 1, ref.bank_rows(*banks[half][1]))
        await switch_to_bank1(dut)
        for half in (0, 1):
            await self.write_rows(half, 0, ref.bank_rows(*banks[half][0]))
        await ClockCycles(dut.clk, DEPTH + 8)

    async def write_rows(self, half, bank, rows):
        dut = self.dut
        for row, word in enumerate(rows):
            await FallingEdge(dut.clk)
            dut.mem_wr_en.value = 1
            dut.mem_wr_half.value = half
            dut.mem_wr_bank.value = bank
            dut.mem_wr_row.value = row
            dut.mem_wr_data.value = word
            await FallingEdge(dut.clk)
            assert not int(dut.mem_wr_refused.value), f"half {half} bank {bank} row {row} refused"
            dut.mem_wr_en.value = 0

    async def segment(self, lanes_i, lanes_q, commits, wide=1):
        """Reset, stream both lanes with the commits (clock -> settings) and check both halves.

        With wide set the pair is compared with the wide-mode reference, and otherwise each half
        with the normal-mode reference of its own lane.
        """
        dut = self.dut
        await pulse_reset(dut)

        pad = np.zeros(TAIL, dtype=np.int64)
        x_i = [np.concatenate([np.asarray(v, dtype=np.int64), pad]) for v in lanes_i]
        x_q = [np.concatenate([np.asarray(v, dtype=np.int64), pad]) for v in lanes_q]
        cycles = len(x_i[0])

        settings = held_settings(commits, cycles)
        if wide:
            banks = [self.banks] * cycles
            y_i, y_q, result = ref.wide_stage(x_i, x_q, settings, banks)
            want_events = [[c for c in result.miss_events if c < cycles], []]
            self.result = result
        else:
            y_i, y_q, want_events = [], [], []
            self.result = []
            for half in (0, 1):
                banks = [self.banks[half]] * cycles
                half_i, half_q, result = ref.stage_full(x_i[half], x_q[half], settings, banks)
                y_i.append(half_i)
                y_q.append(half_q)
                want_events.append([c for c in result.miss_events if c < cycles])
                self.result.append(result)

        out = [[], []]
        events = [[], []]
        for m in range(cycles):
            out[0].append((dut.out0_i.value.to_signed(), dut.out0_q.value.to_signed()))
            out[1].append((dut.out1_i.value.to_signed(), dut.out1_q.value.to_signed()))
            if int(dut.miss0_event.value):
                events[0].append(m)
            if int(dut.miss1_event.value):
                events[1].append(m)
            live = commits.get(m)
            dut.in_marker.value = int(live is not None)
            if live is not None:
                dut.cfg_wide.value = wide
                drive_cfg(dut, live)
            dut.in0_i.value = int(x_i[0][m]) & 0xFFFF
            dut.in0_q.value = int(x_q[0][m]) & 0xFFFF
            dut.in1_i.value = int(x_i[1][m]) & 0xFFFF
            dut.in1_q.value = int(x_q[1][m]) & 0xFFFF
            await FallingEdge(dut.clk)
        dut.in_marker.value = 0
        for name in ("in0_i", "in0_q", "in1_i", "in1_q"):
            getattr(dut, name).value = 0

        errors = 0
        for lane in (0, 1):
            for c in range(cycles):
                m = c - DEPTH
                want = (0, 0) if m < 0 else (int(y_i[lane][m]), int(y_q[lane][m]))
                if out[lane][c] != want:
                    errors += 1
                    if errors <= 8:
                        dut._log.error(f"lane {lane} clock {m}: got {out[lane][c]}, expected {want}")
        for half in (0, 1):
            assert events[half] == want_events[half], (
                f"half {half} miss events {events[half][:10]} expected {want_events[half][:10]}")
        assert errors == 0, f"{errors} of {2 * cycles} output samples differ"


def wide_banks(rng):
    """Lead and partner banks: bank 0 the halves of a smooth wide pulse, bank 1 random taps."""
    u = np.arange(ref.WIDE_TAPS) - ref.WIDE_CENTRE
    shape = np.sinc(u / 12.0) * (0.54 + 0.46 * np.cos(np.pi * u / (ref.WIDE_CENTRE + 1)))
    u_i = np.clip(np.round(32767 * shape).astype(np.int64) + rng.integers(-64, 64, ref.WIDE_TAPS), -32768, 32767)
    u_q = rng.integers(-512, 512, ref.WIDE_TAPS)
    lead0, partner0 = ref.split_wide(u_i, u_q)
    random = make_banks(rng)[1]
    other = (rng.integers(-32768, 32768, ref.TAPS), rng.integers(-32768, 32768, ref.TAPS))
    return [[lead0, random], [partner0, other]]


def peaks_by_lane(result):
    lanes = [0, 0]
    for _, lane, _ in result.peaks:
        lanes[lane] += 1
    return lanes


@cocotb.test()
async def wide_isolated_peaks(dut):
    """Isolated peaks on both lanes, each taking its pair, with every pulse length class."""
    rng = np.random.default_rng(51)
    bench = PairBench(dut)
    await bench.start(wide_banks(rng))
    count = 4000
    lanes_i = [None, None]
    lanes_q = [None, None]
    for lane in (0, 1):
        lanes_i[lane], lanes_q[lane] = noise(rng, count, 1500)
    for k, m in enumerate(range(100, count - 100, 170)):
        lane = k % 2 if k < 12 else int(rng.integers(0, 2))
        angle = rng.uniform(0, 2 * np.pi)
        amp = rng.uniform(12000, 32000)
        lanes_i[lane][m] = int(amp * np.cos(angle))
        lanes_q[lane][m] = int(amp * np.sin(angle))
    for bank, lengths in ((0, (127, 127)), (1, (40, 8)), (0, (119, 0))):
        await bench.segment(lanes_i, lanes_q, {0: cfg(threshold=9000, win_half=5, pulse_bank=bank,
                                                      pulse_half=lengths)})
        lanes = peaks_by_lane(bench.result)
        dut._log.info(f"bank {bank} lengths {lengths}: peaks per lane {lanes}, {len(bench.result.missed)} missed")
        assert min(lanes) >= 8


@cocotb.test()
async def wide_window_edge(dut):
    """A candidate with an equal or larger neighbour exactly at the window edge and just outside
    it, on the same lane and on the other lane, for every window half-width; and equal
    candidates on both lanes of one clock with no window."""
    rng = np.random.default_rng(52)
    bench = PairBench(dut)
    await bench.start(wide_banks(rng))
    for half in range(8):
        count = 2400
        wide_i = np.zeros(2 * count, dtype=np.int64)
        wide_q = np.zeros(2 * count, dtype=np.int64)
        w = 100
        while w < 2 * count - 100:
            amp = 20000
            wide_i[w] = amp
            side = int(rng.choice([-1, 1]))
            distance = half + int(rng.integers(0, 2)) if half else 1
            level = amp if rng.integers(0, 2) else amp + 500
            # Rotate the neighbour so equal power comes from a different sample value
            wide_q[w + side * distance] = level
            w += 300 + int(rng.integers(0, 4))
        if half == 0:
            for w in range(180, 2 * count - 100, 600):
                w -= w % 2
                wide_i[w] = 18000
                wide_q[w + 1] = int(rng.choice([18000, 18001, 17999]))
        lanes_i = [wide_i[0::2], wide_i[1::2]]
        lanes_q = [wide_q[0::2], wide_q[1::2]]
        await bench.segment(lanes_i, lanes_q, {0: cfg(threshold=9000, win_half=half, pulse_bank=half & 1,
                                                      pulse_half=(int(rng.choice([127, 60])), 33))})
        lanes = peaks_by_lane(bench.result)
        dut._log.info(f"win_half {half}: peaks per lane {lanes}")
        assert min(lanes) > 0


@cocotb.test()
async def wide_dense(dut):
    """Dense peaks on both lanes with lengths and banks changing by commit, so pairs run out,
    the queue fills and peaks come late."""
    rng = np.random.default_rng(53)
    bench = PairBench(dut)
    await bench.start(wide_banks(rng))
    lengths_pool = (0, 5, 9, 40, 63, 100, 120, 127)
    for rms in (4000, 9000):
        count = 4000
        lanes_i = [None, None]
        lanes_q = [None, None]
        for lane in (0, 1):
            lanes_i[lane], lanes_q[lane] = noise(rng, count, rms)
        commits = {}
        bank = 0
        for k, m in enumerate(range(0, count, 260)):
            if k % 2:
                bank ^= 1
            commits[m] = cfg(threshold=int(rng.integers(6000, 12000)), win_half=int(rng.integers(0, 8)),
                             pulse_bank=bank, pulse_half=(int(rng.choice(lengths_pool)),
                                                          int(rng.choice(lengths_pool))))
        await bench.segment(lanes_i, lanes_q, commits)
        kinds = sorted({kind for _, _, kind in bench.result.missed})
        dut._log.info(f"rms {rms}: peaks per lane {peaks_by_lane(bench.result)}, "
                      f"{len(bench.result.missed)} missed, kinds {kinds}")
        assert min(peaks_by_lane(bench.result)) > 20


@cocotb.test()
async def pair_in_normal_mode(dut):
    """With wide clear the linked halves are two ordinary stages, each raising its own misses."""
    rng = np.random.default_rng(54)
    bench = PairBench(dut)
    await bench.start(wide_banks(rng))
    count = 3000
    lanes_i = [None, None]
    lanes_q = [None, None]
    for lane in (0, 1):
        lanes_i[lane], lanes_q[lane] = noise(rng, count, 8000 + 2000 * lane)
    commits = {0: cfg(threshold=8000, win_half=2, pulse_half=(127, 127)),
               1000: cfg(threshold=7000, win_half=1, pulse_bank=1, pulse_half=(30, 90)),
               2000: cfg(threshold=9000, win_half=3, pulse_bank=1, pulse_half=(127, 4))}
    await bench.segment(lanes_i, lanes_q, commits, wide=0)
    assert all(result.missed for result in bench.result), "both halves should miss peaks"
