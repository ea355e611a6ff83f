"""cocotb tests of mtp_adapt against the alignment and engine models."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, with_timeout

from mtp_model import align, engine

PERIOD_PS = 2712
SIZE = 2048
ABORT_BOUND = 200
CAUSE_NONE = 0
CAUSE_PIVOT = 4
LAMBDA = 2.0**-8
TAU = 2.0**-24
# model pivots (relative to amax) clear of single-precision rounding on either side
CLEAR_PASS = 2.0**-14
CLEAR_FAIL = 2.0**-30

RESULT_FIELDS = [
    ("chain", 2), ("slot", 2), ("aborted", 1), ("cause", 3), ("lag", 10), ("lag_end", 10), ("phase", 7),
    ("conf", 16), ("conf_end", 16), ("syu_re", 48), ("syu_im", 48), ("suu", 48), ("syy", 48), ("count", 14),
]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def fp_bits(value):
    return engine.bits_of(np.float32(value))


def fp(bits):
    return float(engine.from_bits(bits))


def cfp_bits(value):
    return (fp_bits(value.imag) << 32) | fp_bits(value.real)


def cfp(bits):
    return complex(fp(bits & 0xFFFFFFFF), fp(bits >> 32))


def solve_req_bits(chain, layout, gain):
    order = sum(int(k) << (3 * b) for b, k in enumerate(layout.order))
    cross_d = sum(int(d) << (2 * b) for b, d in enumerate(layout.cross_d))
    cross_e = sum(int(e) << (2 * b) for b, e in enumerate(layout.cross_e))
    return (((((chain << 24) | order) << 8 | cross_d) << 8 | cross_e) << 64) | cfp_bits(gain)


def decode_nmse(bits):
    bits = int(bits)
    return dict(aborted=bits >> 128, nmse=fp((bits >> 96) & 0xFFFFFFFF), sigma=fp((bits >> 64) & 0xFFFFFFFF),
                gain=cfp(bits & ((1 << 64) - 1)))


def decode_solve(bits):
    bits = int(bits)
    return dict(aborted=bits >> 3, cause=bits & 7)


def decode_delta(bits):
    bits = int(bits)
    return dict(last=bits >> 69, index=(bits >> 64) & 31, value=cfp(bits & ((1 << 64) - 1)))


def stream_bits(stream, length):
    beats = []
    for k in range(length):
        value = int(stream["y_i"][k]) & 0xFFFF
        value |= (int(stream["y_q"][k]) & 0xFFFF) << 16
        value |= (int(stream["u_i"][k]) & 0xFFFF) << 32
        value |= (int(stream["u_q"][k]) & 0xFFFF) << 48
        value |= int(bool(stream["term"][k])) << 64
        value |= int(k == length - 1) << 65
        beats.append(value)
    return beats


def pa_stream(stream, gain, rng, snr_db=30.0):
    """The stream with y from a compressing PA with one memory tap, gain G and feedback noise."""
    x = (np.asarray(stream["u_i"]) + 1j * np.asarray(stream["u_q"])) / 32768.0
    before = np.concatenate([[0], x[:-1]])
    out = gain * 32768.0 * (x - 0.4 * x * np.abs(x) ** 2 + 0.05 * before)
    power = np.mean(np.abs(out) ** 2) * 10 ** (-snr_db / 10)
    out = out + np.sqrt(power / 2) * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    y_i = 4 * np.clip(np.round(out.real / 4), -8192, 8191).astype(np.int64)
    y_q = 4 * np.clip(np.round(out.imag / 4), -8192, 8191).astype(np.int64)
    return dict(stream, y_i=y_i, y_q=y_q)


def least_squares_gain(stream):
    """G over the terms, rounded to single as the NMSE task would give it."""
    term = np.asarray(stream["term"], dtype=bool)
    ua = (np.asarray(stream["u_i"]) + 1j * np.asarray(stream["u_q"]))[term]
    y = (np.asarray(stream["y_i"]) + 1j * np.asarray(stream["y_q"]))[term]
    return complex(np.complex64(np.sum(y * np.conj(ua)) / np.sum(np.abs(ua) ** 2)))


def stream_sums(stream):
    """The alignment sums of a stream, as the final pass forms them over its terms."""
    term = np.asarray(stream["term"], dtype=bool)
    u_i, u_q = np.asarray(stream["u_i"])[term], np.asarray(stream["u_q"])[term]
    y_i, y_q = np.asarray(stream["y_i"])[term], np.asarray(stream["y_q"])[term]
    return align.AlignResult(syu_re=int(np.sum(y_i * u_i + y_q * u_q)), syu_im=int(np.sum(y_q * u_i - y_i * u_q)),
                             suu=int(np.sum(u_i * u_i + u_q * u_q)), syy=int(np.sum(y_i * y_i + y_q * y_q)),
                             count=int(term.sum()))


def cut(stream, length):
    return {name: np.asarray(values)[:length] for name, values in stream.items()}


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.references = {}
        self.errors = 0

    def idle_inputs(self):
        dut = self.dut
        for name in ("nmse_valid", "solve_valid", "abort", "play_gap", "delta_gap", "nmse_req_bits",
                     "solve_req_bits", "stream_length"):
            getattr(dut, name).value = 0
        dut.noise_power.value = 0
        dut.pivot_threshold.value = fp_bits(TAU)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        self.idle_inputs()
        self.set_lambda(LAMBDA)
        await self.reset()

    def set_lambda(self, value):
        handle = getattr(self.dut, "lambda")
        handle.value = fp_bits(value)

    async def reset(self, cycles=5):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await ReadOnly()
            if int(dut.nmse_ready.value) or int(dut.solve_ready.value):
                self.errors += 1
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def cycle(self):
        return int(self.dut.cycle.value)

    def capture(self, delay=7.4, snr_db=30, rms=10000.0, seed=None):
        """An aligned NR capture from the alignment model, with its noise power."""
        seed = self.rng.randrange(1 << 20) if seed is None else seed
        if rms not in self.references:
            self.references[rms] = align.nr_reference(seed=31, length=SIZE + 1400, rms=rms)
        gain = self.np_rng.uniform(0.4, 1.1) * np.exp(2j * np.pi * self.np_rng.uniform())
        words = align.capture_words(self.references[rms], SIZE, delay, gain=gain, snr_db=snr_db, seed=seed)
        result = align.align(align.unpack_capture(*words), 32, 0)
        assert result.cause == align.CAUSE_NONE
        signal = np.mean(np.abs(gain * rms) ** 2)
        noise = signal * 10 ** (-snr_db / 10) if snr_db is not None else 0.0
        return result, noise

    def load_stream(self, stream, length=None):
        length = len(stream["u_i"]) if length is None else length
        for k, value in enumerate(stream_bits(stream, length)):
            self.dut.beats[k].value = value
        self.dut.stream_length.value = length
        return length

    async def offer(self, valid, ready, limit=5000):
        """Raise valid at a falling edge and hold it until ready; returns the cycle it was taken."""
        dut = self.dut
        getattr(dut, valid).value = 1
        for _ in range(limit):
            await ReadOnly()
            if int(getattr(dut, ready).value):
                taken = self.cycle()
                await FallingEdge(dut.clk)
                getattr(dut, valid).value = 0
                return taken
            await FallingEdge(dut.clk)
        raise AssertionError(f"{valid} not taken")

    async def nmse(self, result, noise_power, limit=2000):
        dut = self.dut
        values = {name: getattr(result, name, 0) for name, _ in RESULT_FIELDS}
        dut.nmse_req_bits.value = pack(RESULT_FIELDS, values)
        dut.noise_power.value = fp_bits(noise_power)
        await FallingEdge(dut.clk)
        taken = await self.offer("nmse_valid", "nmse_ready")
        dut.noise_power.value = fp_bits(12345.0)
        await with_timeout(RisingEdge(dut.nmse_done), limit * PERIOD_PS, "ps")
        await ReadOnly()
        seen = decode_nmse(dut.nmse_result_bits.value)
        seen["clocks"] = self.cycle() - taken
        await FallingEdge(dut.clk)
        return seen

    async def solve(self, layout, gain, chain=0, limit=200000):
        """One solve task; returns the solve result, the delta beats and the clock count."""
        dut = self.dut
        dut.solve_req_bits.value = solve_req_bits(chain, layout, gain)
        await FallingEdge(dut.clk)
        deltas_before = int(dut.delta_count.value)
        taken = await self.offer("solve_valid", "solve_ready")
        await with_timeout(RisingEdge(dut.solve_done), limit * PERIOD_PS, "ps")
        await ReadOnly()
        result = decode_solve(dut.solve_result_bits.value)
        result["clocks"] = self.cycle() - taken
        # the last delta beat may be taken in the cycle of solve_done
        await self.cycles(2)
        await FallingEdge(dut.clk)
        count = int(dut.delta_count.value) - deltas_before
        deltas = [decode_delta(dut.deltas[(deltas_before + k) % 64].value) for k in range(min(count, 32))]
        return result, deltas, count


def check_nmse(seen, result, noise_power, log):
    expected = engine.nmse_task(result.syu_re, result.syu_im, result.suu, result.syy, result.count,
                                float(np.float32(noise_power)))
    errors = 0
    if seen["aborted"]:
        log.error("NMSE task aborted")
        errors += 1
    if not engine.within_gain_bound(seen["gain"], expected.gain):
        log.error("gain %s, model %s", seen["gain"], expected.gain)
        errors += 1
    for name in ("nmse", "sigma"):
        if not engine.within_nmse_bound(seen[name], getattr(expected, name)):
            log.error("%s %.9g, model %.9g", name, seen[name], getattr(expected, name))
            errors += 1
    return errors, expected


def model_solve(stream, layout, gain, tau, lam):
    """Model pivots and step for a stream; the step is None when the model rejects."""
    norm = engine.normalize(engine.gram(stream, layout))
    column, pivots = engine.pivot_test(norm.a, tau)
    step = engine.step(norm, gain, lam) if column is None else None
    return column, pivots, step


def check_solve(bench, stream, layout, gain, result, deltas, count, log, tau=TAU, lam=LAMBDA):
    """Compare one solve with the model; returns (errors, outcome)."""
    column, pivots, step = model_solve(stream, layout, gain, tau, lam)
    size = layout.size
    lowest = min((p for p in pivots if np.isfinite(p)), default=-1.0)
    errors = 0
    if result["aborted"]:
        log.error("solve aborted without an abort")
        return 1, "aborted"

    if column is not None and lowest < CLEAR_FAIL:
        outcome = "pivot"
        if result["cause"] != CAUSE_PIVOT or count:
            log.error("model rejects at column %d (pivot %.3g): cause %d, %d deltas", column, pivots[column],
                      result["cause"], count)
            errors += 1
        return errors, outcome
    if column is None and lowest > CLEAR_PASS:
        outcome = "solved"
        if result["cause"] != CAUSE_NONE:
            log.error("model passes with lowest pivot %.3g: cause %d", lowest, result["cause"])
            return 1, outcome
    else:
        outcome = "marginal"
        if result["cause"] != CAUSE_NONE:
            return 0, outcome

    if count != size:
        log.error("%d delta beats for M = %d", count, size)
        return errors + 1, outcome
    for k, beat in enumerate(deltas):
        if beat["index"] != k or beat["last"] != int(k == size - 1):
            log.error("delta beat %d: index %d last %d", k, beat["index"], beat["last"])
            errors += 1
    if step is None:
        return errors, outcome
    seen = np.array([beat["value"] for beat in deltas])
    error = engine.step_error(seen, step.delta)
    allowed = step.bound + step.b_allowance
    if not error <= allowed:
        log.error("step error %.3g above %.3g, the bound %.3g plus the b allowance %.3g (kappa %.3g, M %d)", error,
                  allowed, step.bound, step.b_allowance, step.kappa, size)
        errors += 1
    bench.strict_misses = getattr(bench, "strict_misses", 0) + int(not error <= step.bound)
    bench.worst_ratio = max(getattr(bench, "worst_ratio", 0.0), error / allowed)
    return errors, outcome


def check_loads(dut, stream, layout, log):
    """The solver's loads of A', U' and Y' against the model, bit for bit, each entry exactly once."""
    norm = engine.normalize(engine.gram(stream, layout))
    size = layout.size
    expected = {}
    for i in range(size):
        for j in range(i, size):
            expected[0, i, j] = norm.a[i, j]
        expected[1, i, 0] = norm.u[i]
        expected[2, i, 0] = norm.y[i]
    count = int(dut.load_count.value)
    errors = 0
    seen = set()
    for k in range(min(count, 512)):
        word = int(dut.loads[k].value)
        data = word & ((1 << 64) - 1)
        col = (word >> 64) & 31
        row = (word >> 69) & 31
        kind = (word >> 74) & 3
        key = (kind, row, col if kind == 0 else 0)
        if key not in expected or key in seen:
            log.error("load %d: unexpected or repeated entry kind %d row %d col %d", k, kind, row, col)
            errors += 1
            continue
        seen.add(key)
        want = cfp_bits(expected[key])
        if data != want:
            errors += 1
            if errors < 6:
                log.error("load kind %d (%d, %d): %#018x, model %#018x", kind, row, col, data, want)
    if len(seen) != len(expected):
        log.error("%d of %d entries loaded", len(seen), len(expected))
        errors += 1
    return errors, len(expected)


def layout_of_size(rng, size):
    """A random layout with M = size coefficients."""
    order = [0] * 8
    for _ in range(size):
        choices = [b for b in range(8) if order[b] < 7]
        order[rng.choice(choices)] += 1
    return engine.Layout(order=tuple(order), cross_d=tuple(rng.randrange(4) for _ in range(4)),
                         cross_e=tuple(rng.randrange(4) for _ in range(4)))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def nmse_first_cycle_after_reset(dut):
    """An NMSE task offered in the first cycle after reset, then random captures."""
    bench = Bench(dut, 1)
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    bench.idle_inputs()
    bench.set_lambda(LAMBDA)
    dut.rst_n.value = 0
    await bench.cycles(3)
    result, noise = bench.capture()
    values = {name: getattr(result, name, 0) for name, _ in RESULT_FIELDS}
    dut.nmse_req_bits.value = pack(RESULT_FIELDS, values)
    dut.noise_power.value = fp_bits(noise)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    taken = await bench.offer("nmse_valid", "nmse_ready")
    dut._log.info("NMSE task offered from the first cycle after reset taken in cycle %d", taken)
    await with_timeout(RisingEdge(dut.nmse_done), 2000 * PERIOD_PS, "ps")
    await ReadOnly()
    seen = decode_nmse(dut.nmse_result_bits.value)
    await FallingEdge(dut.clk)
    errors, _ = check_nmse(seen, result, noise, dut._log)
    for snr in (20, 30, 40, None):
        result, noise = bench.capture(snr_db=snr, delay=bench.rng.uniform(1, 20))
        seen = await bench.nmse(result, noise)
        task_errors, expected = check_nmse(seen, result, noise, dut._log)
        dut._log.info("SNR %s: nmse %.4g (model %.4g), sigma %.3g, %d clocks", snr, seen["nmse"], expected.nmse,
                      seen["sigma"], seen["clocks"])
        errors += task_errors
    # a compressing PA gives an NMSE well above the noise
    for gain in (complex(0.7, 0.3), complex(-0.2, 1.1)):
        result, noise = bench.capture()
        stream = pa_stream(result.stream, gain, bench.np_rng)
        sums = stream_sums(stream)
        seen = await bench.nmse(sums, noise)
        task_errors, expected = check_nmse(seen, sums, noise, dut._log)
        dut._log.info("compressing PA: nmse %.4g (model %.4g), gain %s", seen["nmse"], expected.nmse, seen["gain"])
        errors += task_errors
    await bench.cycles(2)
    assert int(dut.nmse_dones.value) == 7
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def solve_nr_captures(dut):
    """Solves of NR captures at M = 1, 12 and 24, with bubbles and backpressure; clock count at M = 24."""
    bench = Bench(dut, 2)
    await bench.start()
    errors = 0
    layouts = [
        engine.Layout(order=(1, 0, 0, 0, 0, 0, 0, 0)),
        engine.Layout(order=(5, 3, 2, 0, 2, 0, 0, 0), cross_d=(0, 1, 2, 3), cross_e=(1, 0, 3, 2)),
        engine.Layout(order=(4, 4, 4, 4, 2, 2, 2, 2), cross_d=(0, 1, 2, 3), cross_e=(1, 2, 3, 0)),
    ]
    cases = [(layouts[0], False, 0, 50), (layouts[1], False, 30, 0), (layouts[0], True, 0, 0),
             (layouts[1], True, 30, 20), (layouts[2], True, 0, 0)]
    for layout, nonlinear, play_gap, delta_gap in cases:
        dut.play_gap.value = play_gap
        dut.delta_gap.value = delta_gap
        result, noise = bench.capture()
        stream = result.stream
        if nonlinear:
            stream = pa_stream(stream, complex(0.7, 0.3), bench.np_rng)
        gain = least_squares_gain(stream)
        bench.load_stream(stream)
        solved, deltas, count = await bench.solve(layout, gain)
        solve_errors, outcome = check_solve(bench, stream, layout, gain, solved, deltas, count, dut._log)
        if int(dut.stream_done_cycle.value) < int(dut.last_beat_cycle.value):
            dut._log.error("stream_done before the last beat")
            solve_errors += 1
        after_stream = int(dut.last_solve_done_cycle.value) - int(dut.last_beat_cycle.value)
        dut._log.info("M = %d, %s PA: %s, cause %d, %d clocks, %d of them after the last beat (play gap %d%%)",
                      layout.size, "compressing" if nonlinear else "linear", outcome, solved["cause"],
                      solved["clocks"], after_stream, play_gap)
        errors += solve_errors
    if int(dut.delta_changes.value):
        dut._log.error("delta changed while held %d times", int(dut.delta_changes.value))
        errors += 1
    dut._log.info("worst step error against its allowance: %.3g, %d solves above the bound alone",
                  getattr(bench, "worst_ratio", float("nan")), getattr(bench, "strict_misses", 0))
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def every_size_and_branch_pattern(dut):
    """M = 1 to 24, every pattern of enabled branches, and a cross term with d = 0 beside tap 0."""
    bench = Bench(dut, 3)
    await bench.start()
    result, _ = bench.capture()
    length = 400
    short = cut(pa_stream(result.stream, complex(0.5, -0.6), bench.np_rng), length)
    gain = least_squares_gain(short)
    bench.load_stream(short, length)
    errors = 0
    outcomes = {}
    layouts = [layout_of_size(bench.rng, size) for size in range(1, 25)]
    for pattern in range(1, 256):
        order = tuple((1 + bench.rng.randrange(2)) if pattern >> b & 1 else 0 for b in range(8))
        layouts.append(engine.Layout(order=order, cross_d=tuple(bench.rng.randrange(4) for _ in range(4)),
                                     cross_e=tuple(bench.rng.randrange(4) for _ in range(4))))
    layouts.append(engine.Layout(order=(1, 0, 0, 0, 2, 0, 0, 0), cross_d=(0, 0, 0, 0), cross_e=(0, 0, 0, 0)))
    for layout in layouts:
        dut.delta_gap.value = bench.rng.choice([0, 0, 40])
        solved, deltas, count = await bench.solve(layout, gain, chain=bench.rng.randrange(4))
        solve_errors, outcome = check_solve(bench, short, layout, gain, solved, deltas, count, dut._log)
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        if solve_errors:
            dut._log.error("layout %s failed", layout)
        errors += solve_errors
    dut._log.info("outcomes %s, worst step error against its allowance %.3g, %d solves above the bound alone",
                  outcomes, getattr(bench, "worst_ratio", float("nan")), getattr(bench, "strict_misses", 0))
    last = layouts[-1]
    assert model_solve(short, last, gain, TAU, LAMBDA)[0] is None
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def single_tone_and_silence_rejected(dut):
    """A single tone and a silent capture fail the pivot test and give no delta."""
    bench = Bench(dut, 4)
    await bench.start()
    dut.pivot_threshold.value = fp_bits(2.0**-17)
    count = 600
    tone_i, tone_q = align.quantize16(9000 * np.exp(2j * np.pi * 0.013 * np.arange(count)))
    zero = np.zeros(count, dtype=np.int64)
    layout = engine.Layout(order=(3, 2, 0, 0, 0, 0, 0, 0))
    errors = 0
    for name, (u_i, u_q) in (("tone", (tone_i, tone_q)), ("silence", (zero, zero))):
        stream = dict(u_i=u_i, u_q=u_q, y_i=u_i, y_q=u_q, term=np.arange(count) >= 3)
        bench.load_stream(stream)
        solved, _, deltas = await bench.solve(layout, complex(0.8, 0.1))
        column, pivots, _ = model_solve(stream, layout, complex(0.8, 0.1), 2.0**-17, LAMBDA)
        assert column is not None
        dut._log.info("%s: cause %d, %d deltas, model column %d", name, solved["cause"], deltas, column)
        if solved["cause"] != CAUSE_PIVOT or deltas or solved["aborted"]:
            errors += 1
    # an NR capture passes at the same threshold
    result, _ = bench.capture()
    gain = complex(np.complex64(complex(result.syu_re, result.syu_im) / result.suu))
    layout = engine.Layout(order=(3, 2, 2, 0, 1, 0, 0, 0), cross_d=(1, 0, 0, 0))
    bench.load_stream(result.stream)
    solved, deltas, count = await bench.solve(layout, gain)
    solve_errors, outcome = check_solve(bench, result.stream, layout, gain, solved, deltas, count, dut._log,
                                        tau=2.0**-17)
    dut._log.info("NR: %s", outcome)
    assert outcome == "solved"
    assert errors + solve_errors == 0


async def abort_solve(bench, layout, gain, delay, log, hold_deltas=False):
    """Abort a solve delay clocks after it was taken; returns errors."""
    dut = bench.dut
    dut.delta_gap.value = 100 if hold_deltas else 0
    dut.solve_req_bits.value = solve_req_bits(0, layout, gain)
    await FallingEdge(dut.clk)
    dones = int(dut.solve_dones.value)
    stream_dones = int(dut.stream_dones.value)
    await bench.offer("solve_valid", "solve_ready")
    await bench.cycles(delay)
    await FallingEdge(dut.clk)
    if int(dut.solve_dones.value) != dones:
        log.error("solve ended before the abort at %d", delay)
        return 1
    dut.abort.value = 1
    aborted_at = bench.cycle()
    deltas_at_abort = int(dut.delta_count.value)
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    errors = 0
    waited = 0
    while int(dut.solve_dones.value) == dones and waited < 200000:
        await bench.cycles(1)
        waited += 1
    await bench.cycles(1)
    if int(dut.solve_dones.value) == dones:
        log.error("abort at %d: no solve_done within 200,000 clocks (busy %d, stream_done pulses %d, beats taken "
                  "%d of %d)", delay, int(dut.busy.value), int(dut.stream_dones.value) - stream_dones,
                  int(dut.beats_taken.value), int(dut.stream_length.value))
        await bench.reset()
        return 1
    ended = int(dut.last_solve_done_cycle.value) - aborted_at
    if int(dut.solve_dones.value) != dones + 1:
        log.error("abort at %d: %d done pulses", delay, int(dut.solve_dones.value) - dones)
        errors += 1
    if ended > ABORT_BOUND:
        log.error("abort at %d: solve_done %d clocks after the abort", delay, ended)
        errors += 1
    result = decode_solve(dut.last_solve_result.value)
    await FallingEdge(dut.clk)
    if not result["aborted"]:
        log.error("abort at %d: result without aborted", delay)
        errors += 1
    if int(dut.stream_dones.value) != stream_dones + 1:
        log.error("abort at %d: %d stream_done pulses", delay, int(dut.stream_dones.value) - stream_dones)
        errors += 1
    dut.delta_gap.value = 0
    await bench.cycles(50)
    if int(dut.delta_count.value) != deltas_at_abort:
        log.error("abort at %d: delta beats after the abort", delay)
        errors += 1
    if int(dut.busy.value):
        log.error("abort at %d: busy after the done pulse", delay)
        errors += 1
    log.info("abort %d clocks into the solve: done after %d clocks", delay, ended)
    return errors


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_in_every_step(dut):
    """Abort during the stream, the normalization, both factorizations, the substitutions and the delta output."""
    bench = Bench(dut, 5)
    await bench.start()
    result, noise = bench.capture()
    layout = engine.Layout(order=(4, 3, 2, 1, 1, 1, 0, 0), cross_d=(0, 2, 0, 0), cross_e=(1, 3, 0, 0))
    length = 600
    short = cut(pa_stream(result.stream, complex(0.9, 0.1), bench.np_rng), length)
    gain = least_squares_gain(short)
    bench.load_stream(short, length)

    solved, deltas, count = await bench.solve(layout, gain)
    errors, _ = check_solve(bench, short, layout, gain, solved, deltas, count, dut._log)
    total = solved["clocks"]
    stream_end = int(dut.last_beat_cycle.value) - (int(dut.cycle.value) - total)
    dut._log.info("reference solve: %d clocks, stream ends after about %d", total, stream_end)

    points = [5, stream_end // 2, stream_end + 3]
    points += [stream_end + (total - stream_end) * k // 8 for k in range(1, 8)]
    for point in points:
        errors += await abort_solve(bench, layout, gain, point, dut._log)

    # NMSE task abort
    values = {name: getattr(result, name, 0) for name, _ in RESULT_FIELDS}
    dut.nmse_req_bits.value = pack(RESULT_FIELDS, values)
    await FallingEdge(dut.clk)
    nmse_dones = int(dut.nmse_dones.value)
    await bench.offer("nmse_valid", "nmse_ready")
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    waited = 0
    while int(dut.nmse_dones.value) == nmse_dones and waited < ABORT_BOUND + 2:
        await bench.cycles(1)
        waited += 1
    await bench.cycles(1)
    if int(dut.nmse_dones.value) != nmse_dones + 1:
        dut._log.error("NMSE abort: %d done pulses within the bound", int(dut.nmse_dones.value) - nmse_dones)
        errors += 1
    elif not decode_nmse(dut.last_nmse_result.value)["aborted"]:
        dut._log.error("NMSE abort in the cycle after the start: done without aborted")
        errors += 1
    await FallingEdge(dut.clk)

    # a normal solve afterwards
    solved, deltas, count = await bench.solve(layout, gain)
    solve_errors, _ = check_solve(bench, short, layout, gain, solved, deltas, count, dut._log)
    assert errors + solve_errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_solve(dut):
    """Reset in the middle of a solve, then a solve offered from the first cycle after reset."""
    bench = Bench(dut, 6)
    await bench.start()
    result, _ = bench.capture()
    gain = complex(np.complex64(complex(result.syu_re, result.syu_im) / result.suu))
    layout = engine.Layout(order=(3, 2, 2, 0, 1, 0, 0, 0), cross_d=(1, 0, 0, 0))
    bench.load_stream(result.stream)
    dut.solve_req_bits.value = solve_req_bits(1, layout, gain)
    await FallingEdge(dut.clk)
    await bench.offer("solve_valid", "solve_ready")
    await bench.cycles(8000)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.cycles(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    # offered from the first cycle after reset
    taken = await bench.offer("solve_valid", "solve_ready")
    dut._log.info("solve offered from the first cycle after reset taken in cycle %d", taken)
    await with_timeout(RisingEdge(dut.solve_done), 200000 * PERIOD_PS, "ps")
    await ReadOnly()
    solved = decode_solve(dut.solve_result_bits.value)
    await bench.cycles(2)
    await FallingEdge(dut.clk)
    count = int(dut.delta_count.value)
    deltas = [decode_delta(dut.deltas[k].value) for k in range(min(count, 32))]
    errors, outcome = check_solve(bench, result.stream, layout, gain, solved, deltas, count, dut._log)
    assert int(dut.solve_dones.value) == 1, "a done pulse came for the solve killed by reset"
    assert outcome == "solved" and errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ready_low_during_reset(dut):
    """nmse_ready and solve_ready stay low in every cycle of a reset, from time 0 and after a task."""
    bench = Bench(dut, 7)
    await bench.start()
    result, noise = bench.capture()
    seen = await bench.nmse(result, noise)
    errors, _ = check_nmse(seen, result, noise, dut._log)
    await bench.reset()
    if bench.errors:
        dut._log.error("a ready output high in %d reset cycles", bench.errors)
    assert errors + bench.errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_with_delta_held(dut):
    """Abort while the first delta beat waits for delta_ready."""
    bench = Bench(dut, 8)
    await bench.start()
    result, _ = bench.capture()
    layout = engine.Layout(order=(3, 2, 0, 0, 1, 0, 0, 0), cross_d=(1, 0, 0, 0))
    short = cut(pa_stream(result.stream, complex(0.9, 0.1), bench.np_rng), 600)
    gain = least_squares_gain(short)
    bench.load_stream(short, 600)
    solved, deltas, count = await bench.solve(layout, gain)
    errors, _ = check_solve(bench, short, layout, gain, solved, deltas, count, dut._log)
    errors += await abort_solve(bench, layout, gain, solved["clocks"] + 50, dut._log, hold_deltas=True)
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def layout_out_of_range(dut):
    """M = 0 and M above 24 start no stream, raise stream_done once and end with CausePivot."""
    bench = Bench(dut, 9)
    await bench.start()
    result, _ = bench.capture()
    bench.load_stream(result.stream)
    errors = 0
    for order in [(0,) * 8, (7, 7, 7, 4, 0, 0, 0, 0), (7,) * 8]:
        layout = engine.Layout(order=order)
        starts = int(dut.stream_starts.value)
        stream_dones = int(dut.stream_dones.value)
        solved, _, count = await bench.solve(layout, complex(0.5, 0.5), limit=2000)
        seen = (solved["cause"], solved["aborted"], count, int(dut.stream_starts.value) - starts,
                int(dut.stream_dones.value) - stream_dones)
        dut._log.info("M = %d: cause %d, aborted %d, %d deltas, %d stream starts, %d stream_done pulses, %d clocks",
                      layout.size, *seen, solved["clocks"])
        if seen != (CAUSE_PIVOT, 0, 0, 0, 1):
            errors += 1
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def tight_regularized_solves(dut):
    """With lambda = 1 the condition number stays below M + 1, and the bound is tight enough to see one
    term of the Gram missing (about three times the bound for these captures)."""
    bench = Bench(dut, 10)
    await bench.start()
    bench.set_lambda(1.0)
    result, _ = bench.capture()
    stream = pa_stream(result.stream, complex(0.8, -0.2), bench.np_rng)
    gain = least_squares_gain(stream)
    bench.load_stream(stream)
    errors = 0
    worst = 0.0
    layouts = [
        engine.Layout(order=(1, 0, 0, 0, 0, 0, 0, 0)),
        engine.Layout(order=(2, 0, 0, 0, 1, 0, 0, 0), cross_d=(0, 0, 0, 0), cross_e=(1, 0, 0, 0)),
        engine.Layout(order=(3, 2, 2, 0, 1, 0, 0, 0), cross_d=(1, 0, 0, 0)),
        engine.Layout(order=(3, 3, 3, 3, 1, 1, 1, 1), cross_d=(0, 1, 2, 3), cross_e=(1, 2, 3, 0)),
        engine.Layout(order=(4, 4, 4, 4, 2, 2, 2, 2), cross_d=(0, 1, 2, 3), cross_e=(1, 2, 3, 0)),
    ]
    for layout in layouts:
        size = layout.size
        solved, deltas, count = await bench.solve(layout, gain)
        solve_errors, outcome = check_solve(bench, stream, layout, gain, solved, deltas, count, dut._log, lam=1.0)
        _, _, step = model_solve(stream, layout, gain, TAU, 1.0)
        if step is not None and count == size:
            error = engine.step_error([beat["value"] for beat in deltas], step.delta)
            dut._log.info("M = %d: %s, kappa %.3g, step error %.3g against the bound %.3g (|delta64| %.3g)", size,
                          outcome, step.kappa, error, step.bound + step.b_allowance, np.linalg.norm(step.delta))
            worst = max(worst, error / (step.bound + step.b_allowance))
        else:
            dut._log.info("M = %d: %s, cause %d", size, outcome, solved["cause"])
        errors += solve_errors
    dut._log.info("largest step error against the bound %.3g", worst)
    assert errors == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def gram_bit_exact(dut):
    """A', U' and Y' as loaded into the solver equal the model bit for bit, for NR captures and patterns."""
    bench = Bench(dut, 12)
    await bench.start()
    errors = 0
    layouts = [
        engine.Layout(order=(1, 0, 0, 0, 0, 0, 0, 0)),
        engine.Layout(order=(5, 3, 2, 0, 2, 0, 0, 0), cross_d=(0, 1, 2, 3), cross_e=(1, 0, 3, 2)),
        engine.Layout(order=(1, 0, 0, 0, 2, 0, 0, 0), cross_d=(0, 0, 0, 0), cross_e=(0, 0, 0, 0)),
        engine.Layout(order=(4, 4, 4, 4, 2, 2, 2, 2), cross_d=(0, 1, 2, 3), cross_e=(1, 2, 3, 0)),
        engine.Layout(order=(0, 0, 0, 0, 7, 7, 7, 3), cross_d=(3, 2, 1, 0), cross_e=(0, 3, 3, 1)),
        engine.Layout(order=(7, 7, 7, 3, 0, 0, 0, 0)),
    ]
    for index, layout in enumerate(layouts):
        dut.play_gap.value = bench.rng.choice([0, 30])
        result, _ = bench.capture(rms=bench.rng.choice([10000.0, 6000.0]))
        stream = pa_stream(result.stream, complex(0.6, 0.5), bench.np_rng)
        if index % 2:
            # marks and a short stream
            stream = cut(stream, 700)
            stream["term"] = stream["term"] & (bench.np_rng.uniform(size=700) > 0.1)
        gain = least_squares_gain(stream)
        bench.load_stream(stream)
        await bench.solve(layout, gain)
        load_errors, entries = check_loads(dut, stream, layout, dut._log)
        dut._log.info("M = %d: %d entries of A', U' and Y', %d wrong", layout.size, entries, load_errors)
        errors += load_errors
    assert errors == 0
