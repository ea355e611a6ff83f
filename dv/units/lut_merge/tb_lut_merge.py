"""LUT write merge of the import and the coefficient manager, against a clock-by-clock model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_PS = 2712
CHAINS = 4
BRANCHES = 8
ENTRIES = 64
IMPORT = "import"
MANAGER = "manager"


def pack(chain, bank, branch, entry, gain):
    return (chain << 42) | (bank << 41) | (branch << 38) | (entry << 32) | (gain & 0xFFFFFFFF)


def chain_of(word):
    return (word >> 42) & 3


def bank_of(word):
    return (word >> 41) & 1


def describe(word):
    return (f"chain {chain_of(word)} bank {bank_of(word)} branch {(word >> 38) & 7} entry {(word >> 32) & 63} "
            f"gain {word & 0xFFFFFFFF:#010x}")


def table(rng, chain, bank, count=BRANCHES * ENTRIES):
    """Writes of one LUT table in table order, branch by branch."""
    return [pack(chain, bank, index // ENTRIES, index % ENTRIES, rng.getrandbits(32)) for index in range(count)]


class Source:
    """One writer on the merge: holds each write until it is taken, with idle clocks between writes."""

    def __init__(self, name, rng, idle=0.2):
        self.name = name
        self.rng = rng
        self.idle = idle
        self.queue = deque()
        self.current = None
        self.chain = None
        self.issued = []
        self.taken = []
        self.wait = 0
        self.longest_wait = 0

    def load(self, writes):
        self.queue.extend(writes)
        self.chain = chain_of(writes[0])

    def busy(self):
        return self.current is not None or bool(self.queue)

    def advance(self):
        """Put the next write on the port unless this clock is idle."""
        if self.current is None and self.queue and self.rng.random() >= self.idle:
            self.current = self.queue.popleft()
            self.issued.append(self.current)

    def abandon(self):
        # A write on the port at the reset was never taken, so it no longer counts as issued
        if self.current is not None:
            self.issued.pop()
        self.queue.clear()
        self.current = None
        self.wait = 0

    def accept(self):
        self.taken.append(self.current)
        self.current = None
        self.wait = 0


class Backpressure:
    """Ready per chain and busy flags per bank, each held for a random number of clocks."""

    def __init__(self, rng, stall=0.3, busy=0.2, longest=60):
        self.rng = rng
        self.stall = stall
        self.busy_share = busy
        self.longest = longest
        self.ready = [1] * CHAINS
        self.busy = [[0, 0] for _ in range(CHAINS)]
        self.ready_left = [0] * CHAINS
        self.busy_left = [[0, 0] for _ in range(CHAINS)]
        self.forced = {}

    def step(self):
        for ch in range(CHAINS):
            if self.ready_left[ch] == 0:
                self.ready[ch] = int(self.rng.random() >= self.stall)
                self.ready_left[ch] = self.rng.choice((1, 1, 2, 3, self.rng.randint(4, self.longest)))
            self.ready_left[ch] -= 1
            for bank in range(2):
                if self.busy_left[ch][bank] == 0:
                    self.busy[ch][bank] = int(self.rng.random() < self.busy_share)
                    self.busy_left[ch][bank] = self.rng.randint(1, self.longest)
                self.busy_left[ch][bank] -= 1
        for ch, value in self.forced.items():
            self.ready[ch] = value

    def accepts(self, word):
        ch = chain_of(word)
        return bool(self.ready[ch]) and not self.busy[ch][bank_of(word)]


class MergeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.importer = Source(IMPORT, self.rng)
        self.manager = Source(MANAGER, self.rng)
        self.pressure = Backpressure(self.rng)
        self.turn = None
        self.cycle = 0
        self.contested = 0
        self.contested_turns = []
        self.bus = []
        self.resets = 0
        self.after_reset = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        dut.import_valid.value = 0
        dut.manager_valid.value = 0
        dut.import_wr.value = 0
        dut.manager_wr.value = 0
        dut.chain_ready.value = 0
        dut.bank_busy.value = 0
        # Make the reset edge before the first clock, so the flops leave their random initial state
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
            self.check_idle_in_reset()
        dut.rst_n.value = 1
        self.turn = None

    def check_idle_in_reset(self):
        valid = int(self.dut.lut_wr_valid.value)
        assert valid == 0, f"cycle {self.cycle}: lut_wr_valid {valid:#x} during reset with no source valid"

    # Sources and chains

    def free_chain(self, other):
        """A chain the other source does not write, so the two never write one chain at once."""
        taken = {other.chain} if other.busy() else set()
        return self.rng.choice([ch for ch in range(CHAINS) if ch not in taken])

    def refill(self, source, other):
        if not source.busy():
            source.load(table(self.rng, self.free_chain(other), self.rng.getrandbits(1)))

    # One clock

    def drive(self):
        dut = self.dut
        self.pressure.step()
        for source in (self.importer, self.manager):
            source.advance()
        current = self.importer.current
        dut.import_valid.value = 0 if current is None else 1 << chain_of(current)
        # Payloads without valid carry noise, which the merge must not pass on
        dut.import_wr.value = current if current is not None else self.rng.getrandbits(44)
        current = self.manager.current
        dut.manager_valid.value = int(current is not None)
        dut.manager_wr.value = current if current is not None else self.rng.getrandbits(44)
        dut.chain_ready.value = sum(bit << ch for ch, bit in enumerate(self.pressure.ready))
        dut.bank_busy.value = sum((self.pressure.busy[ch][0] | self.pressure.busy[ch][1] << 1) << (2 * ch)
                                  for ch in range(CHAINS))

    def check(self):
        """Compare the outputs in this clock with the model and apply the handshakes."""
        dut = self.dut
        where = f"cycle {self.cycle}"
        importing = self.importer.current
        managing = self.manager.current
        valid = int(dut.lut_wr_valid.value)
        bus = int(dut.lut_wr.value)
        import_ready = int(dut.import_ready.value)
        manager_ready = int(dut.manager_ready.value)

        # Which source the bus carries
        if importing is not None and managing is not None:
            self.contested += 1
            if valid == 1 << chain_of(managing) and bus == managing:
                granted = MANAGER
            elif valid == 1 << chain_of(importing) and bus == importing:
                granted = IMPORT
            else:
                raise AssertionError(f"{where}: both wait and the bus carries neither write (valid {valid:#x}, "
                                     f"{describe(bus)})")
            if self.turn is not None:
                assert granted == self.turn, f"{where}: both wait, the {granted} has the bus but it is the {self.turn}'s turn"
            self.contested_turns.append(granted)
            self.turn = IMPORT if granted == MANAGER else MANAGER
        elif managing is not None:
            granted = MANAGER
        elif importing is not None:
            granted = IMPORT
        else:
            granted = None

        if granted is None:
            assert valid == 0, f"{where}: lut_wr_valid {valid:#x} with no write waiting"
            return
        word = managing if granted == MANAGER else importing
        assert valid == 1 << chain_of(word), f"{where}: lut_wr_valid {valid:#x} for the {granted}'s {describe(word)}"
        assert bus == word, f"{where}: lut_wr is {describe(bus)}, the {granted} writes {describe(word)}"

        taken = self.pressure.accepts(word)
        wanted_manager = int(granted == MANAGER and taken)
        wanted_import = int(granted == IMPORT and taken)
        if managing is not None:
            assert manager_ready == wanted_manager, f"{where}: manager_ready {manager_ready}, expected {wanted_manager}"
        if importing is not None:
            seen = (import_ready >> chain_of(importing)) & 1
            assert seen == wanted_import, f"{where}: import_ready {import_ready:#x}, expected {wanted_import} on " \
                                          f"chain {chain_of(importing)}"
        if taken:
            self.bus.append(word)
            (self.manager if granted == MANAGER else self.importer).accept()

        # A write waits while its chain would take it only when the other source has the bus
        for source in (self.importer, self.manager):
            if source.current is not None:
                source.wait = source.wait + 1 if self.pressure.accepts(source.current) else 0
                source.longest_wait = max(source.longest_wait, source.wait)

    async def run(self, cycles, refill=True):
        for _ in range(cycles):
            if refill:
                self.refill(self.importer, self.manager)
                self.refill(self.manager, self.importer)
            self.drive()
            await Timer(1, unit="ps")
            self.check()
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def reset_mid_traffic(self, cycles=4):
        """Reset with both sources in the middle of a table, then a write from each in the first clock after it."""
        dut = self.dut
        assert self.importer.current is not None or self.importer.queue, "the import is idle at the reset"
        assert self.manager.current is not None or self.manager.queue, "the manager is idle at the reset"
        dut.rst_n.value = 0
        # The import and the manager are reset with the merge and drop their writes
        self.importer.abandon()
        self.manager.abandon()
        dut.import_valid.value = 0
        dut.manager_valid.value = 0
        for _ in range(cycles):
            await Timer(1, unit="ps")
            self.check_idle_in_reset()
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        self.resets += 1
        self.turn = None
        self.importer.load(table(self.rng, self.free_chain(self.manager), self.rng.getrandbits(1)))
        self.manager.load(table(self.rng, self.free_chain(self.importer), self.rng.getrandbits(1)))
        idle = (self.importer.idle, self.manager.idle)
        self.importer.idle = self.manager.idle = 0.0
        self.drive()
        await Timer(1, unit="ps")
        assert self.importer.current is not None and self.manager.current is not None
        self.check()
        self.after_reset.append(self.contested_turns[-1] if self.contested_turns else None)
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.importer.idle, self.manager.idle = idle

    def finish(self, log):
        """Every write issued was taken once, in order, and the bus carried exactly those writes."""
        for source in (self.importer, self.manager):
            taken = source.taken
            issued = source.issued[: len(taken)]
            assert taken == issued, f"the {source.name}'s writes were taken out of order"
        merged = sorted(self.importer.taken + self.manager.taken)
        assert sorted(self.bus) == merged, "the bus carried writes that neither source handed over"
        log(f"{self.cycle} clocks, {len(self.bus)} writes ({len(self.importer.taken)} import, "
            f"{len(self.manager.taken)} manager), {self.contested} clocks with both waiting, {self.resets} resets; "
            f"longest wait of a write its chain would take: import {self.importer.longest_wait}, manager "
            f"{self.manager.longest_wait} clocks")
        if self.after_reset:
            log(f"first clock after each reset: the bus went to the {' and the '.join(map(str, self.after_reset))}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def merge_under_backpressure(dut):
    """Both sources write whole tables under random chain and bank backpressure, with two resets mid-traffic."""
    bench = MergeBench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start()
    await bench.run(1500)
    await bench.reset_mid_traffic()
    await bench.run(1500)
    await bench.reset_mid_traffic(cycles=1)
    await bench.run(1500)
    bench.finish(dut._log.info)
    assert len(bench.after_reset) == 2, "the first clock after a reset was not checked"
    assert bench.contested >= 300, f"only {bench.contested} clocks with both sources waiting"
    assert len(bench.bus) >= 1000, f"only {len(bench.bus)} writes went through"
    assert max(bench.importer.longest_wait, bench.manager.longest_wait) <= 1, \
        "a write waited more than one clock for the other source while its chain would take it"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def turns_while_one_chain_stalls(dut):
    """With the manager's chain stalled the import still gets every other clock, and neither source is idle."""
    bench = MergeBench(dut, seed=cocotb.RANDOM_SEED + 1)
    await bench.start()
    bench.importer.idle = bench.manager.idle = 0.0
    bench.pressure.stall = 0.0
    bench.pressure.busy_share = 0.0
    bench.manager.load(table(bench.rng, 1, 0))
    bench.importer.load(table(bench.rng, 2, 1))
    bench.pressure.forced = {1: 0}
    await bench.run(400, refill=False)
    imported = len(bench.importer.taken)
    assert not bench.manager.taken, "the stalled chain took a write"
    assert 195 <= imported <= 205, f"the import moved {imported} writes in 400 clocks beside a stalled manager"

    # The manager's chain comes back and the two share the bus clock by clock
    bench.pressure.forced = {}
    bench.pressure.ready_left = [0] * CHAINS
    before = (len(bench.importer.taken), len(bench.manager.taken))
    await bench.run(200, refill=False)
    moved = (len(bench.importer.taken) - before[0], len(bench.manager.taken) - before[1])
    assert moved[0] >= 99 and moved[1] >= 99, f"import and manager moved {moved} writes in 200 shared clocks"
    bench.finish(dut._log.info)
