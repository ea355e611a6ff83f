"""cocotb tests of mtp_out against the transmit model."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from mtp_model import fixed, transmit  # noqa: E402

LAT_OUT = 8
UNITY = 16384

# mtp_chain_cfg_t, most significant field first
CHAIN_FIELDS = [
    ("enable", 1),
    ("carriers", 102),
    ("cfr", 77),
    ("dpd", 26),
    ("out_gain", 16),
    ("out_ramp_step", 16),
    ("out_avg_window_log2", 4),
    ("out_avg_threshold", 32),
    ("out_peak_threshold", 32),
    ("out_protect_enable", 1),
    ("adapt", 57),
]
CHAIN_WIDTH = sum(width for _, width in CHAIN_FIELDS)


def pack_chain_cfg(values):
    word = 0
    for name, width in CHAIN_FIELDS:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), name
        word = (word << width) | value
    return word


def random_chain_cfg(rng, enable=None, gain=None):
    values = {name: rng.getrandbits(width) for name, width in CHAIN_FIELDS}
    if enable is not None:
        values["enable"] = int(enable)
    if gain is not None:
        values["out_gain"] = gain
    return values


def random_gain(rng):
    return rng.choice([0, UNITY, 65535, rng.randrange(65536), rng.randrange(UNITY - 2000, UNITY + 2000)])


def random_rails(rng, count):
    """Rails (i0, q0, i1, q1) per pair, mostly uniform, some at or near full scale."""
    rails = np.array([[rng.randrange(-32768, 32768) for _ in range(4)] for _ in range(count)], dtype=np.int64)
    for row in range(count):
        if rng.random() < 0.1:
            rails[row] = [rng.choice([-32768, 32767, -32767, 1, -1, 0]) for _ in range(4)]
    return rails


def pair_word(rails):
    i0, q0, i1, q1 = (int(v) for v in rails)
    return int(fixed.pack_pair(np.array([i0]), np.array([q0]), np.array([i1]), np.array([q1]))[0])


def reference(rails, markers, cfgs, rst):
    """Expected (dac_data, dac_valid, out_sat_event) in every cycle, from the transmit model.

    Inputs are per cycle. A pair driven in cycle c shows in cycle c + LAT_OUT if rst_n stays
    high from cycle c to c + LAT_OUT - 1, and a reset clears the loaded enable and gain.
    """
    cycles = len(rails)
    enable = 0
    gain = 0
    per_pair = []
    for c in range(cycles):
        if not rst[c]:
            enable = 0
            gain = 0
            per_pair.append((0, 0, 0))
            continue
        if markers[c]:
            enable = cfgs[c]["enable"]
            gain = cfgs[c]["out_gain"]
        if not enable:
            per_pair.append((0, 0, 0))
            continue
        i0, q0, i1, q1 = rails[c]
        g_i, g_q, sat = transmit.apply_gain(np.array([i0, i1]), np.array([q0, q1]), gain)
        word = pair_word([g_i[0], g_q[0], g_i[1], g_q[1]])
        per_pair.append((word, 1, int(sat[0]) | (int(sat[1]) << 1)))

    expected = []
    for m in range(cycles):
        c = m - LAT_OUT
        if c < 0 or not all(rst[c:m]):
            expected.append((0, 0, 0))
        else:
            expected.append(per_pair[c])
    return expected


async def run_cycles(dut, rails, markers, cfgs, rst):
    """Drive one value per cycle at the falling edge and read the outputs of that cycle first."""
    observed = []
    for c in range(len(rails)):
        await FallingEdge(dut.clk)
        observed.append((int(dut.dac_data.value), int(dut.dac_valid.value), int(dut.out_sat_event.value)))
        dut.rst_n.value = int(rst[c])
        dut.din.value = (int(markers[c]) << 64) | pair_word(rails[c])
        dut.chain_cfg.value = pack_chain_cfg(cfgs[c])
    return observed


async def start(dut):
    assert len(dut.chain_cfg) == CHAIN_WIDTH, f"chain_cfg is {len(dut.chain_cfg)} bits, expected {CHAIN_WIDTH}"
    dut.rst_n.value = 0
    dut.din.value = 0
    dut.chain_cfg.value = 0
    # Reset is applied before the first clock edge, so that no assertion samples the random initial state
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 2)


def compare(dut, expected, observed, skip=0):
    mismatches = [
        (m, exp, obs) for m, (exp, obs) in enumerate(zip(expected, observed)) if m >= skip and exp != obs
    ]
    for m, exp, obs in mismatches[:10]:
        dut._log.error(
            "cycle %d: expected data %016x valid %d sat %d, got data %016x valid %d sat %d", m, *exp, *obs
        )
    assert not mismatches, f"{len(mismatches)} mismatching cycles"


def marker_times(rng, cycles, first, gap_lo, gap_hi):
    times = []
    c = first
    while c < cycles:
        times.append(c)
        c += rng.randrange(gap_lo, gap_hi)
    return times


def stream(rng, cycles, marker_at, cfg_at_marker):
    """Per-cycle inputs. The configuration changes in every cycle, and only the marker cycle counts."""
    rails = random_rails(rng, cycles)
    markers = [int(c in marker_at) for c in range(cycles)]
    cfgs = [cfg_at_marker(c) if c in marker_at else random_chain_cfg(rng) for c in range(cycles)]
    return rails, markers, cfgs


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_commits(dut):
    """Random pairs and commits with random gain and enable, every cycle against the model."""
    rng = random.Random(11)
    await start(dut)
    cycles = 3000
    marker_at = set(marker_times(rng, cycles, 20, LAT_OUT, 80))
    rails, markers, cfgs = stream(
        rng,
        cycles,
        marker_at,
        lambda c: random_chain_cfg(rng, enable=rng.random() < 0.75, gain=random_gain(rng)),
    )
    rst = [0] * 5 + [1] * (cycles - 5)
    observed = await run_cycles(dut, rails, markers, cfgs, rst)
    expected = reference(rails, markers, cfgs, rst)
    compare(dut, expected, observed)

    valid_cycles = sum(e[1] for e in expected)
    sat_count = sum(bin(e[2]).count("1") for e in expected)
    observed_sat = sum(bin(o[2]).count("1") for o in observed)
    dut._log.info("%d valid cycles, %d saturated samples", valid_cycles, sat_count)
    assert observed_sat == sat_count
    assert 0 < valid_cycles < cycles - 100, "stimulus did not mix enabled and disabled spans"
    assert sat_count > 0, "stimulus did not saturate"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def rounding_and_saturation(dut):
    """Boundary products around the rounding step and the 16-bit limits."""
    await start(dut)
    cases = [
        (UNITY, [32767, -32768, 0, -1]),
        (UNITY + 1, [32767, -32768, 16383, -16384]),
        (8192, [-1, 1, -3, 3]),
        (8193, [-1, 1, -32768, 32767]),
        (65535, [32767, -32768, 16384, -16384]),
        (65535, [8192, -8193, 8191, -8192]),
        (0, [32767, -32768, 12345, -1]),
        (1, [8191, 8192, -8192, -8193]),
    ]
    rails, markers, cfgs, expected_sat = [], [], [], []
    for gain, values in cases:
        cfg = {name: 0 for name, _ in CHAIN_FIELDS}
        cfg.update(enable=1, out_gain=gain)
        for index in range(LAT_OUT):
            rails.append(values if index % 2 == 0 else values[2:] + values[:2])
            markers.append(int(index == 0))
            cfgs.append(cfg)
    tail = LAT_OUT + 2
    rails += [[0, 0, 0, 0]] * tail
    markers += [0] * tail
    cfgs += [cfgs[-1]] * tail
    rails = np.array(rails, dtype=np.int64)
    lead = 4
    rails = np.concatenate([np.zeros((lead, 4), dtype=np.int64), rails])
    markers = [0] * lead + markers
    cfgs = [cfgs[0]] * lead + cfgs
    rst = [0] * 2 + [1] * (len(rails) - 2)

    observed = await run_cycles(dut, rails, markers, cfgs, rst)
    expected = reference(rails, markers, cfgs, rst)
    compare(dut, expected, observed)

    # A few values worked by hand from y = sat16(round(x * G, 14))
    first = lead + LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[first][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (32767, -32768, 0, -1)
    start_g1 = first + LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[start_g1][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (32767, -32768, 16384, -16385)
    assert observed[start_g1][2] == 0b01
    start_half = first + 2 * LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[start_half][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (0, 1, -1, 2)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def disabled_chain(dut):
    """A disabled chain drives zero with dac_valid low from exactly its marker pair."""
    rng = random.Random(23)
    await start(dut)
    cycles = 1200
    plan = {40: (0, 65535), 300: (1, 40000), 301 + LAT_OUT: (0, 65535), 700: (1, UNITY), 950: (0, UNITY)}

    def at_marker(c):
        enable, gain = plan[c]
        return random_chain_cfg(rng, enable=enable, gain=gain)

    rails, markers, cfgs = stream(rng, cycles, set(plan), at_marker)
    rails[:] = rng.choice([32767, -32768])
    rails[::3] = -32768
    rst = [0] * 3 + [1] * (cycles - 3)
    observed = await run_cycles(dut, rails, markers, cfgs, rst)
    expected = reference(rails, markers, cfgs, rst)
    compare(dut, expected, observed)

    for m in range(cycles):
        enabled_span = 300 + LAT_OUT <= m < 301 + 2 * LAT_OUT or 700 + LAT_OUT <= m < 950 + LAT_OUT
        assert observed[m][1] == int(enabled_span), f"cycle {m}: dac_valid {observed[m][1]}"
        if not enabled_span:
            assert observed[m][0] == 0 and observed[m][2] == 0, f"cycle {m}: data or event while disabled"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_stream(dut):
    """Resets of one to five cycles during traffic, with commits right after the release."""
    rng = random.Random(37)
    await start(dut)
    cycles = 2500
    rst = [1] * cycles
    rst[0:4] = [0] * 4
    releases = []
    for start_cycle in (400, 403 + LAT_OUT, 900, 1500, 1504, 2100):
        length = rng.randrange(1, 6)
        rst[start_cycle : start_cycle + length] = [0] * length
        releases.append(start_cycle + length)
    # Commits in the first cycle after three of the releases, then random ones that keep their distance
    spaced = set(releases[:3])
    for c in marker_times(rng, cycles, 10, LAT_OUT, 60):
        if all(abs(c - other) >= LAT_OUT for other in spaced):
            spaced.add(c)
    rails, markers, cfgs = stream(
        rng,
        cycles,
        set(spaced),
        lambda c: random_chain_cfg(rng, enable=rng.random() < 0.8, gain=random_gain(rng)),
    )
    observed = await run_cycles(dut, rails, markers, cfgs, rst)
    expected = reference(rails, markers, cfgs, rst)
    compare(dut, expected, observed)

    for r in releases:
        assert all(observed[m][1] == 0 and observed[m][0] == 0 for m in range(r - 1, r + LAT_OUT)), (
            f"output not cleared after the reset released in cycle {r}"
        )
