"""Cocotb tests of the shared building blocks against Python references."""

import math
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_PS = 2712
MAG_LATENCY = 10
RECIP_LATENCY = 17


async def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def resolved(handle):
    """Integer value of a signal, or None while any bit is X or Z."""
    value = handle.value
    if not value.is_resolvable:
        return None
    return int(value)


# FIFO


async def fifo_run(dut, seed, cycles, push_prob, pop_prob):
    depth = int(dut.Depth.value)
    rng = random.Random(seed)
    model = deque()
    pushed = []
    popped = []

    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await reset(dut)

    for cycle in range(cycles):
        draining = cycle >= cycles - 4 * depth
        in_valid = (not draining) and rng.random() < push_prob
        out_ready = draining or rng.random() < pop_prob
        word = rng.getrandbits(16)
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = word
        dut.out_ready.value = int(out_ready)
        await Timer(1, unit="ps")

        assert int(dut.count.value) == len(model), f"cycle {cycle}: count"
        assert int(dut.in_ready.value) == int(len(model) < depth), f"cycle {cycle}: in_ready"
        assert int(dut.out_valid.value) == int(len(model) > 0), f"cycle {cycle}: out_valid"
        if model:
            assert int(dut.out_data.value) == model[0], f"cycle {cycle}: out_data"

        pop = out_ready and len(model) > 0
        push = in_valid and len(model) < depth
        if pop:
            popped.append(model.popleft())
        if push:
            model.append(word)
            pushed.append(word)
        await FallingEdge(dut.clk)

    assert not model, "FIFO not drained"
    assert popped == pushed, "entries lost or reordered"
    return len(pushed)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_random(dut):
    """Random push and pop with backpressure against a deque, in several traffic mixes."""
    await start_clock(dut)
    total = 0
    for seed, push_prob, pop_prob in [(11, 0.5, 0.5), (12, 0.9, 0.3), (13, 0.3, 0.9), (14, 0.95, 0.95)]:
        total += await fifo_run(dut, seed, 5000, push_prob, pop_prob)
    dut._log.info("%d entries passed through", total)
    assert total > 8000


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_full_throughput(dut):
    """With push and pop held high the FIFO moves one entry every clock, also when full."""
    await start_clock(dut)
    depth = int(dut.Depth.value)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await reset(dut)

    # Fill
    for word in range(depth):
        dut.in_valid.value = 1
        dut.in_data.value = word
        await FallingEdge(dut.clk)
    assert int(dut.count.value) == depth
    assert int(dut.in_ready.value) == 0

    # Full and popping, push refused
    dut.in_data.value = 0xBEEF
    dut.out_ready.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.count.value) == depth - 1

    # Steady state
    expected = deque(range(1, depth))
    for word in range(100, 200):
        dut.in_data.value = word
        await Timer(1, unit="ps")
        assert int(dut.in_ready.value) == 1
        assert int(dut.out_valid.value) == 1
        assert int(dut.out_data.value) == expected.popleft()
        expected.append(word)
        await FallingEdge(dut.clk)
        assert int(dut.count.value) == depth - 1


# Single-port RAM


async def ram_sp_run(dut, seed, cycles):
    width = int(dut.Width.value)
    depth = int(dut.Depth.value)
    rng = random.Random(seed)
    model = {}
    hot = [rng.randrange(depth) for _ in range(8)]
    expected = None
    checked = 0

    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await FallingEdge(dut.clk)

    for cycle in range(cycles):
        got = resolved(dut.rdata)
        if expected is not None:
            assert got == expected, f"cycle {cycle}: rdata {got} expected {expected}"
            checked += 1

        en = rng.random() < 0.8
        we = rng.random() < 0.5
        addr = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(depth)
        wdata = rng.getrandbits(width)
        dut.en.value = int(en)
        dut.we.value = int(we)
        dut.addr.value = addr
        dut.wdata.value = wdata
        if en and we:
            model[addr] = wdata
        elif en:
            # Unwritten words are undefined, so only reads of written words are checked.
            expected = model.get(addr)
        await FallingEdge(dut.clk)
    return checked


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def ram_sp_random(dut):
    """Random reads and writes against a dict, checking rdata every cycle including holds."""
    await start_clock(dut)
    checked = await ram_sp_run(dut, 21, 20000)
    dut._log.info("%d rdata cycles checked", checked)
    assert checked > 10000


# 1R1W RAM


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def ram_1r1w_random(dut):
    """Random reads and writes in the same cycle, often to one address, against a dict."""
    await start_clock(dut)
    width = int(dut.Width.value)
    depth = int(dut.Depth.value)
    rng = random.Random(31)
    model = {}
    expected = None
    checked = 0
    collisions = 0

    dut.wr_en.value = 0
    dut.rd_en.value = 0
    dut.wr_addr.value = 0
    dut.rd_addr.value = 0
    dut.wr_data.value = 0
    await FallingEdge(dut.clk)

    for cycle in range(20000):
        got = resolved(dut.rd_data)
        if expected is not None:
            assert got == expected, f"cycle {cycle}: rd_data {got} expected {expected}"
            checked += 1

        wr_en = rng.random() < 0.6
        rd_en = rng.random() < 0.6
        wr_addr = rng.randrange(depth)
        rd_addr = wr_addr if rng.random() < 0.25 else rng.randrange(depth)
        wr_data = rng.getrandbits(width)
        dut.wr_en.value = int(wr_en)
        dut.rd_en.value = int(rd_en)
        dut.wr_addr.value = wr_addr
        dut.rd_addr.value = rd_addr
        dut.wr_data.value = wr_data
        if rd_en:
            expected = model.get(rd_addr)
            if wr_en and wr_addr == rd_addr and expected is not None:
                collisions += 1
        if wr_en:
            model[wr_addr] = wr_data
        await FallingEdge(dut.clk)

    dut._log.info("%d rd_data cycles checked, %d same-address collisions", checked, collisions)
    assert checked > 10000
    assert collisions > 500


# Synchronizers


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def sync_and_reset(dut):
    """Two-flop latency, asynchronous reset value, and reset release on the second edge."""
    await start_clock(dut)
    rng = random.Random(41)
    dut.d.value = 0
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    # Assert without a clock edge
    await Timer(300, unit="ps")
    dut.rst_n.value = 0
    await Timer(10, unit="ps")
    assert int(dut.q.value) == 0b1010
    assert int(dut.rst_n_out.value) == 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.q.value) == 0b1010

    # Release
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(10, unit="ps")
    assert int(dut.rst_n_out.value) == 0
    await RisingEdge(dut.clk)
    await Timer(10, unit="ps")
    assert int(dut.rst_n_out.value) == 1
    await FallingEdge(dut.clk)

    # Data path
    history = []
    for cycle in range(500):
        if len(history) >= 2:
            assert int(dut.q.value) == history[-2], f"cycle {cycle}: q"
        word = rng.getrandbits(4)
        dut.d.value = word
        history.append(word)
        await FallingEdge(dut.clk)
        assert int(dut.rst_n_out.value) == 1


# Reset tree

TREE_LEAVES = 9
TREE_STAGES = 2


def tree_leaves(dut):
    """All leaves as one integer, with the chain leaves above the unit leaves."""
    return (resolved(dut.chain_rst_n) << 3) | resolved(dut.unit_rst_n)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def rst_tree_release(dut):
    """Assertion clears every leaf at once, and every leaf rises on the same clock, the
    second after the synchronizer output and the fourth after rst_n is sampled high."""
    rng = random.Random(43)
    everyone = (1 << TREE_LEAVES) - 1
    dut.rst_n.value = 0
    await Timer(1, unit="ps")
    await start_clock(dut)

    for trial in range(40):
        # Hold reset for a few clocks, with a check that nothing leaves it meanwhile
        for _ in range(rng.randint(1, 4)):
            await FallingEdge(dut.clk)
            assert tree_leaves(dut) == 0, f"trial {trial}: a leaf high in reset"
            assert int(dut.release_n.value) == 0

        # Release between edges, then count the edges that sample rst_n high
        await Timer(rng.randint(1, CLOCK_PS // 2 - 1), unit="ps")
        dut.rst_n.value = 1
        for edge in range(1, 2 + TREE_STAGES + 3):
            await RisingEdge(dut.clk)
            await Timer(10, unit="ps")
            leaves = tree_leaves(dut)
            assert int(dut.release_n.value) == (1 if edge >= 2 else 0), f"trial {trial}: synchronizer at edge {edge}"
            expected = everyone if edge >= 2 + TREE_STAGES else 0
            assert leaves == expected, f"trial {trial}: leaves {leaves:#05x} after edge {edge}, expected {expected:#05x}"

        # Assert at a random point of a random clock, with no edge in between
        for _ in range(rng.randint(0, 20)):
            await RisingEdge(dut.clk)
        await Timer(rng.randint(20, CLOCK_PS - 20), unit="ps")
        dut.rst_n.value = 0
        await Timer(1, unit="ps")
        assert tree_leaves(dut) == 0, f"trial {trial}: leaves {tree_leaves(dut):#05x} after the assertion"
        assert int(dut.release_n.value) == 0


# Delay


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def delay_lines(dut):
    """Depth 0 is a wire, Depth 3 resets to zero, Depth 5 without reset delays exactly."""
    await start_clock(dut)
    rng = random.Random(51)
    dut.d.value = 0x5A
    dut.rst_n.value = 0
    await Timer(10, unit="ps")
    assert int(dut.q_reset.value) == 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    history = []
    for cycle in range(2000):
        word = rng.getrandbits(8)
        dut.d.value = word
        history.append(word)
        await Timer(1, unit="ps")
        assert int(dut.q_wire.value) == word
        expected_reset = history[-4] if len(history) >= 4 else 0
        assert int(dut.q_reset.value) == expected_reset, f"cycle {cycle}: q_reset"
        if len(history) >= 6:
            assert int(dut.q_plain.value) == history[-6], f"cycle {cycle}: q_plain"
        await FallingEdge(dut.clk)


# Magnitude


def mag_reference(i, q):
    return math.isqrt(i * i + q * q)


def to_u16(value):
    return value & 0xFFFF


async def stream(dut, drive, sample, inputs, latency):
    """Drive one input per clock and collect the output latency clocks later."""
    outputs = []
    for cycle in range(len(inputs) + latency):
        if cycle >= latency:
            outputs.append(sample())
        drive(inputs[cycle] if cycle < len(inputs) else inputs[-1])
        await FallingEdge(dut.clk)
    return outputs


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def mag_exact(dut):
    """Corner values and 220,000 random samples streamed one per clock, exact match."""
    await start_clock(dut)
    rng = random.Random(61)
    corners = [-32768, -32767, -1, 0, 1, 32767]
    inputs = [(i, q) for i in corners for q in corners]
    inputs += [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(200000)]
    inputs += [(rng.randint(-256, 255), rng.randint(-256, 255)) for _ in range(20000)]

    def drive(pair):
        i, q = pair
        dut.sample.value = (to_u16(q) << 16) | to_u16(i)

    await FallingEdge(dut.clk)
    outputs = await stream(dut, drive, lambda: int(dut.mag.value), inputs, MAG_LATENCY)
    errors = [(pair, got) for pair, got in zip(inputs, outputs) if got != mag_reference(*pair)]
    assert not errors, f"{len(errors)} mismatches, first {errors[:5]}"
    assert max(outputs) == 46340


# Reciprocal


def recip_reference(d):
    return 0xFFFFFFFF if d == 0 else (1 << 31) // d


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def recip_exact(dut):
    """All 65,536 divisors streamed one per clock, exact match."""
    await start_clock(dut)
    inputs = list(range(1 << 16))

    def drive(d):
        dut.d.value = d

    await FallingEdge(dut.clk)
    outputs = await stream(dut, drive, lambda: int(dut.q.value), inputs, RECIP_LATENCY)
    errors = [(d, got) for d, got in zip(inputs, outputs) if got != recip_reference(d)]
    assert not errors, f"{len(errors)} mismatches, first {errors[:5]}"
