"""cocotb tests of the CFR pulse store and the hard clipper against the specification's reference."""

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from clip_model import clip, pack_iq, unpack_iq

CLOCK_PS = 2712
LAT_CLIP = 40
ROWS = 32
ROW_BITS = 256
MARKER_GAP = (50, 160)
THRESHOLDS = (0, 1, 2000, 8000, 16384, 23170, 30000, 32767, 46339, 46340, 65535)


async def start(dut, inputs):
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)


# Clipper

def near_magnitude(rng, magnitude):
    """A sample whose magnitude is close to the given value, at a random angle."""
    angle = rng.uniform(0, 2 * math.pi)
    i = max(-32768, min(32767, round(magnitude * math.cos(angle))))
    q = max(-32768, min(32767, round(magnitude * math.sin(angle))))
    return i, q


def random_sample(rng, threshold):
    kind = rng.random()
    if kind < 0.35:
        return rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)
    if kind < 0.7:
        return near_magnitude(rng, threshold + rng.randint(-3, 3))
    if kind < 0.8:
        edge = min(threshold, 32766)
        return rng.choice(((-32768, -32768), (32767, 32767), (-32768, 0), (0, -32768),
                           (32767, -32768), (0, 0), (1, 0), (edge, 0), (0, -edge - 1)))
    return rng.randrange(-300, 300), rng.randrange(-300, 300)


def clip_stimulus(rng, cycles, reset_at=()):
    """Per cycle: rst_n, marker, (i, q), (clip_enable, clip_threshold) on the input.

    The configuration input changes in every cycle, so only the value in the marker cycle
    may reach the clipper. Markers are at least MARKER_GAP[0] clocks apart."""
    rst = [1] * cycles
    for first, length in reset_at:
        rst[first:first + length] = [0] * length
    markers = [0] * cycles
    c = 3
    while c < cycles:
        markers[c] = 1
        c += rng.randint(*MARKER_GAP)
    cfgs = [(int(rng.random() < 0.85), rng.choice(THRESHOLDS + (rng.randrange(65536),)))
            for _ in range(cycles)]
    samples = []
    threshold = 0
    for c in range(cycles):
        if markers[c]:
            threshold = min(cfgs[c][1], 46340)
        samples.append(random_sample(rng, threshold))
    rst[0:3] = [0, 0, 0]
    return rst, markers, samples, cfgs


def clip_reference(rst, markers, samples, cfgs):
    """Expected (marker, i, q, event) at the output in each cycle, None where not defined.

    A marker in cycle m with rst_n high loads the settings for itself and later samples. Reset
    returns the settings to off. A sample reaches the output LAT_CLIP clocks later if rst_n
    stays high meanwhile, and the output is zero after a reset until then."""
    cycles = len(samples)
    applied = []
    current = (0, 0)
    for c in range(cycles):
        if not rst[c]:
            current = (0, 0)
        elif markers[c]:
            current = cfgs[c]
        applied.append(current)
    out = [None] * cycles
    for m in range(LAT_CLIP, cycles):
        c = m - LAT_CLIP
        if all(rst[c:m]):
            i, q = samples[c]
            enable, threshold = applied[c]
            yi, yq, event = clip(i, q, enable, threshold)
            out[m] = (markers[c], yi, yq, int(event))
        elif not rst[m - 1]:
            out[m] = (0, 0, 0, 0)
    return out


async def run_clip(dut, rst, markers, samples, cfgs):
    expected = clip_reference(rst, markers, samples, cfgs)
    errors = []
    stats = {"checked": 0, "clipped": 0, "markers": 0}
    for c in range(len(samples)):
        await FallingEdge(dut.clk)
        got = (int(dut.dout_marker.value), *unpack_iq((int(dut.dout_q.value) << 16) | int(dut.dout_i.value)),
               int(dut.clip_event.value))
        want = expected[c]
        if want is not None:
            stats["checked"] += 1
            stats["clipped"] += want[3]
            stats["markers"] += want[0]
            if got != want:
                errors.append(f"cycle {c}: got marker/i/q/event {got}, expected {want}")
        elif got[0] or got[3]:
            errors.append(f"cycle {c}: marker or event {got} where none may be")
        i, q = samples[c]
        dut.rst_n.value = rst[c]
        dut.din_marker.value = markers[c]
        dut.din_i.value = i & 0xFFFF
        dut.din_q.value = q & 0xFFFF
        dut.clip_enable.value = cfgs[c][0]
        dut.clip_threshold.value = cfgs[c][1]
    for line in errors[:10]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return stats


CLIP_INPUTS = ("din_marker", "din_i", "din_q", "clip_enable", "clip_threshold")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def clip_exact(dut):
    """Bit-exact output, marker and clip event at a depth of 40 clocks, over many commits."""
    rng = random.Random(41)
    await start(dut, CLIP_INPUTS)
    rst, markers, samples, cfgs = clip_stimulus(rng, 12000)
    stats = await run_clip(dut, rst, markers, samples, cfgs)
    dut._log.info(f"clipper: {stats}")
    assert stats["checked"] > 11000 and stats["markers"] > 60
    assert 1000 < stats["clipped"] < stats["checked"] - 1000, "both outcomes must be exercised"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def clip_reset(dut):
    """Resets with a marker and clipped samples in flight: zeros follow and the settings return to off."""
    rng = random.Random(43)
    await start(dut, CLIP_INPUTS)
    rst, markers, samples, cfgs = clip_stimulus(rng, 3000, reset_at=((700, 1), (1510, 3), (2400, 2)))
    # A marker just before each reset, and one in the first cycle after the last
    for first in (690, 1505, 2380):
        for c in range(first - 60, first + 60):
            markers[c] = 0
        markers[first] = 1
        cfgs[first] = (1, 4000)
    markers[2402] = 1
    cfgs[2402] = (1, 9000)
    stats = await run_clip(dut, rst, markers, samples, cfgs)
    dut._log.info(f"clipper with resets: {stats}")
    assert stats["clipped"] > 100


# Pulse store

def pack_wr(chain, bank, row, data):
    """mtp_pulse_wr_t: chain, bank, row, data from the most significant end."""
    return (((chain << 1 | bank) << 5 | row) << ROW_BITS) | data


STORE_INPUTS = ("rd_valid", "rd_bank", "rd_row", "fill_valid", "fill_bank", "bank_busy", "wr_valid", "wr")


class Store:
    """Both banks as the reference sees them, with the held read row."""

    def __init__(self):
        self.banks = [[None] * ROWS, [None] * ROWS]
        self.row_out = None
        self.last_bank = None
        self.stats = {"writes": 0, "held": 0, "reads": 0, "read_beside_write": 0, "holds": 0}


async def store_cycle(dut, store, busy, read, write):
    """Drive one cycle; read is (bank, row) or None, write is (chain, bank, row, data) or None.
    Returns True when the write was taken."""
    dut.bank_busy.value = busy
    dut.rd_valid.value = int(read is not None)
    dut.rd_bank.value = read[0] if read else 0
    dut.rd_row.value = read[1] if read else 0
    dut.wr_valid.value = int(write is not None)
    dut.wr.value = pack_wr(*write) if write else 0
    await Timer(1, unit="ps")

    if store.row_out is not None:
        got = int(dut.rd_data.value)
        assert got == store.row_out, f"rd_data {got:#066x}, expected {store.row_out:#066x}"
        if read is None:
            store.stats["holds"] += 1

    taken = False
    if write is not None:
        _, bank, row, data = write
        ready = int(dut.wr_ready.value)
        assert ready == int(not (busy >> bank) & 1), f"wr_ready {ready} with busy {busy:02b} for bank {bank}"
        if ready:
            store.banks[bank][row] = data
            store.stats["writes"] += 1
            taken = True
            if read is not None:
                store.stats["read_beside_write"] += 1
        else:
            store.stats["held"] += 1
    if read is not None:
        bank, row = read
        assert store.banks[bank][row] is not None, "the test read a row it never wrote"
        store.row_out = store.banks[bank][row]
        store.last_bank = bank
        store.stats["reads"] += 1
    await FallingEdge(dut.clk)
    return taken


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pulse_store_rows(dut):
    """Imports into the idle bank while the stage reads the busy one, and writes held while busy."""
    rng = random.Random(47)
    await start(dut, STORE_INPUTS)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    store = Store()

    # Fill both banks while neither is in use
    for bank in (0, 1):
        for row in range(ROWS):
            write = (rng.randrange(4), bank, row, rng.getrandbits(ROW_BITS))
            assert await store_cycle(dut, store, 0, None, write)
            if rng.random() < 0.3:
                await store_cycle(dut, store, 0, None, None)

    # The stage reads busy banks at random rows while imports offer rows to either bank. A bank
    # switch keeps both banks busy while the old one drains, and sometimes neither is in use.
    active = 0
    drain_left = 0
    idle_left = 0
    offer = None
    for _ in range(6000):
        if drain_left == 0 and idle_left == 0 and rng.random() < 0.01:
            if rng.random() < 0.2:
                idle_left = rng.randint(20, 80)
            else:
                active ^= 1
                drain_left = rng.randint(20, 120)
        busy = 0 if idle_left else (1 << active) | ((1 << (active ^ 1)) if drain_left else 0)
        drain_left = max(0, drain_left - 1)
        idle_left = max(0, idle_left - 1)
        in_use = [b for b in (0, 1) if (busy >> b) & 1]
        read = (rng.choice(in_use), rng.randrange(ROWS)) if in_use and rng.random() < 0.85 else None
        if offer is None and rng.random() < 0.5:
            bank = active ^ 1 if rng.random() < 0.97 else active
            offer = (rng.randrange(4), bank, rng.randrange(ROWS), rng.getrandbits(ROW_BITS))
        if await store_cycle(dut, store, busy, read, offer):
            offer = None
    dut._log.info(f"pulse store: {store.stats}")
    stats = store.stats
    assert stats["writes"] > 800 and stats["held"] > 200 and stats["reads"] > 3000
    assert stats["read_beside_write"] > 500 and stats["holds"] > 300


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pulse_store_fill(dut):
    """A row-0 fill of one busy bank beside a read of the other, each returned on its own port."""
    rng = random.Random(48)
    await start(dut, STORE_INPUTS)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    store = Store()
    for bank in (0, 1):
        for row in range(ROWS):
            assert await store_cycle(dut, store, 0, None, (0, bank, row, rng.getrandbits(ROW_BITS)))
    fills = 0
    for _ in range(400):
        fill_bank = rng.randrange(2)
        read = (fill_bank ^ 1, rng.randrange(ROWS)) if rng.random() < 0.7 else None
        fill = rng.random() < 0.5
        dut.fill_valid.value = int(fill)
        dut.fill_bank.value = fill_bank
        await store_cycle(dut, store, 3, read, None)
        dut.fill_valid.value = 0
        if fill:
            await Timer(1, unit="ps")
            got = int(dut.fill_data.value)
            assert got == store.banks[fill_bank][0], f"fill of bank {fill_bank}: {got:#x}"
            fills += 1
            # The read port shows its bank's macro, which the fill has just read
            if store.last_bank == fill_bank:
                store.row_out = store.banks[fill_bank][0]
    assert fills > 150


# Chain-level pulse write port of mtp_cfr

STAGES = 3
LAT_STAGE = 192
LAT_CFR = STAGES * LAT_STAGE + LAT_CLIP

# mtp_chain_cfg_t, most significant field first
CHAIN_FIELDS = [("enable", 1), ("wide", 1), ("carriers", 102), ("stages", 2), ("stage_cfg", 57),
                ("clip_enable", 1), ("clip_threshold", 16), ("pulse_bank", 1), ("pulse_half", 14), ("dpd", 26),
                ("out", 101), ("adapt", 57)]


def pack_chain_cfg(values):
    word = 0
    for name, width in CHAIN_FIELDS:
        word = (word << width) | values.get(name, 0)
    return word


def stored_row(dut, stage, bank, row):
    words = dut.g_stage[stage].u_pulse_store.g_bank[bank].u_ram.g_flops.words
    return int(words[row].value)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def chain_pulse_write(dut):
    """Rows written once land in all three stage copies; a write into the selected bank waits
    until the commit that selects the other bank has passed every stage."""
    assert len(dut.chain_cfg) == sum(w for _, w in CHAIN_FIELDS), "chain_cfg layout changed"
    rng = random.Random(53)
    await start(dut, ("din", "chain_cfg", "pulse_wr_valid", "pulse_wr", "link_in"))
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    cycle = 0

    async def write_rows(bank, rows, limit):
        nonlocal cycle
        taken_at = []
        for row, data in enumerate(rows):
            dut.pulse_wr_valid.value = 1
            dut.pulse_wr.value = pack_wr(rng.randrange(4), bank, row, data)
            for _ in range(limit):
                await Timer(1, unit="ps")
                ready = int(dut.pulse_wr_ready.value)
                await FallingEdge(dut.clk)
                cycle += 1
                if ready:
                    taken_at.append(cycle - 1)
                    break
            else:
                assert False, f"row {row} of bank {bank} not taken in {limit} cycles"
        dut.pulse_wr_valid.value = 0
        return taken_at

    # Bank 1 is free after reset (the reset configuration selects bank 0, stages off)
    rows_1 = [rng.getrandbits(ROW_BITS) for _ in range(ROWS)]
    taken = await write_rows(1, rows_1, 4)
    assert taken == list(range(taken[0], taken[0] + ROWS)), "writes into a free bank must go one per clock"

    # Commit pulse bank 1 with the stages off, then offer bank 0 at once
    dut.chain_cfg.value = pack_chain_cfg({"pulse_bank": 1})
    dut.din.value = 1 << 32
    marker_cycle = cycle
    await FallingEdge(dut.clk)
    cycle += 1
    dut.din.value = 0
    rows_0 = [rng.getrandbits(ROW_BITS) for _ in range(ROWS)]
    taken = await write_rows(0, rows_0, LAT_CFR + 400)
    first = taken[0] - marker_cycle
    dut._log.info(f"first write into the old bank {first} clocks after the commit marker")
    assert first >= (STAGES - 1) * LAT_STAGE, "bank 0 written while a stage could still select it"

    for stage in range(STAGES):
        for row in range(ROWS):
            assert stored_row(dut, stage, 1, row) == rows_1[row], f"stage {stage} bank 1 row {row}"
            assert stored_row(dut, stage, 0, row) == rows_0[row], f"stage {stage} bank 0 row {row}"
