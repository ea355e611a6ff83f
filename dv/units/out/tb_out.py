"""cocotb tests of mtp_out against a clock model written from the transmit specification."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from mtp_model import fixed  # noqa: E402
from out_model import LAT_OUT, UNITY, pack_rails, reference  # noqa: E402

CLOCK_PS = 2712
HALF_PS = CLOCK_PS // 2
# Clocks from the pin changing, or from an over-power pair leaving the predistorter, to a zero output
FAULT_BOUND = 16

# mtp_chain_cfg_t, most significant field first
CHAIN_FIELDS = [
    ("enable", 1),
    ("wide", 1),
    ("carriers", 102),
    ("cfr", 91),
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

STATUS_FAULT, STATUS_PIN, STATUS_PEAK, STATUS_AVG = 1, 2, 4, 8

# Rails (i0, q0, i1, q1) and the number of saturated samples at a gain of 2.0. The limits are
# 16383 and -16384, which scale to 32766 and -32768 and stay in range.
SAT_GAIN = 2 * UNITY
SAT_PATTERN = [
    ([1000, -1000, 2000, -2000], 0),
    ([100, 100, 20000, 100], 1),
    ([20000, 100, 100, 100], 1),
    ([20000, 100, 100, -20000], 2),
    ([100, 100, 100, -16385], 1),
    ([100, -16385, 100, 100], 1),
    ([16383, -16384, 16383, -16384], 0),
    ([16384, 16384, -16385, -16385], 2),
]


def pack_chain_cfg(values):
    word = 0
    for name, width in CHAIN_FIELDS:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), name
        word = (word << width) | value
    return word


def random_chain_cfg(rng, enable=None, gain=None, **fields):
    values = {name: rng.getrandbits(width) for name, width in CHAIN_FIELDS}
    if enable is not None:
        values["enable"] = int(enable)
    if gain is not None:
        values["out_gain"] = gain
    values.update(fields)
    return values


def quiet_cfg(**fields):
    """Every field zero, so no ramp and no protection, unless given."""
    values = {name: 0 for name, _ in CHAIN_FIELDS}
    values.update(fields)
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
    return pack_rails([int(v) for v in rails])


def pin_levels(changes):
    """Pin level at the rising edge inside each cycle."""
    levels = []
    level = 0
    pending = None
    for change in changes:
        if pending is not None:
            level, pending = pending, None
        if change is not None:
            if change[1] < HALF_PS:
                level = change[0]
            else:
                pending = change[0]
        levels.append(level)
    return levels


class Stimulus:
    """Per-cycle inputs. Pin changes are (level, offset in ps after the falling edge) per cycle."""

    def __init__(self, rails, markers, cfgs, rst):
        self.rails = rails
        self.markers = markers
        self.cfgs = cfgs
        self.rst = rst
        cycles = len(rails)
        self.pin_changes = [None] * cycles
        self.clear = [0] * cycles

    def set_pin(self, cycle, level, offset):
        # Offsets next to the rising edge would race it
        assert 0 < offset < CLOCK_PS and abs(offset - HALF_PS) > 2
        self.pin_changes[cycle] = (level, offset)

    def change_clock(self, cycle):
        """Clock index (as observed) in which a change scheduled in this cycle happens."""
        return cycle if self.pin_changes[cycle][1] < HALF_PS else cycle + 1

    def pin_at_edge(self):
        return pin_levels(self.pin_changes)

    def expected(self):
        return reference(self.rails, self.markers, self.cfgs, self.rst, self.pin_at_edge(), self.clear)


async def pin_later(dut, level, offset):
    await Timer(offset, unit="ps")
    dut.pa_fault.value = level


def read_outputs(dut):
    return (
        int(dut.dac_data.value),
        int(dut.dac_valid.value),
        int(dut.out_sat_event.value),
        int(dut.pa_en.value),
        int(dut.pa_ramp.value),
        int(dut.pa_status.value),
        int(dut.pa_fault_set.value),
    )


async def run(dut, stim):
    """Drive one value per cycle at the falling edge and read the outputs of that cycle first."""
    observed = []
    for c in range(len(stim.rails)):
        await FallingEdge(dut.clk)
        observed.append(read_outputs(dut))
        dut.rst_n.value = int(stim.rst[c])
        dut.din.value = (int(stim.markers[c]) << 64) | pair_word(stim.rails[c])
        dut.chain_cfg.value = pack_chain_cfg(stim.cfgs[c])
        dut.pa_clear.value = stim.clear[c]
        if stim.pin_changes[c] is not None:
            cocotb.start_soon(pin_later(dut, *stim.pin_changes[c]))
    return observed


async def start(dut):
    assert len(dut.chain_cfg) == CHAIN_WIDTH, f"chain_cfg is {len(dut.chain_cfg)} bits, expected {CHAIN_WIDTH}"
    dut.rst_n.value = 0
    dut.din.value = 0
    dut.chain_cfg.value = 0
    dut.pa_fault.value = 0
    dut.pa_clear.value = 0
    dut.link_in.value = 0
    # Reset is applied before the first clock edge, so that no assertion samples the random initial state
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.clk, 2)


OUTPUT_NAMES = ["data", "valid", "sat", "pa_en", "pa_ramp", "status", "fault_set"]


def compare(dut, stim, observed):
    expected = [e.as_tuple() for e in stim.expected()]
    mismatches = [(m, exp, obs) for m, (exp, obs) in enumerate(zip(expected, observed)) if exp != obs]
    for m, exp, obs in mismatches[:10]:
        diff = ", ".join(
            f"{name} {e:#x}/{o:#x}" for name, e, o in zip(OUTPUT_NAMES, exp, obs) if e != o
        )
        dut._log.error("cycle %d: expected/got %s", m, diff)
    assert not mismatches, f"{len(mismatches)} mismatching cycles"
    return expected


def marker_times(rng, cycles, first, gap_lo, gap_hi):
    times = []
    c = first
    while c < cycles:
        times.append(c)
        c += rng.randrange(gap_lo, gap_hi)
    return times


def held_cfgs(cycles, plan):
    """Configuration of each cycle, held from one planned marker to the next."""
    cfgs = []
    current = quiet_cfg()
    for c in range(cycles):
        if c in plan:
            current = plan[c]
        cfgs.append(current)
    return cfgs


def reset_pulses(cycles, starts, length):
    """Reset over the first four cycles and for length cycles from each start."""
    rst = [1] * cycles
    rst[0:4] = [0] * 4
    for start in starts:
        rst[start : start + length] = [0] * length
    return rst


def pin_phase(rng):
    """Offset of a pin change, kept clear of the rising edge."""
    return rng.choice([rng.randrange(1, HALF_PS - 3), rng.randrange(HALF_PS + 3, CLOCK_PS)])


def toggle_pin(rng, set_pin, first, cycles):
    """Pin pulses of random length and spacing up to 40 cycles before the end."""
    c = first
    level = 0
    while c < cycles - 40:
        level ^= 1
        set_pin(c, level, pin_phase(rng))
        c += rng.randrange(20, 400) if level else rng.randrange(100, 800)


def random_clears(rng, clear):
    for c in range(len(clear)):
        if rng.random() < 0.01:
            clear[c] = 1


def latch_causes(statuses):
    """Latches by pin, peak and average detector in a run of pa_status values."""
    causes = [0, 0, 0]
    for m in range(1, len(statuses)):
        for index, bit in enumerate((STATUS_PIN, STATUS_PEAK, STATUS_AVG)):
            if statuses[m] & bit and not statuses[m - 1] & bit:
                causes[index] += 1
    return causes


def stream(rng, cycles, marker_at, cfg_at_marker, rst=None):
    """The configuration changes in every cycle, and only the marker cycle counts."""
    rails = random_rails(rng, cycles)
    markers = [int(c in marker_at) for c in range(cycles)]
    cfgs = [cfg_at_marker(c) if c in marker_at else random_chain_cfg(rng) for c in range(cycles)]
    return Stimulus(rails, markers, cfgs, rst if rst is not None else [0] * 5 + [1] * (cycles - 5))


def constant_stream(cycles, rails, plan, rst_cycles=3):
    """Constant rails and markers with fixed configurations at the given cycles."""
    cfgs = held_cfgs(cycles, plan)
    markers = [int(c in plan) for c in range(cycles)]
    rails = np.array([rails] * cycles, dtype=np.int64)
    return Stimulus(rails, markers, cfgs, [0] * rst_cycles + [1] * (cycles - rst_cycles))


# Gain path, with protection off at every marker


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_commits(dut):
    """Random pairs and commits with random gain, enable and ramp step, every cycle against the model."""
    rng = random.Random(11)
    await start(dut)
    cycles = 3000
    marker_at = set(marker_times(rng, cycles, 20, LAT_OUT, 80))
    stim = stream(
        rng,
        cycles,
        marker_at,
        lambda c: random_chain_cfg(
            rng,
            enable=rng.random() < 0.75,
            gain=random_gain(rng),
            out_ramp_step=rng.choice([0, 0, rng.randrange(1, 4096), rng.randrange(65536)]),
            out_protect_enable=0,
        ),
    )
    observed = await run(dut, stim)
    expected = compare(dut, stim, observed)

    valid_cycles = sum(e[1] for e in expected)
    sat_count = sum(e[2] for e in expected)
    ramping = sum(1 for e in expected if e[1] and 0 < e[4] < UNITY)
    dut._log.info("%d valid cycles, %d saturated samples, %d ramping", valid_cycles, sat_count, ramping)
    assert 0 < valid_cycles < cycles - 100, "stimulus did not mix enabled and disabled spans"
    assert sat_count > 0, "stimulus did not saturate"
    assert ramping > 0, "stimulus did not ramp"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def rounding_and_saturation(dut):
    """Boundary products around the rounding step and the 16-bit limits, at unity ramp."""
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
    rails, markers, cfgs = [], [], []
    for gain, values in cases:
        cfg = quiet_cfg(enable=1, out_gain=gain)
        for index in range(LAT_OUT):
            rails.append(values if index % 2 == 0 else values[2:] + values[:2])
            markers.append(int(index == 0))
            cfgs.append(cfg)
    tail = LAT_OUT + 2
    rails += [[0, 0, 0, 0]] * tail
    markers += [0] * tail
    cfgs += [cfgs[-1]] * tail
    lead = 4
    rails = np.concatenate([np.zeros((lead, 4), dtype=np.int64), np.array(rails, dtype=np.int64)])
    markers = [0] * lead + markers
    cfgs = [cfgs[0]] * lead + cfgs
    stim = Stimulus(rails, markers, cfgs, [0] * 2 + [1] * (len(rails) - 2))

    observed = await run(dut, stim)
    compare(dut, stim, observed)

    # A few values worked by hand from y = sat16(round(x * G, 14))
    head = lead + LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[head][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (32767, -32768, 0, -1)
    start_g1 = head + LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[start_g1][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (32767, -32768, 16384, -16385)
    # Sample 0 alone saturates, then sample 1 alone
    assert observed[start_g1][2] == 1 and observed[start_g1 + 1][2] == 1
    start_half = head + 2 * LAT_OUT
    i0, q0, i1, q1 = fixed.unpack_pair([observed[start_half][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (0, 1, -1, 2)


def sat_schedule(first, pairs, offset=0):
    """SAT_PATTERN from cycle first, rotated by offset: rails per input cycle, count per port clock."""
    rails, counts = {}, {}
    for k in range(pairs):
        values, count = SAT_PATTERN[(k + offset) % len(SAT_PATTERN)]
        rails[first + k] = values
        counts[first + k + LAT_OUT] = count
    return rails, counts


def check_sat_model(expected, counts, label=""):
    """The model must give the hand-worked count of every pattern clock and zero elsewhere."""
    for m, exp in enumerate(expected):
        assert exp[2] == counts.get(m, 0), f"{label}model gives {exp[2]} saturated samples in cycle {m}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def saturation_count(dut):
    """out_sat_event is the number of saturated samples of each pair: 1 for sample 0 or sample 1 alone, 2 for both."""
    await start(dut)
    first = 10
    pairs = 12 * len(SAT_PATTERN)
    cycles = first + pairs + LAT_OUT + 4
    # A ramp step of 300 keeps R below unity for the first 54 pattern clocks. The count is taken
    # on y1 before the ramp, so it must not change when R reaches unity.
    stim = constant_stream(cycles, [0, 0, 0, 0], {first: quiet_cfg(enable=1, out_gain=SAT_GAIN, out_ramp_step=300)})
    rails, counts = sat_schedule(first, pairs)
    for c, values in rails.items():
        stim.rails[c] = values
    check_sat_model([e.as_tuple() for e in stim.expected()], counts)

    observed = await run(dut, stim)
    compare(dut, stim, observed)

    ramps = [observed[m][4] for m in counts]
    assert any(0 < ramp < UNITY for ramp in ramps) and UNITY in ramps, "pattern did not span the ramp"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def disabled_chain(dut):
    """A disabled chain drives zero with dac_valid and pa_en low from exactly its marker pair."""
    rng = random.Random(23)
    await start(dut)
    cycles = 1200
    plan = {40: (0, 65535), 300: (1, 40000), 301 + LAT_OUT: (0, 65535), 700: (1, UNITY), 950: (0, UNITY)}

    def at_marker(c):
        enable, gain = plan[c]
        return random_chain_cfg(rng, enable=enable, gain=gain, out_protect_enable=0)

    stim = stream(rng, cycles, set(plan), at_marker, rst=[0] * 3 + [1] * (cycles - 3))
    stim.rails[:] = rng.choice([32767, -32768])
    stim.rails[::3] = -32768
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    for m in range(cycles):
        enabled_span = 300 + LAT_OUT <= m < 301 + 2 * LAT_OUT or 700 + LAT_OUT <= m < 950 + LAT_OUT
        assert observed[m][1] == int(enabled_span), f"cycle {m}: dac_valid {observed[m][1]}"
        if not enabled_span:
            assert observed[m][0] == 0 and observed[m][2] == 0, f"cycle {m}: data or event while disabled"
            assert observed[m][3] == 0 and observed[m][4] == 0, f"cycle {m}: pa_en or ramp while disabled"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_stream(dut):
    """Resets of one to five cycles during traffic and faults, with commits right after the release."""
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
    stim = stream(
        rng,
        cycles,
        set(spaced),
        lambda c: random_chain_cfg(
            rng,
            enable=rng.random() < 0.8,
            gain=random_gain(rng),
            out_ramp_step=rng.choice([0, rng.randrange(1, 2048)]),
            out_protect_enable=0,
        ),
        rst=rst,
    )
    # The pin is high across two of the resets, so a latched fault must clear with reset
    stim.set_pin(880, 1, 700)
    stim.set_pin(1000, 0, 2000)
    stim.set_pin(1480, 1, 100)
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    for r in releases:
        assert all(observed[m][1] == 0 and observed[m][0] == 0 for m in range(r - 1, r + LAT_OUT)), (
            f"output not cleared after the reset released in cycle {r}"
        )
        assert observed[r][5] == 0, f"fault status not cleared by the reset released in cycle {r}"


# Ramp


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def ramp_up(dut):
    """The ramp rises by its step from the first enabled pair, is unity at once with step 0, and is 0 when disabled."""
    await start(dut)
    rails = [12000, -9000, -32768, 32767]
    plan = {
        10: quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=300),
        200: quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=5000),
        300: quiet_cfg(enable=0, out_gain=UNITY, out_ramp_step=5000),
        320: quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=5000),
        400: quiet_cfg(enable=0),
        420: quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=0),
        500: quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=65535),
    }
    stim = constant_stream(560, rails, plan)
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    # Step 300: 300, 600, ... 16200, then clamped to unity
    head = 10 + LAT_OUT
    ramps = [observed[head + k][4] for k in range(56)]
    assert ramps == [300 * (k + 1) for k in range(54)] + [UNITY, UNITY], ramps
    assert observed[head - 1][4] == 0 and observed[head - 1][3] == 0
    assert all(observed[head + k][3] == 1 for k in range(56))
    # y = round(y1 * R, 14) on the first ramped pair, worked by hand: round(12000 * 300 / 16384) = 220
    i0, q0, i1, q1 = fixed.unpack_pair([observed[head][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == (220, -165, -600, 600)
    # A commit of a new step keeps the ramp at unity
    assert all(observed[m][4] == UNITY for m in range(200 + LAT_OUT, 300 + LAT_OUT))
    # Disabled, then enabled again from zero
    assert all(observed[m][4] == 0 and observed[m][3] == 0 for m in range(300 + LAT_OUT, 320 + LAT_OUT))
    assert [observed[320 + LAT_OUT + k][4] for k in range(5)] == [5000, 10000, 15000, UNITY, UNITY]
    # Step 0 gives unity in the first enabled clock
    assert observed[420 + LAT_OUT][4] == UNITY and observed[420 + LAT_OUT - 1][4] == 0
    i0, q0, i1, q1 = fixed.unpack_pair([observed[420 + LAT_OUT][0]])
    assert (int(i0[0]), int(q0[0]), int(i1[0]), int(q1[0])) == tuple(rails)


# Detectors, latch and clear


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def peak_detector(dut):
    """A sample above the peak threshold latches, ramps down, and relatches on a clear while it persists."""
    await start(dut)
    cycles = 700
    # Sample power 20000^2 + 10000^2 = 5e8; the threshold equals it, so nothing trips at first
    quiet = [20000, 10000, 10000, 20000]
    loud = [20000, 10001, 10000, 20000]
    threshold = 20000**2 + 10000**2
    cfg = quiet_cfg(
        enable=1,
        out_gain=UNITY,
        out_ramp_step=2048,
        out_protect_enable=1,
        out_peak_threshold=threshold,
        out_avg_threshold=0xFFFFFFFF,
    )
    stim = constant_stream(cycles, quiet, {10: cfg})
    loud_at = 100
    for c in range(loud_at, 300):
        stim.rails[c] = loud
    stim.clear[200] = 1
    stim.clear[400] = 1
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    # Below or at the threshold: ramped to unity, no fault
    assert observed[loud_at + LAT_OUT - 1][4] == UNITY and observed[loud_at + LAT_OUT - 1][5] == 0
    # The first loud pair is at the port in t0 and is the cause of that clock. The latch shows
    # from t0 + 1, and R falls from t0 + 4 in four steps.
    t0 = loud_at + LAT_OUT
    assert observed[t0][5] == 0
    assert observed[t0 + 1][5] == STATUS_FAULT | STATUS_PEAK
    assert observed[t0 + 1][6] == 1 and observed[t0 + 2][6] == 0
    assert [observed[t0 + 3 + k][4] for k in range(5)] == [UNITY, 12288, 8192, 4096, 0]
    assert observed[t0 + 6][3] == 1 and observed[t0 + 7][3] == 0
    assert observed[t0 + 6][0] != 0 and observed[t0 + 7][0] == 0
    bound = loud_at + FAULT_BOUND
    assert all(observed[m][0] == 0 for m in range(bound, 200)), "output not zero within the bound"
    # A clear while the samples still trip relatches at once and raises the interrupt again
    assert all(observed[m][5] == STATUS_FAULT | STATUS_PEAK for m in range(t0 + 1, 300 + LAT_OUT + 1))
    assert observed[201][6] == 1
    assert all(observed[m][4] == 0 for m in range(t0 + 7, 404))
    # After the last loud pair the fault stays latched until the clear in 400, then R rises by
    # 2048 from three clocks after the latch clears
    assert observed[401][5] == 0
    assert [observed[404 + k][4] for k in range(9)] == [2048 * (k + 1) for k in range(8)] + [UNITY]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def average_detector(dut):
    """The block mean against its threshold, at block ends counted from reset, for windows 3 and 0."""
    await start(dut)
    cycles = 900
    rst_cycles = 3
    # Sample powers 3000^2 + 4000^2 = 25e6 and 1000^2 = 1e6 alternate by sample, so the mean of a
    # block is (25e6 + 1e6) / 2 = 13e6 for every window, and a window-0 block equals one pair.
    rails = [3000, 4000, 1000, 0]
    mean = (25_000_000 + 1_000_000) // 2
    def cfg(window, threshold):
        return quiet_cfg(
            enable=1,
            out_gain=UNITY,
            out_protect_enable=1,
            out_avg_window_log2=window,
            out_avg_threshold=threshold,
            out_peak_threshold=0xFFFFFFFF,
        )

    # The block that ends the change from window 3 to window 0 holds the six pairs since the
    # last window-3 block end, so its mean is 6 * mean and equals its threshold.
    plan = {
        10: cfg(3, mean),
        200: cfg(3, mean - 1),
        440: cfg(0, 6 * mean),
        500: cfg(0, mean),
        600: cfg(0, mean - 1),
    }
    stim = constant_stream(cycles, rails, plan, rst_cycles=rst_cycles)
    stim.clear[480] = 1
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    # Observed index m is clock m - rst_cycles. The first block ending after the new threshold
    # applies from clock 200 + LAT_OUT - rst_cycles = 205 is clock 207 (7 mod 8).
    assert all(observed[m][5] == 0 for m in range(200 + LAT_OUT))
    # The block end is the cause of the next clock, so the latch shows two clocks after it, and
    # the output is zero eight clocks after it, 16 clocks after its last pair left the input.
    end = 207 + rst_cycles
    assert observed[end + 1][5] == 0 and observed[end + 2][5] == STATUS_FAULT | STATUS_AVG
    assert observed[end + 2][6] == 1
    assert observed[end + 4][4] == UNITY and observed[end + 5][4] == 12288
    assert observed[end + 8][0] == 0 and observed[end + 7][0] != 0
    assert end + 8 == end - LAT_OUT + FAULT_BOUND
    # Cleared in 480, then each window-0 block trips from the commit in 600 onward
    assert all(observed[m][5] == 0 for m in range(482, 600 + LAT_OUT + 2))
    assert observed[600 + LAT_OUT + 2][5] == STATUS_FAULT | STATUS_AVG


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pin_fault_random_phase(dut):
    """The pin rises at a random phase, the output is zero within 16 clocks, and a clear relatches while it is high."""
    rng = random.Random(41)
    await start(dut)
    trials = 12
    span = 160
    cycles = 60 + trials * span
    cfg = quiet_cfg(enable=1, out_gain=UNITY + 1000, out_ramp_step=rng.randrange(500, 3000))
    stim = constant_stream(cycles, [0, 0, 0, 0], {20: cfg})
    stim.rails = random_rails(rng, cycles)
    rises = []
    for k in range(trials):
        base = 60 + k * span
        rise = base + rng.randrange(0, 10)
        stim.set_pin(rise, 1, pin_phase(rng))
        # Clear while the pin is high, then release the pin and clear again
        stim.clear[rise + 40] = 1
        fall = rise + 60
        stim.set_pin(fall, 0, rng.randrange(1, CLOCK_PS - 1) if rng.random() < 0.5 else 200)
        stim.clear[fall + 5] = 1
        rises.append((rise, fall))
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    for rise, fall in rises:
        changed = stim.change_clock(rise)
        assert all(observed[m][0] == 0 for m in range(changed + FAULT_BOUND, fall + 5)), (
            f"pin rising in clock {changed}: output not zero within {FAULT_BOUND} clocks"
        )
        assert observed[changed + FAULT_BOUND][3] == 0
        assert observed[rise + 41][5] == STATUS_FAULT | STATUS_PIN and observed[rise + 41][6] == 1
        assert observed[fall + 10][5] == 0
        assert observed[fall + 40][4] > 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_protection(dut):
    """Random commits, thresholds near the signal power, pin changes, clears and resets, against the model."""
    rng = random.Random(53)
    await start(dut)
    cycles = 8000
    rst = reset_pulses(cycles, (2500, 6100), 3)
    marker_at = [c for c in marker_times(rng, cycles, 15, LAT_OUT, 300) if rst[c]]

    def at_marker(c):
        typical = rng.randrange(1 << 26, 1 << 31)
        return random_chain_cfg(
            rng,
            enable=rng.random() < 0.9,
            gain=rng.choice([UNITY, rng.randrange(4000, 30000)]),
            out_ramp_step=rng.choice([0, rng.randrange(1, 3000), rng.randrange(65536)]),
            out_protect_enable=int(rng.random() < 0.7),
            out_avg_window_log2=rng.randrange(16),
            out_avg_threshold=rng.choice([typical >> 2, typical, 0xFFFFFFFF, rng.getrandbits(32)]),
            out_peak_threshold=rng.choice([typical, 0x7FFFFFFF, 0xFFFFFFFF, rng.getrandbits(32)]),
        )

    stim = stream(rng, cycles, set(marker_at), at_marker, rst=rst)
    # Quieter rails, so that thresholds near the typical power trip only now and then
    for c in range(cycles):
        scale = rng.choice([1, 2, 4, 8])
        stim.rails[c] = stim.rails[c] // scale
    toggle_pin(rng, stim.set_pin, 100, cycles)
    random_clears(rng, stim.clear)
    observed = await run(dut, stim)
    expected = compare(dut, stim, observed)

    causes = latch_causes([e[5] for e in expected])
    dut._log.info("latches by pin, peak, average: %s", causes)
    assert all(causes), f"stimulus did not latch by every cause: {causes}"
    assert sum(1 for e in expected if e[1] and 0 < e[4] < UNITY) > 0, "stimulus did not ramp"
