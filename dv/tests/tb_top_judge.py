"""Judge outcomes at 30 dB feedback SNR on the one-chain build, every job against the models."""

import cocotb
import numpy as np

from cases import adapt_two_carrier as case
from dfe_env import expect
from mtp_model import coef
from mtp_model.coef import End
from tb_top_planned import TRIAL_CAPTURES, check_chain_state, judged_job, noisy_trial, trial_outcome

SHORT_CAP_LEN = 0
LONG_CAP_LEN = 2

# At 2,048 samples two captures in a row often read more than 1 dB apart, and the pair rule
# then measures again, so forming the baseline can take more than the review cases' four jobs.
BASELINE_JOBS = 8

# An undecided trial of nine jobs grows the baseline by one capture, so from two captures to
# eight it takes seven trials (64 jobs in the model)
HOLD_JOBS = 72

# Banks under trial against the bank on air, in dB of NMSE
UNCHANGED_DB = 0.0
SLIGHTLY_WORSE_DB = 0.5
JUST_WORSE_DB = 1.5
WORSE_DB = 2.0
BETTER_DB = -3.0
MUCH_WORSE_DB = 4.0

# The hold cases put a bank at the 1 dB limit under trial. Its trial mean sits on the limit, so
# the judge can accept or reject it only on a 3-sigma excursion, and every trial stays undecided.
# An unchanged bank is no longer fit for them, because the judge may accept it against a grown
# baseline, which starts the baseline again.
LIMIT_DB = 1.0

# Sparse drops on the trial captures: one feedback clock in DROP_PERIOD, so an 8,192-sample
# capture carries at most 32 dropped clocks (64 samples) and passes a drop limit of 64.
DROP_PERIOD = 130
DROP_LIMIT = 64
DROP_CLOCKS = 4_000_000
DROPPED_WORD = 0x0002
LEAST_DROPPED = 40

# Hold release. With this interval the timer of a chain that does not hold runs out 65,536
# clocks after its job end, well inside the wait.
HOLD_RELEASE_JOBS = 120
SKIP_INTERVAL = 4096
SKIP_WAIT_CLOCKS = 16 * SKIP_INTERVAL + 150_000
TIMER_JOB_CLOCKS = 16 * SKIP_INTERVAL + 300_000


async def judged_trial(dut, seed, trial_db, cap_len, impair=None):
    """One bank under trial, judged job by job, until the judge decides it or rolls it back at its eighth capture.

    impair(bench, probe) runs once the trial is on air, and its check once the trial has ended."""
    log = dut._log.info
    bench, probe, replay, noise, first = await noisy_trial(dut, seed, trial_db, cap_len, BASELINE_JOBS)
    check = await impair(bench, probe) if impair is not None else None
    baseline = replay.state.baseline
    expect(baseline is not None, "the model has no baseline with the trial on air")
    baseline_mean, baseline_count = float(baseline.mean()), baseline.count

    # Follow the trial set, because an accept moves it into the baseline
    trial = replay.state.trial
    outcome, captures = await trial_outcome(bench, probe, replay, noise, first, log)
    if check is not None:
        check(log)
    status, counts = await check_chain_state(bench, replay, "after the trial")
    log(f"outcome {outcome} after {captures} trial captures of {2048 << cap_len} samples ({first + captures} jobs); "
        f"baseline of {baseline_count} at {baseline_mean:.4e}, trial mean {float(trial.mean()):.4e} "
        f"({10 * np.log10(float(trial.mean()) / baseline_mean):+.2f} dB); status {status}; counts {counts}")

    expect(status["frozen"] == 0, f"the chain froze: {status}")
    if outcome == "rejected":
        expect(status["cause"] == coef.Cause.ROLLBACK and counts["rejects"] == 1,
               f"the rollback is not a single reject: {status}, {counts}")
    if outcome == "undecided":
        expect(captures == TRIAL_CAPTURES and status["trial"] == 0 and counts["rejects"] == 0,
               f"the undecided rollback came at trial capture {captures} with status {status} and counts {counts}")
    if outcome == "accepted":
        expect(status["good_bank"] == 1 and counts["rejects"] == 0, f"the accept left {status}, {counts}")
    await bench.finish()
    return outcome, captures, status


async def never_rejected(dut, seed, trial_db, cap_len=SHORT_CAP_LEN):
    """A bank less than 1 dB worse is accepted or rolled back undecided, and never rejected."""
    outcome, captures, _ = await judged_trial(dut, seed, trial_db, cap_len)
    expect(outcome != "rejected", f"a bank {trial_db:+.1f} dB against the one on air was rolled back with a reject at "
           f"its trial capture {captures}")


async def never_accepted(dut, seed, trial_db, cap_len=SHORT_CAP_LEN, impair=None):
    """A bank more than 1 dB worse is rolled back with a reject or undecided at its eighth capture, and never accepted."""
    outcome, captures, status = await judged_trial(dut, seed, trial_db, cap_len, impair)
    expect(outcome != "accepted", f"a bank {trial_db:+.1f} dB worse was accepted at its trial capture {captures}")
    expect(status["trial"] == 0 and status["active_bank"] == status["good_bank"] == 0,
           f"the worse bank stays on air or became the last good bank: {status}")


# Unchanged bank

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def unchanged_bank_seed_81(dut):
    await never_rejected(dut, 81, UNCHANGED_DB)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def unchanged_bank_seed_82(dut):
    await never_rejected(dut, 82, UNCHANGED_DB)


# Bank 0.5 dB worse

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def slightly_worse_bank_seed_83(dut):
    await never_rejected(dut, 83, SLIGHTLY_WORSE_DB)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def slightly_worse_bank_seed_84(dut):
    await never_rejected(dut, 84, SLIGHTLY_WORSE_DB)


# Bank 2 dB worse

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def worse_bank_seed_85(dut):
    await never_accepted(dut, 85, WORSE_DB)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def worse_bank_seed_86(dut):
    await never_accepted(dut, 86, WORSE_DB)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def worse_bank_long_captures_seed_89(dut):
    await never_accepted(dut, 89, WORSE_DB, LONG_CAP_LEN)


# Bank 4 dB worse, which a two-capture baseline at 8,192 samples can reject

@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def much_worse_bank_long_captures_seed_91(dut):
    await never_accepted(dut, 91, MUCH_WORSE_DB, LONG_CAP_LEN)


# Bank 3 dB better

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def better_bank_seed_87(dut):
    await never_rejected(dut, 87, BETTER_DB)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def better_bank_seed_88(dut):
    await never_rejected(dut, 88, BETTER_DB)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def better_bank_long_captures_seed_90(dut):
    await never_rejected(dut, 90, BETTER_DB, LONG_CAP_LEN)


# Bank 1.5 dB worse, past the 1 dB limit by less than the 2 dB cases

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def just_worse_bank_seed_93(dut):
    await never_accepted(dut, 93, JUST_WORSE_DB)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def just_worse_bank_long_captures_seed_94(dut):
    await never_accepted(dut, 94, JUST_WORSE_DB, LONG_CAP_LEN)


# Bank 2 dB worse with sparse drops on its trial captures

async def sparse_drops(bench, probe):
    """Raise the drop limit and drop one feedback clock in DROP_PERIOD from here on.

    Returns the check that every capture taken since carried drops and passed screening."""
    await bench.dfe.write("OBS_DROP_LIMIT", DROP_LIMIT)
    await bench.dfe.commit()
    bench.loop.add_episode("drop", bench.loop.clock, DROP_CLOCKS, period=DROP_PERIOD)
    taken = len(probe.jobs)

    def check(log):
        dropped = [int(np.sum(job.fb == DROPPED_WORD)) for job in probe.jobs[taken:]]
        log(f"dropped samples in the trial captures: {dropped}")
        expect(dropped and min(dropped) >= LEAST_DROPPED,
               f"a trial capture carries fewer than {LEAST_DROPPED} dropped samples: {dropped}")

    return check


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def worse_bank_dropped_samples_seed_95(dut):
    await never_accepted(dut, 95, WORSE_DB, LONG_CAP_LEN, impair=sparse_drops)


# Bank at the limit until the hold

def check_undecided(result, had_trial, label):
    """A trial of the bank at the limit is neither rejected nor accepted."""
    expect(result.end != End.REJECT, f"{label}: the bank at the limit was rejected: {result}")
    expect(not (had_trial and result.end == End.UPDATE), f"{label}: the bank at the limit was accepted: {result}")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def unchanged_bank_until_hold_seed_92(dut):
    """R2-2: trials of a bank at the 1 dB limit stay undecided, and the chain holds once its baseline is full."""
    log = dut._log.info
    bench, probe, replay, noise, number = await noisy_trial(dut, 92, LIMIT_DB, SHORT_CAP_LEN, BASELINE_JOBS)
    trials = 1
    while not replay.state.hold:
        expect(number < HOLD_JOBS, f"the chain did not hold within {HOLD_JOBS} jobs")
        number += 1
        had_trial = replay.state.trial is not None
        result, _ = await judged_job(bench, probe, replay, noise, f"job {number}", log)
        check_undecided(result, had_trial, f"job {number}")
        trials += int(not had_trial and replay.state.trial is not None)
        baseline = replay.state.baseline
        log(f"job {number}: baseline of {baseline.count if baseline is not None else 0}")
    status, counts = await check_chain_state(bench, replay, "after the hold")
    log(f"held after {number} jobs and {trials} trials; status {status}; counts {counts}")
    expect(status["hold"] == 1 and status["frozen"] == 0 and counts["rejects"] == 0,
           f"the chain ended with status {status} and counts {counts}")
    await bench.finish()


# Hold release

async def set_interval(bench, interval):
    await bench.dfe.write("CH_ADAPT_INTERVAL", interval, 0)
    await bench.dfe.commit()


async def timer_job(bench, probe, replay, noise, label, log):
    """A job that the chain's timer starts, judged as judged_job does.

    judged_job requests its job, so we stand the bench's job in with a wait for the next end."""
    bench.job = lambda: bench.wait_job(max_clocks=TIMER_JOB_CLOCKS)
    try:
        return await judged_job(bench, probe, replay, noise, label, log)
    finally:
        del bench.job


async def jobs_until_hold(bench, probe, replay, noise, number, log, arm=False):
    """Requested jobs until the chain holds. Returns the job count and whether the timer is armed.

    With arm, the job that can make the chain hold (a trial at its seventh capture against a full
    baseline) runs with SKIP_INTERVAL, and if that job decides the trial instead, the interval goes
    back to never before the next request. The timer then runs out while that job is in flight."""
    armed = False
    while not replay.state.hold:
        expect(number < HOLD_RELEASE_JOBS, f"the chain did not hold within {HOLD_RELEASE_JOBS} jobs")
        state = replay.state
        if arm and state.trial is not None and state.trial.count == TRIAL_CAPTURES - 1 \
                and state.baseline.count == coef.MAX_BASELINE:
            await set_interval(bench, SKIP_INTERVAL)
            armed = True
        number += 1
        had_trial = state.trial is not None
        result, _ = await judged_job(bench, probe, replay, noise, f"job {number}", log)
        check_undecided(result, had_trial, f"job {number}")
        if armed and not replay.state.hold:
            await set_interval(bench, case.INTERVAL_NEVER)
            armed = False
    return number, armed


@cocotb.test(timeout_time=12000, timeout_unit="ms")
async def hold_released_by_job_and_commit_seed_96(dut):
    """J-5: a chain that holds is skipped by its timer, and a software job or a transmit commit releases it."""
    log = dut._log.info
    bench, probe, replay, noise, number = await noisy_trial(dut, 96, LIMIT_DB, SHORT_CAP_LEN, BASELINE_JOBS)
    number, armed = await jobs_until_hold(bench, probe, replay, noise, number, log, arm=True)
    status, counts = await check_chain_state(bench, replay, "at the first hold")
    log(f"held after {number} jobs; status {status}; counts {counts}")
    expect(armed, "the hold came on a job that ran without the short interval")

    # Skipped while it holds, though its timer has run out
    await bench.harness.wait_cycles(SKIP_WAIT_CLOCKS)
    skipped = await bench.counts()
    adapt = await bench.dfe.read("ADAPT_STATUS")
    busy = bench.field(adapt, "ADAPT_STATUS", "BUSY") or bench.field(adapt, "ADAPT_STATUS", "QUEUED")
    log(f"{SKIP_WAIT_CLOCKS} clocks later: counts {skipped}, ADAPT_STATUS {adapt:#x}")
    expect(skipped["jobs"] == counts["jobs"] and not busy,
           f"the scheduler started a job of the holding chain: counts {counts} -> {skipped}, ADAPT_STATUS {adapt:#x}")
    await check_chain_state(bench, replay, "after the wait")

    # A software job is taken and releases the hold. The coefficient manager model has no job
    # start, so we clear its hold by hand, as the manager does when it accepts the job.
    replay.state.hold = False
    number += 1
    result, _ = await judged_job(bench, probe, replay, noise, f"job {number} (software, holding)", log)
    status, _ = await check_chain_state(bench, replay, "after the software job")
    expect(status["hold"] == 0, f"the software job left the hold: {status}")

    # Released, the chain is served by its timer again
    await set_interval(bench, case.INTERVAL_NEVER)
    number += 1
    result, _ = await timer_job(bench, probe, replay, noise, f"job {number} (timer)", log)
    await check_chain_state(bench, replay, "after the timer's job")

    # Hold again, then a commit of the interval alone keeps it and a transmit commit releases it
    number, _ = await jobs_until_hold(bench, probe, replay, noise, number, log)
    await check_chain_state(bench, replay, "at the second hold")
    await set_interval(bench, case.INTERVAL_NEVER)
    status, _ = await check_chain_state(bench, replay, "after a commit of the interval")
    expect(status["hold"] == 1, f"a commit without a transmit change released the hold: {status}")
    config = bench.config[0].with_carrier(0, gain=7000)
    await bench.dfe.write_chain(0, config)
    await bench.dfe.commit()
    bench.config[0] = config
    replay.model.tx_change(0)
    status, _ = await check_chain_state(bench, replay, "after the transmit commit")
    expect(status["hold"] == 0 and status["baseline"] == 0 and status["trial"] == 0,
           f"the transmit commit left the hold, the baseline or a trial: {status}")

    # The next software job starts over with a measurement
    number += 1
    result, _ = await judged_job(bench, probe, replay, noise, f"job {number} (after the commit)", log)
    expect(result.end == End.MEASURE, f"the first job after the transmit commit ended {result}")
    await check_chain_state(bench, replay, "at the end")
    await bench.finish()
