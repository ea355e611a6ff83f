"""cocotb tests of a lead and a partner output stage linked as a wide pair, against the clock model."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from out_model import LAT_OUT, UNITY, HalfInputs, reference_halves  # noqa: E402
from tb_out import (  # noqa: E402
    CLOCK_PS,
    FAULT_BOUND,
    HALF_PS,
    OUTPUT_NAMES,
    SAT_GAIN,
    SAT_PATTERN,
    STATUS_FAULT,
    STATUS_AVG,
    STATUS_PEAK,
    STATUS_PIN,
    check_sat_model,
    held_cfgs,
    latch_causes,
    marker_times,
    pack_chain_cfg,
    pair_word,
    pin_levels,
    pin_phase,
    quiet_cfg,
    random_chain_cfg,
    random_clears,
    random_gain,
    random_rails,
    reset_pulses,
    sat_schedule,
    toggle_pin,
)

HALVES = ("lead", "partner")
DATA, VALID, SAT, PA_EN, PA_RAMP, STATUS, FAULT_SET = range(7)


class PairStimulus:
    """Per-cycle inputs of both halves. Markers and reset are shared, as at the top level."""

    def __init__(self, rails, markers, cfgs, rst):
        self.rails = rails
        self.markers = markers
        self.cfgs = cfgs
        self.rst = rst
        cycles = len(markers)
        self.pin_changes = {half: [None] * cycles for half in HALVES}
        self.clear = {half: [0] * cycles for half in HALVES}

    def cycles(self):
        return len(self.markers)

    def set_pin(self, half, cycle, level, offset):
        # Offsets next to the rising edge would race it
        assert 0 < offset < CLOCK_PS and abs(offset - HALF_PS) > 2
        self.pin_changes[half][cycle] = (level, offset)

    def change_clock(self, half, cycle):
        """Observed index of the clock in which a change scheduled in this cycle happens."""
        return cycle if self.pin_changes[half][cycle][1] < HALF_PS else cycle + 1

    def pin_at_edge(self, half):
        return pin_levels(self.pin_changes[half])

    def expected(self):
        inputs = [
            HalfInputs(self.rails[half], self.markers, self.cfgs[half], self.rst, self.pin_at_edge(half),
                       self.clear[half])
            for half in HALVES
        ]
        lead, partner = reference_halves(*inputs)
        return {"lead": [e.as_tuple() for e in lead], "partner": [e.as_tuple() for e in partner]}


def wide_cfgs(cycles, plan):
    """Both halves get the same configuration, as the configuration unit gives them in wide mode."""
    cfgs = held_cfgs(cycles, plan)
    return {"lead": cfgs, "partner": list(cfgs)}


def constant_pair(cycles, rails, plan, rst_cycles=3):
    markers = [int(c in plan) for c in range(cycles)]
    return PairStimulus(
        {half: np.array([rails[half]] * cycles, dtype=np.int64) for half in HALVES},
        markers,
        wide_cfgs(cycles, plan),
        [0] * rst_cycles + [1] * (cycles - rst_cycles),
    )


async def pin_later(signal, level, offset):
    await Timer(offset, unit="ps")
    signal.value = level


def read_half(dut, half):
    return tuple(
        int(getattr(dut, f"{half}_{name}").value)
        for name in ("dac_data", "dac_valid", "out_sat_event", "pa_en", "pa_ramp", "pa_status", "pa_fault_set")
    )


async def start(dut):
    dut.rst_n.value = 0
    for half in HALVES:
        getattr(dut, f"{half}_din").value = 0
        getattr(dut, f"{half}_cfg").value = 0
        getattr(dut, f"{half}_pa_fault").value = 0
        getattr(dut, f"{half}_pa_clear").value = 0
    # Reset is applied before the first clock edge, so that no assertion samples the random initial state
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.clk, 2)


async def run(dut, stim):
    """Drive one value per cycle at the falling edge and read the outputs of that cycle first."""
    observed = {half: [] for half in HALVES}
    for c in range(stim.cycles()):
        await FallingEdge(dut.clk)
        for half in HALVES:
            observed[half].append(read_half(dut, half))
        dut.rst_n.value = int(stim.rst[c])
        for half in HALVES:
            getattr(dut, f"{half}_din").value = (int(stim.markers[c]) << 64) | pair_word(stim.rails[half][c])
            getattr(dut, f"{half}_cfg").value = pack_chain_cfg(stim.cfgs[half][c])
            getattr(dut, f"{half}_pa_clear").value = stim.clear[half][c]
            change = stim.pin_changes[half][c]
            if change is not None:
                cocotb.start_soon(pin_later(getattr(dut, f"{half}_pa_fault"), *change))
    return observed


def compare(dut, stim, observed):
    expected = stim.expected()
    total = 0
    for half in HALVES:
        mismatches = [
            (m, exp, obs) for m, (exp, obs) in enumerate(zip(expected[half], observed[half])) if exp != obs
        ]
        for m, exp, obs in mismatches[:10]:
            diff = ", ".join(f"{name} {e:#x}/{o:#x}" for name, e, o in zip(OUTPUT_NAMES, exp, obs) if e != o)
            dut._log.error("%s cycle %d: expected/got %s", half, m, diff)
        total += len(mismatches)
    assert not total, f"{total} mismatching cycles"
    return expected


def first_zero_from(observed, start, stop):
    """First index from which the DAC data of both halves stays zero up to stop."""
    last = start - 1
    for m in range(start, stop):
        if any(observed[half][m][DATA] != 0 for half in HALVES):
            last = m
    return last + 1


def partner_pins_quiet(observed, first, last):
    return all(observed["partner"][m][PA_EN] == 0 and observed["partner"][m][PA_RAMP] == 0 for m in range(first, last))


def wide_cfg(**fields):
    values = dict(enable=1, wide=1, out_gain=UNITY)
    values.update(fields)
    return quiet_cfg(**values)


# Fault timing of a wide chain


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_pin_fault(dut):
    """The lead's pin zeroes both halves within 16 clocks, at a random phase; the partner's pin does nothing."""
    rng = random.Random(61)
    await start(dut)
    trials = 10
    span = 160
    cycles = 60 + trials * span
    plan = {20: wide_cfg(out_gain=UNITY + 700, out_ramp_step=rng.randrange(500, 3000))}
    stim = constant_pair(cycles, {half: [0, 0, 0, 0] for half in HALVES}, plan)
    stim.rails = {half: random_rails(rng, cycles) for half in HALVES}

    rises = []
    for k in range(trials):
        base = 60 + k * span
        rise = base + rng.randrange(0, 10)
        stim.set_pin("lead", rise, 1, pin_phase(rng))
        stim.clear["lead"][rise + 40] = 1
        fall = rise + 60
        stim.set_pin("lead", fall, 0, pin_phase(rng))
        stim.clear["lead"][fall + 5] = 1
        rises.append((rise, fall))
        # The partner's pin toggles on its own, in and out of the lead's fault
        for toggle in range(base + 20, base + span - 10, rng.randrange(15, 40)):
            stim.set_pin("partner", toggle, 1 - (toggle // 7) % 2, pin_phase(rng))
        stim.clear["partner"][base + 90] = 1

    observed = await run(dut, stim)
    compare(dut, stim, observed)

    for rise, fall in rises:
        changed = stim.change_clock("lead", rise)
        zero = first_zero_from(observed, changed, fall + 5)
        took = zero - changed
        dut._log.info("lead pin changed in clock %d, both halves zero %d clocks later", changed, took)
        assert took <= FAULT_BOUND, f"pin changed in clock {changed}: output not zero within {FAULT_BOUND} clocks"
        assert observed["lead"][zero][PA_EN] == 0
        assert observed["lead"][rise + 41][STATUS] == STATUS_FAULT | STATUS_PIN
        assert observed["lead"][rise + 41][FAULT_SET] == 1
        assert observed["lead"][fall + 40][PA_RAMP] > 0
    assert all(observed["partner"][m][STATUS] == 0 and observed["partner"][m][FAULT_SET] == 0 for m in range(cycles))
    assert partner_pins_quiet(observed, 0, cycles)


async def over_power(dut, detector, loud_half):
    """Loud samples on one half only trip the wide chain; both halves reach zero within 16 clocks."""
    await start(dut)
    cycles = 400
    quiet = [3000, 4000, 1000, 0]
    loud = [30000, 4000, 1000, 0]
    # Sample powers 25e6 and 1e6 on both halves give a mean of 13e6 over the four samples
    if detector == "peak":
        cfg = wide_cfg(out_ramp_step=4000, out_protect_enable=1, out_peak_threshold=25_000_000,
                       out_avg_threshold=0xFFFFFFFF)
    else:
        cfg = wide_cfg(out_ramp_step=4000, out_protect_enable=1, out_peak_threshold=0xFFFFFFFF,
                       out_avg_window_log2=2, out_avg_threshold=13_000_000)
    stim = constant_pair(cycles, {half: quiet for half in HALVES}, {10: cfg})
    # The loud pair is also the last pair of a block, so both detectors measure from it
    loud_at = 102
    stim.rails[loud_half][loud_at] = loud
    stim.clear["lead"][250] = 1
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    status = STATUS_FAULT | (STATUS_PEAK if detector == "peak" else STATUS_AVG)
    t0 = loud_at + LAT_OUT
    assert all(observed["lead"][m][STATUS] == 0 for m in range(t0 + 1))
    if detector == "peak":
        latched = t0 + 1
    else:
        # The window is 4 clocks (16 samples) counted from reset, and the observed index runs 3
        # ahead of the clock, so clock t0 - 3 = 107 ends a block.
        assert (t0 - 3) % 4 == 3
        latched = t0 + 2
    assert observed["lead"][latched - 1][STATUS] == 0 and observed["lead"][latched][STATUS] == status
    assert observed["lead"][latched][FAULT_SET] == 1
    zero = first_zero_from(observed, loud_at, 250)
    took = zero - loud_at
    dut._log.info("%s over-power on the %s: both halves zero %d clocks after the pair left the input",
                  detector, loud_half, took)
    assert took == (15 if detector == "peak" else 16), took
    for half in HALVES:
        ramps = [observed[half][latched + 3 + k][DATA] != 0 for k in range(4)]
        assert ramps == [True] * 3 + [False], f"{half}: {ramps}"
    assert [observed["lead"][latched + 3 + k][PA_RAMP] for k in range(4)] == [12288, 8192, 4096, 0]
    assert observed["partner"][latched][STATUS] == 0
    assert partner_pins_quiet(observed, 0, cycles)
    # Cleared in 250 with no cause present, then both halves ramp up together
    assert observed["lead"][250][STATUS] == status and observed["lead"][251][STATUS] == 0
    assert observed["lead"][254][PA_RAMP] == 4000 and observed["lead"][253][PA_RAMP] == 0
    assert observed["lead"][300][DATA] != 0 and observed["partner"][300][DATA] != 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_peak_on_lead(dut):
    """A peak on sample 0 of the lead trips the wide chain."""
    await over_power(dut, "peak", "lead")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_peak_on_partner(dut):
    """A peak on sample 2 (the partner's sample 0) trips the wide chain."""
    await over_power(dut, "peak", "partner")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_average_on_lead(dut):
    """One loud pair of the lead lifts the four-sample block mean over its threshold."""
    await over_power(dut, "average", "lead")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_average_on_partner(dut):
    """One loud pair of the partner lifts the four-sample block mean over its threshold."""
    await over_power(dut, "average", "partner")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def full_scale_blocks(dut):
    """Full-scale samples for whole 32,768-clock blocks: a wide block sum of exactly 2^48, then normal ones of 2^47."""
    await start(dut)
    window = 15
    block = 1 << window
    rst_cycles = 3
    # G = 16384 keeps (-32768, -32768), so every sample has p = 2^31 and the mean equals 2^31
    # whenever a block is full. The peak detector never trips, since p is not above 2^32 - 1.
    full = [-32768, -32768, -32768, -32768]
    threshold = (1 << 31) - 1
    wide = wide_cfg(out_protect_enable=1, out_avg_window_log2=window, out_avg_threshold=threshold,
                    out_peak_threshold=0xFFFFFFFF)
    normal = dict(wide, wide=0)
    # Observed index m is clock m - 3, and the marker pair reaches the port LAT_OUT clocks later.
    # The first block misses its first LAT_OUT pairs and stays below the threshold. The second
    # is wide from end to end and the third normal from end to end. The partner's own detector
    # runs through the wide block on its two samples, and its event is the cause of the first
    # normal clock, where a partner's cause counts again, so both halves latch together.
    switch = 2 * block + rst_cycles - LAT_OUT
    cycles = 3 * block + rst_cycles + 8
    stim = constant_pair(cycles, {half: full for half in HALVES}, {rst_cycles: wide, switch: normal},
                         rst_cycles=rst_cycles)
    for half in HALVES:
        stim.clear[half][2 * block + 100] = 1
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    second_end = 2 * block - 1 + rst_cycles
    third_end = 3 * block - 1 + rst_cycles
    for half in HALVES:
        states = observed[half]
        assert all(states[m][STATUS] == 0 for m in range(second_end + 2)), f"{half}: the short first block tripped"
        assert states[second_end + 2][STATUS] == STATUS_FAULT | STATUS_AVG, half
        assert states[second_end + 2][FAULT_SET] == 1, half
        assert all(states[m][STATUS] == 0 for m in range(2 * block + 102, third_end + 2)), half
        assert states[third_end + 2][STATUS] == STATUS_FAULT | STATUS_AVG, half
        assert states[third_end + 2][FAULT_SET] == 1, half


# Saturation count


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_saturation_count(dut):
    """Each half's out_sat_event counts the saturated samples of its own DAC port, 0 to 2 per clock."""
    await start(dut)
    first = 10
    pairs = 12 * len(SAT_PATTERN)
    cycles = first + pairs + LAT_OUT + 4
    stim = constant_pair(cycles, {half: [0, 0, 0, 0] for half in HALVES},
                         {first: wide_cfg(out_gain=SAT_GAIN, out_ramp_step=300)})
    # The partner runs three steps ahead in the pattern. The two counts then differ in most
    # clocks, and a half that counted the other's samples, or all four, is caught.
    counts = {}
    for half, offset in (("lead", 0), ("partner", 3)):
        rails, counts[half] = sat_schedule(first, pairs, offset)
        for c, values in rails.items():
            stim.rails[half][c] = values
    expected = stim.expected()
    for half in HALVES:
        check_sat_model(expected[half], counts[half], f"{half}: ")
    assert sum(counts["lead"][m] != counts["partner"][m] for m in counts["lead"]) >= pairs // 2

    observed = await run(dut, stim)
    compare(dut, stim, observed)

    ramps = [observed["lead"][m][PA_RAMP] for m in counts["lead"]]
    assert any(0 < ramp < UNITY for ramp in ramps) and UNITY in ramps, "pattern did not span the ramp"


# Modes


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def mode_change(dut):
    """Normal mode keeps the halves apart; the partner's latch survives wide mode and its pin is ignored."""
    rng = random.Random(67)
    await start(dut)
    cycles = 1400
    rails = {half: [9000, -7000, 12000, 5000] for half in HALVES}
    lead_normal = quiet_cfg(enable=1, out_gain=UNITY, out_ramp_step=1000)
    partner_normal = quiet_cfg(enable=1, out_gain=UNITY - 3000, out_ramp_step=0)
    off = quiet_cfg(enable=0)
    wide = wide_cfg(out_ramp_step=2000)
    wide_off = wide_cfg(enable=0)
    plan = {
        20: (lead_normal, partner_normal),
        400: (off, off),
        440: (wide_off, wide_off),
        480: (wide, wide),
        900: (wide_off, wide_off),
        940: (off, off),
        980: (lead_normal, partner_normal),
    }
    markers = [int(c in plan) for c in range(cycles)]
    cfgs = {"lead": [], "partner": []}
    current = (quiet_cfg(), quiet_cfg())
    for c in range(cycles):
        current = plan.get(c, current)
        cfgs["lead"].append(current[0])
        cfgs["partner"].append(current[1])
    stim = PairStimulus({half: np.array([rails[half]] * cycles, dtype=np.int64) for half in HALVES}, markers, cfgs,
                        [0] * 3 + [1] * (cycles - 3))

    # Normal mode: the partner's pin trips only the partner
    stim.set_pin("partner", 200, 1, pin_phase(rng))
    stim.set_pin("partner", 260, 0, pin_phase(rng))
    # Wide mode: the partner's pin is ignored and its latch is kept, then cleared
    stim.set_pin("partner", 600, 1, pin_phase(rng))
    stim.set_pin("partner", 650, 0, pin_phase(rng))
    stim.clear["partner"][700] = 1
    # Wide mode: the lead's pin trips both halves
    stim.set_pin("lead", 750, 1, pin_phase(rng))
    stim.set_pin("lead", 780, 0, pin_phase(rng))
    stim.clear["lead"][820] = 1
    # Normal mode again: the lead's pin trips only the lead
    stim.set_pin("lead", 1200, 1, pin_phase(rng))
    observed = await run(dut, stim)
    compare(dut, stim, observed)

    lead, partner = observed["lead"], observed["partner"]
    assert all(lead[m][STATUS] == 0 and lead[m][DATA] != 0 for m in range(200, 300))
    assert partner[300][STATUS] == STATUS_FAULT | STATUS_PIN and partner[300][DATA] == 0
    # Latched across the change into wide mode, with the partner's pins inactive and its data ramped by the lead
    assert all(partner[m][STATUS] == STATUS_FAULT | STATUS_PIN for m in range(300, 700))
    assert partner_pins_quiet(observed, 480 + LAT_OUT, 900 + LAT_OUT)
    assert all(partner[m][DATA] != 0 for m in range(560, 700)), "the partner's latch must not gate wide data"
    assert all(partner[m][STATUS] == 0 for m in range(702, cycles))
    # The lead's pin zeroes both halves
    changed = stim.change_clock("lead", 750)
    assert first_zero_from(observed, changed, 820) - changed <= FAULT_BOUND
    assert all(lead[m][STATUS] & STATUS_PIN for m in range(changed + 3, 820))
    # Normal again: the lead's fault leaves the partner running
    changed = stim.change_clock("lead", 1200)
    assert all(lead[m][DATA] == 0 for m in range(changed + FAULT_BOUND, cycles))
    assert all(partner[m][DATA] != 0 and partner[m][PA_EN] == 1 for m in range(1100, cycles))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def random_pair(dut):
    """Random commits in and out of wide mode, pins on both halves, clears and resets, against the model."""
    rng = random.Random(71)
    await start(dut)
    cycles = 8000
    rst = reset_pulses(cycles, (3000, 6500), 2)
    marker_at = {c for c in marker_times(rng, cycles, 15, LAT_OUT, 300) if rst[c]}

    def protect_cfg(wide):
        typical = rng.randrange(1 << 26, 1 << 31)
        return random_chain_cfg(
            rng,
            enable=rng.random() < 0.9,
            gain=rng.choice([UNITY, rng.randrange(4000, 30000), random_gain(rng)]),
            wide=int(wide),
            out_ramp_step=rng.choice([0, rng.randrange(1, 3000), rng.randrange(65536)]),
            out_protect_enable=int(rng.random() < 0.7),
            out_avg_window_log2=rng.randrange(12),
            out_avg_threshold=rng.choice([typical >> 2, typical, 0xFFFFFFFF, rng.getrandbits(32)]),
            out_peak_threshold=rng.choice([typical, 0x7FFFFFFF, 0xFFFFFFFF, rng.getrandbits(32)]),
        )

    cfgs = {"lead": [], "partner": []}
    wide = False
    for c in range(cycles):
        if c in marker_at:
            if rng.random() < 0.3:
                wide = not wide
            lead = protect_cfg(wide)
            # The configuration unit gives the partner the lead's slice in wide mode
            partner = dict(lead) if wide else protect_cfg(False)
        else:
            lead, partner = random_chain_cfg(rng), random_chain_cfg(rng)
        cfgs["lead"].append(lead)
        cfgs["partner"].append(partner)
    rails = {}
    for half in HALVES:
        rails[half] = random_rails(rng, cycles)
        for c in range(cycles):
            rails[half][c] = rails[half][c] // rng.choice([1, 2, 4, 8])
    stim = PairStimulus(rails, [int(c in marker_at) for c in range(cycles)], cfgs, rst)
    for half in HALVES:
        toggle_pin(rng, lambda *change: stim.set_pin(half, *change), 100 + rng.randrange(200), cycles)
        random_clears(rng, stim.clear[half])
    observed = await run(dut, stim)
    expected = compare(dut, stim, observed)

    held = []
    wide = 0
    for c in range(cycles):
        if not rst[c]:
            wide = 0
        elif c in marker_at:
            wide = cfgs["lead"][c]["wide"]
        held.append(wide)
    wide_cycles = sum(1 for m in range(LAT_OUT, cycles) if expected["lead"][m][VALID] and held[m - LAT_OUT])
    causes = {half: latch_causes([e[STATUS] for e in expected[half]]) for half in HALVES}
    dut._log.info("%d valid wide cycles; latches by pin, peak, average: %s", wide_cycles, causes)
    assert all(causes["lead"]) and all(causes["partner"]), f"stimulus did not latch by every cause: {causes}"
    assert wide_cycles > 1000, "stimulus spent too little time in wide mode"
