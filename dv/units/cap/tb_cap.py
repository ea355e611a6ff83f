"""Cocotb tests of mtp_cap against the cycle model in cap_model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cap_model import (ADAPT, EXPORT, FB, READ_LATENCY, REF, SLOTS, URGENT_LEVEL, ArbCfg,
                       ArbModel, SlotModel)

CLOCK_PS = 2712
WORD_BITS = 256
ADDR_BITS = 11
REGION_WORDS = 1024
PUSH_GAP = 4
DRAIN_CFG = ArbCfg(window=256, budget=[8191] * 4, weight=[1] * 4)


def pack_req(write, addr, wdata=0):
    """Bits of mtp_cap_req_t: write, addr, wdata."""
    return (int(write) << (ADDR_BITS + WORD_BITS)) | (addr << WORD_BITS) | wdata


def read_int(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._name} is not resolvable"
    return int(value)


def idle_inputs(dut):
    dut.arb_cfg.value = ArbCfg().pack()
    dut.cap_len.value = 0
    for name in ("ref_push", "fb_push", "adapt_req", "exp_req"):
        getattr(dut, name).value = 0
    for name in ("ref_push_valid", "fb_push_valid", "adapt_req_valid", "exp_req_valid",
                 "alloc_valid", "cap_end_valid", "cap_end_keep", "hold_release_valid",
                 "exp_acquire_valid", "exp_release_valid"):
        getattr(dut, name).value = 0
    for name in ("cap_end_slot", "hold_release_slot", "exp_acquire_slot", "exp_release_slot"):
        getattr(dut, name).value = 0


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    idle_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class Writer:
    """Pushes words into one region, at most once in four cycles."""

    def __init__(self, rng, region, rate, addresses=None, written=None):
        self.rng = rng
        self.region = region
        self.rate = rate
        self.addresses = list(addresses) if addresses is not None else None
        self.written = written
        self.cooldown = rng.randrange(PUSH_GAP)

    def next(self):
        """Word to push in this cycle, or None."""
        if self.cooldown:
            self.cooldown -= 1
            return None
        if self.addresses is not None:
            if not self.addresses:
                return None
            offset = self.addresses.pop(0)
        elif self.rng.random() < self.rate:
            offset = self.rng.randrange(REGION_WORDS)
        else:
            return None
        self.cooldown = PUSH_GAP - 1
        addr = self.region * REGION_WORDS + offset
        if self.written is not None:
            self.written.append(addr)
        return (addr, self.rng.getrandbits(WORD_BITS))


class Reader:
    """Holds one request until it is granted."""

    def __init__(self, rng, rate, addresses=None, pick=None):
        self.rng = rng
        self.rate = rate
        self.addresses = list(addresses) if addresses is not None else None
        self.pick = pick
        self.pending = None

    def next(self):
        if self.pending is None:
            if self.addresses is not None:
                if self.addresses:
                    self.pending = self.addresses.pop(0)
            elif self.rng.random() < self.rate:
                self.pending = self.pick()
        return self.pending


async def run_traffic(dut, rng, cycles, cfg_at, ref, fb, adapt, export, drain=64):
    """Drive the four requesters, compare every cycle with the model and return statistics.

    cfg_at maps a cycle number to the configuration that applies from it on. The drain at
    the end runs with every budget at its maximum, so the readers' last requests are granted
    too.
    """
    model = ArbModel()
    fifo = {REF: [], FB: []}
    memory = {}
    expected = {}
    grants = []
    max_level = 0
    seen = dict.fromkeys(("urgent grant", "both urgent", "urgent wait", "blocked reader"), 0)
    cfg = cfg_at[0]

    for cycle in range(cycles + drain):
        active = cycle < cycles
        cfg = cfg_at.get(cycle, cfg) if active else DRAIN_CFG
        dut.arb_cfg.value = cfg.pack()

        pushes = [None, None]
        for writer, source in ((REF, ref), (FB, fb)):
            word = source.next() if (active and source) else None
            pushes[writer] = word
            valid = f"{'ref' if writer == REF else 'fb'}_push"
            getattr(dut, f"{valid}_valid").value = int(word is not None)
            if word is not None:
                getattr(dut, valid).value = pack_req(1, word[0], word[1])

        requests = {}
        for port, source, name in ((ADAPT, adapt, "adapt"), (EXPORT, export, "exp")):
            addr = None
            if source is not None and (active or source.pending is not None):
                addr = source.next()
            requests[port] = addr
            getattr(dut, f"{name}_req_valid").value = int(addr is not None)
            if addr is not None:
                getattr(dut, f"{name}_req").value = pack_req(0, addr)

        await Timer(1, unit="ps")

        assert read_int(dut.ref_level) == model.level[REF], f"cycle {cycle}: ref_level"
        assert read_int(dut.fb_level) == model.level[FB], f"cycle {cycle}: fb_level"
        max_level = max(max_level, *model.level)

        urgent = [model.urgent(REF), model.urgent(FB)]
        blocked_request = any(
            requests[port] is not None and model.used[port] >= cfg.budget[port]
            for port in (ADAPT, EXPORT))
        grant = model.step(cfg, [int(w is not None) for w in pushes],
                           requests[ADAPT] is not None, requests[EXPORT] is not None)
        seen["urgent grant"] += int(grant in (REF, FB) and urgent[grant])
        seen["both urgent"] += int(all(urgent))
        seen["urgent wait"] += int(any(urgent[w] and grant != w for w in (REF, FB)))
        seen["blocked reader"] += int(blocked_request)
        grants.append(grant)
        assert read_int(dut.adapt_req_ready) == int(grant == ADAPT), f"cycle {cycle}: adapt_req_ready"
        assert read_int(dut.exp_req_ready) == int(grant == EXPORT), f"cycle {cycle}: exp_req_ready"

        if grant in (REF, FB):
            addr, data = fifo[grant].pop(0)
            memory[addr] = data
        elif grant in (ADAPT, EXPORT):
            addr = requests[grant]
            expected[cycle + READ_LATENCY] = (grant, addr, memory.get(addr))
            (adapt if grant == ADAPT else export).pending = None
        for writer in (REF, FB):
            if pushes[writer] is not None:
                fifo[writer].append(pushes[writer])

        want = expected.pop(cycle, None)
        for port, name in ((ADAPT, "adapt"), (EXPORT, "exp")):
            valid = read_int(getattr(dut, f"{name}_rsp_valid"))
            assert valid == int(want is not None and want[0] == port), f"cycle {cycle}: {name}_rsp_valid"
            if valid and want[2] is not None:
                data = read_int(getattr(dut, f"{name}_rsp"))
                assert data == want[2], f"cycle {cycle}: {name}_rsp word {want[1]}"

        await FallingEdge(dut.clk)

    assert not expected, "responses still expected after the drain"
    assert not fifo[REF] and not fifo[FB], "writer words left in the FIFOs"
    dut._log.info(f"events {seen}")
    return {"grants": grants, "max_level": max_level, "memory": memory, "seen": seen}


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_memory_ports(dut):
    """Every word written through both writers and read back through both readers."""
    rng = random.Random(11)
    await start(dut)
    ref = Writer(rng, 0, 1.0, addresses=rng.sample(range(REGION_WORDS), REGION_WORDS))
    fb = Writer(rng, 1, 1.0, addresses=rng.sample(range(REGION_WORDS), REGION_WORDS))
    cfg = {0: ArbCfg(window=1024, budget=[4096] * 4, weight=[1] * 4)}
    fill = await run_traffic(dut, rng, 4 * REGION_WORDS + 8, cfg, ref, fb, None, None)
    assert len(fill["memory"]) == 2 * REGION_WORDS

    everything = list(range(2 * REGION_WORDS))
    adapt = Reader(rng, 1.0, addresses=everything)
    export = Reader(rng, 1.0, addresses=list(reversed(everything)))
    await run_traffic(dut, rng, 2 * len(everything) + 8, cfg, None, None, adapt, export)
    assert not adapt.addresses and not export.addresses, "reads left over"


def random_cfg(rng):
    window = rng.choice([0, 100, 255, 256, 257, 300, 511, 1000, 4095, 4096, 4097, 8191])
    span = min(max(window, 256), 4096)
    budget = [rng.choice([0, rng.randrange(1, span), span, 8191]) for _ in range(4)]
    weight = [rng.randrange(16) for _ in range(4)]
    return ArbCfg(window=window, budget=budget, weight=weight)


async def arbiter_random(dut, seed, cycles, change_every):
    rng = random.Random(seed)
    await start(dut)
    cfg_at = {c: random_cfg(rng) for c in range(0, cycles, change_every)}
    written = []

    def pick():
        return rng.choice(written) if written and rng.random() < 0.8 else rng.randrange(2 * REGION_WORDS)

    ref = Writer(rng, 0, rng.uniform(0.5, 1.0), written=written)
    fb = Writer(rng, 1, rng.uniform(0.5, 1.0), written=written)
    adapt = Reader(rng, rng.uniform(0.3, 1.0), pick=pick)
    export = Reader(rng, rng.uniform(0.3, 1.0), pick=pick)
    stats = await run_traffic(dut, rng, cycles, cfg_at, ref, fb, adapt, export)
    assert stats["max_level"] <= URGENT_LEVEL
    served = [stats["grants"].count(r) for r in range(4)]
    dut._log.info(f"grants per requester {served}")
    assert all(served), "a requester was never granted in the run"
    assert all(stats["seen"].values()), "an arbitration case was not reached"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_arbiter_random_a(dut):
    """Random traffic and configurations, grant by grant against the model."""
    await arbiter_random(dut, 21, 12000, 2500)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_arbiter_random_b(dut):
    """As above with other seeds and quicker configuration changes."""
    await arbiter_random(dut, 22, 12000, 700)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_full_load(dut):
    """Both writers at full rate and both readers always requesting."""
    rng = random.Random(31)
    await start(dut)
    window = 512
    budget = [8191, 8191, 128, 100]
    cfg = {0: ArbCfg(window=window, budget=budget, weight=[1, 1, 4, 8])}
    ref = Writer(rng, 0, 1.0)
    fb = Writer(rng, 1, 1.0)
    adapt = Reader(rng, 1.0, pick=lambda: rng.randrange(2 * REGION_WORDS))
    export = Reader(rng, 1.0, pick=lambda: rng.randrange(2 * REGION_WORDS))
    windows = 12
    stats = await run_traffic(dut, rng, windows * window, cfg, ref, fb, adapt, export)
    assert stats["max_level"] <= URGENT_LEVEL
    for index in range(windows):
        part = stats["grants"][index * window:(index + 1) * window]
        assert part.count(ADAPT) == budget[ADAPT], f"window {index}: adaptation grants"
        assert part.count(EXPORT) == budget[EXPORT], f"window {index}: export grants"
        assert part.count(REF) >= window // PUSH_GAP - 1, f"window {index}: reference grants"


# Slots


async def slot_cycle(dut, model, cap_len, cycle, alloc=False, cap_end=None, keep=False,
                     hold_release=None, exp_acquire=None, exp_release=None, probe=0):
    dut.cap_len.value = cap_len
    dut.alloc_valid.value = int(alloc)
    dut.cap_end_valid.value = int(cap_end is not None)
    dut.cap_end_slot.value = cap_end or 0
    dut.cap_end_keep.value = int(keep)
    dut.hold_release_valid.value = int(hold_release is not None)
    dut.hold_release_slot.value = hold_release or 0
    acquire_slot = exp_acquire if exp_acquire is not None else probe
    dut.exp_acquire_valid.value = int(exp_acquire is not None)
    dut.exp_acquire_slot.value = acquire_slot
    dut.exp_release_valid.value = int(exp_release is not None)
    dut.exp_release_slot.value = exp_release or 0
    await Timer(1, unit="ps")

    alloc_ok, alloc_slot = model.alloc()
    assert read_int(dut.slot_free) == model.free_map(), f"cycle {cycle}: slot_free"
    assert read_int(dut.eff_len) == model.eff_len, f"cycle {cycle}: eff_len"
    assert read_int(dut.alloc_ok) == int(alloc_ok), f"cycle {cycle}: alloc_ok"
    assert read_int(dut.alloc_slot) == alloc_slot, f"cycle {cycle}: alloc_slot"
    assert read_int(dut.exp_acquire_ok) == int(model.exp_acquire_ok(acquire_slot)), \
        f"cycle {cycle}: exp_acquire_ok"
    result = model.step(cap_len, alloc, cap_end, keep, hold_release, exp_acquire, exp_release)
    await FallingEdge(dut.clk)
    return result


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_slots_length_change(dut):
    """A new length waits until every slot is free."""
    await start(dut)
    model = SlotModel()
    cycle = 0

    async def step(cap_len, **commands):
        nonlocal cycle
        cycle += 1
        return await slot_cycle(dut, model, cap_len, cycle, **commands)

    await step(0)
    assert model.eff_len == 0
    for expected_slot in range(SLOTS):
        done, slot, _ = await step(0, alloc=True)
        assert done and slot == expected_slot
    done, _, _ = await step(0, alloc=True)
    assert not done, "allocation with no free slot"
    for slot in range(3):
        await step(0, cap_end=slot)
    await step(0, cap_end=3, keep=True)
    _, _, acquired = await step(0, exp_acquire=3)
    assert acquired
    await step(0, hold_release=3)

    for _ in range(5):
        await step(2)
    assert model.eff_len == 0 and model.free_map() == 0b0111, "length changed while slot 3 is owned"
    done, slot, _ = await step(2, alloc=True)
    assert done and slot == 0, "old length not in force"
    await step(2, cap_end=0)
    await step(2, exp_release=3)
    await step(2)
    assert model.eff_len == 2 and model.free_map() == 0b0001
    await step(3)
    assert model.eff_len == 2, "length 3 is taken as 2"
    await step(1)
    await step(1)
    assert model.eff_len == 1 and model.free_map() == 0b0011

    done, slot, _ = await step(0, alloc=True)
    assert done and slot == 0 and model.eff_len == 1, "allocation must use the old length"
    await step(0)
    assert model.eff_len == 1 and model.free_map() == 0b0010
    await step(0, cap_end=0)
    await step(0)
    assert model.eff_len == 0 and model.free_map() == 0b1111


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_slots_random(dut):
    """Random slot commands, cycle by cycle against the model."""
    rng = random.Random(41)
    await start(dut)
    model = SlotModel()
    cap_len = 0
    for cycle in range(6000):
        if rng.random() < 0.05:
            cap_len = rng.randrange(4)
        capturing = [s for s in range(SLOTS) if model.capture[s]]
        exporting = [s for s in range(SLOTS) if model.export[s]]
        commands = {
            "alloc": rng.random() < 0.2,
            "cap_end": rng.choice(capturing) if capturing and rng.random() < 0.15 else None,
            "keep": rng.random() < 0.7,
            "hold_release": rng.randrange(SLOTS) if rng.random() < 0.1 else None,
            "exp_acquire": rng.randrange(SLOTS) if rng.random() < 0.15 else None,
            "exp_release": rng.choice(exporting) if exporting and rng.random() < 0.1 else None,
            "probe": rng.randrange(SLOTS),
        }
        await slot_cycle(dut, model, cap_len, cycle, **commands)
