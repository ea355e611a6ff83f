"""cocotb tests of mtp_cfr: exact depth of data and marker, and configuration loads."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from chain_cfg import CHAIN_FIELDS, CHAIN_WIDTH

CFR_STAGES = 3
LAT_STAGE = 192
LAT_CLIP = 40
LAT_CFR = CFR_STAGES * LAT_STAGE + LAT_CLIP


def pack_chain_cfg(values):
    word = 0
    for name, width in CHAIN_FIELDS:
        word = (word << width) | values[name]
    return word


def random_chain_cfg(rng):
    # Stages and clipper stay off, so the data path is a pure delay, while every other
    # field is random to show when each position loads its slice.
    cfg = {name: rng.getrandbits(width) for name, width in CHAIN_FIELDS}
    cfg["stages"] = 0
    cfg["clip_enable"] = 0
    # Wide mode needs a partner, which this testbench does not have
    cfg["wide"] = 0
    return cfg


def held_view(cfg, stage):
    """What a stage (or the clipper, stage == CFR_STAGES) keeps from a configuration."""
    if cfg is None:
        cfg = {name: 0 for name, _ in CHAIN_FIELDS}
        enable = 0
    else:
        enable = int(cfg["stages"] > stage)
    if stage == CFR_STAGES:
        return (cfg["clip_enable"], cfg["clip_threshold"])
    return (enable, cfg[f"stage{stage}_threshold"], cfg[f"stage{stage}_win_half"], cfg["pulse_bank"])


def read_held(dut, stage):
    if stage == CFR_STAGES:
        clip = dut.u_clip
        return (int(clip.clip_enable_q.value), int(clip.clip_threshold_q.value))
    unit = dut.g_stage[stage].u_stage
    stage_cfg = int(unit.stage_cfg_q.value)
    return (int(unit.enable_q.value), stage_cfg >> 3, stage_cfg & 7, int(unit.pulse_bank_q.value))


def reference(samples, markers, cfgs, rst):
    """Expected dout per cycle, and the configuration each position holds in each cycle.

    The CFR passes every sample unchanged with a depth of LAT_CFR clocks. Data in cycle m is
    defined only when rst_n was high from cycle m - LAT_CFR to m - 1, and is None otherwise.
    A marker reaches position p (stage p, or the clipper for p = CFR_STAGES) after
    LAT_STAGE * p clocks and is loaded there if rst_n stays high up to that cycle.
    """
    cycles = len(samples)
    data = [None] * cycles
    marker_out = [0] * cycles
    for m in range(LAT_CFR, cycles):
        c = m - LAT_CFR
        if all(rst[c:m]):
            data[m] = samples[c]
            marker_out[m] = markers[c]

    held = [[None] * cycles for _ in range(CFR_STAGES + 1)]
    for position in range(CFR_STAGES + 1):
        arrivals = {}
        for c in range(cycles):
            a = c + LAT_STAGE * position
            if markers[c] and a < cycles and all(rst[c : a + 1]):
                arrivals[a] = cfgs[a]
        value = held_view(None, position)
        for c in range(cycles):
            held[position][c] = value
            if not rst[c]:
                value = held_view(None, position)
            elif c in arrivals:
                value = held_view(arrivals[c], position)
    return data, marker_out, held


async def start(dut):
    assert len(dut.chain_cfg) == CHAIN_WIDTH, f"chain_cfg is {len(dut.chain_cfg)} bits, expected {CHAIN_WIDTH}"
    dut.rst_n.value = 0
    dut.din.value = 0
    dut.chain_cfg.value = 0
    dut.link_in.value = 0
    # Reset is applied before the first clock edge, so that no assertion samples the random initial state
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 2)


async def run_and_check(dut, samples, markers, cfgs, rst):
    data, marker_out, held = reference(samples, markers, cfgs, rst)
    errors = []
    checked = 0
    for c in range(len(samples)):
        await FallingEdge(dut.clk)
        dout = int(dut.dout.value)
        if int(dut.miss_event.value) or int(dut.clip_event.value):
            errors.append(f"cycle {c}: event raised")
        if (dout >> 32) != marker_out[c]:
            errors.append(f"cycle {c}: marker {dout >> 32}, expected {marker_out[c]}")
        if data[c] is not None:
            checked += 1
            if dout & 0xFFFFFFFF != data[c]:
                errors.append(f"cycle {c}: sample {dout & 0xFFFFFFFF:08x}, expected {data[c]:08x}")
        for position in range(CFR_STAGES + 1):
            observed = read_held(dut, position)
            if observed != held[position][c]:
                errors.append(f"cycle {c}: position {position} holds {observed}, expected {held[position][c]}")
        dut.rst_n.value = int(rst[c])
        dut.din.value = (markers[c] << 32) | samples[c]
        dut.chain_cfg.value = pack_chain_cfg(cfgs[c])
    for line in errors[:10]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return checked, sum(marker_out)


def stimulus(rng, cycles, marker_at):
    samples = [rng.getrandbits(32) for _ in range(cycles)]
    markers = [int(c in marker_at) for c in range(cycles)]
    # A fresh configuration every cycle shows exactly when each position loads
    cfgs = [random_chain_cfg(rng) for _ in range(cycles)]
    return samples, markers, cfgs


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def depth_and_loads(dut):
    """Random samples and commits, checking dout, the marker and every held slice in every cycle."""
    rng = random.Random(5)
    await start(dut)
    cycles = 4 * LAT_CFR
    marker_at = {3, 3 + LAT_CFR + 1, 3 + 2 * LAT_CFR + 150}
    samples, markers, cfgs = stimulus(rng, cycles, marker_at)
    rst = [0] * 3 + [1] * (cycles - 3)
    checked, marker_count = await run_and_check(dut, samples, markers, cfgs, rst)
    dut._log.info("%d samples checked, %d markers out", checked, marker_count)
    assert checked == cycles - 3 - LAT_CFR
    assert marker_count == 3


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_stream(dut):
    """Resets with a marker in each stage and in the clipper, and a commit right after release."""
    rng = random.Random(9)
    await start(dut)
    cycles = 6 * LAT_CFR
    rst = [1] * cycles
    rst[0:2] = [0, 0]
    marker_at = set()
    plan = [
        (10, 10 + 50),
        (10 + LAT_CFR + 100, 10 + LAT_CFR + 100 + LAT_STAGE + 30),
        (2 * LAT_CFR + 400, 2 * LAT_CFR + 400 + 2 * LAT_STAGE + 199),
        (3 * LAT_CFR + 500, 3 * LAT_CFR + 500 + 3 * LAT_STAGE + 5),
    ]
    for marker, reset in plan:
        marker_at.add(marker)
        length = rng.randrange(1, 4)
        rst[reset : reset + length] = [0] * length
    # Commit in the first cycle after the last reset ends
    last_release = plan[-1][1] + length
    marker_at.add(last_release)
    samples, markers, cfgs = stimulus(rng, cycles, marker_at)
    checked, marker_count = await run_and_check(dut, samples, markers, cfgs, rst)
    dut._log.info("%d samples checked, %d markers out", checked, marker_count)
    assert marker_count == 1, "only the marker after the last reset may come out"
    assert checked > LAT_CFR


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def clip_mode_follows_sample(dut):
    """clip_wide gives, with every clip event, the wide bit of the clipped sample's commit,
    also for clips just after a commit that changes the bit."""
    rng = random.Random(13)
    await start(dut)
    cycles = 5 * LAT_CFR
    marker_at = {3, 3 + LAT_CFR + 50, 3 + 2 * LAT_CFR + 160, 3 + 3 * LAT_CFR + 170}
    samples = [rng.getrandbits(32) if rng.random() < 0.5 else 0 for _ in range(cycles)]
    cfgs = []
    mode = 0
    for c in range(cycles):
        if c in marker_at:
            mode ^= 1
        cfg = random_chain_cfg(rng)
        cfg.update(wide=mode, clip_enable=1, clip_threshold=0)
        cfgs.append(cfg)
    dut.rst_n.value = 0
    dut.din.value = 0
    await FallingEdge(dut.clk)
    seen = {0: 0, 1: 0}
    applied = 0
    modes = []
    for c in range(cycles):
        if c in marker_at:
            applied = cfgs[c]["wide"]
        modes.append(applied)
        await FallingEdge(dut.clk)
        if c >= LAT_CFR + 4 and int(dut.clip_event.value):
            want = modes[c - LAT_CFR]
            assert int(dut.clip_wide.value) == want, f"cycle {c}: clip_wide {int(dut.clip_wide.value)}, expected {want}"
            seen[want] += 1
        dut.rst_n.value = int(c >= 2)
        dut.din.value = (int(c in marker_at) << 32) | samples[c]
        dut.chain_cfg.value = pack_chain_cfg(cfgs[c])
    dut._log.info(f"clips checked per mode: {seen}")
    assert seen[0] > 100 and seen[1] > 100
