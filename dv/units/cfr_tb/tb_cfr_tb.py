"""cocotb tests of mtp_cfr against the CFR model: stages, generators, banks and the clipper."""

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from chain_cfg import CHAIN_FIELDS
from mtp_model import CarrierConfig, CfrConfig, ChainConfig, Schedule, cfr, run_chain, stimulus

CLOCK_PS = 2712
DEPTH = cfr.DEPTH
MARKER_SPACING = 700
RESET_CLOCKS = 16
ROW_WRITE_TIMEOUT = 4000
# Zeros after the stream, long enough for the last pulse tails of all three stages to pass
TAIL = 3 * cfr.TAPS
RAIL_MASK = 0xFFFF

# mtp_pulse_wr_t is {chain, bank, row, data}
PULSE_WR_DATA_W = 256
PULSE_WR_ROW_W = 5


class BenchError(AssertionError):
    pass


def pack_chain_cfg(config, rng):
    """The chain word of a CfrConfig, with random bits outside the CFR slice."""
    values = {name: int(rng.integers(0, 1 << min(width, 62))) for name, width in CHAIN_FIELDS}
    values.update(
        stages=config.stages,
        clip_enable=int(config.clip_enable),
        clip_threshold=config.clip_threshold,
        pulse_bank=config.pulse_bank,
        wide=0,
        pulse_half0=127,
        pulse_half1=127,
    )
    for stage in range(3):
        values[f"stage{stage}_threshold"] = config.thresholds[stage]
        values[f"stage{stage}_win_half"] = config.win_half[stage]
    word = 0
    for name, width in CHAIN_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def pack_pulse_write(bank, row, data, chain=0):
    return (chain << (1 + PULSE_WR_ROW_W + PULSE_WR_DATA_W)) | (bank << (PULSE_WR_ROW_W + PULSE_WR_DATA_W)) | (
        row << PULSE_WR_DATA_W) | data


def signed16(value):
    value &= RAIL_MASK
    return value - 0x10000 if value & 0x8000 else value


def port(dut, name):
    try:
        return getattr(dut, name)
    except AttributeError:
        raise BenchError(f"mtp_cfr has no port {name}; the pulse write port is needed for this test") from None


@dataclass
class Commit:
    sample: int
    config: CfrConfig


@dataclass
class BankLoad:
    """Rows written into one bank, issued from a given sample, before any commit that needs them."""

    sample: int
    bank: int
    pulse: np.ndarray


@dataclass
class Plan:
    s_i: np.ndarray
    s_q: np.ndarray
    commits: list
    loads: list = field(default_factory=list)

    @property
    def length(self):
        return len(self.s_i)

    def schedule(self):
        """Commits as a Schedule by strobe; a marker sample must be a multiple of three."""
        entries = [] if any(c.sample == 0 for c in self.commits) else [(0, ChainConfig())]
        for commit in self.commits:
            if commit.sample % 3:
                raise ValueError("a marker goes with a sample 3 * k0")
            entries.append((commit.sample // 3, ChainConfig(cfr=commit.config)))
        return Schedule(entries)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.pulse_wr_valid = port(dut, "pulse_wr_valid")
        self.pulse_wr_ready = port(dut, "pulse_wr_ready")
        self.pulse_wr = port(dut, "pulse_wr")
        self.held = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.din.value = 0
        dut.link_in.value = 0
        dut.chain_cfg.value = pack_chain_cfg(CfrConfig(), self.rng)
        self.pulse_wr_valid.value = 0
        self.pulse_wr.value = 0
        await Timer(1, unit="ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(RESET_CLOCKS):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def write_rows(self, bank, pulse, timeout=ROW_WRITE_TIMEOUT):
        """Write the 32 rows of one bank, each held until ready; returns the clocks waited."""
        waited = 0
        for row, data in enumerate(cfr.pulse_rows(pulse)):
            self.pulse_wr.value = pack_pulse_write(bank, row, data)
            self.pulse_wr_valid.value = 1
            while True:
                await ReadOnly()
                taken = int(self.pulse_wr_ready.value)
                await FallingEdge(self.dut.clk)
                if taken:
                    break
                waited += 1
                if waited > timeout:
                    raise BenchError(f"row {row} of pulse bank {bank} held for {timeout} clocks")
        self.pulse_wr_valid.value = 0
        return waited

    async def run(self, plan, label):
        """Drive the plan one sample per clock from the falling edge after reset, and compare."""
        dut = self.dut
        marker_at = {commit.sample: commit.config for commit in plan.commits}
        words = [(int(i) & RAIL_MASK) | ((int(q) & RAIL_MASK) << 16) for i, q in zip(plan.s_i, plan.s_q)]
        loads = sorted(plan.loads, key=lambda load: load.sample)
        got_i = np.zeros(plan.length, dtype=np.int64)
        got_q = np.zeros(plan.length, dtype=np.int64)
        markers_out = []
        misses = [0, 0, 0]
        miss_cycles = [[], [], []]
        clips = 0
        versions = [self.banks_now()]
        version = np.zeros(plan.length, dtype=np.int64)
        writer = None
        for cycle in range(plan.length + TAIL + DEPTH):
            if loads and cycle == loads[0].sample:
                load = loads.pop(0)
                if writer is not None and not writer.done():
                    raise BenchError(f"{label}: bank loads overlap")
                writer = cocotb.start_soon(self.load_bank(load))
            if cycle in marker_at:
                if writer is not None and not writer.done():
                    raise BenchError(f"{label}: commit at sample {cycle} before the bank load finished")
                versions.append(self.banks_now())
                dut.chain_cfg.value = pack_chain_cfg(marker_at[cycle], self.rng)
            if cycle < plan.length:
                version[cycle] = len(versions) - 1
                dut.din.value = words[cycle] | (int(cycle in marker_at) << 32)
            else:
                dut.din.value = 0
            out = cycle - DEPTH
            if 0 <= out < plan.length:
                value = int(dut.dout.value)
                got_i[out] = signed16(value)
                got_q[out] = signed16(value >> 16)
                if (value >> 32) & 1:
                    markers_out.append(out)
            events = int(dut.miss_event.value)
            for stage in range(3):
                if (events >> stage) & 1:
                    misses[stage] += 1
                    miss_cycles[stage].append(cycle)
            clips += int(dut.clip_event.value)
            await FallingEdge(dut.clk)
        if writer is not None and not writer.done():
            raise BenchError(f"{label}: a bank load never finished")

        # The model runs on the zeros driven after the stream too, because stage outputs there
        # still carry pulse tails that can raise miss and clip events.
        total = plan.length + TAIL
        settings = cfr.CfrSettings.from_schedule(plan.schedule(), total)
        padded = np.zeros(TAIL, dtype=np.int64)
        version = np.concatenate([version, np.full(TAIL, version[-1])])
        model = cfr.run_cfr(np.concatenate([plan.s_i, padded]), np.concatenate([plan.s_q, padded]), settings,
                            versions, version)
        model.y_i = model.y_i[: plan.length]
        model.y_q = model.y_q[: plan.length]
        bad = np.flatnonzero((got_i != model.y_i) | (got_q != model.y_q))
        dut._log.info(
            f"{label}: {plan.length} samples, peaks per stage {[len(s.peaks) for s in model.stages]}, "
            f"misses {model.miss_counts} (seen {misses}), clips {model.clip_count} (seen {clips}), "
            f"{len(bad)} mismatches"
        )
        if len(bad):
            n = int(bad[0])
            raise BenchError(
                f"{label}: {len(bad)} of {plan.length} samples differ, first at n = {n}: "
                f"expected ({model.y_i[n]}, {model.y_q[n]}), seen ({got_i[n]}, {got_q[n]}), "
                f"input ({plan.s_i[n]}, {plan.s_q[n]}); best-matching depth {best_depth(got_i, model.y_i)}"
            )
        expected_markers = sorted(marker_at)
        if markers_out != expected_markers:
            raise BenchError(f"{label}: markers left with samples {markers_out}, expected {expected_markers}")
        if misses != model.miss_counts or clips != model.clip_count:
            raise BenchError(f"{label}: events misses {misses} clips {clips}, "
                             f"model misses {model.miss_counts} clips {model.clip_count}; "
                             f"{miss_difference(model, miss_cycles)}")
        return model

    # The contents the model should use: rows are written whole before the commit that uses them.
    def banks_now(self):
        return np.stack([self.banks[0], self.banks[1]])

    async def load_bank(self, load):
        self.held = await self.write_rows(load.bank, load.pulse)
        self.banks[load.bank] = cfr.pulse_array(np.stack([load.pulse, load.pulse]))[0]

    async def initial_banks(self, pulses, settle=DEPTH + 8):
        """Fill both banks with the stream idle: bank 1, then select it, then bank 0."""
        self.banks = [np.zeros((255, 2), dtype=np.int64), np.zeros((255, 2), dtype=np.int64)]
        await self.write_rows(1, pulses[1])
        self.banks[1] = cfr.pulse_array(np.stack([pulses[1], pulses[1]]))[0]
        self.dut.chain_cfg.value = pack_chain_cfg(CfrConfig(pulse_bank=1), self.rng)
        self.dut.din.value = 1 << 32
        await FallingEdge(self.dut.clk)
        self.dut.din.value = 0
        for _ in range(settle):
            await FallingEdge(self.dut.clk)
        await self.write_rows(0, pulses[0])
        self.banks[0] = cfr.pulse_array(np.stack([pulses[0], pulses[0]]))[0]


def miss_difference(model, miss_cycles):
    """Missed peaks of the model and miss events seen that do not pair up, per stage."""
    notes = []
    for stage, seen in enumerate(miss_cycles):
        peaks = model.stages[stage].peaks[model.stages[stage].generator < 0]
        if not len(peaks) or not seen:
            notes.append(f"stage {stage}: model {len(peaks)}, seen {len(seen)}")
            continue
        offset = int(np.median(np.array(seen[: len(peaks)]) - peaks[: len(seen)]))
        extra = sorted(set(np.array(seen) - offset) - set(peaks.tolist()))
        lost = sorted(set(peaks.tolist()) - set(np.array(seen) - offset))
        notes.append(f"stage {stage}: event offset {offset}, events with no model miss at samples "
                     f"{extra[:8]}, model misses with no event {lost[:8]}")
    return "; ".join(notes)


def best_depth(got, expected, span=64):
    best = None
    for shift in range(-span, span + 1):
        if shift >= 0:
            a, b = got[shift:], expected[: len(expected) - shift]
        else:
            a, b = got[: len(got) + shift], expected[-shift:]
        if len(a) < 64 or not np.any(b):
            continue
        score = np.mean(a == b)
        if best is None or score > best[1]:
            best = (DEPTH + shift, score)
    return best


# Stimulus

def random_pulse(rng, spread=32767):
    return rng.integers(-spread, spread + 1, size=255) + 1j * rng.integers(-spread, spread + 1, size=255)


def bursty(rng, count, amplitude):
    i = rng.integers(-amplitude, amplitude + 1, size=count)
    q = rng.integers(-amplitude, amplitude + 1, size=count)
    for start in rng.integers(0, count, size=count // 150):
        span = slice(start, start + int(rng.integers(3, 80)))
        i[span] = rng.integers(-32768, 32768, size=len(i[span]))
        q[span] = rng.integers(-32768, 32768, size=len(q[span]))
    return i.astype(np.int64), q.astype(np.int64)


def random_cfr(rng, bank):
    return CfrConfig(
        stages=int(rng.integers(0, 4)),
        thresholds=tuple(int(v) for v in rng.integers(4000, 30000, size=3)),
        win_half=tuple(int(v) for v in rng.integers(0, 8, size=3)),
        clip_enable=bool(rng.integers(0, 2)),
        clip_threshold=int(rng.integers(0, 40000)),
        pulse_bank=bank,
    )


def commit_samples(count, segments):
    spacing = max(MARKER_SPACING, count // (segments + 1))
    return [3 * ((spacing * (k + 1)) // 3) for k in range(segments) if spacing * (k + 1) < count - 3]


def two_carrier_composite(length, seed):
    """Composite samples of two NR carriers from the transmit model."""
    layout = ((3, -45e6, 11000), (1, 60e6, 11000))
    strobes = length // 3 + 1
    carriers = []
    for index, (bw_class, _, _) in enumerate(layout):
        samples = stimulus.nr_carrier(seed + index, symbols=6, bw_class=bw_class, backoff_db=15.0)
        carriers.append(np.resize(samples, strobes))
    config = ChainConfig(enable=True, carriers=tuple(
        CarrierConfig(True, cls, stimulus.fcw_for(offset), gain) for cls, offset, gain in layout))
    result = run_chain(carriers, Schedule.fixed(config))
    pulse = cfr.design_pulse([(offset, 12 * stimulus.CLASS_RB[cls] * 30e3, 1.0) for cls, offset, _ in layout])
    return result.s_i[:length], result.s_q[:length], pulse


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def random_configs_and_commits(dut):
    """Bursty samples under random stage counts, thresholds, windows, banks and clip settings."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = bench.rng
    pulses = [random_pulse(rng), random_pulse(rng, spread=6000)]
    await bench.initial_banks(pulses)
    count = 9000
    s_i, s_q = bursty(rng, count, 9000)
    s_i[:4] = 30000
    commits = [Commit(n, random_cfr(rng, int(rng.integers(0, 2)))) for n in commit_samples(count, 10)]
    commits.insert(0, Commit(0, CfrConfig(stages=3, thresholds=(12000, 14000, 16000), win_half=(7, 2, 0),
                                          clip_enable=True, clip_threshold=20000, pulse_bank=0)))
    await bench.run(Plan(s_i, s_q, commits), "random configurations")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def generators_run_out(dut):
    """Peaks closer than the pulse length exhaust the eight generators of each stage."""
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = bench.rng
    pulses = [random_pulse(rng, spread=3000), random_pulse(rng, spread=3000)]
    pulses[0][127] = 32767
    await bench.initial_banks(pulses)
    count = 6000
    s_i = rng.integers(-2000, 2001, size=count).astype(np.int64)
    s_q = rng.integers(-2000, 2001, size=count).astype(np.int64)
    peaks = np.arange(300, count - 300, 17)
    s_i[peaks] = 20000
    s_q[peaks] = -15000
    config = CfrConfig(stages=3, thresholds=(8000, 8000, 8000), win_half=(2, 2, 2), clip_enable=True,
                       clip_threshold=15000, pulse_bank=0)
    model = await bench.run(Plan(s_i, s_q, [Commit(0, config)]), "generator exhaustion")
    if min(model.miss_counts) == 0:
        raise BenchError(f"the stimulus left a stage without a miss: {model.miss_counts}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def two_nr_carriers(dut):
    """Composite of two NR carriers with a designed pulse, three stages and the clipper."""
    bench = Bench(dut, seed=23)
    await bench.start()
    count = 12000
    s_i, s_q, pulse = two_carrier_composite(count, 500)
    await bench.initial_banks([pulse, pulse])
    config = CfrConfig(stages=3, thresholds=(10500, 9800, 9200), win_half=(1, 3, 7), clip_enable=True,
                       clip_threshold=9500, pulse_bank=0)
    later = CfrConfig(stages=2, thresholds=(12000, 12000, 0), win_half=(3, 3, 3), clip_enable=False,
                      clip_threshold=0, pulse_bank=1)
    await bench.run(Plan(s_i, s_q, [Commit(0, config), Commit(6000, later)]), "two NR carriers")


async def bank_switches(dut, rewrite):
    bench = Bench(dut, seed=24)
    await bench.start()
    rng = bench.rng
    old = random_pulse(rng, spread=8000)
    new = random_pulse(rng, spread=8000)
    await bench.initial_banks([old, random_pulse(rng, spread=8000)])
    count = 5400
    s_i, s_q = bursty(rng, count, 6000)
    configs = [CfrConfig(stages=3, thresholds=(9000, 10000, 11000), win_half=(2, 2, 2), pulse_bank=bank)
               for bank in (0, 1, 0)]
    # A peak just before the first switch, so its pulses straddle it in every stage
    s_i[1795:1800] = [0, 0, 30000, 0, 0]
    s_q[1795:1800] = 0
    loads = [BankLoad(1801, 0, new)] if rewrite else []
    plan = Plan(s_i, s_q, [Commit(0, configs[0]), Commit(1800, configs[1]), Commit(4200, configs[2])], loads=loads)
    await bench.run(plan, "bank rewrite after a switch" if rewrite else "bank switches")
    if rewrite:
        dut._log.info(f"the rows into bank 0 were held for {bench.held} clocks in all")
        if bench.held == 0:
            raise BenchError("rows into a bank with pulses still playing were taken at once")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def bank_switches_straddled(dut):
    """Pulses that straddle a bank switch keep the bank of their peak."""
    await bank_switches(dut, rewrite=False)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def bank_rewritten_after_switch(dut):
    """A bank switched away from is rewritten while its pulses still play.

    The rows must wait until the last pulse of the old selection has ended, so the pulses
    that straddle the switch use the old taps and the next selection of the bank the new ones.
    """
    await bank_switches(dut, rewrite=True)
