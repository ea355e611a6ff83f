"""cocotb tests of mtp_cfr_stage, bit-exact against ref_cfr_stage on every output sample."""

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import ref_cfr_stage as ref

DEPTH = 192
INDEX = 1
TAIL = DEPTH + 16
# Closest bank switches the stage accepts at its input
BANK_SWITCH_GAP = 512


def enabled(stages):
    return int(stages > INDEX)


def held_settings(commits, cycles):
    """Settings of the stage in each clock, as (enabled, threshold, win_half, pulse_bank, pulse_half)."""
    settings = []
    current = (0, 0, 0, 0, (127, 127))
    for n in range(cycles):
        if n in commits:
            live = commits[n]
            current = (enabled(live["stages"]), live["threshold"], live["win_half"], live["pulse_bank"],
                       live["pulse_half"])
        settings.append(current)
    return settings


def drive_cfg(dut, cfg):
    dut.cfg_stages.value = cfg["stages"]
    dut.cfg_threshold.value = cfg["threshold"]
    dut.cfg_win_half.value = cfg["win_half"]
    dut.cfg_pulse_bank.value = cfg["pulse_bank"]
    dut.cfg_pulse_half0.value, dut.cfg_pulse_half1.value = cfg["pulse_half"]


async def release_reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def pulse_reset(dut):
    """Reset of two clocks between segments."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.in_marker.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def switch_to_bank1(dut):
    """Commit pulse bank 1 and wait until the stage has left bank 0."""
    await FallingEdge(dut.clk)
    dut.in_marker.value = 1
    dut.cfg_pulse_bank.value = 1
    await FallingEdge(dut.clk)
    dut.in_marker.value = 0
    await ClockCycles(dut.clk, 40)


def make_banks(rng):
    """Bank 0 is a smooth pulse with a full-scale centre, bank 1 full-range random taps."""
    t = np.arange(ref.TAPS) - ref.CENTRE
    shape = np.sinc(t / 6.0) * (0.54 + 0.46 * np.cos(np.pi * t / (ref.CENTRE + 1)))
    p0_i = np.round(32767 * shape).astype(np.int64) + rng.integers(-64, 64, ref.TAPS)
    p0_q = rng.integers(-512, 512, ref.TAPS)
    p0_i = np.clip(p0_i, -32768, 32767)
    p1_i = rng.integers(-32768, 32768, ref.TAPS)
    p1_q = rng.integers(-32768, 32768, ref.TAPS)
    return [(p0_i, p0_q), (p1_i, p1_q)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = None
        self.refused = 0

    async def start(self, banks):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_marker.value = 0
        dut.in_i.value = 0
        dut.in_q.value = 0
        dut.cfg_stages.value = 0
        dut.cfg_threshold.value = 0
        dut.cfg_win_half.value = 0
        dut.cfg_pulse_bank.value = 0
        dut.cfg_pulse_half0.value = 127
        dut.cfg_pulse_half1.value = 127
        dut.mem_wr_en.value = 0
        dut.mem_wr_bank.value = 0
        dut.mem_wr_row.value = 0
        dut.mem_wr_data.value = 0
        await release_reset(dut)
        await self.load(banks)

    async def write_rows(self, bank, rows, expect_refused=False):
        dut = self.dut
        for row, word in enumerate(rows):
            await FallingEdge(dut.clk)
            dut.mem_wr_en.value = 1
            dut.mem_wr_bank.value = bank
            dut.mem_wr_row.value = row
            dut.mem_wr_data.value = word
            await FallingEdge(dut.clk)
            refused = int(dut.mem_wr_refused.value)
            assert refused == int(expect_refused), f"bank {bank} row {row}: refused {refused}"
            dut.mem_wr_en.value = 0

    async def load(self, banks):
        """Write bank 1, move the stage to bank 1 by a commit, then write bank 0 once it is idle."""
        dut = self.dut
        self.banks = banks
        await self.write_rows(0, [0], expect_refused=True)
        await self.write_rows(1, ref.bank_rows(*banks[1]))
        await switch_to_bank1(dut)
        assert int(dut.bank_busy.value) == 2, f"bank_busy {int(dut.bank_busy.value)} after the switch"
        await self.write_rows(0, ref.bank_rows(*banks[0]))
        await ClockCycles(dut.clk, DEPTH + 8)

    async def segment(self, x_i, x_q, commits, cut=None, imports=None):
        """Reset, stream the samples with the commits (sample index -> settings), and check.

        With cut set, the reset of the next segment comes after that many samples, and only
        what the stage could finish before it is checked. imports maps a sample index to
        (bank, new taps): the rows are offered from that sample on, one per clock, and a row
        the memory refuses because the bank is busy is offered again in the next clock.
        Every peak from the sample of the next commit on uses the new taps.
        """
        imports = imports or {}
        dut = self.dut
        await pulse_reset(dut)

        x_i = np.concatenate([np.asarray(x_i, dtype=np.int64), np.zeros(TAIL, dtype=np.int64)])
        x_q = np.concatenate([np.asarray(x_q, dtype=np.int64), np.zeros(TAIL, dtype=np.int64)])
        cycles = len(x_i) if cut is None else cut
        x_i = x_i[:cycles]
        x_q = x_q[:cycles]

        settings = held_settings(commits, cycles)
        banks = [list(self.banks)] * cycles
        writes = []
        for start, (bank, taps) in sorted(imports.items()):
            switch = min(n for n in commits if n > start)
            for n in range(switch, cycles):
                banks[n] = list(banks[n])
                banks[n][bank] = taps
            for row, word in enumerate(ref.bank_rows(*taps)):
                writes.append((start, (bank, row, word)))
            self.banks[bank] = taps
        y_i, y_q, result = ref.stage_full(x_i, x_q, settings, banks)
        self.result = result

        out_i = []
        out_q = []
        out_marker = []
        miss_cycles = []
        for n in range(cycles):
            out_i.append(dut.out_i.value.to_signed())
            out_q.append(dut.out_q.value.to_signed())
            out_marker.append(int(dut.out_marker.value))
            if int(dut.miss_event.value):
                miss_cycles.append(n)
            cfg = commits.get(n)
            dut.in_marker.value = int(cfg is not None)
            if cfg is not None:
                drive_cfg(dut, cfg)
            dut.in_i.value = int(x_i[n]) & 0xFFFF
            dut.in_q.value = int(x_q[n]) & 0xFFFF
            write = writes[0][1] if writes and writes[0][0] <= n else None
            dut.mem_wr_en.value = int(write is not None)
            if write is not None:
                dut.mem_wr_bank.value, dut.mem_wr_row.value, dut.mem_wr_data.value = write
            await FallingEdge(dut.clk)
            if write is not None:
                if int(dut.mem_wr_refused.value):
                    self.refused += 1
                else:
                    writes.pop(0)
        dut.in_marker.value = 0
        dut.in_i.value = 0
        dut.in_q.value = 0
        dut.mem_wr_en.value = 0
        assert not writes, f"{len(writes)} import rows never accepted"

        # Loop cycle n reads the outputs of the clock in which sample n is applied
        errors = 0
        for c in range(cycles):
            m = c - DEPTH
            want = (0, 0, 0) if m < 0 else (int(y_i[m]), int(y_q[m]), int(m in commits))
            got = (out_i[c], out_q[c], out_marker[c])
            if got != want:
                errors += 1
                if errors <= 8:
                    dut._log.error(f"sample {m}: got {got}, expected {want}")
        want_events = [c for c in result.miss_events if c < cycles]
        assert miss_cycles == want_events, f"miss events {miss_cycles[:10]} expected {want_events[:10]}"
        assert errors == 0, f"{errors} of {cycles} output samples differ"
        peaks = [(n, g) for n, _, g in result.peaks]
        missed = [n for n, _, _ in result.missed]
        return peaks, missed


def noise(rng, count, rms):
    return (
        np.round(rng.normal(0, rms, count)).clip(-32768, 32767).astype(np.int64),
        np.round(rng.normal(0, rms, count)).clip(-32768, 32767).astype(np.int64),
    )


def cfg(stages=2, threshold=8000, win_half=3, pulse_bank=0, pulse_half=(127, 127)):
    return {"stages": stages, "threshold": threshold, "win_half": win_half, "pulse_bank": pulse_bank,
            "pulse_half": tuple(pulse_half)}


@cocotb.test()
async def isolated_peaks(dut):
    rng = np.random.default_rng(11)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 6000, 1500)
    for n in range(100, 5900, 310):
        angle = rng.uniform(0, 2 * np.pi)
        amp = rng.uniform(12000, 32000)
        x_i[n] = int(amp * np.cos(angle))
        x_q[n] = int(amp * np.sin(angle))
    peaks, missed = await bench.segment(x_i, x_q, {0: cfg(threshold=9000, win_half=4, pulse_bank=0)})
    assert len(peaks) >= 18 and not missed, f"{len(peaks)} peaks, {len(missed)} missed"
    peaks, missed = await bench.segment(x_i, x_q, {0: cfg(threshold=9000, win_half=2, pulse_bank=1)})
    assert len(peaks) >= 18


@cocotb.test()
async def dense_peaks(dut):
    rng = np.random.default_rng(12)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    for half, bank in ((0, 0), (1, 1), (2, 0), (7, 1)):
        x_i, x_q = noise(rng, 4000, 9000)
        peaks, missed = await bench.segment(x_i, x_q, {0: cfg(threshold=7000, win_half=half, pulse_bank=bank)})
        dut._log.info(f"win_half {half}: {len(peaks)} peaks, {len(missed)} missed")
        assert len(missed) > 0, "the dense signal should leave peaks without a generator"


@cocotb.test()
async def windows_and_ties(dut):
    """Every window half-width by commit, with runs of equal power around peaks."""
    rng = np.random.default_rng(13)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    count = 8 * 800
    x_i, x_q = noise(rng, count, 3000)
    for n in range(20, count - 20, 23):
        amp = int(rng.integers(8000, 30000))
        run = int(rng.integers(1, 5))
        for k in range(run):
            # Equal power with different phases: swapped rails and sign changes
            x_i[n + k], x_q[n + k] = [(amp, 0), (0, -amp), (-amp, 0), (0, amp)][k % 4]
    commits = {800 * h: cfg(threshold=int(rng.integers(5000, 9000)), win_half=h, pulse_bank=h & 1) for h in range(8)}
    await bench.segment(x_i, x_q, commits)


@cocotb.test()
async def threshold_and_enable_changes(dut):
    rng = np.random.default_rng(14)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 3600, 5000)
    commits = {
        0: cfg(threshold=12000, win_half=5),
        300: cfg(threshold=6000, win_half=5),
        700: cfg(stages=1, threshold=6000, win_half=5),
        1000: cfg(stages=3, threshold=0, win_half=6),
        1400: cfg(stages=2, threshold=65535, win_half=6),
        1800: cfg(stages=0, threshold=4000, win_half=1),
        2100: cfg(stages=2, threshold=1, win_half=1),
        2500: cfg(stages=2, threshold=9000, win_half=3),
    }
    await bench.segment(x_i, x_q, commits)


@cocotb.test()
async def bank_switch_while_playing(dut):
    rng = np.random.default_rng(15)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 6000, 6000)
    # A commit every 230 samples, switching the bank at every third, 690 samples apart
    commits = {n: cfg(threshold=9000, win_half=2, pulse_bank=(k // 3) & 1)
               for k, n in enumerate(range(0, 6000, 230))}
    peaks, missed = await bench.segment(x_i, x_q, commits)
    assert len(peaks) > 80


@cocotb.test()
async def reset_mid_stream(dut):
    rng = np.random.default_rng(16)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 2000, 7000)
    await bench.segment(x_i, x_q, {0: cfg(threshold=8000, win_half=1, pulse_bank=1)}, cut=1377)
    x_i, x_q = noise(rng, 1500, 7000)
    await bench.segment(x_i, x_q, {0: cfg(threshold=8000, win_half=1, pulse_bank=0)})


@cocotb.test()
async def import_into_idle_bank(dut):
    """Rewrite bank 0 after a switch away, then select it again.

    The first import is offered from the switch on, with one last peak on bank 0 just
    before it still in the peak engine, so the rows must wait until that pulse ends.
    """
    rng = np.random.default_rng(17)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 2400, 6000)
    commits = {
        0: cfg(threshold=8000, win_half=2, pulse_bank=0),
        600: cfg(threshold=8000, win_half=2, pulse_bank=1),
        1500: cfg(threshold=8000, win_half=2, pulse_bank=0),
    }
    taps = (rng.integers(-32768, 32768, ref.TAPS), rng.integers(-32768, 32768, ref.TAPS))
    peaks, missed = await bench.segment(x_i, x_q, commits, imports={1000: (0, taps)})
    assert any(n < 600 for n, _ in peaks) and any(n >= 1500 for n, _ in peaks)

    x_i, x_q = noise(rng, 2400, 800)
    x_i[597], x_q[597] = 25000, -9000
    taps = (rng.integers(-32768, 32768, ref.TAPS), rng.integers(-32768, 32768, ref.TAPS))
    bench.refused = 0
    peaks, missed = await bench.segment(x_i, x_q, commits, imports={600: (0, taps)})
    assert [n for n, _ in peaks if n < 600] == [597], f"peaks {peaks}"
    assert bench.refused > 255, f"only {bench.refused} refused offers while the last pulse played"


@cocotb.test()
async def random_settings(dut):
    """Random signal levels and random commits of every field, in long runs."""
    rng = np.random.default_rng(18)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    for _ in range(2):
        count = 12000
        x_i, x_q = noise(rng, count, 1)
        n = 0
        commits = {}
        bank = 0
        switched = -BANK_SWITCH_GAP
        while n < count:
            length = int(rng.integers(200, 800))
            rms = float(rng.choice([500, 3000, 8000, 14000]))
            x_i[n : n + length], x_q[n : n + length] = noise(rng, min(length, count - n), rms)
            # The bank may change only where the last switch is far enough back
            if n - switched >= BANK_SWITCH_GAP and rng.integers(0, 2):
                bank ^= 1
                switched = n
            commits[n] = cfg(
                stages=int(rng.integers(0, 4)),
                threshold=int(rng.choice([0, 1, int(rng.integers(2, 20000)), 65535])),
                win_half=int(rng.integers(0, 8)),
                pulse_bank=bank,
            )
            n += length
        peaks, missed = await bench.segment(x_i, x_q, commits)
        dut._log.info(f"random settings: {len(peaks)} peaks, {len(missed)} missed")


async def miss_chain(dut, length, spacing, gap):
    """Pulses on generator 0 spacing samples apart, with a bank switch 20 samples before a
    pulse wherever the last switch is at least gap samples back.

    Each bank lies idle between its uses, so its row-0 copy is dropped and every pulse after
    a switch fetches its own row 0. The run is repeated for all eight slot phases.
    """
    rng = np.random.default_rng(19)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    for phase in range(8):
        first = 100 + phase
        count = first + spacing * length + 100
        x_i = np.zeros(count, dtype=np.int64)
        x_q = np.zeros(count, dtype=np.int64)
        commits = {0: cfg(threshold=8000, win_half=0, pulse_bank=0)}
        bank = 0
        switched = -gap
        own_rows = 0
        for k in range(length):
            n = first + spacing * k
            x_i[n] = 20000
            x_q[n] = -5000
            if k and n - 20 - switched >= gap:
                bank ^= 1
                switched = n - 20
                commits[n - 20] = cfg(threshold=8000, win_half=0, pulse_bank=bank)
                own_rows += 1
        peaks, missed = await bench.segment(x_i, x_q, commits)
        assert [g for _, g in peaks] == [0] * length and not missed, f"peaks {peaks}"
    dut._log.info(f"{length} pulses {spacing} samples apart, {own_rows} of them after a bank switch")


@cocotb.test()
async def miss_chain_spaced(dut):
    """Back-to-back pulses with every second one after a bank switch, the closest switches allowed."""
    await miss_chain(dut, 16, spacing=256, gap=BANK_SWITCH_GAP)
    await miss_chain(dut, 16, spacing=255, gap=BANK_SWITCH_GAP)


LENGTHS = (0, 1, 3, 7, 8, 9, 40, 63, 64, 100, 119, 120, 121, 126, 127)


@cocotb.test()
async def pulse_lengths(dut):
    """Random pulse lengths per bank by commit, at several peak densities."""
    rng = np.random.default_rng(21)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    for rms in (3000, 7000, 11000):
        count = 5000
        x_i, x_q = noise(rng, count, rms)
        commits = {}
        bank = 0
        for k, n in enumerate(range(0, count, 250)):
            if k % 3 == 2:
                bank ^= 1
            lengths = (int(rng.choice(LENGTHS)), int(rng.choice(LENGTHS)))
            commits[n] = cfg(threshold=int(rng.integers(5000, 12000)), win_half=int(rng.integers(0, 8)),
                             pulse_bank=bank, pulse_half=lengths)
        peaks, missed = await bench.segment(x_i, x_q, commits)
        kinds = {kind for _, _, kind in bench.result.missed}
        dut._log.info(f"rms {rms}: {len(peaks)} peaks, {len(missed)} missed, kinds {sorted(kinds)}")
        assert peaks


@cocotb.test()
async def generator_busy_time(dut):
    """One peak holds generator 0 from its allocation to its last index, which we measure for
    each length. Then eight peaks on consecutive samples take all eight generators, and a ninth
    peak takes generator 0 exactly when its occupation starts after that of the first ends and
    it is due at least 23 clocks after the first."""
    rng = np.random.default_rng(22)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    gen0 = dut.u_stage.g_gen[0].u_gen
    for length in (0, 3, 8, 40, 119, 120, 126, 127):
        first, last = ref.index_range(length)
        occupied = last - first + 1

        x_i = np.zeros(500, dtype=np.int64)
        x_q = np.zeros(500, dtype=np.int64)
        x_i[150] = 20000
        held = {"alloc": None, "last": None}

        async def watch():
            clock = 0
            while True:
                await FallingEdge(dut.clk)
                if int(dut.u_stage.alloc.value) & 1 and held["alloc"] is None:
                    held["alloc"] = clock
                if int(gen0.play_q.value):
                    held["last"] = clock
                clock += 1

        watcher = cocotb.start_soon(watch())
        peaks, _ = await bench.segment(x_i, x_q, {0: cfg(threshold=8000, win_half=0, pulse_half=(length, 0))})
        watcher.cancel()
        assert peaks == [(150, 0)], f"peaks {peaks}"
        span = held["last"] - held["alloc"] + 1
        dut._log.info(f"L {length}: occupation {occupied} clocks, generator 0 held {span} clocks")
        assert span == 23 + occupied, f"L {length}: generator 0 held {span} clocks, occupation {occupied}"

        # A generator holds one pulse in its row lead, so peaks due less than 23 clocks
        # apart never share it, whatever the length
        bound = max(occupied, 23)
        for gap in (bound - 1, bound):
            x_i = np.zeros(300 + gap, dtype=np.int64)
            x_q = np.zeros(300 + gap, dtype=np.int64)
            x_i[150:158] = 20000
            x_i[150 + gap] = 20000
            peaks, missed = await bench.segment(
                x_i, x_q, {0: cfg(threshold=8000, win_half=0, pulse_half=(length, length))})
            assert [g for _, g in peaks[:8]] == list(range(8)), f"L {length}: {peaks}"
            ninth = [g for n, g in peaks if n == 150 + gap]
            if gap < bound:
                assert ninth == [] and missed == [150 + gap], f"L {length} gap {gap}: {peaks} {missed}"
            else:
                assert ninth == [0] and not missed, f"L {length} gap {gap}: {peaks} {missed}"


@cocotb.test()
async def queue_full(dut):
    """Peaks wait 120 clocks with the shortest pulse, so a burst of them fills the queue of 16
    and the rest are missed there, in the clocks the model gives."""
    rng = np.random.default_rng(23)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    for burst in (17, 30, 60):
        x_i = np.zeros(600, dtype=np.int64)
        x_q = np.zeros(600, dtype=np.int64)
        x_i[100 : 100 + burst] = 20000 - 100 * np.arange(burst) % 3
        x_q[300 : 300 + burst // 2] = -15000
        await bench.segment(x_i, x_q, {0: cfg(threshold=8000, win_half=0, pulse_half=(0, 5))})
        full = [n for n, _, kind in bench.result.missed if kind == "full"]
        dut._log.info(f"burst {burst}: {len(full)} peaks missed at a full queue")
        assert full, "the burst did not fill the queue"


@cocotb.test()
async def late_peaks(dut):
    """A commit that lengthens the pulse while short-pulse peaks still wait makes the next
    peaks due before the head of the queue, and they are missed as late."""
    rng = np.random.default_rng(24)
    bench = Bench(dut)
    await bench.start(make_banks(rng))
    x_i, x_q = noise(rng, 1600, 7000)
    commits = {0: cfg(threshold=7000, win_half=1, pulse_half=(8, 8)),
               500: cfg(threshold=7000, win_half=1, pulse_half=(127, 127)),
               1000: cfg(threshold=7000, win_half=1, pulse_half=(30, 100))}
    await bench.segment(x_i, x_q, commits)
    late = [n for n, _, kind in bench.result.missed if kind == "late"]
    dut._log.info(f"{len(late)} late peaks")
    assert late, "no peak was late"
