"""cocotb tests of mtp_adapt_solve against a NumPy float64 Cholesky of the same float32 inputs."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

from mtp_model import engine

PERIOD_PS = 2712
CAUSE_NONE = 0
CAUSE_PIVOT = 4
ABORT_BOUND = 200
CYCLE_LIMIT = 25000
PHASES = ("scan", "setup", "pivot test", "regularized", "cross", "forward", "back", "output")


def bits(value):
    return int(np.float32(value).view(np.uint32))


def to_float(raw):
    return float(np.uint32(int(raw)).view(np.float32))


def f32c(z):
    """Complex array with real and imaginary parts rounded to single."""
    z = np.asarray(z)
    return z.real.astype(np.float32).astype(np.float64) + 1j * z.imag.astype(np.float32).astype(
        np.float64
    )


def hermitian_from_upper(a):
    """Hermitian matrix of single values built from the upper triangle, with a real diagonal."""
    upper = np.triu(f32c(a), 1)
    diag = np.diag(a).real.astype(np.float32).astype(np.float64)
    return upper + upper.conj().T + np.diag(diag)


def normalized(a):
    """Scale so the largest part lies in [1, 2), as the engine's shared exponent does."""
    largest = max(np.abs(a.real).max(), np.abs(a.imag).max())
    return a * 2.0 ** -np.floor(np.log2(largest)) if largest else a


def random_system(rng, size, cond):
    """Hermitian positive definite A' with the given condition number, and U', Y'."""
    q, _ = np.linalg.qr(rng.normal(size=(size, size)) + 1j * rng.normal(size=(size, size)))
    values = np.logspace(0, -np.log10(cond), size)
    a = hermitian_from_upper(normalized(q @ np.diag(values) @ q.conj().T))
    u = f32c(rng.normal(size=size) + 1j * rng.normal(size=size))
    y = f32c(rng.normal(size=size) + 1j * rng.normal(size=size))
    return a, u, y


def expected_outcome(a, u, y, tau, lam, gain):
    """None for a reject, or the float64 step and its bound."""
    failing, _ = engine.pivot_test(a, tau)
    if failing is not None:
        return None
    with np.errstate(all="ignore"):
        step = engine.step(engine.Normalized(0, a, u, y), gain, lam)
    if not np.all(np.isfinite(step.delta)):
        return None
    return step


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.solve = dut.u_solve

    async def start_clock(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        self.quiet()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def quiet(self):
        dut = self.dut
        for name in ("ld_valid", "ld_kind", "ld_row", "ld_col", "ld_re", "ld_im", "start", "size",
                     "pivot_threshold", "lambda", "gain_re", "gain_im", "abort_in"):
            getattr(dut, name).value = 0
        dut.delta_ready.value = 1

    async def load(self, a, u, y, gaps=True):
        dut = self.dut
        size = a.shape[0]
        entries = [(0, r, c, a[r, c]) for r in range(size) for c in range(r, size)]
        entries += [(1, r, 0, u[r]) for r in range(size)] + [(2, r, 0, y[r]) for r in range(size)]
        self.rng.shuffle(entries)
        for kind, row, col, value in entries:
            while gaps and self.rng.random() < 0.2:
                dut.ld_valid.value = 0
                await FallingEdge(dut.clk)
            dut.ld_valid.value = 1
            dut.ld_kind.value = kind
            dut.ld_row.value = row
            dut.ld_col.value = col
            dut.ld_re.value = bits(value.real)
            dut.ld_im.value = bits(value.imag)
            await FallingEdge(dut.clk)
        dut.ld_valid.value = 0

    async def run(self, a, u, y, tau, lam, gain, ready_prob=1.0, abort_phase=None, loaded=False):
        """One solve; returns (done fields, beats, clocks from start to done, phase aborted in)."""
        dut = self.dut
        size = a.shape[0]
        if not loaded:
            await self.load(a, u, y)
        dut.size.value = size
        dut.pivot_threshold.value = bits(tau)
        dut.__getattr__("lambda").value = bits(lam)
        dut.gain_re.value = bits(gain.real)
        dut.gain_im.value = bits(gain.imag)
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        start = 0
        clock = 0
        beats = []
        hit = None
        abort_clock = None
        if abort_phase is not None:
            while True:
                await ReadOnly()
                if self.phase() == abort_phase:
                    break
                if int(dut.done.value):
                    raise AssertionError(f"finished before reaching {abort_phase}")
                await FallingEdge(dut.clk)
                clock += 1
            await FallingEdge(dut.clk)
            clock += 1
            hit = self.phase()
            dut.delta_ready.value = 0
            dut.abort_in.value = 1
            abort_clock = clock
            await FallingEdge(dut.clk)
            clock += 1
            dut.abort_in.value = 0
        else:
            # Python stays off the clock until the first beat or the end
            begin = cocotb.utils.get_sim_time("ps")
            await First(RisingEdge(dut.done), RisingEdge(dut.delta_valid),
                        ClockCycles(dut.clk, CYCLE_LIMIT))
            await FallingEdge(dut.clk)
            clock = round((cocotb.utils.get_sim_time("ps") - begin) / PERIOD_PS)
        while True:
            dut.delta_ready.value = int(self.rng.random() < ready_prob)
            await ReadOnly()
            if int(dut.delta_valid.value) and int(dut.delta_ready.value):
                beats.append((int(dut.delta_index.value), int(dut.delta_last.value),
                              complex(to_float(dut.delta_re.value), to_float(dut.delta_im.value))))
            if int(dut.done.value):
                fields = dict(aborted=int(dut.aborted.value), cause=int(dut.cause.value))
                break
            await FallingEdge(dut.clk)
            clock += 1
            assert clock - start < CYCLE_LIMIT + 1000, "watchdog: no done"
        await FallingEdge(dut.clk)
        dut.delta_ready.value = 1
        if abort_clock is not None:
            fields["abort_clocks"] = clock - abort_clock
        return fields, beats, clock, hit

    def phase(self):
        state = int(self.solve.state_q.value)
        phase = int(self.solve.phase_q.value)
        regular = int(self.solve.regular_q.value)
        if state == 1:
            return "scan"
        if state == 2:
            return "setup"
        if state == 12:
            return "output"
        if state in (0, 13):
            return None
        if phase == 0:
            return "regularized" if regular else "pivot test"
        return ("pivot test", "cross", "forward", "back")[phase]


def check_step(size, fields, beats, step):
    """Errors of an accepted solve against the float64 step and the bound of the specification."""
    errors = []
    if fields["aborted"] or fields["cause"] != CAUSE_NONE:
        return [f"rejected with {fields}, expected a step"], None
    if [b[0] for b in beats] != list(range(size)):
        errors.append(f"beat indices {[b[0] for b in beats]}")
    if [b[1] for b in beats] != [0] * (size - 1) + [1]:
        errors.append("last flag not on the final beat only")
    if len(beats) != size:
        return errors, None
    delta = np.array([b[2] for b in beats])
    error = engine.step_error(delta, step.delta)
    if not error <= step.bound:
        errors.append(f"step error {error:.3e} above the bound {step.bound:.3e}")
    return errors, error / step.bound if step.bound else 0.0


def check_reject(fields, beats):
    if fields["aborted"] or fields["cause"] != CAUSE_PIVOT or beats:
        return [f"expected a pivot reject without beats, got {fields} and {len(beats)} beats"]
    return []


async def solve_and_check(bench, a, u, y, tau, lam, gain, ready_prob=1.0, label=""):
    step = expected_outcome(a, u, y, tau, lam, gain)
    fields, beats, clocks, _ = await bench.run(a, u, y, tau, lam, gain, ready_prob)
    if step is None:
        return [f"{label}: {e}" for e in check_reject(fields, beats)], clocks, None
    errors, ratio = check_step(a.shape[0], fields, beats, step)
    return [f"{label}: {e}" for e in errors], clocks, ratio


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_systems(dut):
    """Well-conditioned systems of every size from 1 to 24, with output backpressure."""
    bench = Bench(dut, 31)
    await bench.start_clock()
    rng = np.random.default_rng(31)
    errors = []
    ratios = []
    clocks_24 = None
    for size in list(range(1, 25)) + [24, 13, 7]:
        a, u, y = random_system(rng, size, rng.uniform(1, 100))
        gain = complex(np.float32(rng.uniform(0.5, 2)), np.float32(rng.uniform(-1, 1)))
        lam = float(np.float32(rng.choice([0.0, 2.0**-12, 2.0**-6])))
        ready = 1.0 if size == 24 and clocks_24 is None else 0.6
        found, clocks, ratio = await solve_and_check(bench, a, u, y, 2.0**-20, lam, gain,
                                                     ready, f"size {size}")
        errors += found
        if ratio is not None:
            ratios.append(ratio)
        if size == 24 and clocks_24 is None:
            clocks_24 = clocks
    for line in errors[:10]:
        dut._log.error(line)
    dut._log.info(f"largest step error as a fraction of its bound: {max(ratios):.3e}")
    dut._log.info(f"clocks from start to done for M = 24, no backpressure: {clocks_24}")
    assert not errors
    assert clocks_24 < 25000


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_threshold_edges(dut):
    """Ill-conditioned systems with the smallest pivot ratio just above and below tau."""
    bench = Bench(dut, 32)
    await bench.start_clock()
    rng = np.random.default_rng(32)
    errors = []
    accepted = rejected = 0
    for size, cond in ((6, 1e4), (12, 1e5), (24, 1e3), (24, 3e5)):
        a, u, y = random_system(rng, size, cond)
        _, ratios = engine.pivot_test(a, 0.0)
        smallest = min(ratios)
        gain = complex(1.0, -0.25)
        for factor, should_pass in ((0.99, True), (1.01, False)):
            tau = float(np.float32(smallest * factor))
            found, _, _ = await solve_and_check(bench, a, u, y, tau, 0.0, gain, 1.0,
                                                f"size {size} cond {cond:g} tau x{factor}")
            errors += found
            outcome = expected_outcome(a, u, y, tau, 0.0, gain)
            assert (outcome is not None) == should_pass, "the model disagrees with the setup"
            accepted += should_pass
            rejected += not should_pass
    for line in errors:
        dut._log.error(line)
    assert not errors
    assert accepted == 4 and rejected == 4


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_singular_and_nonfinite(dut):
    """A single tone, silence, NaN and infinity in the inputs and a zero gain are all rejected."""
    bench = Bench(dut, 33)
    await bench.start_clock()
    rng = np.random.default_rng(33)
    errors = []
    size = 12
    v = rng.normal(size=size) + 1j * rng.normal(size=size)
    tone = hermitian_from_upper(normalized(np.outer(v, v.conj())))
    _, u, y = random_system(rng, size, 10)
    cases = [("single tone", tone, u, y, complex(1, 0)),
             ("silence", np.zeros((size, size), complex), u * 0, y * 0, complex(1, 0))]
    a, u, y = random_system(rng, size, 10)
    nan_a = a.copy()
    nan_a[3, 9] = complex(np.nan, 0)
    nan_a[9, 3] = complex(np.nan, 0)
    inf_u = u.copy()
    inf_u[5] = complex(np.inf, 0)
    inf_diag = a.copy()
    inf_diag[7, 7] = np.inf
    cases += [("NaN in A'", nan_a, u, y, complex(1, 0)),
              ("infinite U'", a, inf_u, y, complex(1, 0)),
              ("infinite diagonal", inf_diag, u, y, complex(1, 0)),
              ("zero gain", a, u, y, complex(0, 0))]
    for label, a_case, u_case, y_case, gain in cases:
        fields, beats, _, _ = await bench.run(a_case, u_case, y_case, 2.0**-20, 2.0**-10, gain)
        errors += [f"{label}: {e}" for e in check_reject(fields, beats)]
    found, _, _ = await solve_and_check(bench, a, u, y, 2.0**-20, 2.0**-10, complex(1, 0),
                                        label="after the rejects")
    errors += found
    for line in errors:
        dut._log.error(line)
    assert not errors


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_abort_each_phase(dut):
    """An abort in each phase ends the solve with aborted set and no further beat."""
    bench = Bench(dut, 34)
    await bench.start_clock()
    rng = np.random.default_rng(34)
    a, u, y = random_system(rng, 24, 20)
    gain = complex(0.9, 0.3)
    errors = []
    for phase in PHASES:
        fields, beats, _, hit = await bench.run(a, u, y, 2.0**-20, 2.0**-10, gain,
                                                abort_phase=phase)
        if hit != phase:
            errors.append(f"abort meant for {phase} landed in {hit}")
        if not fields["aborted"]:
            errors.append(f"{phase}: done without aborted")
        if fields["abort_clocks"] > ABORT_BOUND:
            errors.append(f"{phase}: done {fields['abort_clocks']} clocks after the abort")
        if phase != "output" and beats:
            errors.append(f"{phase}: {len(beats)} beats after an abort")
        dut._log.info(f"abort in {phase}: done after {fields['abort_clocks']} clocks")
        found, _, _ = await solve_and_check(bench, a, u, y, 2.0**-20, 2.0**-10, gain,
                                            label=f"solve after abort in {phase}")
        errors += found
    for line in errors:
        dut._log.error(line)
    assert not errors


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_mid_solve(dut):
    """Reset in the middle of a solve, then a load in the first clock after reset."""
    bench = Bench(dut, 35)
    await bench.start_clock()
    rng = np.random.default_rng(35)
    a, u, y = random_system(rng, 16, 50)
    gain = complex(1.1, -0.2)
    await bench.load(a, u, y)
    dut.size.value = 16
    dut.pivot_threshold.value = bits(2.0**-20)
    dut.__getattr__("lambda").value = bits(2.0**-10)
    dut.gain_re.value = bits(gain.real)
    dut.gain_im.value = bits(gain.imag)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await ClockCycles(dut.clk, 2000)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.done.value) == 0 and int(dut.busy.value) == 0
    dut.rst_n.value = 1
    # the first load goes out in this very clock
    await bench.load(a, u, y, gaps=False)
    found, clocks, _ = await solve_and_check(bench, a, u, y, 2.0**-20, 2.0**-10, gain,
                                             label="after reset")
    await ReadOnly()
    for line in found:
        dut._log.error(line)
    assert not found


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_conditioning_sweep(dut):
    """Condition numbers from 1 to 1e6 without regularization, against the bound."""
    bench = Bench(dut, 36)
    await bench.start_clock()
    rng = np.random.default_rng(36)
    errors = []
    ratios = []
    for cond in (1.0, 1e1, 1e2, 1e3, 1e4, 1e5, 1e6):
        for size in (8, 24):
            a, u, y = random_system(rng, size, cond)
            gain = complex(np.float32(rng.uniform(0.5, 2)), np.float32(rng.uniform(-1, 1)))
            found, _, ratio = await solve_and_check(bench, a, u, y, 2.0**-40, 0.0, gain, 0.8,
                                                    f"size {size} cond {cond:g}")
            errors += found
            if ratio is not None:
                ratios.append((cond, size, ratio))
    for cond, size, ratio in ratios:
        dut._log.info(f"cond {cond:g} size {size}: step error / bound = {ratio:.3e}")
    for line in errors:
        dut._log.error(line)
    assert not errors
    assert len(ratios) == 14, "every system of the sweep must be accepted"
