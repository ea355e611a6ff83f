"""Cocotb tests of the capture arbiter of mtp_cap against arb_model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from arb_model import (ADAPT, EXPORT, FB, LEVEL_BOUND, REF, REGION_WORDS, REQUESTERS,
                       URGENT_LEVEL, WINDOW_MAX, WINDOW_MIN, WORD_BITS, ArbCfg, CapModel,
                       pack_req)

CLOCK_PS = 2712
PUSH_GAP = 4
BUDGET_MAX = (1 << 13) - 1
WINDOW_FIELD_MAX = (1 << 13) - 1
NAMES = ("ref", "fb", "adapt", "export")
DRAIN_CFG = ArbCfg(window=WINDOW_MIN, budget=[BUDGET_MAX] * REQUESTERS, weight=[1] * REQUESTERS)
SHARE_TOLERANCE = 0.02


class Mismatch(AssertionError):
    pass


class Writer:
    """Pushes new data into consecutive words of its region, at least four cycles apart."""

    def __init__(self, rng, index):
        self.rng = rng
        self.base = index * REGION_WORDS
        self.offset = rng.randrange(REGION_WORDS)
        self.mode = "off"
        self.gap_max = PUSH_GAP
        self.wait = 0
        self.since_push = PUSH_GAP

    def set_mode(self, mode, gap_max=PUSH_GAP):
        self.mode = mode
        self.gap_max = gap_max
        # Random phase, never closer than four cycles to the last push
        self.wait = max(self.rng.randrange(PUSH_GAP), PUSH_GAP - self.since_push)

    def next(self):
        self.since_push += 1
        if self.mode == "off":
            return None
        if self.wait > 0:
            self.wait -= 1
            return None
        addr = self.base + self.offset
        self.offset = (self.offset + 1) % REGION_WORDS
        gap = PUSH_GAP if self.mode == "full" else self.rng.randint(PUSH_GAP, self.gap_max)
        self.wait = gap - 1
        self.since_push = 0
        return addr, self.rng.getrandbits(WORD_BITS)


class Reader:
    """Holds one read request until it is granted, continuously or in bursts."""

    def __init__(self, rng, pick):
        self.rng = rng
        self.pick = pick
        self.mode = "off"
        self.pending = None
        self.burst = 0
        self.idle = 0
        self.script = []

    def set_mode(self, mode):
        self.mode = mode
        self.burst = 0
        self.idle = 0

    def next(self):
        """Address requested in this cycle, or None."""
        if self.pending is not None:
            return self.pending
        if self.mode == "script":
            if self.script:
                self.pending = self.script.pop(0)
        elif self.mode == "continuous":
            self.pending = self.pick()
        elif self.mode == "bursts":
            if self.burst == 0 and self.idle == 0:
                self.burst = self.rng.randint(1, 48)
                self.idle = self.rng.choice([0, 1, 2, self.rng.randint(3, 64)])
            if self.burst > 0:
                self.burst -= 1
                self.pending = self.pick()
            else:
                self.idle -= 1
        return self.pending

    def granted(self):
        self.pending = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CapModel()
        self.cfg = ArbCfg()
        self.cycle = 0
        self.writers = [Writer(self.rng, REF), Writer(self.rng, FB)]
        self.readers = [Reader(self.rng, self.pick_address), Reader(self.rng, self.pick_address)]
        # Last word pushed to each address, in push order, and recent pushes for read-after-write
        self.pushed = {}
        self.written = []
        self.recent = []
        self.outstanding = [[], []]
        self.readback = None
        # Observed grants and levels
        self.prev_levels = [0, 0]
        self.prev_pushes = [None, None]
        self.prev_urgent_missed = [False, False]
        self.max_level = 0
        self.grants = [0] * REQUESTERS
        self.urgent_cycles = 0
        self.urgent_waits = 0
        self.both_urgent = 0
        self.checked_reads = 0
        self.blocked = [0] * REQUESTERS
        # Export share per window
        self.share_check = False
        self.window_export = 0
        self.window_clean = False
        self.window_same_cfg = False
        self.window_cfg = None
        self.shares = []
        # Round-robin grants per window that the budget governs
        self.window_regulated = [0] * REQUESTERS
        self.budget_windows = 0
        self.release = False
        handles = ("ref_level", "fb_level", "adapt_req_ready", "exp_req_ready", "adapt_rsp_valid",
                   "exp_rsp_valid", "adapt_rsp", "exp_rsp", "arb_cfg", "ref_push_valid",
                   "ref_push", "fb_push_valid", "fb_push", "adapt_req_valid", "adapt_req",
                   "exp_req_valid", "exp_req", "rst_n")
        self.sig = {name: getattr(dut, name) for name in handles}

    def pick_address(self):
        choice = self.rng.random()
        if self.recent and choice < 0.3:
            return self.rng.choice(self.recent)
        if self.written and choice < 0.85:
            return self.rng.choice(self.written)
        return self.rng.randrange(2 * REGION_WORDS)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.arb_cfg.value = self.cfg.pack()
        dut.cap_len.value = 0
        for name in ("ref_push_valid", "fb_push_valid", "adapt_req_valid", "exp_req_valid",
                     "alloc_valid", "cap_end_valid", "cap_end_keep", "hold_release_valid",
                     "exp_acquire_valid", "exp_release_valid", "cap_end_slot",
                     "hold_release_slot", "exp_acquire_slot", "exp_release_slot", "ref_push",
                     "fb_push", "adapt_req", "exp_req"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.release = True

    def fail(self, text):
        raise Mismatch(f"cycle {self.cycle}: {text} (cfg {self.cfg}, state win_count="
                       f"{self.model.arb.win_count} used={self.model.arb.used} "
                       f"credit={self.model.arb.credit} ptr={self.model.arb.ptr})")

    def set_cfg(self, cfg):
        self.cfg = cfg

    async def cycle_step(self):
        """Drive one cycle, compare it with the model and advance both."""
        sig = self.sig
        await FallingEdge(self.dut.clk)
        if self.release:
            sig["rst_n"].value = 1
            self.release = False
        sig["arb_cfg"].value = self.cfg.pack()

        # A writer that has not pushed in the last four cycles is outside its budget
        tails = [writer.since_push >= PUSH_GAP for writer in self.writers]
        pushes = [writer.next() for writer in self.writers]
        for w, prefix in ((REF, "ref"), (FB, "fb")):
            sig[f"{prefix}_push_valid"].value = int(pushes[w] is not None)
            if pushes[w] is not None:
                addr, data = pushes[w]
                sig[f"{prefix}_push"].value = pack_req(1, addr, data)
        addrs = [reader.next() for reader in self.readers]
        for i, prefix in enumerate(("adapt", "exp")):
            sig[f"{prefix}_req_valid"].value = int(addrs[i] is not None)
            if addrs[i] is not None:
                sig[f"{prefix}_req"].value = pack_req(0, addrs[i])

        await ReadOnly()
        levels = [int(sig["ref_level"].value), int(sig["fb_level"].value)]
        ready = [int(sig["adapt_req_ready"].value), int(sig["exp_req_ready"].value)]
        rsp_valid = [int(sig["adapt_rsp_valid"].value), int(sig["exp_rsp_valid"].value)]
        rsp_data = [int(sig["adapt_rsp"].value) if rsp_valid[0] else None,
                    int(sig["exp_rsp"].value) if rsp_valid[1] else None]

        self.check_ports(levels)
        self.track_window()
        requests = [levels[REF] > 0, levels[FB] > 0, addrs[0] is not None, addrs[1] is not None]
        urgent_now = max(levels) >= URGENT_LEVEL
        for r in range(REQUESTERS):
            if requests[r] and self.model.arb.blocked(self.cfg, r):
                self.blocked[r] += 1
        regulated = [not urgent_now and not (r in (REF, FB) and tails[r])
                     for r in range(REQUESTERS)]
        grant, urgent, response, model_levels = self.model.step(
            self.cfg, pushes, [a is not None for a in addrs], addrs)

        # Writer grant of the last cycle, seen through the level
        if levels != model_levels:
            seen = self.writer_grants(levels)
            self.fail(f"levels {levels}, model {model_levels}; writer grants of the last cycle "
                      f"seen {seen}")

        # Reader grant of this cycle
        expected_ready = [int(grant == ADAPT), int(grant == EXPORT)]
        if ready != expected_ready:
            self.fail(f"grant: model {NAMES[grant] if grant is not None else 'none'}, seen "
                      f"adapt_req_ready={ready[0]} exp_req_ready={ready[1]}, levels {levels}, "
                      f"reader requests {addrs}")

        # Response of the read granted three cycles ago
        expected_valid = [0, 0]
        if response is not None:
            expected_valid[response[0] - ADAPT] = 1
        if rsp_valid != expected_valid:
            self.fail(f"rsp_valid adapt/export seen {rsp_valid}, model {expected_valid}")
        if response is not None:
            self.check_response(response, rsp_data[response[0] - ADAPT])

        if grant is not None:
            self.grants[grant] += 1
            if urgent:
                self.urgent_cycles += 1
        for i, reader in enumerate(self.readers):
            if ready[i]:
                self.outstanding[i].append(addrs[i])
                reader.granted()
        for w in (REF, FB):
            if pushes[w] is not None:
                addr, data = pushes[w]
                if addr not in self.pushed:
                    self.written.append(addr)
                self.pushed[addr] = data
                self.recent.append(addr)
        del self.recent[:-16]
        if grant == EXPORT and self.window_cfg is not None:
            self.window_export += 1
        if grant is not None and regulated[grant]:
            self.window_regulated[grant] += 1
        self.prev_levels = levels
        self.prev_pushes = pushes
        self.cycle += 1

    def writer_grants(self, levels):
        """Writer grants of the last cycle, from the levels and pushes."""
        return [self.prev_levels[w] + (self.prev_pushes[w] is not None) - levels[w]
                for w in (REF, FB)]

    def check_ports(self, levels):
        """Checks taken from the ports alone: level bound and urgent service within two cycles."""
        self.max_level = max(self.max_level, *levels)
        if max(levels) > LEVEL_BOUND:
            self.fail(f"writer level above {LEVEL_BOUND}: {levels}")
        granted = self.writer_grants(levels)
        for w in (REF, FB):
            if self.prev_urgent_missed[w] and not granted[w]:
                self.fail(f"{NAMES[w]} writer urgent two cycles running without a grant")
        missed = [self.prev_levels[w] >= URGENT_LEVEL and not granted[w] for w in (REF, FB)]
        self.urgent_waits += sum(missed)
        self.both_urgent += int(min(self.prev_levels) >= URGENT_LEVEL)
        self.prev_urgent_missed = missed

    def check_response(self, response, seen):
        reader, addr, value = response
        queue = self.outstanding[reader - ADAPT]
        if not queue or queue[0] != addr:
            self.fail(f"{NAMES[reader]} response for address {addr} without its request")
        queue.pop(0)
        options = value if isinstance(value, frozenset) else {value}
        if None not in options:
            if seen not in options:
                self.fail(f"{NAMES[reader]} read of word {addr}: seen {seen:#x}, model "
                          f"{[hex(v) for v in options]}")
            self.checked_reads += 1
        if self.readback is not None:
            self.readback.append((addr, seen))

    def track_window(self):
        """Export grants per window, counted where the window ran under one configuration."""
        if self.model.arb.win_count != 0:
            if self.cfg != self.window_cfg:
                self.window_same_cfg = False
            if self.cfg != self.window_cfg or self.readers[1].mode != "continuous":
                self.window_clean = False
            return
        if self.window_cfg is not None and self.window_same_cfg:
            self.check_budgets()
        if self.window_cfg is not None and self.window_clean and self.share_check:
            self.record_share()
        self.window_same_cfg = True
        self.window_regulated = [0] * REQUESTERS
        self.window_cfg = ArbCfg(self.cfg.window, list(self.cfg.budget), list(self.cfg.weight))
        self.window_clean = self.readers[1].mode == "continuous"
        self.window_export = 0

    def check_budgets(self):
        """Budget-governed grants of the window just ended, the last cycle's grant included."""
        self.budget_windows += 1
        for r in range(REQUESTERS):
            if self.window_regulated[r] > self.window_cfg.budget[r]:
                self.fail(f"{NAMES[r]} got {self.window_regulated[r]} grants under a budget of "
                          f"{self.window_cfg.budget[r]} in one window")

    def record_share(self):
        length = self.window_cfg.window_length()
        budget = min(self.window_cfg.budget[EXPORT], length)
        self.shares.append((length, budget, self.window_export))
        if abs(self.window_export - budget) > SHARE_TOLERANCE * length:
            self.fail(f"export got {self.window_export} grants in a window of {length} with "
                      f"budget {budget}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle_step()

    async def run_to_window_start(self, limit=WINDOW_MAX):
        for _ in range(limit):
            if self.model.arb.win_count == 0:
                return
            await self.cycle_step()
        self.fail("window start not reached")

    async def drain(self):
        """Stop the writers and let every budget through until both FIFOs are empty."""
        for writer in self.writers:
            writer.set_mode("off")
        for reader in self.readers:
            reader.set_mode("script")
            reader.script = []
        self.set_cfg(DRAIN_CFG)
        for _ in range(64):
            await self.cycle_step()
        if self.prev_levels != [0, 0] or any(r.pending is not None for r in self.readers):
            self.fail(f"FIFOs not drained: levels {self.prev_levels}")

    async def read_back(self, expected):
        """Read every address in expected through both readers and compare the words."""
        self.readback = []
        addresses = sorted(expected)
        self.readers[0].script = addresses[0::2]
        self.readers[1].script = addresses[1::2]
        for _ in range(len(addresses) + 16):
            await self.cycle_step()
        got = dict(self.readback)
        self.readback = None
        missing = [a for a in addresses if a not in got]
        wrong = [a for a in addresses if a in got and got[a] != expected[a]]
        if missing or wrong:
            self.fail(f"read-back: {len(missing)} addresses not answered, {len(wrong)} words "
                      f"differ from the last push (first {(missing + wrong)[:8]})")
        return len(addresses)

    async def reset(self, cycles):
        """Assert reset for some cycles with the requesters idle, as they are reset too."""
        sig = self.sig
        await FallingEdge(self.dut.clk)
        sig["rst_n"].value = 0
        self.model.cut_by_reset()
        for w, prefix in ((REF, "ref"), (FB, "fb")):
            sig[f"{prefix}_push_valid"].value = 0
        for prefix in ("adapt", "exp"):
            sig[f"{prefix}_req_valid"].value = 0
        for reader in self.readers:
            reader.pending = None
        self.outstanding = [[], []]
        for index in range(cycles):
            if index:
                await FallingEdge(self.dut.clk)
            for writer in self.writers:
                writer.since_push += 1
            await ReadOnly()
            levels = [int(sig["ref_level"].value), int(sig["fb_level"].value)]
            valid = [int(sig["adapt_rsp_valid"].value), int(sig["exp_rsp_valid"].value)]
            if levels != [0, 0] or valid != [0, 0]:
                self.fail(f"in reset: levels {levels}, rsp_valid {valid}")
        self.prev_levels = [0, 0]
        self.prev_pushes = [None, None]
        self.prev_urgent_missed = [False, False]
        self.window_cfg = None
        self.cycle += cycles
        self.release = True

    def summary(self):
        return (f"{self.cycle} cycles, grants {dict(zip(NAMES, self.grants))}, urgent grants "
                f"{self.urgent_cycles}, urgent waits {self.urgent_waits}, both urgent "
                f"{self.both_urgent}, max level {self.max_level}, blocked requests "
                f"{self.blocked}, reads checked "
                f"{self.checked_reads}, export windows checked {len(self.shares)}")


def window_value(rng, kind):
    return {
        "min": WINDOW_MIN,
        "mid": rng.randint(WINDOW_MIN + 1, WINDOW_MAX - 1),
        "max": WINDOW_MAX,
        "low": rng.randint(0, WINDOW_MIN - 1),
        "high": rng.randint(WINDOW_MAX + 1, WINDOW_FIELD_MAX),
    }[kind]


def random_budget(rng, length):
    kind = rng.choice(["zero", "small", "medium", "large", "window", "above"])
    return {
        "zero": 0,
        "small": rng.randint(1, 8),
        "medium": rng.randint(1, length // 2),
        "large": rng.randint(length // 2, length - 1),
        "window": length,
        "above": rng.randint(length + 1, BUDGET_MAX),
    }[kind]


def random_cfg(rng, kind):
    window = window_value(rng, kind)
    length = min(max(window, WINDOW_MIN), WINDOW_MAX)
    budget = [random_budget(rng, length) for _ in range(REQUESTERS)]
    weight = [rng.randint(0, 15) for _ in range(REQUESTERS)]
    return ArbCfg(window, budget, weight)


def set_traffic(bench, rng):
    for writer in bench.writers:
        mode = rng.choice(["full", "full", "rate", "off"])
        writer.set_mode(mode, rng.randint(PUSH_GAP + 1, 24))
    for reader in bench.readers:
        reader.set_mode(rng.choice(["continuous", "bursts", "bursts", "off"]))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def arb_random(dut):
    """Random traffic over every window class and many budget and weight sets, then read-back."""
    bench = Bench(dut, seed=11)
    rng = random.Random(12)
    await bench.start()
    kinds = ["min", "mid", "max", "low", "high"]
    for phase in range(60):
        kind = kinds[phase % len(kinds)]
        cfg = random_cfg(rng, kind)
        set_traffic(bench, rng)
        # Change the configuration at a window start or anywhere
        if rng.random() < 0.5:
            await bench.run_to_window_start()
        bench.set_cfg(cfg)
        length = cfg.window_length()
        await bench.run(rng.randint(length // 2, min(2 * length, 5000)))
    await bench.drain()
    words = await bench.read_back(bench.pushed)
    dut._log.info("read back %d words; %s", words, bench.summary())
    assert bench.both_urgent > 0 and min(bench.blocked) > 0 and bench.checked_reads > 10000 \
        and bench.budget_windows > 20, \
        "traffic did not reach both writers urgent, every requester blocked and many reads"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def arb_export_share(dut):
    """Export requesting continuously with feasible budgets gets its budget in every window."""
    bench = Bench(dut, seed=21)
    rng = random.Random(22)
    bench.share_check = True
    await bench.start()
    plan = [(WINDOW_MIN, 10)] * 8 + [(WINDOW_MAX, 3)] * 4 + [(None, 3)] * 2
    for window, windows in plan:
        window = window or window_value(rng, "mid")
        for writer in bench.writers:
            writer.set_mode(rng.choice(["full", "full", "rate"]), rng.randint(PUSH_GAP + 1, 12))
        bench.readers[0].set_mode(rng.choice(["continuous", "bursts"]))
        bench.readers[1].set_mode("continuous")
        adapt_budget = rng.randint(0, window // 4)
        # Writers at full rate take half of the window, and a few words may carry over
        spare = window - window // 2 - adapt_budget - 12
        budget = [rng.choice([1, rng.randint(1, window), BUDGET_MAX]), rng.choice([1, BUDGET_MAX]),
                  adapt_budget, rng.randint(1, spare)]
        weight = [rng.randint(0, 15) for _ in range(REQUESTERS)]
        await bench.run_to_window_start()
        bench.set_cfg(ArbCfg(window, budget, weight))
        await bench.run(window * windows)
    await bench.run_to_window_start()
    lengths = {length for length, _, _ in bench.shares}
    assert {WINDOW_MIN, WINDOW_MAX} <= lengths, f"export share measured for windows {lengths}"
    worst = max(abs(got - budget) / length for length, budget, got in bench.shares)
    dut._log.info("export share within %.3f %% of the window; %s", 100 * worst, bench.summary())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def arb_reset(dut):
    """Reset in mid-traffic clears the FIFOs, the arbiter and the responses in flight."""
    bench = Bench(dut, seed=31)
    rng = random.Random(32)
    await bench.start()
    kinds = ["min", "mid", "max", "low", "high"]
    for phase in range(20):
        cfg = random_cfg(rng, kinds[phase % len(kinds)])
        set_traffic(bench, rng)
        for writer in bench.writers:
            writer.set_mode("full")
        bench.set_cfg(cfg)
        await bench.run(rng.randint(50, 1500))
        await bench.reset(rng.randint(1, 4))
    await bench.run(500)
    await bench.drain()
    # Words in a FIFO or write cut by reset are gone, so compare with the model memory here
    expected = {addr: value for addr, value in bench.model.memory.items()
                if value is not None and not isinstance(value, frozenset)}
    words = await bench.read_back(expected)
    dut._log.info("read back %d words; %s", words, bench.summary())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def arb_writer_tail(dut):
    """Writers with a budget of 0 or 1 stop pushing under saturating readers, and drain."""
    bench = Bench(dut, seed=41)
    rng = random.Random(42)
    await bench.start()
    for round_index in range(12):
        writer_budget = round_index % 2
        weight = [rng.randint(0, 15) for _ in range(REQUESTERS)]
        rounds_max = sum(w or 1 for w in weight)
        bench.set_cfg(ArbCfg(WINDOW_MAX, [writer_budget, writer_budget, BUDGET_MAX, BUDGET_MAX],
                             weight))
        for reader in bench.readers:
            reader.set_mode("continuous")
        active = rng.choice([(REF,), (FB,), (REF, FB)])
        for w in active:
            bench.writers[w].set_mode(rng.choice(["full", "rate"]), rng.randint(PUSH_GAP + 1, 8))
        await bench.run(rng.randint(40, 400))
        for writer in bench.writers:
            writer.set_mode("off")

        # Each word left is granted within two rounds once the writer has gone quiet
        bound = PUSH_GAP + 1 + 2 * URGENT_LEVEL * 2 * rounds_max
        for cycle in range(bound):
            await bench.cycle_step()
            if bench.prev_levels == [0, 0]:
                break
        else:
            bench.fail(f"writer FIFOs still hold {bench.prev_levels} words {bound} cycles after "
                       f"the last push, writer budget {writer_budget}")
        dut._log.info("round %d: writers %s with budget %d drained %d cycles after the last push",
                      round_index, [NAMES[w] for w in active], writer_budget, cycle + 1)
    dut._log.info("%s", bench.summary())
