"""Judge cases one ulp from where any judge constant, or ADAPT_JUDGE_SCATTER at its reset value, would move them."""

import re
from pathlib import Path

import cocotb
import numpy as np

from mtp_model.coef import Cause, End
from tb_coef import Job, make_tb

F32 = np.float32
ONE_DB = F32(10**0.1)
TWO_DB = F32(10**0.2)
NINE = F32(9.0)
SCATTER = F32(0.2)
SCALES = {0: F32(1.0), 1: F32(0.5), 2: F32(0.25)}
CHAIN = 2
ORDERS = [2, 1, 0, 0, 0, 0, 0, 0]
HEADER = Path(__file__).resolve().parents[3] / "sw" / "include" / "mtp_dfe_regs.h"

# The single-precision constants as the specification writes them
assert ONE_DB == F32(1.2589254) and TWO_DB == F32(1.5848932)


def ulp_step(value, direction):
    return np.nextafter(F32(value), F32(np.inf) if direction > 0 else F32(-np.inf), dtype=np.float32)


def mul(a, b):
    return F32(F32(a) * F32(b))


def add(a, b):
    return F32(F32(a) + F32(b))


def sub(a, b):
    return F32(F32(a) - F32(b))


def capture_variance(level, sigma, scatter=SCATTER, scale=SCALES[1]):
    q = mul(level, scatter)
    return add(mul(q, mul(q, scale)), mul(sigma, sigma))


def mean_and_variance(captures, scatter=SCATTER, scale=SCALES[1], floor=None):
    """S * inv(k) and V * inv(k)^2, summed in capture order, with each level at floor or above."""
    total = variance = F32(0.0)
    for x, sigma in captures:
        level = x if floor is None else max(x, floor)
        total = add(total, x)
        variance = add(variance, capture_variance(level, sigma, scatter, scale))
    inverse = F32(1.0) / F32(len(captures))
    return mul(total, inverse), mul(variance, mul(inverse, inverse))


def formation(x1, x, one_db=ONE_DB):
    """End of the job that brings x after the measurement x1."""
    if x <= mul(one_db, x1) and x1 <= mul(one_db, x):
        return (End.UPDATE, Cause.NONE)
    return (End.MEASURE, Cause.NONE)


def trial(baseline, captures, one_db=ONE_DB, two_db=TWO_DB, nine=NINE, scatter=SCATTER, scale=SCALES[1]):
    """End of the job that brings the last of the trial's captures."""
    base_mean, base_variance = mean_and_variance(baseline, scatter, scale)
    trial_mean, trial_variance = mean_and_variance(captures, scatter, scale, floor=base_mean)
    limit = mul(one_db, base_mean)
    spread = add(trial_variance, mul(two_db, base_variance))
    difference = sub(trial_mean, limit)
    decided = mul(difference, difference) > mul(spread, nine)
    if difference > 0 and decided:
        return (End.REJECT, Cause.ROLLBACK)
    if difference < 0 and decided:
        return (End.UPDATE, Cause.NONE)
    return (End.HOLD, Cause.NONE)


def flips(outcome, moved):
    """Directions of a one-ulp change of the constant (-1, +1) that change the outcome."""
    return [direction for direction in (-1, 1) if moved(direction) != outcome]


# Case data

def formation_cases():
    """x exactly at 10^0.1 * x1 and one ulp above it, with a first measurement whose product
    moves under a one-ulp change of the constant in both directions."""
    for step in range(1, 4096):
        x1 = F32(np.ldexp(F32(1.0) + F32(step) * F32(2.0**-12) + F32(3 * 2.0**-22), -7))
        at = mul(ONE_DB, x1)
        if mul(ulp_step(ONE_DB, -1), x1) < at < mul(ulp_step(ONE_DB, 1), x1):
            return x1, [at, ulp_step(at, 1)]
    raise AssertionError("no first measurement moves with the 1 dB constant")


def limit_case():
    """A trial mean exactly at 10^0.1 times the baseline mean with every sigma 0, so d = 0."""
    for step in range(1, 4096):
        x1 = F32(np.ldexp(F32(1.0) + F32(step) * F32(2.0**-12) + F32(5 * 2.0**-23), -6))
        x2 = F32(x1 * F32(1.0625))
        baseline = [(x1, F32(0.0)), (x2, F32(0.0))]
        mean, _ = mean_and_variance(baseline)
        at = mul(ONE_DB, mean)
        if mul(ulp_step(ONE_DB, -1), mean) < at < mul(ulp_step(ONE_DB, 1), mean):
            return baseline, at
    raise AssertionError("no baseline mean moves with the 1 dB constant")


def edge_cases(name, cap_len=1):
    """Trial sigmas either side of the reject edge of a clearly worse trial, one for each direction
    in which a one-ulp change of the named constant changes the end.

    A one-ulp change of a constant only moves a product whose other factor lets it, often in one
    direction only, so we try a few baselines and trial values and take each direction from the
    first that gives it. For each we find the edge by bisection on the bit pattern of the trial
    sigma and then look next to it for a sigma that the direction flips. Returns (baseline, x,
    sigma, end) for -1 and +1 ulp.
    """
    scale = SCALES[cap_len]
    constant = dict(two_db=TWO_DB, nine=NINE, scatter=SCATTER, scale=scale)[name]
    found = {}
    for attempt in range(32):
        baseline = [(F32(0.0100), F32(0.0100)), (F32(0.0103 + 1e-6 * attempt), F32(0.0098))]
        x = F32(0.0700 + 1e-6 * attempt)

        def outcome(word, **moved):
            return trial(baseline, [(x, from_bits(word))], **dict(dict(scale=scale), **moved))

        low, high = bits(F32(1.0e-5)), bits(F32(1.0e-1))
        decided = outcome(low)
        assert decided == (End.REJECT, Cause.ROLLBACK) and outcome(high) == (End.HOLD, Cause.NONE)
        while high - low > 1:
            middle = (low + high) // 2
            if outcome(middle) == decided:
                low = middle
            else:
                high = middle
        for offset in range(64):
            for word in (low - offset, high + offset):
                wanted = outcome(word)
                for direction in flips(wanted, lambda d: outcome(word, **{name: ulp_step(constant, d)})):
                    found.setdefault(direction, (baseline, x, from_bits(word), wanted))
        if len(found) == 2:
            return [found[-1], found[1]]
    raise AssertionError(f"no trial sigma on the edge of {name} for both directions")


def header_reset(name):
    match = re.search(rf"#define MTP_DFE_{name}_RESET (0x[0-9a-fA-F]+)u", HEADER.read_text())
    assert match, f"no reset value of {name} in {HEADER.name}"
    return int(match.group(1), 16)


def bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def from_bits(word):
    return np.array(word & 0xFFFFFFFF, dtype=np.uint32).view(np.float32)[()]


# Runs

async def run_end(tb, job, limit=40000):
    """Run one job and return its (end, cause), with no reference model in the loop."""
    if job.delta is None:
        job.delta = tb.random_delta(sum(ORDERS))
    tb.clear_records()
    tb.job_queue.append(job)
    for _ in range(limit):
        await tb.clocks()
        if tb.ends:
            break
    else:
        raise AssertionError(f"job on chain {job.chain} did not end in {limit} clocks")
    await tb.clocks(2)
    tb.current = None
    assert len(tb.ends) == 1, f"{len(tb.ends)} ends for one job"
    chain, end, cause = tb.ends[0]
    assert chain == job.chain
    return (End(end), Cause(cause) if End(end) == End.REJECT else Cause.NONE)


async def fresh_chain(tb):
    """A transmit change clears the baseline, the measurement and any trial."""
    await tb.tx_change(CHAIN)


async def expect_end(tb, job, wanted, label):
    seen = await run_end(tb, job)
    tb.dut._log.info(f"{label}: x {float(job.x)!r} sigma {float(job.sigma)!r} -> {seen[0].name} {seen[1].name}")
    assert seen == wanted, f"{label}: ended {seen[0].name} {seen[1].name}, expected {wanted[0].name} {wanted[1].name}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def one_db_formation_edges(dut):
    """Baseline formation with x at 10^0.1 * x1 and one ulp above, on a product that either ulp of 10^0.1 moves."""
    tb = await make_tb(dut, 201)
    await tb.enable(CHAIN, orders=ORDERS)
    x1, values = formation_cases()
    for x in values:
        wanted = formation(x1, x)
        moved = flips(wanted, lambda d: formation(x1, x, one_db=ulp_step(ONE_DB, d)))
        assert moved, f"x {x!r} does not depend on the last bit of 10^0.1"
        await fresh_chain(tb)
        await expect_end(tb, Job(CHAIN, x=x1, sigma=0.0001), (End.MEASURE, Cause.NONE), "first measurement")
        await expect_end(tb, Job(CHAIN, x=x, sigma=0.0001), wanted, f"formation (flips for {moved})")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def one_db_trial_limit(dut):
    """A trial mean exactly at the 1 dB limit with no variance holds, and either ulp of 10^0.1 decides it."""
    tb = await make_tb(dut, 202)
    # With c = 0 and every sigma 0 the variance is 0, so one ulp of the limit decides the trial
    tb.scatter = F32(0.0)
    await tb.enable(CHAIN, orders=ORDERS)
    baseline, x = limit_case()
    wanted = trial(baseline, [(x, F32(0.0))], scatter=F32(0.0))
    moved = flips(wanted, lambda d: trial(baseline, [(x, F32(0.0))], one_db=ulp_step(ONE_DB, d), scatter=F32(0.0)))
    assert wanted == (End.HOLD, Cause.NONE) and moved == [-1, 1], (wanted, moved)
    await fresh_chain(tb)
    for index, (value, sigma) in enumerate(baseline):
        end = End.MEASURE if index == 0 else End.UPDATE
        await expect_end(tb, Job(CHAIN, x=value, sigma=sigma), (end, Cause.NONE), f"baseline capture {index + 1}")
    await expect_end(tb, Job(CHAIN, x=x, sigma=0.0), wanted, "trial at the limit")


async def spread_edges(tb, name, cap_len=1):
    assert tb.has_scatter, "the unit has no judge_scatter input"
    await tb.enable(CHAIN, orders=ORDERS)
    for direction, (baseline, x, sigma, wanted) in zip((-1, 1), edge_cases(name, cap_len)):
        await fresh_chain(tb)
        for index, (value, base_sigma) in enumerate(baseline):
            end = End.MEASURE if index == 0 else End.UPDATE
            await expect_end(tb, Job(CHAIN, x=value, sigma=base_sigma, cap_len=cap_len), (end, Cause.NONE),
                             f"baseline capture {index + 1}")
        await expect_end(tb, Job(CHAIN, x=x, sigma=sigma, cap_len=cap_len), wanted,
                         f"trial on the {name} edge (flips for {direction:+d} ulp)")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def two_db_spread_edges(dut):
    """Trial sigmas where a one-ulp lower or higher 10^0.2 changes the reject decision."""
    await spread_edges(await make_tb(dut, 203), "two_db")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def nine_spread_edges(dut):
    """Trial sigmas where a one-ulp lower or higher 9 changes the reject decision."""
    await spread_edges(await make_tb(dut, 204), "nine")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def scatter_edges(dut):
    """Trial sigmas where ADAPT_JUDGE_SCATTER one ulp either side of its reset value changes the decision."""
    assert header_reset("ADAPT_JUDGE_SCATTER") == bits(SCATTER), "the register's reset value is not 0.2"
    await spread_edges(await make_tb(dut, 205), "scatter")


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def length_scale_edges(dut):
    """Trial sigmas where a one-ulp change of s for 2,048, 4,096 or 8,192 samples changes the decision."""
    tb = await make_tb(dut, 206)
    for cap_len in (0, 1, 2):
        await spread_edges(tb, "scale", cap_len)
