"""cocotb tests of mtp_align against the alignment model."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout

from mtp_model import align

PERIOD_PS = 2712
SIZE = 2048
ABORT_BOUND = 1100
REFERENCE_LENGTH = SIZE + 1400
CAUSE_NAMES = {0: "none", 2: "confidence", 3: "delay step"}

# Result fields from the most significant end
RESULT_FIELDS = [
    ("chain", 2, False), ("slot", 2, False), ("aborted", 1, False), ("cause", 3, False),
    ("lag", 10, False), ("lag_end", 10, False), ("phase", 7, True), ("conf", 16, False),
    ("conf_end", 16, False), ("syu_re", 48, True), ("syu_im", 48, True), ("suu", 48, False),
    ("syy", 48, False), ("count", 14, False),
]
COMPARED = ["cause", "lag", "lag_end", "phase", "conf", "conf_end", "syu_re", "syu_im", "suu", "syy", "count"]


def decode_result(value):
    value = int(value)
    total = sum(width for _, width, _ in RESULT_FIELDS)
    fields = {}
    for name, width, signed in RESULT_FIELDS:
        total -= width
        field = (value >> total) & ((1 << width) - 1)
        if signed and field >> (width - 1):
            field -= 1 << width
        fields[name] = field
    return fields


def decode_beat(value):
    value = int(value)

    def rail(shift):
        raw = (value >> shift) & 0xFFFF
        return raw - ((raw & 0x8000) << 1)

    return dict(y_i=rail(0), y_q=rail(16), u_i=rail(32), u_q=rail(48), term=(value >> 64) & 1,
                last=(value >> 65) & 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.references = {}
        self.errors = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.lag_range.value = 512
        dut.conf_threshold.value = 1000
        dut.job_valid.value = 0
        dut.job_chain.value = 0
        dut.job_slot.value = 0
        dut.job_cap_len.value = 0
        dut.abort.value = 0
        dut.stream_start.value = 0
        dut.stream_done.value = 0
        dut.grant_gap.value = 0
        dut.ready_gap.value = 0
        dut.grant_hold.value = 0
        await self.reset()
        self.fill_memory_with_noise()

    async def reset(self, cycles=5):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        seen = []
        for _ in range(cycles):
            await ReadOnly()
            seen.append((int(dut.job_ready.value), int(dut.rst_n.value), int(dut.busy.value)))
            await FallingEdge(dut.clk)
        if any(ready for ready, _, _ in seen):
            self.errors += 1
        dut.rst_n.value = 1

    def fill_memory_with_noise(self):
        for address in range(2048):
            self.dut.mem[address].value = self.rng.getrandbits(256)

    def reference(self, seed, length=REFERENCE_LENGTH):
        if (seed, length) not in self.references:
            self.references[seed, length] = align.nr_reference(seed=seed, length=length)
        return self.references[seed, length]

    def load(self, slot, ref_words, fb_words):
        words_per_slot = len(ref_words) // 8
        for region, words in ((0, ref_words), (1, fb_words)):
            base = 1024 * region + slot * words_per_slot
            for w in range(words_per_slot):
                value = 0
                for k in range(8):
                    value |= (int(words[8 * w + k]) & 0xFFFFFFFF) << (32 * k)
                self.dut.mem[base + w].value = value

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def cycle(self):
        return int(self.dut.cycle.value)

    async def submit(self, chain, slot, limit=2000, at_falling_edge=False, cap_len=0):
        """Offer a job from the next falling edge until it is taken; returns the cycle."""
        dut = self.dut
        if not at_falling_edge:
            await FallingEdge(dut.clk)
        dut.job_chain.value = chain
        dut.job_slot.value = slot
        dut.job_cap_len.value = cap_len
        dut.job_valid.value = 1
        for _ in range(limit):
            await ReadOnly()
            if int(dut.job_ready.value):
                taken = self.cycle()
                await FallingEdge(dut.clk)
                dut.job_valid.value = 0
                return taken
            await FallingEdge(dut.clk)
        raise AssertionError("job not taken")

    async def wait_result(self, limit):
        dut = self.dut
        try:
            await with_timeout(RisingEdge(dut.result_valid), limit * PERIOD_PS, "ps")
        except Exception:
            dut._log.error("no result within %d clocks: busy %d, reads granted %d, job_ready %d", limit,
                           int(dut.busy.value), int(dut.reads_granted.value), int(dut.job_ready.value))
            raise
        await ReadOnly()
        fields = decode_result(dut.result_bits.value)
        fields["cycle"] = self.cycle()
        await FallingEdge(dut.clk)
        return fields

    async def pulse(self, name):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def play_stream(self, expected_beats, limit):
        """Start one stream and wait for its last beat; returns the recorded beats."""
        dut = self.dut
        await self.pulse("stream_start")
        waited = 0
        while int(dut.beat_count.value) < expected_beats:
            await self.cycles(64)
            waited += 64
            assert waited < limit, f"stream stalled at {int(dut.beat_count.value)} of {expected_beats} beats"
        await self.cycles(64)
        count = int(dut.beat_count.value)
        return count, [decode_beat(dut.beats[k].value) for k in range(min(count, expected_beats))]

    def check_protocol(self, log):
        dut = self.dut
        errors = 0
        for name in ("reads_outside_slot", "request_changes", "stream_changes"):
            value = int(getattr(dut, name).value)
            if value:
                log.error("%s = %d", name, value)
                errors += 1
        return errors


def compare_result(seen, expected, log, chain, slot):
    errors = 0
    if (seen["chain"], seen["slot"], seen["aborted"]) != (chain, slot, 0):
        log.error("result chain/slot/aborted %s", (seen["chain"], seen["slot"], seen["aborted"]))
        errors += 1
    for name in COMPARED:
        if seen[name] != getattr(expected, name):
            log.error("%s: got %d, model %d", name, seen[name], getattr(expected, name))
            errors += 1
    return errors


def compare_stream(beats, count, expected, log):
    model = expected.stream
    length = len(model["u_i"])
    errors = 0
    if count != length:
        log.error("stream has %d beats, model %d", count, length)
        errors += 1
    for k, beat in enumerate(beats[:length]):
        want = dict(u_i=int(model["u_i"][k]), u_q=int(model["u_q"][k]), y_i=int(model["y_i"][k]),
                    y_q=int(model["y_q"][k]), term=int(bool(model["term"][k])), last=int(k == length - 1))
        if beat != want:
            errors += 1
            if errors < 6:
                log.error("beat %d: got %s, model %s", k, beat, want)
    return errors


def alignment_cycles(lag_range, size=SIZE):
    """Generous watchdog for one job."""
    passes = 2 * ((min(lag_range, 512) + 15) // 16) + 2
    return 4 * (passes * 1100 + size + 100) + 4000


async def run_job(bench, log, cap_words, lag_range, threshold, chain=None, slot=None, stream=True,
                  stream_repeats=1, at_falling_edge=False, cap_len=0):
    """One job from submit to stream_done, checked against the model; returns (errors, result)."""
    dut = bench.dut
    size = len(cap_words[0])
    chain = bench.rng.randrange(4) if chain is None else chain
    slot = bench.rng.randrange(4 * SIZE // size) if slot is None else slot
    bench.load(slot, *cap_words)
    expected = align.align(align.unpack_capture(*cap_words), lag_range, threshold)
    dut.lag_range.value = lag_range
    dut.conf_threshold.value = threshold
    taken = await bench.submit(chain, slot, at_falling_edge=at_falling_edge, cap_len=cap_len)
    # the configuration is sampled at acceptance, so later values must not matter
    dut.lag_range.value = bench.rng.randrange(1024)
    dut.conf_threshold.value = bench.rng.randrange(65536)
    seen = await bench.wait_result(alignment_cycles(max(lag_range, 1), size))
    seen["clocks"] = seen["cycle"] - taken
    errors = compare_result(seen, expected, log, chain, slot)
    # a stream may only follow a result with CauseNone, so none is started after a mismatch
    if expected.cause == align.CAUSE_NONE and seen["cause"] == align.CAUSE_NONE and stream:
        for _ in range(stream_repeats):
            count, beats = await bench.play_stream(len(expected.stream["u_i"]), 40 * size)
            errors += compare_stream(beats, count, expected, log)
    if seen["cause"] == align.CAUSE_NONE:
        await bench.pulse("stream_done")
        await bench.cycles(4)
        if int(dut.busy.value):
            log.error("busy after stream_done")
            errors += 1
    else:
        # a rejected job goes idle by itself, with no stream_done
        for _ in range(1100):
            if not int(dut.busy.value) and int(dut.job_ready.value):
                break
            await bench.cycles(1)
        else:
            log.error("not idle 1,100 clocks after a rejected result")
            errors += 1
    errors += bench.check_protocol(log)
    return errors, seen, expected


def random_capture(bench, delay, lag_range=512, snr_db=30, marks=True, step=None, feedback=None, size=SIZE):
    gain = bench.np_rng.uniform(0.3, 1.2) * np.exp(2j * np.pi * bench.np_rng.uniform())
    dropped = saturated = ()
    if marks:
        dropped = bench.np_rng.choice(size, bench.rng.randrange(0, 24), replace=False)
        saturated = bench.np_rng.choice(size, bench.rng.randrange(0, 24), replace=False)
    reference = bench.reference(bench.rng.randrange(4), size + 1400)
    return align.capture_words(reference, size, delay, gain=gain,
                               snr_db=snr_db, seed=bench.rng.randrange(1 << 30), step=step,
                               dropped=dropped, saturated=saturated, feedback=feedback)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def first_cycle_job_and_clock_count(dut):
    """A job offered in the first cycle after reset, R = 512, with the clock count."""
    bench = Bench(dut, 1)
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    for name in ("job_valid", "abort", "stream_start", "stream_done", "grant_gap", "ready_gap"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await bench.cycles(3)
    cap = random_capture(bench, 300.4)
    bench.load(2, *cap)
    await FallingEdge(dut.clk)
    dut.lag_range.value = 512
    dut.conf_threshold.value = 1000
    dut.rst_n.value = 1
    # offered from the first cycle after reset
    taken = await bench.submit(1, 2, at_falling_edge=True)
    dut._log.info("job offered in the first cycle after reset taken in cycle %d", taken)
    expected = align.align(align.unpack_capture(*cap), 512, 1000)
    seen = await bench.wait_result(alignment_cycles(512))
    errors = compare_result(seen, expected, dut._log, 1, 2)
    clocks = seen["cycle"] - taken
    count, beats = await bench.play_stream(len(expected.stream["u_i"]), 40 * SIZE)
    errors += compare_stream(beats, count, expected, dut._log)
    dut._log.info("clocks from job to result for R = 512, N = 2048: %d", clocks)
    await bench.pulse("stream_done")
    errors += bench.check_protocol(dut._log)
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def integer_delays_full_range(dut):
    """Integer delays at both ends and inside the lag range, with grant gaps."""
    bench = Bench(dut, 2)
    await bench.start()
    errors = 0
    for delay, gap in [(0, 0), (511, 30), (257, 60), (1, 10)]:
        dut.grant_gap.value = gap
        cap = random_capture(bench, float(delay))
        result_errors, seen, expected = await run_job(bench, dut._log, cap, 512, 1000)
        dut._log.info("delay %d: lag %d phase %d conf %d, %d clocks", delay, seen["lag"], seen["phase"],
                      seen["conf"], seen["clocks"])
        assert expected.lag == delay, "stimulus does not give the intended lag"
        errors += result_errors
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fractional_phases(dut):
    """Fractional delays over all 64 phases, small lag range, random backpressure and marks."""
    bench = Bench(dut, 3)
    await bench.start()
    errors = 0
    phases = set()
    worst = 0.0
    false_steps = 0
    for p in range(-32, 32):
        lag = bench.rng.randrange(4, 30)
        dut.grant_gap.value = bench.rng.choice([0, 20, 50])
        dut.ready_gap.value = bench.rng.choice([0, 30, 70])
        cap = random_capture(bench, lag + p / 64, lag_range=32)
        job_errors, seen, expected = await run_job(bench, dut._log, cap, 32, 200)
        errors += job_errors
        if expected.cause != align.CAUSE_NONE:
            false_steps += 1
            dut._log.info("delay %d%+d/64: model cause %d, lags %d and %d", lag, p, expected.cause, expected.lag,
                          expected.lag_end)
            continue
        phases.add(expected.phase)
        miss = abs(expected.lag + expected.phase / 64 - (lag + p / 64))
        worst = max(worst, miss)
        if job_errors or miss > 4 / 64:
            dut._log.error("delay %d%+d/64 failed, model %d%+d/64", lag, p, expected.lag, expected.phase)
            errors += miss > 4 / 64
    dut._log.info("%d distinct phases found, worst delay error %.1f/64, %d stable delays rejected",
                  len(phases), 64 * worst, false_steps)
    assert errors == 0
    assert false_steps == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lag_ranges(dut):
    """Lag ranges that are not a multiple of the lane count, including 0 and 1."""
    bench = Bench(dut, 4)
    await bench.start()
    errors = 0
    for lag_range, delay, threshold in [(0, 0.0, 0), (1, 0.2, 0), (17, 16.0, 300), (100, 63.7, 600),
                                        (129, 128.0, 800), (1023, 480.5, 1000)]:
        cap = random_capture(bench, delay, lag_range=max(lag_range, 1))
        job_errors, seen, expected = await run_job(bench, dut._log, cap, lag_range, threshold)
        dut._log.info("R %d: cause %d lag %d", lag_range, seen["cause"], seen["lag"])
        errors += job_errors
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rejected_captures(dut):
    """Delay step, noise-only and flatline feedback."""
    bench = Bench(dut, 5)
    await bench.start()
    noise = 3000 * (bench.np_rng.standard_normal(SIZE) + 1j * bench.np_rng.standard_normal(SIZE))
    cases = [
        ("delay step 100 to 140 at 1,200", random_capture(bench, 100.0, step=(1200, 140.0)), align.CAUSE_DELAY_STEP),
        ("delay step 200 to 300 at 1,200", random_capture(bench, 200.0, step=(1200, 300.0)), align.CAUSE_DELAY_STEP),
        ("noise only", random_capture(bench, 0.0, feedback=noise), align.CAUSE_CONFIDENCE),
        ("flatline", random_capture(bench, 0.0, feedback=np.full(SIZE, 2000 - 1200j), marks=False),
         align.CAUSE_CONFIDENCE),
    ]
    errors = 0
    for name, cap, cause in cases:
        job_errors, seen, expected = await run_job(bench, dut._log, cap, 512, 1000)
        assert expected.cause == cause, f"{name}: stimulus gives cause {expected.cause}"
        dut._log.info("%s: cause %s, conf %d/%d", name, CAUSE_NAMES.get(seen["cause"], seen["cause"]),
                      seen["conf"], seen["conf_end"])
        errors += job_errors
    assert errors == 0


async def abort_at(bench, log, cap, lag_range, threshold, delay_cycles, during_stream=False):
    """Abort a job after delay_cycles from acceptance (or mid-stream); returns errors."""
    dut = bench.dut
    errors = 0
    slot = bench.rng.randrange(4)
    bench.load(slot, *cap)
    dut.lag_range.value = lag_range
    dut.conf_threshold.value = threshold
    results_before = int(dut.results_seen.value)
    chain = bench.rng.randrange(4)
    await bench.submit(chain, slot)
    if during_stream:
        await bench.wait_result(alignment_cycles(lag_range))
        await bench.pulse("stream_start")
        await bench.cycles(delay_cycles)
    else:
        await bench.cycles(delay_cycles)
    await FallingEdge(dut.clk)
    dut.abort.value = 1
    abort_cycle = bench.cycle()
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    results_at_abort = int(dut.results_seen.value) - results_before
    aborted_result = None
    for _ in range(ABORT_BOUND + 50):
        await ReadOnly()
        if int(dut.result_valid.value):
            aborted_result = decode_result(dut.result_bits.value)
            aborted_result["cycle"] = bench.cycle()
        if not int(dut.busy.value) and int(dut.reads_in_flight.value) == 0 and not int(dut.result_valid.value):
            break
        await FallingEdge(dut.clk)
    idle_cycle = bench.cycle()
    if idle_cycle - abort_cycle > ABORT_BOUND:
        log.error("idle %d clocks after the abort", idle_cycle - abort_cycle)
        errors += 1
    total_results = int(dut.results_seen.value) - results_before
    if total_results != 1:
        log.error("%d results for one aborted job", total_results)
        errors += 1
    if results_at_abort == 0:
        if aborted_result is None or not aborted_result["aborted"]:
            log.error("no aborted result, got %s", aborted_result)
            errors += 1
        elif aborted_result["cycle"] - abort_cycle > 2:
            log.error("aborted result %d clocks after the abort", aborted_result["cycle"] - abort_cycle)
            errors += 1
        else:
            # an aborted result carries its chain and slot, cause none and zero fields
            nonzero = {name: value for name, value in aborted_result.items()
                       if name not in ("chain", "slot", "aborted", "cycle") and value}
            if nonzero or (aborted_result["chain"], aborted_result["slot"]) != (chain, slot):
                log.error("aborted result: chain %d slot %d, nonzero fields %s", aborted_result["chain"],
                          aborted_result["slot"], nonzero)
                errors += 1
    if during_stream and int(dut.beat_count.value) and int(decode_beat(dut.beats[int(dut.beat_count.value) - 1].value)["last"]):
        log.error("aborted stream ended with a last beat")
        errors += 1
    await bench.cycles(4)
    if int(dut.reads_in_flight.value):
        errors += 1
    return errors, results_at_abort, idle_cycle - abort_cycle


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_in_every_phase(dut):
    """Abort in the coarse, fine and final passes, between result and stream, and mid-stream."""
    bench = Bench(dut, 6)
    await bench.start()
    lag_range = 64
    dut.grant_gap.value = 20
    cap = random_capture(bench, 40.3, lag_range=lag_range)
    errors, seen, _ = await run_job(bench, dut._log, cap, lag_range, 500, stream=False)
    total = seen["clocks"]
    passes = 2 * (lag_range // 16) + 2
    per_pass = (total - SIZE) / (passes + 2)
    points = {
        "start window": int(per_pass * 1.5),
        "end window": int(per_pass * 6.5),
        "fine pass 1": int(per_pass * 8.5),
        "fine pass 2": int(per_pass * 9.5),
        "final pass": int(total - SIZE / 2),
        "result, no stream": total + 20,
    }
    for name, point in points.items():
        abort_errors, before, bound = await abort_at(bench, dut._log, cap, lag_range, 500, point)
        dut._log.info("abort in %s at %d: result before abort %d, idle after %d clocks", name, point, before,
                      bound)
        errors += abort_errors
    for point in (5, 700):
        abort_errors, before, bound = await abort_at(bench, dut._log, cap, lag_range, 500, point,
                                                     during_stream=True)
        dut._log.info("abort mid-stream after %d clocks: idle after %d clocks", point, bound)
        errors += abort_errors
    # the unit works normally afterwards
    job_errors, _, _ = await run_job(bench, dut._log, cap, lag_range, 500)
    errors += job_errors
    assert errors == 0


# The longest a raised read waits for its grant in the capture memory: a whole arbiter window
# of 4,096 cycles over budget, then 50 cycles within it
GRANT_WAIT_LIMIT = 4096 + 50


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_with_grants_withheld(dut):
    """An abort while the capture memory grants nothing keeps the raised read until its grant."""
    bench = Bench(dut, 8)
    await bench.start()
    lag_range = 64
    cap = random_capture(bench, 21.6, lag_range=lag_range)
    errors = 0
    for delay, hold in ((300, 200), (900, GRANT_WAIT_LIMIT)):
        slot = bench.rng.randrange(4)
        bench.load(slot, *cap)
        dut.lag_range.value = lag_range
        dut.conf_threshold.value = 500
        results_before = int(dut.results_seen.value)
        await bench.submit(1, slot)
        await bench.cycles(delay)

        # Abort in a cycle with a raised read, and grant nothing from that cycle on
        await FallingEdge(dut.clk)
        while not int(dut.req_valid.value):
            await FallingEdge(dut.clk)
        held = int(dut.req.value)
        dut.grant_hold.value = 1
        dut.abort.value = 1
        abort_cycle = bench.cycle()
        await FallingEdge(dut.clk)
        dut.abort.value = 0
        grants_at_abort = int(dut.reads_granted.value)
        aborted_at = None
        for _ in range(hold):
            await ReadOnly()
            if int(dut.result_valid.value) and aborted_at is None:
                aborted_at = bench.cycle()
                if not decode_result(dut.result_bits.value)["aborted"]:
                    dut._log.error("result after the abort is not marked aborted")
                    errors += 1
            if not int(dut.req_valid.value) or int(dut.req.value) != held:
                dut._log.error("raised read dropped or changed %d clocks into the hold", bench.cycle() - abort_cycle)
                errors += 1
                break
            if int(dut.job_ready.value):
                dut._log.error("idle %d clocks after the abort with its read still ungranted",
                               bench.cycle() - abort_cycle)
                errors += 1
                break
            await FallingEdge(dut.clk)
        if aborted_at is None or aborted_at - abort_cycle > 2:
            dut._log.error("aborted result at %s, abort in cycle %d", aborted_at, abort_cycle)
            errors += 1

        # Grants resume: the held read is the only one granted, and the unit goes idle in time
        await FallingEdge(dut.clk)
        dut.grant_hold.value = 0
        grant_cycle = bench.cycle()
        idle_cycle = None
        for _ in range(ABORT_BOUND + 50):
            await ReadOnly()
            if int(dut.job_ready.value):
                idle_cycle = bench.cycle()
                break
            await FallingEdge(dut.clk)
        await bench.cycles(8)
        grants = int(dut.reads_granted.value) - grants_at_abort
        if idle_cycle is None or idle_cycle - grant_cycle > ABORT_BOUND:
            dut._log.error("not idle within %d clocks of the grant (idle in %s, grant in %d)", ABORT_BOUND,
                           idle_cycle, grant_cycle)
            errors += 1
        if grants != 1 or int(dut.results_seen.value) - results_before != 1:
            dut._log.error("%d grants and %d results after the abort", grants,
                           int(dut.results_seen.value) - results_before)
            errors += 1
        dut._log.info("grants withheld for %d clocks after the abort: idle %s clocks after the grant", hold,
                      None if idle_cycle is None else idle_cycle - grant_cycle)
        await FallingEdge(dut.clk)

    job_errors, _, _ = await run_job(bench, dut._log, cap, lag_range, 500)
    errors += job_errors + bench.check_protocol(dut._log)
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_alignment(dut):
    """Reset in the middle of a job, then a job in the first cycle after reset."""
    bench = Bench(dut, 7)
    await bench.start()
    cap = random_capture(bench, 22.9, lag_range=64)
    dut.grant_gap.value = 40
    bench.load(1, *cap)
    dut.lag_range.value = 64
    dut.conf_threshold.value = 500
    await bench.submit(3, 1)
    await bench.cycles(3000)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.cycles(2)
    await ReadOnly()
    in_reset = (int(dut.job_ready.value), int(dut.result_valid.value))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    if in_reset != (0, 0):
        dut._log.warning("job_ready, result_valid in reset: %s (checked in ready_low_during_reset)", in_reset)
    # offered from the first cycle after reset
    errors, seen, _ = await run_job(bench, dut._log, cap, 64, 500, chain=2, slot=1, at_falling_edge=True)
    dut._log.info("job offered from the first cycle after reset: result after %d clocks", seen["clocks"])
    assert int(dut.results_seen.value) == 1, "a result came for the job killed by reset"
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stream_backpressure_and_replay(dut):
    """Heavy stream backpressure, two streams of one job, and heavy grant gaps."""
    bench = Bench(dut, 8)
    await bench.start()
    dut.ready_gap.value = 80
    dut.grant_gap.value = 70
    cap = random_capture(bench, 9.6, lag_range=16)
    errors, _, _ = await run_job(bench, dut._log, cap, 16, 0, stream_repeats=2)
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def two_jobs(dut):
    """Two jobs in a row."""
    bench = Bench(dut, 9)
    await bench.start()
    errors = 0
    for _ in range(2):
        cap = random_capture(bench, 9.6, lag_range=32)
        job_errors, seen, _ = await run_job(bench, dut._log, cap, 32, 0)
        dut._log.info("job: reads %d", int(dut.reads_granted.value))
        errors += job_errors
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ready_low_during_reset(dut):
    """job_ready stays low in every cycle of a reset, from time 0 and after a job."""
    bench = Bench(dut, 10)
    await bench.start()
    cap = random_capture(bench, 5.0, lag_range=16)
    errors, _, _ = await run_job(bench, dut._log, cap, 16, 0)
    await bench.reset()
    if bench.errors:
        dut._log.error("job_ready high during %d of 2 resets", bench.errors)
    assert errors + bench.errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def longer_captures(dut):
    """Captures of 4,096 samples in slot 1 and of 8,192 samples, with cap_len 3 taken as 2."""
    bench = Bench(dut, 11)
    await bench.start()
    dut.grant_gap.value = 20
    dut.ready_gap.value = 20
    errors = 0
    for size, cap_len, slot, delay in [(4096, 1, 1, 45.7), (8192, 3, 0, 12.2)]:
        cap = random_capture(bench, delay, size=size)
        job_errors, seen, expected = await run_job(bench, dut._log, cap, 64, 500, slot=slot, cap_len=cap_len)
        dut._log.info("N = %d: cause %d lag %d phase %d count %d, %d clocks", size, seen["cause"], seen["lag"],
                      seen["phase"], seen["count"], seen["clocks"])
        errors += job_errors
    assert errors == 0


# Corners of the fine score comparison

CORNER_TERMS = (100, 300, 500, 700, 900)


def capture_from_rails(u_i, u_q, y_i, y_q, marked):
    """Sample words of both regions; a marked feedback sample keeps its data and sets spare bit 0."""
    rail_i = (np.asarray(y_i, dtype=np.int64) & 0xFFFC) | np.asarray(marked, dtype=np.int64)
    rail_q = np.asarray(y_q, dtype=np.int64) & 0xFFFC
    ref_words = ((np.asarray(u_q, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(u_i, dtype=np.int64) & 0xFFFF)
    return ref_words, (rail_q << 16) | rail_i


def farrow_of(samples, phase):
    """ua_p[n] of one rail from u[n-1] .. u[n+2]."""
    rail = np.array([0, *samples, 0], dtype=np.int64)
    return int(align.farrow_rail(rail, phase, 2, 1)[0])


def zero_at_phase(phase, rng, scale=8000):
    """Four reference samples whose interpolation is exactly 0 at this phase and at no other."""
    x = -phase / 64
    weights = [-x * (x - 1) * (x - 2) / 6, (x + 1) * (x - 1) * (x - 2) / 2, -(x + 1) * x * (x - 2) / 2,
               (x + 1) * x * (x - 1) / 6]
    for _ in range(100000):
        a, b, c = (int(v) for v in rng.integers(-scale, scale, 3))
        guess = int(-(weights[0] * a + weights[1] * b + weights[2] * c) / weights[3])
        for d in range(max(guess - 3, -32768), min(guess + 4, 32768)):
            samples = (a, b, c, d)
            if farrow_of(samples, phase) == 0 and all(
                    farrow_of(samples, p) for p in range(align.PHASE_MIN, align.PHASE_MAX + 1) if p != phase):
                return samples
    raise AssertionError(f"no reference samples found with a zero at phase {phase}")


def zero_energy_capture(bench, zero_phase, target_phase, corner, size=SIZE):
    """A start window whose only terms are CORNER_TERMS, with E(zero_phase) = 0 at lag 0.

    The feedback of each term is the reference interpolated at target_phase, so the scores peak
    near it, and every other feedback sample of the window is marked with its data kept. Draws
    are repeated until the model's search reaches the named corner.
    """
    reference = bench.reference(0, size + 1400)
    for _ in range(20):
        u_i, u_q = align.quantize16(reference[600:600 + size])
        for n in CORNER_TERMS:
            u_i[n - 1:n + 3] = zero_at_phase(zero_phase, bench.np_rng)
            u_q[n - 1:n + 3] = zero_at_phase(zero_phase, bench.np_rng)
        y_i, y_q = u_i.copy(), u_q.copy()
        for n in CORNER_TERMS:
            y_i[n] = 3 * farrow_of(u_i[n - 1:n + 3], target_phase)
            y_q[n] = 3 * farrow_of(u_q[n - 1:n + 3], target_phase)
        marked = np.zeros(size, dtype=np.int64)
        marked[align.START_FIRST:align.START_FIRST + align.WINDOW] = 1
        marked[list(CORNER_TERMS)] = 0
        cap = capture_from_rails(u_i, u_q, np.clip(y_i, -32768, 32767), np.clip(y_q, -32768, 32767), marked)
        if any(note.startswith(corner) for note in corner_of(fine_trace(cap, 0))):
            return cap
    raise AssertionError(f"no capture found that reaches '{corner}'")


def fine_trace(cap_words, lag):
    """Both passes of the fine search in the model: [(phase, P(F), E)] of each, and the phase of each best."""
    cap = align.unpack_capture(*cap_words)
    passes = []
    phases = [align.PHASE_MIN + 4 * k for k in range(align.LANES)]
    for _ in range(2):
        sums = [align.fine_sums(cap, lag, p) for p in phases]
        best = phases[align.best_score(sums)]
        passes.append(([(p, power, energy) for p, (power, energy) in zip(phases, sums)], best))
        phases = [p for p in range(best - 8, best + 8) if align.PHASE_MIN <= p <= align.PHASE_MAX]
    return passes


def corner_of(passes):
    """Which zero-energy corner the search reaches: the best of a pass, or only its first lane."""
    notes = []
    for number, (candidates, best) in enumerate(passes, 1):
        energy = {p: e for p, _, e in candidates}
        if energy[best] == 0:
            notes.append(f"pass {number} best {best:+d} has E = 0")
        elif candidates[0][2] == 0:
            notes.append(f"pass {number} first lane {candidates[0][0]:+d} has E = 0 and is beaten by {best:+d}")
    return notes


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fine_search_zero_energy(dut):
    """Fine searches whose best phase, or the first lane of a pass, has zero energy."""
    bench = Bench(dut, 12)
    await bench.start()
    reference = bench.reference(1, SIZE + 1400)
    lag_range = 16
    # every feedback sample that a start-window term of any lag reads is marked, with its data kept
    marked = range(align.START_FIRST, align.START_FIRST + align.WINDOW + lag_range)
    window_marked = align.capture_words(reference, SIZE, 0.3, gain=0.8, snr_db=30, seed=5, saturated=marked)
    zeros = (np.zeros(SIZE, dtype=np.int64), np.zeros(SIZE, dtype=np.int64))
    cases = [
        ("zero reference and feedback", zeros, lag_range, ["pass 1 best -32", "pass 2 best -32"]),
        ("start window all marked", window_marked, lag_range, ["pass 1 best -32", "pass 2 best -32"]),
        ("zero energy at -32 only", zero_energy_capture(bench, -32, 12, "pass 1 first lane -32"), 1,
         ["pass 1 first lane -32"]),
        ("zero energy at the first lane of pass 2", zero_energy_capture(bench, -16, -8, "pass 2 first lane -16"), 1,
         ["pass 2 first lane -16"]),
    ]
    errors = 0
    for name, cap, case_range, wanted in cases:
        expected = align.align(align.unpack_capture(*cap), case_range, 0)
        assert expected.cause == align.CAUSE_NONE, f"{name}: the model does not reach the fine search"
        notes = corner_of(fine_trace(cap, expected.lag))
        for prefix in wanted:
            assert any(note.startswith(prefix) for note in notes), f"{name}: stimulus misses '{prefix}': {notes}"
        zero_best_before = int(dut.zero_best_cycles.value)
        comparing_before = int(dut.comparing_cycles.value)
        job_errors, seen, _ = await run_job(bench, dut._log, cap, case_range, 0)
        zero_best = int(dut.zero_best_cycles.value) - zero_best_before
        dut._log.info("%s: lag %d phase %+d count %d, %s; %d of %d comparison cycles with a best of zero energy",
                      name, seen["lag"], seen["phase"], seen["count"], "; ".join(notes), zero_best,
                      int(dut.comparing_cycles.value) - comparing_before)
        if zero_best == 0:
            dut._log.error("%s: the score comparison never held a best of zero energy", name)
            errors += 1
        errors += job_errors

    # A normal capture never holds a best of zero energy, which shows that the probe tells them apart
    zero_best_before = int(dut.zero_best_cycles.value)
    job_errors, _, _ = await run_job(bench, dut._log, random_capture(bench, 7.7, lag_range=lag_range), lag_range, 0)
    if int(dut.zero_best_cycles.value) != zero_best_before:
        dut._log.error("a normal capture held a best of zero energy")
        errors += 1
    assert errors + job_errors == 0


async def job_timeline(bench, cap, lag_range, threshold, slot, chain):
    """Run one job without a stream and record, relative to its acceptance, the runs of read grants
    and of comparison cycles; returns (grant runs, comparison runs, result)."""
    dut = bench.dut
    grants = []
    comparing = []
    taken = None
    running = True

    async def watch():
        while running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if taken is None:
                continue
            offset = bench.cycle() - taken
            if int(dut.req_valid.value) and int(dut.req_ready.value):
                grants.append(offset)
            if int(dut.probe_comparing.value):
                comparing.append(offset)

    bench.load(slot, *cap)
    dut.lag_range.value = lag_range
    dut.conf_threshold.value = threshold
    watcher = cocotb.start_soon(watch())
    taken = await bench.submit(chain, slot)
    seen = await bench.wait_result(alignment_cycles(lag_range))
    running = False
    await watcher
    await bench.pulse("stream_done")
    await bench.cycles(4)

    def runs(offsets, gap):
        spans = []
        for offset in offsets:
            if spans and offset - spans[-1][1] <= gap:
                spans[-1][1] = offset
            else:
                spans.append([offset, offset])
        return [tuple(span) for span in spans]

    return runs(grants, 20), runs(comparing, 1), seen


async def abort_now(bench, log, chain, slot, results_before):
    """Abort in this clock, at a falling edge, and check the end of the job.

    Returns the errors and whether the comparison was running, and running with a best of zero energy."""
    dut = bench.dut
    errors = 0
    comparing = int(dut.probe_comparing.value)
    zero_best = comparing and int(dut.probe_best_valid.value) and int(dut.probe_best_energy_zero.value)
    given_before = int(dut.results_seen.value) - results_before
    dut.abort.value = 1
    abort_cycle = bench.cycle()
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    aborted = None
    for _ in range(ABORT_BOUND + 50):
        await ReadOnly()
        if int(dut.result_valid.value):
            aborted = decode_result(dut.result_bits.value)
            aborted["cycle"] = bench.cycle()
        if not int(dut.busy.value) and int(dut.job_ready.value) and not int(dut.reads_in_flight.value):
            break
        await FallingEdge(dut.clk)
    idle = bench.cycle() - abort_cycle
    await FallingEdge(dut.clk)
    if given_before:
        log.error("a result came before the abort in cycle %d", abort_cycle)
        errors += 1
    if idle > ABORT_BOUND:
        log.error("abort in cycle %d: not idle after %d clocks", abort_cycle, idle)
        errors += 1
    if aborted is None or not aborted["aborted"] or aborted["cycle"] != abort_cycle + 1:
        log.error("abort in cycle %d: result %s", abort_cycle, aborted)
        errors += 1
    else:
        nonzero = {name: value for name, value in aborted.items()
                   if name not in ("chain", "slot", "aborted", "cycle") and value}
        if nonzero or (aborted["chain"], aborted["slot"]) != (chain, slot):
            log.error("aborted result: chain %d slot %d, nonzero fields %s", aborted["chain"], aborted["slot"],
                      nonzero)
            errors += 1
    await bench.cycles(8)
    if int(dut.results_seen.value) - results_before != 1:
        log.error("abort in cycle %d: %d results for the job", abort_cycle,
                  int(dut.results_seen.value) - results_before)
        errors += 1
    return errors, comparing, zero_best


async def abort_sweep(bench, log, cap, lag_range, threshold, offsets, follow):
    """Abort one job at each offset from its acceptance, then run the follow-up job against the model.

    Returns the errors, whether each abort found the comparison running, and the offsets where
    it held a best of zero energy."""
    dut = bench.dut
    errors = 0
    comparing = {}
    zero_best = set()
    slot = 0
    bench.load(slot, *cap)
    for offset in offsets:
        chain = bench.rng.randrange(4)
        dut.lag_range.value = lag_range
        dut.conf_threshold.value = threshold
        results_before = int(dut.results_seen.value)
        taken = await bench.submit(chain, slot)
        await Timer((offset - 4) * PERIOD_PS, unit="ps")
        await FallingEdge(dut.clk)
        while bench.cycle() < taken + offset:
            await FallingEdge(dut.clk)
        if bench.cycle() != taken + offset:
            log.error("abort offset %d missed", offset)
            errors += 1
        abort_errors, comparing[offset], zero = await abort_now(bench, log, chain, slot, results_before)
        if zero:
            zero_best.add(offset)
        follow_cap, follow_range, follow_threshold, stream = follow(offset)
        results_before = int(dut.results_seen.value)
        job_errors, _, _ = await run_job(bench, log, follow_cap, follow_range, follow_threshold, slot=1 + offset % 3,
                                         stream=stream)
        if int(dut.results_seen.value) - results_before != 1:
            log.error("follow-up job after the abort at %d: %d results", offset,
                      int(dut.results_seen.value) - results_before)
            job_errors += 1
        if abort_errors or job_errors:
            log.error("abort at offset %d (comparison running %d): %d abort and %d follow-up errors", offset,
                      comparing[offset], abort_errors, job_errors)
        errors += abort_errors + job_errors
    return errors, comparing, zero_best


def check_sweep_covers(log, reached, label):
    """The offsets whose abort reached the corner must be every clock from the first such offset
    to the last, with an offset before and after them that did not reach it, so the sweep holds
    every clock of the whole span."""
    offsets = sorted(reached)
    inside = [offset for offset in offsets if reached[offset]]
    if not inside:
        log.error("%s: no abort reached it", label)
        return 1
    first, last = inside[0], inside[-1]
    whole = (not reached[offsets[0]] and not reached[offsets[-1]]
             and all(offset in reached for offset in range(first, last + 1)))
    log.info("%s: %d aborts, %d reached it, offsets %d to %d, %s", label, len(offsets), len(inside), first, last,
             "every clock of the span" if whole else "not every clock")
    return 0 if whole else 1


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def abort_in_score_comparison(dut):
    """An abort in every clock of the score comparison after the second fine pass, and in every
    third clock of the one after the first, each followed by a job checked against the model."""
    bench = Bench(dut, 13)
    await bench.start()
    lag_range, threshold = 16, 100
    reference = bench.reference(2, SIZE + 1400)
    strong = align.capture_words(reference, SIZE, 9.6, gain=1.2, snr_db=30, seed=21)
    weak = align.capture_words(bench.reference(3, SIZE + 1400), SIZE, 5.3, gain=0.3, snr_db=30, seed=22)
    strong_result = align.align(align.unpack_capture(*strong), lag_range, threshold)
    weak_result = align.align(align.unpack_capture(*weak), lag_range, threshold)
    assert strong_result.cause == weak_result.cause == align.CAUSE_NONE, "stimulus rejected by the model"
    assert abs(strong_result.phase - weak_result.phase) > 16, "stimulus phases too close"

    # The reads of the start and end windows, both fine passes and the final pass come in five
    # runs, and each score comparison lies between the last read of its pass and the next run.
    grants, comparisons, seen = await job_timeline(bench, strong, lag_range, threshold, 0, 1)
    errors = compare_result(seen, strong_result, dut._log, 1, 0)
    dut._log.info("read runs %s, comparison runs %s", grants, comparisons)
    assert len(grants) == 5, f"expected five runs of reads, got {grants}"
    first_stage = range(grants[2][1], grants[3][0] + 1, 3)
    second_stage = range(grants[3][1], grants[4][0] + 1)

    # Every score of the weak capture is far below those of the strong one, so a best kept from
    # the aborted job would win the follow-up search
    def follow(offset):
        return weak, lag_range, threshold, offset == second_stage[-1]

    sweep_errors, comparing, _ = await abort_sweep(bench, dut._log, strong, lag_range, threshold, second_stage,
                                                   follow)
    errors += sweep_errors + check_sweep_covers(dut._log, comparing, "comparison after the second pass")

    sweep_errors, comparing, _ = await abort_sweep(bench, dut._log, strong, lag_range, threshold, first_stage,
                                                   follow)
    dut._log.info("comparison after the first pass: %d aborts, %d found it running", len(comparing),
                  sum(comparing.values()))
    if not any(comparing.values()):
        dut._log.error("no abort found the comparison after the first pass running")
        errors += 1
    assert errors + sweep_errors == 0


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def abort_with_zero_energy_best(dut):
    """An abort in every clock of the start of the second score comparison while its best so far
    has zero energy, each followed by a job checked against the model."""
    bench = Bench(dut, 14)
    await bench.start()
    cap = zero_energy_capture(bench, -16, -8, "pass 2 first lane -16")
    expected = align.align(align.unpack_capture(*cap), 1, 0)
    assert any(note.startswith("pass 2 first lane -16") for note in corner_of(fine_trace(cap, expected.lag)))
    grants, comparisons, seen = await job_timeline(bench, cap, 1, 0, 0, 2)
    errors = compare_result(seen, expected, dut._log, 2, 0)
    dut._log.info("read runs %s, comparison runs %s", grants, comparisons)
    assert len(grants) == 5, f"expected five runs of reads, got {grants}"
    follow_cap = random_capture(bench, 14.2, lag_range=16)
    offsets = range(grants[3][1], grants[3][1] + 100)
    sweep_errors, comparing, zero_best = await abort_sweep(bench, dut._log, cap, 1, 0, offsets,
                                                           lambda offset: (follow_cap, 16, 0, offset == offsets[-1]))
    dut._log.info("%d aborts, %d during a comparison, %d of them with a best of zero energy (offsets %s)",
                  len(comparing), sum(comparing.values()), len(zero_best), sorted(zero_best))
    errors += check_sweep_covers(dut._log, {offset: offset in zero_best for offset in offsets},
                                 "comparison with a best of zero energy")
    assert errors + sweep_errors == 0
