"""Top-level tests of the PA protection."""

import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dfe_env import CYCLE0, Dfe, DfeTestError, Stream, expect, model_chain, schedule_from
from mtp_harness import CLOCK_PS
from mtp_model import LATENCY, CarrierConfig, ChainConfig, Schedule, stimulus
from mtp_model.protect import AVERAGE, PEAK, UNITY, ProtectConfig, at_clocks, run_protect

BACKOFF_DB = 15.0
OUT_OF_DPD = 8
ZERO_BOUND = 32
CAUSE_NAMES = ("pin", "peak", "average")
STATUS_FIELDS = {"latched": "fault", "pin": "pin", "peak": "peak", "average": "avg"}
NEVER = 2**32 - 1
QUIET = 16
SETTLE = 2 * QUIET
RECORD_CLOCKS = 6000
RUN_SYMBOLS = 2
OTHER_STEPS = (0, 300, 0, 4000)
LOW_GAIN = 8000
HIGH_GAIN = 24000
# A PA_CLEAR write in access cycle w clears the latch at the output stage in clock w + 1
CLEAR_DELAY = 1


# Stimulus and configuration

def carrier_stream(port, seed, symbols=1, bw_class=3):
    samples = stimulus.nr_carrier(seed, symbols=symbols, bw_class=bw_class, backoff_db=BACKOFF_DB)
    return Stream(port, samples, np.zeros(len(samples), dtype=np.int64))


def chain_config(rng, gain):
    offset = float(rng.uniform(-40e6, 40e6))
    return ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 3, stimulus.fcw_for(offset), gain), CarrierConfig()),
        out_gain=int(rng.integers(14000, 18000)),
    )


@dataclass
class Plan:
    """Configurations of one chain by commit, with the protection fields alongside."""

    chain: ChainConfig
    protect: ProtectConfig
    stream: Stream
    commits: list = field(default_factory=list)

    def schedules(self):
        chain = schedule_from([(k0, c) for k0, c, _ in self.commits])
        protect = Schedule([(0, ProtectConfig())] + [(k0, p) for k0, _, p in self.commits])
        return chain, protect


class Monitor:
    """pa_en and pa_ramp at every falling edge out of reset, by clock from reset."""

    def __init__(self, dut, chains):
        self.dut = dut
        self.chains = chains
        self.rows = {}
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def clear(self):
        self.rows = {}

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or int(dut.rst_n.value) == 0:
                continue
            clock = int(dut.tb_cycle.value) - CYCLE0
            en = dut.pa_en.value
            ramp = dut.pa_ramp.value
            if not en.is_resolvable or not ramp.is_resolvable:
                raise DfeTestError(f"pa_en {en} or pa_ramp {ramp} unknown in clock {clock}")
            ramp = int(ramp)
            self.rows[clock] = (int(en), [(ramp >> (16 * c)) & 0xFFFF for c in range(self.chains)])

    def span(self, chain, first, last):
        """(clocks, pa_en, pa_ramp) of one chain over first..last inclusive, every clock present."""
        clocks = np.arange(first, last + 1)
        missing = [c for c in clocks if c not in self.rows]
        if missing:
            raise DfeTestError(f"monitor has no sample of clocks {missing[0]}..{missing[-1]} ({len(missing)} clocks)")
        en = np.array([(self.rows[c][0] >> chain) & 1 for c in clocks], dtype=bool)
        ramp = np.array([self.rows[c][1][chain] for c in clocks], dtype=np.int64)
        return clocks, en, ramp


class PaBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.dfe = Dfe(dut, seed=seed)
        self.regs = self.dfe.regs
        self.rng = np.random.default_rng(seed)
        self.phase = random.Random(seed)
        self.chains = self.dfe.chains
        self.monitor = Monitor(dut, self.chains)
        self.pin = 0
        self.note_reset()
        self.require_registers()

    def note_reset(self):
        """Forget what was driven and read before a reset; pin levels carry over."""
        self.pin_edges = {c: [(0, (self.pin >> c) & 1)] for c in range(self.chains)}
        self.clear_writes = {c: [] for c in range(self.chains)}
        self.status_reads = {c: [] for c in range(self.chains)}
        self.irq_reads = []
        self.irq_clears = {c: [] for c in range(self.chains)}
        self.monitor.clear()
        self.dfe.note_reset()

    def require_registers(self):
        missing = [name for name in ("PA_STATUS", "PA_CLEAR") if name not in self.regs]
        if "PA_STATUS" in self.regs:
            missing += [f"PA_STATUS.{field.upper()}" for field in STATUS_FIELDS.values()
                        if field.upper() not in self.regs["PA_STATUS"].fields]
        if "PA_FAULT" not in self.regs["IRQ_RAW"].fields:
            missing.append("IRQ_RAW.PA_FAULT")
        if missing:
            raise DfeTestError(f"the register header has no {', '.join(missing)}")

    async def start(self):
        await self.dfe.start()
        self.monitor.start()

    def clock(self):
        return int(self.dut.tb_cycle.value) - CYCLE0

    async def wait_until(self, clock):
        while self.dfe.harness.cycle() - CYCLE0 < clock:
            await self.dfe.harness.wait_cycles(min(512, max(clock - self.clock(), 1)))

    # Registers

    async def write_protect(self, chain, protect):
        regs = self.regs
        await self.dfe.write("CH_OUT_RAMP", regs["CH_OUT_RAMP"].encode(step=protect.ramp_step), chain)
        ctrl = regs["CH_OUT_CTRL"].encode(avg_window_log2=protect.avg_window_log2,
                                          protect_enable=int(protect.protect_enable))
        await self.dfe.write("CH_OUT_CTRL", ctrl, chain)
        await self.dfe.write("CH_OUT_AVG_THRESHOLD", protect.avg_threshold, chain)
        await self.dfe.write("CH_OUT_PEAK_THRESHOLD", protect.peak_threshold, chain)

    async def pa_status(self, chain):
        """Fault latched and the three cause bits of one chain, as a dict."""
        reg = self.regs["PA_STATUS"]
        if reg.stride:
            word = await self.dfe.read("PA_STATUS", chain)
            shift = 0
        else:
            word = await self.dfe.read("PA_STATUS")
            shift = chain
        clock = await self.dfe.cycle_after() - 1 - CYCLE0
        values = {}
        for name, item in reg.fields.items():
            values[name.lower()] = ((word & item.mask) >> item.shift >> shift) & 1
        self.status_reads[chain].append((clock, values))
        return values

    async def pa_clear(self, chain):
        reg = self.regs["PA_CLEAR"]
        if reg.stride:
            error = await self.dfe.apb.write(reg.address(chain), 1)
        else:
            error = await self.dfe.apb.write(reg.address(), 1 << (reg.fields["CLEAR"].shift + chain))
        access = await self.dfe.cycle_after() - 1 - CYCLE0
        expect(not error, f"PA_CLEAR of chain {chain} got pslverr")
        self.clear_writes[chain].append(access)
        return access

    async def irq_raw_pa(self):
        raw = await self.dfe.read("IRQ_RAW")
        clock = await self.dfe.cycle_after() - 1 - CYCLE0
        bits = self.regs["IRQ_RAW"].decode(raw, "PA_FAULT")
        self.irq_reads.append((clock, bits))
        return bits

    async def irq_raw_at(self, clock):
        """IRQ_RAW read with its access phase in exactly this clock, so its setup phase is the clock before."""
        while self.clock() < clock - 1:
            await FallingEdge(self.dut.clk)
        expect(self.clock() == clock - 1, f"an IRQ_RAW read cannot reach clock {clock} any more")
        bits = await self.irq_raw_pa()
        access = self.irq_reads[-1][0]
        expect(access == clock, f"IRQ_RAW read meant for clock {clock} had its access phase in clock {access}")
        return bits

    async def clear_irq(self, chain):
        await self.dfe.write("IRQ_STATUS", 1 << (self.regs["IRQ_STATUS"].fields["PA_FAULT"].shift + chain))
        self.irq_clears[chain].append(await self.dfe.cycle_after() - 1 - CYCLE0)

    # Pin

    async def set_pin(self, chain, level):
        """Change one pa_fault pin at a random point of a clock; returns the edge that samples it."""
        await FallingEdge(self.dut.clk)
        clock = self.clock()
        # Keep 40 ps away from the rising edge so the sampling edge is not a race.
        offset = self.phase.choice([self.phase.randint(1, CLOCK_PS // 2 - 40),
                                    self.phase.randint(CLOCK_PS // 2 + 40, CLOCK_PS - 1)])
        await Timer(offset, unit="ps")
        if level:
            self.pin |= 1 << chain
        else:
            self.pin &= ~(1 << chain)
        self.dut.pa_fault.value = self.pin
        edge = clock + 1 if offset < CLOCK_PS // 2 else clock + 2
        self.pin_edges[chain].append((edge, level))
        return edge

    def pin_levels(self, chain, clocks):
        levels = np.zeros(clocks, dtype=bool)
        for edge, level in self.pin_edges[chain]:
            levels[edge:] = bool(level)
        return levels


# Model and comparison

def chain_inputs(plan, clocks):
    """y1, enable and settings of a chain over clocks 0..clocks."""
    chain_schedule, protect_schedule = plan.schedules()
    strobes = -(-clocks // 3) + 40
    result = model_chain([plan.stream, None], chain_schedule, strobes)
    return at_clocks(result, protect_schedule, clocks + 1)


def model_run(inputs, pin, clear_clocks):
    y1, enabled, settings = inputs
    clear = np.zeros(len(y1), dtype=bool)
    for clock in clear_clocks:
        if clock < len(y1):
            clear[clock] = True
    return run_protect(y1, enabled, settings, pin_edge=pin, clear=clear)


def mismatches(bench, chain, recording, model, first, last):
    """Clock-by-clock differences of DAC data, dac_valid, pa_en and pa_ramp, as text."""
    clocks, en, ramp = bench.monitor.span(chain, first, last)
    problems = []
    bad = np.flatnonzero(ramp != model.ramp[clocks])
    if len(bad):
        c = int(clocks[bad[0]])
        problems.append(f"pa_ramp differs in {len(bad)} clocks, first {c}: {int(ramp[bad[0]])}, model {int(model.ramp[c])}")
    bad = np.flatnonzero(en != model.pa_en[clocks])
    if len(bad):
        c = int(clocks[bad[0]])
        problems.append(f"pa_en differs in {len(bad)} clocks, first {c}: {int(en[bad[0]])}, model {int(model.pa_en[c])}")
    rec_clocks = recording.first_cycle - CYCLE0 + np.arange(len(recording.valid))
    inside = (rec_clocks >= first) & (rec_clocks <= last)
    expect(inside.sum() == last - first + 1, f"chain {chain}: the DAC recording does not cover clocks {first}..{last}")
    got = np.stack([recording.i0, recording.q0, recording.i1, recording.q1], axis=1)[inside]
    expected = model.pairs[rec_clocks[inside]]
    bad = np.flatnonzero(np.any(got != expected, axis=1))
    if len(bad):
        c = int(rec_clocks[inside][bad[0]])
        problems.append(f"DAC data differs in {len(bad)} clocks, first {c}: {got[bad[0]].tolist()}, "
                        f"model {expected[bad[0]].tolist()} (R {int(model.ramp[c])})")
    bad = np.flatnonzero(recording.valid[inside] != model.dac_valid[rec_clocks[inside]])
    if len(bad):
        problems.append(f"dac_valid differs in {len(bad)} clocks, first {int(rec_clocks[inside][bad[0]])}")
    return problems


def chain_model(bench, chain, plan, recording, clocks, first, last):
    """(model, problems) of one chain over the run, with every clear at its access cycle + 1."""
    pin = bench.pin_levels(chain, clocks + 1)
    inputs = chain_inputs(plan, clocks)
    model = model_run(inputs, pin, [w + CLEAR_DELAY for w in bench.clear_writes[chain]])
    return model, mismatches(bench, chain, recording, model, first, last)


def zero_bound_check(label, recording, reference, start, end):
    """The DAC data must be zero from reference + 32 up to end (exclusive)."""
    rec_clocks = recording.first_cycle - CYCLE0 + np.arange(len(recording.valid))
    got = np.stack([recording.i0, recording.q0, recording.i1, recording.q1], axis=1)
    window = (rec_clocks >= start) & (rec_clocks < end)
    nonzero = rec_clocks[window][np.any(got[window] != 0, axis=1)]
    last = int(nonzero.max()) if len(nonzero) else start - 1
    expect(last < reference + ZERO_BOUND,
           f"{label}: DAC output still nonzero in clock {last}, {last - reference} clocks after the reference "
           f"clock {reference} (bound {ZERO_BOUND})")
    return last + 1 - reference


def check_readings(bench, chain, model, label):
    """PA_STATUS and IRQ_RAW reads of one chain against the model, clock by clock.

    A PA_STATUS read in access cycle w returns the latch and cause bits of clock w. An
    interrupt raised in clock u shows in IRQ_RAW from clock u + 1, and an IRQ_STATUS clear in
    access cycle c removes only the interrupts raised before clock c.
    """
    problems = []
    for clock, status in bench.status_reads[chain]:
        bits = model.bits[clock]
        expected = {"latched": int(model.latch[clock])}
        expected.update({name: int(bits[k]) for k, name in enumerate(CAUSE_NAMES)})
        got = {name: status.get(field) for name, field in STATUS_FIELDS.items()}
        if got != expected:
            problems.append(f"PA_STATUS in clock {clock}: {got}, model {expected}")
    fired = np.flatnonzero(model.irq)
    for clock, bits in bench.irq_reads:
        cleared = [c for c in bench.irq_clears[chain] if c < clock]
        since = cleared[-1] if cleared else 0
        expected = int(np.any((fired >= since) & (fired < clock)))
        if (bits >> chain) & 1 != expected:
            problems.append(f"IRQ_RAW.PA_FAULT bit {chain} in clock {clock} is {(bits >> chain) & 1}, model {expected} "
                            f"(interrupts at {fired.tolist()}, last cleared in {cleared[-1] if cleared else None})")
    expect(not problems, f"{label} chain {chain}: " + "; ".join(problems))
    near = sum(1 for clock, _ in bench.status_reads[chain]
               if np.any(np.diff(model.latch[max(clock - 4, 0):clock + 5].astype(np.int8))))
    bench.dut._log.info(f"{label} chain {chain}: {len(bench.status_reads[chain])} PA_STATUS reads, "
                        f"{near} of them within 4 clocks of a latch change, and {len(bench.irq_reads)} "
                        "IRQ_RAW reads match the model")


async def check_irq_pin(bench, chain, label):
    """With only this chain's PA_FAULT enabled, irq follows its IRQ_RAW bit."""
    shift = bench.regs["IRQ_ENABLE"].fields["PA_FAULT"].shift
    await bench.dfe.write("IRQ_ENABLE", 1 << (shift + chain))
    bits = await bench.irq_raw_pa()
    await FallingEdge(bench.dut.clk)
    pin = int(bench.dut.irq.value)
    await bench.dfe.write("IRQ_ENABLE", 0)
    expect(pin == (bits >> chain) & 1, f"{label}: irq is {pin} with IRQ_RAW.PA_FAULT {bits:#x} enabled for chain {chain}")


# Runs on four chains

async def enable_chains(bench, plans):
    """Load and start the streams, program every chain, commit, and start the recorders."""
    streams = [plan.stream for plan in plans.values()]
    await bench.dfe.load_streams(streams)
    for chain, plan in plans.items():
        await bench.dfe.write_chain(chain, plan.chain)
        await bench.write_protect(chain, plan.protect)
    await bench.dfe.start_streams(streams)
    k0 = await bench.dfe.commit()
    for plan in plans.values():
        plan.commits.append((k0, plan.chain, plan.protect))
    strobe0 = bench.dfe.first_accept(streams[0].port) - 3 * k0
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected {CYCLE0}")
    first = 3 * k0 + LATENCY
    await bench.dfe.record(list(plans), RECORD_CLOCKS, on_valid=True)
    return k0, first


async def commit_changes(bench, plans, changes):
    for chain, (config, protect) in changes.items():
        await bench.dfe.write_chain(chain, config)
        await bench.write_protect(chain, protect)
    k0 = await bench.dfe.commit()
    for chain, plan in plans.items():
        _, config, protect = plan.commits[-1]
        config, protect = changes.get(chain, (config, protect))
        plan.commits.append((k0, config, protect))
    return k0


async def compare_all(bench, plans, first, last, label):
    """Every chain bit-exact with the model over clocks first..last; returns the models."""
    await bench.dfe.harness.wait_recorders(list(plans), last - first + 8192)
    bench.monitor.stop()
    recordings = {chain: await bench.dfe.harness.dump_recorder(chain) for chain in plans}
    models, problems = {}, []
    for chain, plan in plans.items():
        recording = recordings[chain]
        start = recording.first_cycle - CYCLE0
        expect(start == first, f"{label} chain {chain}: first valid pair in clock {start}, expected {first}")
        model, found = chain_model(bench, chain, plan, recording, last + 2, first, last)
        if found:
            problems.append(f"chain {chain}: " + "; ".join(found))
            continue
        models[chain] = (model, recording)
        bench.dut._log.info(f"{label} chain {chain}: clocks {first}..{last} bit-exact with pa_en and pa_ramp")
    expect(not problems, f"{label}: " + " | ".join(problems))
    return models


def low_gain_powers(config, stream, window_log2):
    """Peak sample power and the largest block mean of 2^W pairs at the low gain."""
    result = model_chain([stream, None], schedule_from([(10, config)]), stream.strobes + 40)
    pairs = result.pairs[30:3 * stream.strobes]
    power = np.stack([pairs[:, 0] ** 2 + pairs[:, 1] ** 2, pairs[:, 2] ** 2 + pairs[:, 3] ** 2], axis=1)
    per_pair = power.sum(axis=1)
    length = 1 << window_log2
    sliding = np.convolve(per_pair, np.ones(length, dtype=np.int64), mode="valid") >> (window_log2 + 1)
    return int(power.max()), int(sliding.max())


def make_plans(bench, seed, target, target_protect, gain):
    plans = {}
    for chain in range(bench.chains):
        config = chain_config(bench.rng, gain if chain == target else int(bench.rng.integers(9000, 14000)))
        protect = target_protect if chain == target else ProtectConfig(ramp_step=OTHER_STEPS[chain])
        plans[chain] = Plan(config, protect, carrier_stream(2 * chain, 1000 * seed + chain, symbols=RUN_SYMBOLS))
    return plans


async def check_others(bench, models, target, label):
    for chain, (model, _) in models.items():
        if chain == target:
            continue
        expect(not model.latch.any(), f"{label}: the model latches chain {chain}, which has no fault")
        status = await bench.pa_status(chain)
        expect(not any(status.values()), f"{label}: PA_STATUS of chain {chain} {status}, which has no fault")


# (1) PA fault pin

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pin_fault_mid_traffic(dut):
    """Pin fault on one chain: ramp to zero, latch, relatch on a clear with the pin high, ramp up."""
    seed = 31
    bench = PaBench(dut, seed)
    await bench.start()
    target = 2
    protect = ProtectConfig(ramp_step=256)
    plans = make_plans(bench, seed, target, protect, gain=12000)
    k0, first = await enable_chains(bench, plans)
    label = "pin fault"

    # Fault at a random clock and phase once the ramp has settled
    await bench.wait_until(first + int(bench.rng.integers(200, 600)))
    edge = await bench.set_pin(target, 1)
    change = edge - 1

    # Reads across the clocks in which the latch and the interrupt rise
    for _ in range(3):
        await bench.pa_status(target)
        await bench.irq_raw_pa()
    await bench.wait_until(edge + 200)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    await check_irq_pin(bench, target, label)
    await bench.clear_irq(target)
    await bench.irq_raw_pa()
    await bench.wait_until(bench.clock() + 40)
    await bench.irq_raw_pa()

    # A clear while the pin is still high relatches at once. The clear pulse meets the pin
    # cause in clock w + 1 and raises the interrupt in w + 2, so IRQ_RAW reads 0 in clock
    # w + 2 and 1 in w + 3.
    for offset in (2, 3):
        await bench.wait_until(bench.clock() + SETTLE)
        await bench.clear_irq(target)
        access = await bench.pa_clear(target)
        await bench.irq_raw_at(access + offset)
    await bench.wait_until(bench.clock() + 60)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    await bench.clear_irq(target)

    # The fault stays latched after the pin falls, until a clear
    await bench.wait_until(bench.clock() + 100)
    await bench.set_pin(target, 0)
    await bench.wait_until(bench.clock() + 200)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    await bench.wait_until(bench.clock() + SETTLE)
    release = await bench.pa_clear(target)
    await bench.pa_status(target)
    await bench.wait_until(release + 200)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    last = first + RECORD_CLOCKS - 1
    expect(bench.clock() < last - 1000, f"{label}: the run took too long for the recording")

    models = await compare_all(bench, plans, first, last, label)
    model, recording = models[target]
    took = zero_bound_check(label, recording, change, edge, release)
    dut._log.info(f"{label}: pin changed in clock {change}, DAC output zero {took} clocks later")
    expect(model.ramp[last] == UNITY, f"{label}: the model has not ramped back up by clock {last}")
    expect(not model.pa_en[edge + 21:release].any(), f"{label}: the model keeps pa_en high during the fault")
    check_readings(bench, target, model, label)
    await check_others(bench, models, target, label)


# (2) Over-power by the peak and the average detector

async def over_power(dut, seed, target, detector):
    bench = PaBench(dut, seed)
    await bench.start()
    label = f"{detector} over-power"
    window = 8
    probe = chain_config(np.random.default_rng(seed), LOW_GAIN)
    stream = carrier_stream(2 * target, 1000 * seed + target, symbols=RUN_SYMBOLS)
    peak, mean = low_gain_powers(probe, stream, window)
    if detector == "peak":
        protect = ProtectConfig(ramp_step=128, protect_enable=True, avg_window_log2=window,
                                avg_threshold=NEVER, peak_threshold=peak)
    else:
        protect = ProtectConfig(ramp_step=128, protect_enable=True, avg_window_log2=window,
                                avg_threshold=2 * mean, peak_threshold=NEVER)
    plans = make_plans(bench, seed, target, protect, LOW_GAIN)
    plans[target] = Plan(probe, protect, stream)
    k1, first = await enable_chains(bench, plans)

    # Raise the carrier gain, then take it back down one marker later
    high = probe.with_carrier(0, gain=HIGH_GAIN)
    k2 = await commit_changes(bench, plans, {target: (high, protect)})
    k3 = await commit_changes(bench, plans, {target: (probe, protect)})
    high_start = 3 * k2 + LATENCY
    low_again = 3 * k3 + LATENCY
    last = first + RECORD_CLOCKS - 1

    # The detector events do not depend on the latch, so a preview without clears tells
    # where the run is quiet enough for register reads.
    y1, enabled, settings = chain_inputs(plans[target], last + 2)
    preview = run_protect(y1, enabled, settings)
    events = np.flatnonzero(preview.peak_event if detector == "peak" else preview.average_event)
    expect(len(events) and events[0] >= high_start,
           f"{label}: the model trips at {events[:3].tolist()}, before the gain rises in clock {high_start}")
    settle = low_again + (1 << window) + 8
    expect(not np.any((events > settle) & (events <= last)),
           f"{label}: the model still trips after clock {settle}, one block after the gain falls")
    trip = int(events[0])

    await bench.wait_until(trip + 4 + SETTLE)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    await check_irq_pin(bench, target, label)
    await bench.clear_irq(target)
    await bench.irq_raw_pa()

    # A clear while the detector still trips
    await bench.wait_until(bench.clock() + SETTLE)
    early_clear = await bench.pa_clear(target)
    later = events[(events > early_clear + CLEAR_DELAY) & (events < settle)]
    expect(len(later), f"{label}: the model has no event after the clear in clock {early_clear} to relatch on")
    await bench.wait_until(max(settle, int(events[events <= settle][-1])) + 4 + SETTLE)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    await bench.clear_irq(target)
    await bench.wait_until(bench.clock() + SETTLE)
    release = await bench.pa_clear(target)
    await bench.pa_status(target)
    await bench.wait_until(release + 300)
    await bench.pa_status(target)
    await bench.irq_raw_pa()
    expect(bench.clock() < last - 800, f"{label}: the run took too long for the recording")

    models = await compare_all(bench, plans, first, last, label)
    model, recording = models[target]
    cause = PEAK if detector == "peak" else AVERAGE
    expect(np.array_equal(model.peak_event, preview.peak_event)
           and np.array_equal(model.average_event, preview.average_event), f"{label}: preview and model differ")
    expect(not model.bits[:, [k for k in range(3) if k != cause]].any(), f"{label}: the model latches another cause")
    # The over-power pair left the predistorter 8 clocks before it was at the DAC port. For a
    # block, the last pair of the block is taken.
    reference = trip - OUT_OF_DPD
    took = zero_bound_check(label, recording, reference, trip, early_clear)
    dut._log.info(f"{label}: pair at the DAC port in clock {trip} tripped, output zero {took} clocks after "
                  f"it left the predistorter; model trips {len(events)} times")
    expect(model.ramp[last] == UNITY, f"{label}: the model has not ramped back up by clock {last}")
    check_readings(bench, target, model, label)
    await check_others(bench, models, target, label)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def peak_over_power(dut):
    """Peak detector trips on a raised carrier gain, relatches on a clear, ramps up after."""
    await over_power(dut, 32, target=0, detector="peak")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def average_over_power(dut):
    """Average detector trips at a block end on a raised carrier gain, with the same checks."""
    await over_power(dut, 33, target=3, detector="average")


# (3) Ramp step at enable

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ramp_steps_at_enable(dut):
    """ramp_step 0 gives unity at once, small steps ramp from zero, large steps clamp at unity."""
    seed = 34
    bench = PaBench(dut, seed)
    await bench.start()
    steps = (0, 3, 100, 5000)
    plans = {}
    for chain in range(bench.chains):
        config = chain_config(bench.rng, int(bench.rng.integers(9000, 14000)))
        plans[chain] = Plan(config, ProtectConfig(ramp_step=steps[chain % len(steps)]),
                            carrier_stream(2 * chain, 1000 * seed + chain, symbols=RUN_SYMBOLS))
    k0, first = await enable_chains(bench, plans)
    last = first + RECORD_CLOCKS - 1
    models = await compare_all(bench, plans, first, last, "ramp steps")
    for chain, (model, _) in models.items():
        step = steps[chain % len(steps)]
        expected_first = UNITY if step == 0 else step
        expect(model.ramp[first] == expected_first and model.ramp[first - 1] == 0,
               f"chain {chain}: model ramp {model.ramp[first - 1:first + 1].tolist()} at enable")
        reach = -(-UNITY // step) if step else 1
        expect(model.ramp[first + reach - 1] == UNITY and (reach == 1 or model.ramp[first + reach - 2] < UNITY),
               f"chain {chain}: model does not reach unity after {reach} clocks")
        dut._log.info(f"ramp steps chain {chain}: step {step}, unity after {reach} clocks")
        status = await bench.pa_status(chain)
        expect(not any(status.values()), f"ramp steps: PA_STATUS of chain {chain} {status} with no fault")


# (4) Reset during a latched fault

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_with_latched_fault(dut):
    """Reset while two chains hold a fault, a PA_STATUS read in the first clock out of reset,
    the pin fault relatching from the synchronizer, then a clean restart."""
    seed = 35
    bench = PaBench(dut, seed)
    await bench.start()
    label = "reset"
    pin_chain, peak_chain = 0, 2
    trip = ProtectConfig(ramp_step=0, protect_enable=True, avg_threshold=NEVER, peak_threshold=0)
    plans = make_plans(bench, seed, peak_chain, trip, gain=12000)
    await enable_chains(bench, plans)
    await bench.wait_until(bench.clock() + 900)
    await bench.set_pin(pin_chain, 1)
    await bench.wait_until(bench.clock() + 100)
    for chain in range(bench.chains):
        status = await bench.pa_status(chain)
        latched = chain in (pin_chain, peak_chain)
        expect(any(status.values()) == latched, f"{label}: PA_STATUS of chain {chain} {status} before the reset")

    # Reset mid-cycle with the pin still high
    harness = bench.dfe.harness
    bench.monitor.stop()
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    for _ in range(6):
        await FallingEdge(dut.clk)
        expect(int(dut.pa_en.value) == 0, f"{label}: pa_en {int(dut.pa_en.value):#x} in reset")
        expect(int(dut.irq.value) == 0, f"{label}: irq high in reset")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.note_reset()
    bench.monitor.start()

    # Setup phase in clock 0, access in clock 1
    await bench.dfe.first_clock_out_of_reset()
    reg = bench.regs["PA_STATUS"]
    value, error = await bench.dfe.apb.read(reg.address(pin_chain) if reg.stride else reg.address())
    after = await bench.dfe.cycle_after()
    expect(not error and after == CYCLE0 + 2,
           f"{label}: first PA_STATUS read ended in tb_cycle {after - 1} with pslverr {int(error)}, "
           f"expected tb_cycle {CYCLE0 + 1} without")
    expect(value == 0, f"{label}: PA_STATUS read {value:#x} in clock 1, where no fault can be latched yet")

    # The pin relatches through the synchronizer, the peak fault is gone with the reset
    await bench.wait_until(300)
    for chain in range(bench.chains):
        status = await bench.pa_status(chain)
        expect(any(status.values()) == (chain == pin_chain), f"{label}: PA_STATUS of chain {chain} {status} after reset")
    await bench.irq_raw_pa()
    for clock, (en, ramp) in sorted(bench.monitor.rows.items())[:64]:
        expect(en == 0 and not any(ramp), f"{label}: pa_en {en:#x} or pa_ramp {ramp} in clock {clock} after reset")

    # Restart with the pin low, cleared, and every chain ramping up
    await bench.set_pin(pin_chain, 0)
    await bench.wait_until(bench.clock() + 20)
    await bench.pa_clear(pin_chain)
    restart = {}
    for chain in range(bench.chains):
        config = chain_config(bench.rng, 12000)
        restart[chain] = Plan(config, ProtectConfig(ramp_step=64), plans[chain].stream)
    await harness.start_players([plan.stream.port for plan in restart.values()])
    for chain, plan in restart.items():
        await bench.dfe.write_chain(chain, plan.chain)
        await bench.write_protect(chain, plan.protect)
    k0 = await bench.dfe.commit()
    for plan in restart.values():
        plan.commits.append((k0, plan.chain, plan.protect))
    first = 3 * k0 + LATENCY
    await bench.dfe.record(list(restart), 2000, on_valid=True)
    last = first + 2000 - 1
    await bench.wait_until(last + 8)
    models = await compare_all(bench, restart, first, last, label)
    model, _ = models[pin_chain]
    expect(model.latch[:first].any() and not model.latch[first:].any(), f"{label}: model latch of chain {pin_chain}")
    check_readings(bench, pin_chain, model, label)
    check_readings(bench, peak_chain, models[peak_chain][0], label)
