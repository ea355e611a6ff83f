"""cocotb tests of mtp_dpd against the stream model: LUT contents, bank swaps, latency and reset."""

import random
from collections import deque
from dataclasses import dataclass, replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mtp_model.config import BRANCHES, LUT_ENTRIES, DpdConfig
from mtp_model.dpd_stream import predistort_constant, reset_config, run_unit

CLOCK_PS = 2712
LAT_HB = 16
LAT_DPD = 32
LATENCY = LAT_HB + LAT_DPD
MARKER_SPACING = 700
RESET_CLOCKS = 24
INITIAL_RESET = 60

# A held write must be taken within this many clocks of its bank being free by every reading.
READY_SLACK = 2

# Packed layouts
CHAIN_CFG_WIDTH = 379
DPD_SLICE_LSB = 158
WIDE_BIT = 377
LUT_WR_WIDTH = 44
RAIL_MASK = 0xFFFF


class BenchError(AssertionError):
    pass


@dataclass(frozen=True)
class Write:
    bank: int
    branch: int
    entry: int
    i: int
    q: int
    chain: int = 0

    def packed(self):
        return ((int(self.chain) << 42) | (int(self.bank) << 41) | (int(self.branch) << 38)
                | (int(self.entry) << 32) | ((int(self.q) & RAIL_MASK) << 16) | (int(self.i) & RAIL_MASK))


def dpd_slice(config):
    cross_d = sum((d & 3) << (2 * k) for k, d in enumerate(config.cross_d))
    cross_e = sum((e & 3) << (2 * k) for k, e in enumerate(config.cross_e))
    return ((int(config.bypass) << 25) | (config.lut_bank << 24) | (config.branch_en << 16)
            | (cross_d << 8) | cross_e)


def chain_cfg_word(config, rng, wide=False):
    """The chain configuration with random bits outside the predistorter slice and the wide bit."""
    word = rng.getrandbits(CHAIN_CFG_WIDTH)
    word &= ~(((1 << 26) - 1) << DPD_SLICE_LSB)
    word &= ~(1 << WIDE_BIT)
    return word | (dpd_slice(config) << DPD_SLICE_LSB) | (int(wide) << WIDE_BIT)


def signed16(value):
    value &= RAIL_MASK
    return value - 0x10000 if value & 0x8000 else value


def unpack_pair(word):
    return (signed16(word), signed16(word >> 16), signed16(word >> 32), signed16(word >> 48)), (word >> 64) & 1


# Stimulus

def random_samples(rng, count, full_scale=0.1):
    """Composite samples: mostly Gaussian, some small, and some at full scale on both rails."""
    i = np.clip(np.round(rng.normal(0, 9000, count)), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(rng.normal(0, 9000, count)), -32768, 32767).astype(np.int64)
    small = rng.random(count) < 0.1
    i[small] = rng.integers(-64, 65, small.sum())
    q[small] = rng.integers(-64, 65, small.sum())
    loud = rng.random(count) < full_scale
    i[loud] = rng.choice([-32768, 32767], loud.sum())
    q[loud] = rng.choice([-32768, 32767], loud.sum())
    return i, q


def random_bank(rng, span=12000):
    """One bank of random non-identity entries (branch, entry, rail), with a few at the rail limits."""
    bank = rng.integers(-span, span + 1, size=(BRANCHES, LUT_ENTRIES, 2)).astype(np.int64)
    bank[0, :, 0] += 16384
    extreme = rng.random((BRANCHES, LUT_ENTRIES, 2)) < 0.03
    bank[extreme] = rng.choice([-32768, 32767], extreme.sum())
    return bank


def bank_writes(rng, bank_index, contents, skip=()):
    writes = [Write(bank_index, b, e, int(contents[b, e, 0]), int(contents[b, e, 1]), rng.integers(0, 4))
              for b in range(BRANCHES) for e in range(LUT_ENTRIES) if (b, e) not in skip]
    order = rng.permutation(len(writes))
    return [writes[k] for k in order]


def random_writes(rng, bank_index, count):
    return [Write(bank_index, int(rng.integers(0, BRANCHES)), int(rng.integers(0, LUT_ENTRIES)),
                  int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)), int(rng.integers(0, 4)))
            for _ in range(count)]


def random_config(rng, bank_index, bypass=False, branch_en=None):
    if branch_en is None:
        branch_en = int(rng.integers(1, 16)) | (int(rng.integers(1, 16)) << 4)
    return DpdConfig(
        bypass=bypass,
        lut_bank=bank_index,
        branch_en=branch_en,
        cross_d=tuple(int(v) for v in rng.integers(0, 4, 4)),
        cross_e=tuple(int(v) for v in rng.integers(0, 4, 4)),
    )


class Plan:
    """Per-clock stimulus of one test, from the first clock with the clock running."""

    def __init__(self, length):
        self.length = length
        self.in_i = np.zeros(length, dtype=np.int64)
        self.in_q = np.zeros(length, dtype=np.int64)
        self.marker = np.zeros(length, dtype=bool)
        self.rst_n = np.ones(length, dtype=bool)
        self.cfg_changes = {0: reset_config()}
        self.commits = []
        self.writes = []

    def reset(self, start, clocks):
        self.rst_n[start:start + clocks] = False
        self.in_i[start:start + clocks] = 0
        self.in_q[start:start + clocks] = 0

    def commit(self, clock, config, lead=0):
        """Marker on the sample of clock, with chain_cfg showing config from clock - lead on."""
        for other in self.commits:
            if abs(other - clock) < MARKER_SPACING:
                raise BenchError(f"markers at {other} and {clock} are closer than {MARKER_SPACING} clocks")
        self.marker[clock] = True
        self.cfg_changes[clock - lead] = config
        self.commits.append(clock)

    def enqueue(self, clock, writes):
        self.writes.append((clock, list(writes)))

    def cfg_per_clock(self):
        configs = [None] * self.length
        current = reset_config()
        for clock in range(self.length):
            current = self.cfg_changes.get(clock, current)
            configs[clock] = current
        return configs


class WriteQueue:
    """LUT writes offered in order from the clock they arrive in."""

    def __init__(self, arrivals):
        self.arrivals = sorted(arrivals, key=lambda entry: entry[0])
        self.arrived = 0
        self.queue = deque()

    def head(self, clock):
        while self.arrived < len(self.arrivals) and self.arrivals[self.arrived][0] <= clock:
            self.queue.extend(self.arrivals[self.arrived][1])
            self.arrived += 1
        return self.queue[0] if self.queue else None


class Bench:
    """Drives a Plan one clock at a time and logs every port."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        if len(dut.chain_cfg.value) != CHAIN_CFG_WIDTH or len(dut.lut_wr.value) != LUT_WR_WIDTH:
            raise BenchError("port widths differ from the package layout this bench packs")

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.out_of_reset.value = 0
        self.dut.composite.value = 0
        self.dut.lut_wr_valid.value = 0
        self.dut.lut_wr.value = 0
        self.dut.chain_cfg.value = chain_cfg_word(reset_config(), self.rng)
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())

    async def run(self, plan):
        dut = self.dut
        self.plan = plan
        self.cfg = plan.cfg_per_clock()
        length = plan.length
        self.pair = np.zeros(length, dtype=object)
        self.ref = np.zeros(length, dtype=object)
        self.hb_event = np.zeros(length, dtype=np.int64)
        self.dpd_event = np.zeros(length, dtype=np.int64)
        self.ready = np.zeros(length, dtype=bool)
        self.valid = np.zeros(length, dtype=bool)
        self.head = [None] * length
        self.accepted = []
        writes = WriteQueue(plan.writes)
        cfg_word = None
        rst_n = None
        for clock in range(length):
            await FallingEdge(dut.clk)
            self.pair[clock] = dut.pair.value.to_unsigned()
            self.ref[clock] = dut.ref_pair.value.to_unsigned()
            self.hb_event[clock] = int(dut.hb_sat_event.value)
            self.dpd_event[clock] = dut.dpd_sat_event.value.to_unsigned()

            if rst_n != plan.rst_n[clock]:
                rst_n = bool(plan.rst_n[clock])
                dut.rst_n.value = int(rst_n)
                dut.out_of_reset.value = int(rst_n)
                if not rst_n:
                    # A write source is reset with the unit, so pending writes are dropped.
                    writes.queue.clear()
            word = (int(plan.marker[clock]) << 32) | ((int(plan.in_q[clock]) & RAIL_MASK) << 16) | (
                int(plan.in_i[clock]) & RAIL_MASK)
            dut.composite.value = word
            if self.cfg[clock] is not (self.cfg[clock - 1] if clock else None) or cfg_word is None:
                cfg_word = chain_cfg_word(self.cfg[clock], self.rng)
                dut.chain_cfg.value = cfg_word

            head = writes.head(clock)
            dut.lut_wr_valid.value = int(head is not None)
            if head is not None:
                dut.lut_wr.value = head.packed()
            self.valid[clock] = head is not None
            self.head[clock] = head

            await ReadOnly()
            self.ready[clock] = bool(int(dut.lut_wr_ready.value))
            if head is not None and self.ready[clock] and rst_n:
                self.accepted.append((clock, head))
                writes.queue.popleft()
        self.left_in_queue = len(writes.queue)
        await FallingEdge(dut.clk)


# Analysis

@dataclass
class Run:
    start: int
    end: int


def runs_of(plan):
    """Stretches of clocks with rst_n high, each from its first clock after reset."""
    runs = []
    clock = 0
    while clock < plan.length:
        if plan.rst_n[clock]:
            start = clock
            while clock < plan.length and plan.rst_n[clock]:
                clock += 1
            runs.append(Run(start, clock))
        else:
            clock += 1
    return runs


class ErrorLog:
    """Errors of a check, the first 20 of them logged as they are found."""

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def finish(self, label):
        if self.errors:
            raise AssertionError(f"{label}: {len(self.errors)} errors, first: {self.errors[0]}")


class Checker(ErrorLog):
    """Expected streams from the model and checks of the logged ports."""

    def __init__(self, bench, log):
        self.bench = bench
        self.plan = bench.plan
        self.log = log
        self.errors = []
        self.runs = runs_of(self.plan)
        self.bank_use = self._bank_use()
        self.segments = {}
        self.expected = {}

    def _bank_use(self):
        """Bank selected for the sample presented in each clock; the reset bank outside runs."""
        use = np.zeros(self.plan.length, dtype=np.int64)
        for run in self.runs:
            bank = reset_config().lut_bank
            for clock in range(run.start, run.end):
                if self.plan.marker[clock]:
                    bank = self.bench.cfg[clock].lut_bank
                use[clock] = bank
        return use

    def lut_at(self, clock):
        """Both banks as the accepted writes left them before clock, and which entries are known."""
        last_reset = max([c for c in range(clock) if not self.plan.rst_n[c]], default=-1)
        lut = np.zeros((2, BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
        known = np.zeros((2, BRANCHES, LUT_ENTRIES), dtype=bool)
        for accepted, write in self.bench.accepted:
            if last_reset < accepted < clock:
                lut[write.bank, write.branch, write.entry] = (write.i, write.q)
                known[write.bank, write.branch, write.entry] = True
        return lut, known

    def model_run(self, run, overrides=None):
        """Segments and model pairs of one run. overrides maps a marker clock to a LUT to use."""
        segments = [(0, reset_config(), None)]
        for clock in range(run.start, run.end):
            if not self.plan.marker[clock]:
                continue
            config = self.bench.cfg[clock]
            for later in range(clock, min(clock + LATENCY + 1, self.plan.length)):
                if self.bench.cfg[later] != config:
                    raise BenchError(f"chain_cfg changes within the latency after the marker at {clock}")
            lut = None
            if not config.bypass:
                lut, known = self.lut_at(clock + LAT_HB)
                for branch in range(BRANCHES):
                    if (config.branch_en >> branch) & 1 and not known[config.lut_bank, branch].all():
                        raise BenchError(f"marker at {clock} selects bank {config.lut_bank} with branch "
                                         f"{branch} not fully written")
                if overrides and clock in overrides:
                    lut = overrides[clock]
            segments.append((clock - run.start, config, lut))
        return segments, run_unit(self.plan.in_i[run.start:run.end], self.plan.in_q[run.start:run.end], segments)

    def check_pairs(self):
        """Every pair of every run, data and marker, exactly LATENCY clocks after its sample."""
        compared = 0
        for run in self.runs:
            segments, result = self.model_run(run)
            self.segments[run.start] = segments
            self.expected[run.start] = result
            for clock in range(run.start, run.end):
                data, marker = unpack_pair(self.bench.pair[clock])
                n = clock - LATENCY - run.start
                want_marker = bool(n >= 0 and self.plan.marker[run.start + n])
                if marker != want_marker:
                    self.error(f"clock {clock}: pair marker {marker}, expected {int(want_marker)}")
                if n < 0:
                    continue
                want = tuple(int(v) for v in result.y[n])
                if data != want:
                    self.error(f"clock {clock}: pair {n} of the run from {run.start} is {data}, "
                               f"expected {want}")
                compared += 1
        return compared

    def _matches_at(self, observed, expected_of_run, offset):
        for run in self.runs:
            want = expected_of_run(run)
            last = min(len(want), run.end - run.start - offset)
            if last <= 0:
                continue
            got = observed[run.start + offset:run.start + offset + last]
            if not np.array_equal(np.asarray(got), np.asarray(want[:last])):
                return False
        return True

    def check_side_streams(self):
        """Events and reference pairs against the model, at the clocks the latency budget gives them.

        The reference pair and hb_sat_event belong to the predistorter input, so they are
        expected LAT_HB clocks after the sample. dpd_sat_event goes with the output pair.
        """
        ref_words = np.array([w & ((1 << 64) - 1) for w in self.bench.ref], dtype=object)
        ref_markers = np.array([(w >> 64) & 1 for w in self.bench.ref], dtype=np.int64)

        def ref_expected(run):
            z = self.expected[run.start].z
            return np.array([(int(q1) & RAIL_MASK) << 48 | (int(i1) & RAIL_MASK) << 32
                             | (int(q0) & RAIL_MASK) << 16 | (int(i0) & RAIL_MASK)
                             for i0, q0, i1, q1 in z], dtype=object)

        streams = {
            "hb_sat_event": (self.bench.hb_event, lambda run: self.expected[run.start].hb_sat, LAT_HB),
            "dpd_sat_event": (self.bench.dpd_event, lambda run: self.expected[run.start].dpd_sat, LATENCY),
            "ref_pair data": (ref_words, ref_expected, LAT_HB),
            "ref_pair marker": (ref_markers, lambda run: self.plan.marker[run.start:run.end].astype(np.int64),
                                LAT_HB),
        }
        for name, (observed, expected_of_run, offset) in streams.items():
            if self._matches_at(observed, expected_of_run, offset):
                continue
            # Look for the offset that would match, to tell a timing slip from wrong values
            other = [d for d in range(0, LATENCY + 17) if self._matches_at(observed, expected_of_run, d)]
            self.error(f"{name} differs from the model {offset} clocks after the sample; matching offsets {other}")

    def check_writes(self):
        """Write port rules: never taken into a bank in use, taken once free, low in reset."""
        plan = self.plan
        held_free = 0
        for clock in range(plan.length):
            if not plan.rst_n[clock] and self.bench.ready[clock]:
                self.error(f"clock {clock}: lut_wr_ready high in reset")
        for clock, write in self.bench.accepted:
            window = self._use_between(clock - LATENCY + 1, clock - LAT_HB)
            if write.bank in window:
                self.error(f"clock {clock}: write to bank {write.bank} taken while a pair in the "
                           f"predistorter uses it")
        for clock in range(plan.length):
            head = self.bench.head[clock]
            if head is None or not plan.rst_n[clock] or self.bench.ready[clock]:
                held_free = 0
                continue
            if head.bank in self._use_between(clock - LATENCY, clock):
                held_free = 0
                continue
            held_free += 1
            if held_free > READY_SLACK:
                self.error(f"clock {clock}: write to free bank {head.bank} still held")
        if self.bench.left_in_queue:
            self.error(f"{self.bench.left_in_queue} writes were never taken")

    def _use_between(self, first, last):
        run = next((r for r in self.runs if r.start <= last < r.end), None)
        if run is None:
            return {reset_config().lut_bank}
        banks = set()
        if first < run.start:
            banks.add(reset_config().lut_bank)
        banks.update(int(b) for b in np.unique(self.bank_use[max(first, run.start):last + 1]))
        return banks

    def hold_times(self, bank_clock_pairs):
        """Clock of acceptance, relative to a reference clock, of the first write to a bank after it."""
        times = []
        for reference, bank in bank_clock_pairs:
            taken = next((c for c, w in self.bench.accepted if c >= reference and w.bank == bank), None)
            times.append(None if taken is None else taken - reference)
        return times


def commit_lead(rng, limit):
    return int(rng.integers(0, limit + 1))


async def start_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# Tests

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_luts_bypass_and_lut_modes(dut):
    """Random LUTs on all branches and random input, bypass and LUT epochs, every pair compared."""
    rng = np.random.default_rng(11)
    bench = await start_bench(dut, 11)
    period = 760
    plan = Plan(INITIAL_RESET + 7 * period)
    plan.reset(0, INITIAL_RESET)
    i, q = random_samples(rng, plan.length - INITIAL_RESET, full_scale=0.12)
    plan.in_i[INITIAL_RESET:] = i
    plan.in_q[INITIAL_RESET:] = q

    base = INITIAL_RESET
    plan.enqueue(base, bank_writes(rng, 1, random_bank(rng)))
    epochs = [
        (random_config(rng, 1), period - 100),
        (random_config(rng, 0), 100),
        (random_config(rng, 1, bypass=True), 600),
        (random_config(rng, 0), 600),
        (random_config(rng, 1, branch_en=0xFF), 150),
        (random_config(rng, 0, branch_en=int(rng.integers(1, 256))), 100),
    ]
    clock = base + period
    for index, (config, lead) in enumerate(epochs):
        plan.commit(clock, config, commit_lead(rng, lead))
        if index == 0:
            plan.enqueue(clock, bank_writes(rng, 0, random_bank(rng)))
        if index == 3:
            plan.enqueue(clock, bank_writes(rng, 1, random_bank(rng)))
        if index == 4:
            plan.enqueue(clock, bank_writes(rng, 0, random_bank(rng)))
        clock += period

    await bench.run(plan)
    checker = Checker(bench, dut._log)
    compared = checker.check_pairs()
    checker.check_side_streams()
    checker.check_writes()
    hb_total = sum(int(checker.expected[r.start].hb_sat.sum()) for r in checker.runs)
    dpd_total = sum(int(checker.expected[r.start].dpd_sat.sum()) for r in checker.runs)
    dut._log.info(f"{compared} pairs compared, model hb_sat {hb_total}, dpd_sat {dpd_total}, "
                  f"writes taken {len(bench.accepted)}")
    if hb_total == 0 or dpd_total == 0:
        checker.error("the stimulus saturated neither the half-band filter nor the actuator")
    checker.finish("random_luts_bypass_and_lut_modes")


def mixed_pairs(z_i, z_q, old, new, n0):
    """Pairs n0 - 1 and n0 computed half with the old bank and half with the new one."""
    (old_cfg, old_lut), (new_cfg, new_lut) = old, new
    old_y = predistort_constant(z_i, z_q, old_cfg, old_lut)
    new_y = predistort_constant(z_i, z_q, new_cfg, new_lut)
    lanes = [(old_y[0][2 * n], old_y[1][2 * n], new_y[0][2 * n + 1], new_y[1][2 * n + 1]) for n in (n0 - 1, n0)]

    # Branches 4 to 7 from the other bank's contents
    new_mixed = new_lut.copy()
    new_mixed[new_cfg.lut_bank, 4:] = old_lut[old_cfg.lut_bank, 4:]
    old_mixed = old_lut.copy()
    old_mixed[old_cfg.lut_bank, 4:] = new_lut[new_cfg.lut_bank, 4:]
    old_b = predistort_constant(z_i, z_q, old_cfg, old_mixed)
    new_b = predistort_constant(z_i, z_q, new_cfg, new_mixed)
    branches = [
        (old_b[0][2 * (n0 - 1)], old_b[1][2 * (n0 - 1)], old_b[0][2 * n0 - 1], old_b[1][2 * n0 - 1]),
        (new_b[0][2 * n0], new_b[1][2 * n0], new_b[0][2 * n0 + 1], new_b[1][2 * n0 + 1]),
    ]
    return [tuple(int(v) for v in pair) for pair in lanes + branches]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def bank_swaps_under_writes(dut):
    """A bank swap every 700 to 740 clocks while the inactive bank is rewritten through the port."""
    rng = np.random.default_rng(22)
    bench = await start_bench(dut, 22)
    swaps = 20
    spacings = [int(rng.integers(MARKER_SPACING, MARKER_SPACING + 41)) for _ in range(swaps + 2)]
    first = INITIAL_RESET + 640
    commit_clocks = list(np.cumsum([first] + spacings[:swaps + 1]))
    plan = Plan(commit_clocks[-1] + 400)
    plan.reset(0, INITIAL_RESET)
    i, q = random_samples(rng, plan.length - INITIAL_RESET, full_scale=0.05)
    plan.in_i[INITIAL_RESET:] = i
    plan.in_q[INITIAL_RESET:] = q

    plan.enqueue(INITIAL_RESET, bank_writes(rng, 1, random_bank(rng)))
    configs = [random_config(rng, 1 if index % 2 == 0 else 0) for index in range(len(commit_clocks))]
    selected_probes = []
    draining_probes = []
    pending_same_entry = None
    for index, clock in enumerate(commit_clocks):
        clock = int(clock)
        bank = configs[index].lut_bank
        plan.commit(clock, configs[index], commit_lead(rng, 40))

        # Moderate samples around the marker keep the pairs next to the swap out of saturation,
        # where a mixed computation could clip to the same value as a clean one.
        quiet = slice(clock - 12, clock + 3)
        plan.in_i[quiet] = np.round(rng.normal(0, 2500, 15)).astype(np.int64)
        plan.in_q[quiet] = np.round(rng.normal(0, 2500, 15)).astype(np.int64)

        inactive = 1 - bank
        writes = bank_writes(rng, inactive, random_bank(rng)) if index == 0 else random_writes(
            rng, inactive, int(rng.integers(200, 301)))
        if pending_same_entry is not None:
            # The held write and this one hit the same entry, so only in-order landing leaves
            # the second value.
            writes.insert(0, replace(pending_same_entry, i=int(rng.integers(-32768, 32768))))
            pending_same_entry = None
        plan.enqueue(clock, writes)
        draining_probes.append((clock, inactive))

        # Every fourth period a write to the selected bank waits for the next swap to drain
        if index % 4 == 2 and index + 2 < len(commit_clocks):
            enabled = [b for b in range(BRANCHES) if (configs[index + 2].branch_en >> b) & 1]
            probe = replace(random_writes(rng, bank, 1)[0], branch=int(rng.choice(enabled)),
                            entry=int(rng.integers(8, 41)))
            plan.enqueue(clock + 450, [probe])
            selected_probes.append((clock + 450, int(commit_clocks[index + 1]), int(commit_clocks[index + 2]), probe))
            pending_same_entry = probe

    await bench.run(plan)
    checker = Checker(bench, dut._log)
    compared = checker.check_pairs()
    checker.check_side_streams()
    checker.check_writes()

    # Draining bank: the first write after each swap waits for the last old pair
    drain = checker.hold_times(draining_probes)
    for (clock, bank), wait in zip(draining_probes, drain):
        if wait is None or wait < LATENCY - 1:
            checker.error(f"write to draining bank {bank} after the swap at {clock} taken after {wait} clocks")

    # Selected bank: held through its epoch, taken once the next swap has drained
    run = checker.runs[0]
    order_discriminating = 0
    for enqueued, next_commit, reselect, probe in selected_probes:
        taken = next((c for c, w in bench.accepted if c >= enqueued and w.bank == probe.bank), None)
        if taken is None or taken < next_commit + LATENCY - 1:
            checker.error(f"write to selected bank {probe.bank} queued at {enqueued} taken at {taken}, "
                          f"before the swap at {next_commit} drained")

        # Had the two writes to the entry landed the other way round, the output would differ
        lut, _ = checker.lut_at(reselect + LAT_HB)
        swapped = lut.copy()
        swapped[probe.bank, probe.branch, probe.entry] = (probe.i, probe.q)
        _, other = checker.model_run(run, overrides={reselect: swapped})
        if np.array_equal(other.y, checker.expected[run.start].y):
            checker.error(f"the held write to bank {probe.bank} branch {probe.branch} entry {probe.entry} "
                          f"does not reach the output")
        else:
            order_discriminating += 1

    # Mixed-bank pairs must differ from what the unit produced
    result = checker.expected[run.start]
    segments = checker.segments[run.start]
    z_i = np.empty(2 * len(result.z), dtype=np.int64)
    z_q = np.empty(2 * len(result.z), dtype=np.int64)
    z_i[0::2], z_q[0::2], z_i[1::2], z_q[1::2] = result.z[:, 0], result.z[:, 1], result.z[:, 2], result.z[:, 3]
    discriminating = 0
    swaps_checked = 0
    for (_, old_cfg, old_lut), (n0, new_cfg, new_lut) in zip(segments[1:], segments[2:]):
        if run.start + n0 + LATENCY >= run.end:
            continue
        swaps_checked += 1
        observed = [unpack_pair(bench.pair[run.start + n + LATENCY])[0] for n in (n0 - 1, n0)]
        mixed = mixed_pairs(z_i, z_q, (old_cfg, old_lut), (new_cfg, new_lut), n0)
        if all(m != o for m, o in zip(mixed, observed + observed)):
            discriminating += 1
        else:
            checker.error(f"swap at pair {n0}: a mixed pair equals the unit's output")
    dut._log.info(f"{compared} pairs compared, {swaps_checked} swaps, {discriminating} discriminating, "
                  f"drain waits {drain}, "
                  f"selected-bank probes {len(selected_probes)} ({order_discriminating} order-sensitive), "
                  f"writes taken {len(bench.accepted)}")
    checker.finish("bank_swaps_under_writes")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def latency_every_mode(dut):
    """Marker and impulse latency through bypass, single-branch, all-branch and no-branch modes."""
    rng = np.random.default_rng(33)
    bench = await start_bench(dut, 33)
    period = 720
    modes = [
        ("bypass, bank 0", DpdConfig(bypass=True, lut_bank=0)),
        ("branch 0, bank 1", DpdConfig(bypass=False, lut_bank=1, branch_en=0x01)),
        ("all branches, bank 1", random_config(rng, 1, branch_en=0xFF)),
        ("branch 7 d=3 e=3, bank 0", DpdConfig(bypass=False, lut_bank=0, branch_en=0x80,
                                                cross_d=(0, 0, 0, 3), cross_e=(0, 0, 0, 3))),
        ("no branch, bank 1", DpdConfig(bypass=False, lut_bank=1, branch_en=0x00)),
        ("bypass, bank 1", DpdConfig(bypass=True, lut_bank=1)),
    ]
    start = INITIAL_RESET + period
    plan = Plan(start + (len(modes) + 1) * period)
    plan.reset(0, INITIAL_RESET)
    plan.enqueue(INITIAL_RESET, bank_writes(rng, 1, random_bank(rng)))
    impulses = [("reset state", INITIAL_RESET + 300)]
    for index, (name, config) in enumerate(modes):
        clock = start + index * period
        plan.commit(clock, config, commit_lead(rng, 600 if index != 2 else 100))
        if index == 1:
            plan.enqueue(clock, bank_writes(rng, 0, random_bank(rng)))
        impulses.append((name, clock + 300))
    for _, clock in impulses:
        plan.in_i[clock] = int(rng.integers(20000, 32768))
        plan.in_q[clock] = -int(rng.integers(20000, 32768))

    await bench.run(plan)
    checker = Checker(bench, dut._log)
    compared = checker.check_pairs()
    checker.check_side_streams()
    checker.check_writes()
    run = checker.runs[0]
    result = checker.expected[run.start]
    table = []
    for (name, clock), marker_clock in zip(impulses, [None] + [start + k * period for k in range(len(modes))]):
        marker_latency = None
        if marker_clock is not None:
            seen = [c for c in range(marker_clock, min(marker_clock + 2 * LATENCY, plan.length))
                    if unpack_pair(bench.pair[c])[1]]
            marker_latency = seen[0] - marker_clock if seen else None
            if marker_latency != LATENCY:
                checker.error(f"{name}: marker latency {marker_latency}")
        n_impulse = clock - run.start
        window = range(n_impulse, n_impulse + 20)
        model_first = next((n for n in window if any(result.y[n])), None)
        impulse_latency = None
        if model_first is not None:
            seen = [c for c in range(clock, clock + 200) if any(unpack_pair(bench.pair[c])[0])]
            impulse_latency = seen[0] - (run.start + model_first) if seen else None
            if impulse_latency != LATENCY:
                checker.error(f"{name}: impulse latency {impulse_latency}")
        elif "no branch" not in name:
            checker.error(f"{name}: the model gives no output for the impulse")
        table.append((name, marker_latency, impulse_latency))
    for row in table:
        dut._log.info(f"latency {row[0]}: marker {row[1]}, impulse {row[2]}")
    dut._log.info(f"{compared} pairs compared")
    checker.finish("latency_every_mode")


async def reset_scenario(dut):
    """Reset with samples, writes and a marker in flight, and a write and a sample in each first clock."""
    rng = np.random.default_rng(44)
    bench = await start_bench(dut, 44)
    first_commit = INITIAL_RESET + 640
    reset_at = first_commit + 710
    after = reset_at + RESET_CLOCKS
    plan = Plan(after + 1500)
    i, q = random_samples(rng, plan.length, full_scale=0.05)
    plan.in_i[:] = i
    plan.in_q[:] = q
    plan.reset(0, INITIAL_RESET)
    plan.reset(reset_at, RESET_CLOCKS)

    # A write to the unselected bank is offered through each reset, with valid high
    first_writes = []
    for release in (INITIAL_RESET, after):
        probe = Write(1, 0, 5, int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)), 2)
        first_writes.append((release, probe))
        plan.enqueue(release - 4, [probe])
        plan.in_i[release] = 30000
        plan.in_q[release] = -21000
    plan.enqueue(INITIAL_RESET + 1, bank_writes(rng, 1, random_bank(rng), skip={(0, 5)}))
    plan.commit(first_commit, random_config(rng, 1, branch_en=0xFF), commit_lead(rng, 40))
    plan.enqueue(first_commit + 400, random_writes(rng, 0, 400))
    plan.commit(reset_at - 10, random_config(rng, 0, bypass=True), 0)
    plan.enqueue(after + 1, bank_writes(rng, 1, random_bank(rng), skip={(0, 5)}))
    second_commit = after + 700
    plan.commit(second_commit, random_config(rng, 1, branch_en=0xFF), commit_lead(rng, 40))

    await bench.run(plan)
    return bench, Checker(bench, dut._log), first_writes, second_commit


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset under traffic: bit-exact restart, no stale marker, ready low in reset, first-clock write lands."""
    bench, checker, first_writes, second_commit = await reset_scenario(dut)
    compared = checker.check_pairs()
    checker.check_side_streams()
    checker.check_writes()
    for release, probe in first_writes:
        taken = [c for c, w in bench.accepted if w == probe]
        if len(taken) != 1 or not release <= taken[0] <= release + READY_SLACK:
            checker.error(f"write offered in the first clock after the reset ending at {release} taken at {taken}")
        data, _ = unpack_pair(bench.pair[release + LATENCY])
        if not any(data):
            checker.error(f"first sample after the reset ending at {release} gave a zero pair")

    # The entry written in the first clock must matter for the output after the second commit
    run = checker.runs[-1]
    lut, _ = checker.lut_at(second_commit + LAT_HB)
    altered = lut.copy()
    altered[1, 0, 5, 0] ^= 0x4000
    _, other = checker.model_run(run, overrides={second_commit: altered})
    if np.array_equal(other.y, checker.expected[run.start].y):
        checker.error("the entry written in the first clock after reset does not reach the output")
    dut._log.info(f"{compared} pairs compared, writes taken {len(bench.accepted)}, first-clock writes taken at "
                  f"{[[c for c, w in bench.accepted if w == p] for _, p in first_writes]}")
    checker.finish("reset_mid_traffic")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def write_in_first_clock_after_reset(dut):
    """Neither bank 1 nor any pair is in use right after reset, so ready must be high in the first clock."""
    bench, checker, first_writes, _ = await reset_scenario(dut)
    for release, probe in first_writes:
        if not bench.ready[release]:
            checker.error(f"lut_wr_ready low in the first clock after the reset ending at {release}")
        taken = [c for c, w in bench.accepted if w == probe]
        if taken != [release]:
            checker.error(f"write offered in the first clock after the reset ending at {release} taken at {taken}")
    checker.finish("write_in_first_clock_after_reset")
