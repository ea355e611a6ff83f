"""Judge outcomes at 30 dB feedback SNR on the one-chain build, every job against the models."""

import cocotb
import numpy as np

from dfe_env import expect
from mtp_model import coef
from mtp_model.coef import End
from tb_top_planned import TRIAL_CAPTURES, check_chain_state, judged_job, noisy_trial, trial_outcome

SHORT_CAP_LEN = 0
LONG_CAP_LEN = 2

# At 2,048 samples two captures in a row often read more than 1 dB apart, and the pair rule
# then measures again, so forming the baseline can take more than the review cases' four jobs.
BASELINE_JOBS = 8

# An unchanged bank grows the baseline by one capture per undecided trial of nine jobs, so from
# two captures to eight it takes seven trials (64 jobs in the model)
HOLD_JOBS = 72

# Banks under trial against the bank on air, in dB of NMSE
UNCHANGED_DB = 0.0
SLIGHTLY_WORSE_DB = 0.5
WORSE_DB = 2.0
BETTER_DB = -3.0
MUCH_WORSE_DB = 4.0


async def judged_trial(dut, seed, trial_db, cap_len):
    """One bank under trial, judged job by job, until the judge decides it or rolls it back at its eighth capture."""
    log = dut._log.info
    bench, probe, replay, noise, first = await noisy_trial(dut, seed, trial_db, cap_len, BASELINE_JOBS)
    baseline = replay.state.baseline
    expect(baseline is not None, "the model has no baseline with the trial on air")
    baseline_mean, baseline_count = float(baseline.mean()), baseline.count

    # Follow the trial set, because an accept moves it into the baseline
    trial = replay.state.trial
    outcome, captures = await trial_outcome(bench, probe, replay, noise, first, log)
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


async def never_accepted(dut, seed, trial_db, cap_len=SHORT_CAP_LEN):
    """A bank 2 dB or more worse is rolled back with a reject or undecided at its eighth capture, and never accepted."""
    outcome, captures, status = await judged_trial(dut, seed, trial_db, cap_len)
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


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def unchanged_bank_until_hold_seed_92(dut):
    """R2-2: trials of an unchanged bank are never rejected, and the chain holds once its baseline is full."""
    log = dut._log.info
    bench, probe, replay, noise, number = await noisy_trial(dut, 92, UNCHANGED_DB, SHORT_CAP_LEN, BASELINE_JOBS)
    trials = 1
    while not replay.state.hold:
        expect(number < HOLD_JOBS, f"the chain did not hold within {HOLD_JOBS} jobs")
        number += 1
        had_trial = replay.state.trial is not None
        result, _ = await judged_job(bench, probe, replay, noise, f"job {number}", log)
        expect(result.end != End.REJECT, f"job {number}: the unchanged bank was rejected: {result}")
        trials += int(not had_trial and replay.state.trial is not None)
        baseline = replay.state.baseline
        log(f"job {number}: baseline of {baseline.count if baseline is not None else 0}")
    status, counts = await check_chain_state(bench, replay, "after the hold")
    log(f"held after {number} jobs and {trials} trials; status {status}; counts {counts}")
    expect(status["hold"] == 1 and status["frozen"] == 0 and counts["rejects"] == 0,
           f"the chain ended with status {status} and counts {counts}")
    await bench.finish()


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
