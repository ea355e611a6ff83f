"""Closed-loop adaptation through the PA model on the one-chain build."""

import cocotb
import numpy as np

from cases import adapt_two_carrier as case
from dfe_env import DfeTestError, expect
from mtp_model import pa
from mtp_model.coef import Cause, End, bits
from pa_loop import LOOP_DELAY_CLOCKS, log_samples
from tb_top_adapt_env import LOG_CLOCKS, PLAYER_SAMPLES, AdaptBench

TARGET_ACLR_DB = 45.0
TARGET_CYCLES = 3
NMSE_STEP_LIMIT_DB = 1.0
SNR_DB = 30.0
CAPTURE_SAMPLES = 2048
DRIVE_RMS = 5450.0
IMPAIRED_CLOCKS = 400_000
STEP_CLOCKS = 600 - LOOP_DELAY_CLOCKS
UPDATE_WRITE_OFFSET = 1300
PROGRESS_JOB_AIM = 12
PROGRESS_JOB_LIMIT = 16


def describe_setup(bench):
    return (f"orders {case.ORDERS}, mu {case.MU}/128, lambda 2^-20, pivot threshold 2^-24, lag range "
            f"{case.LAG_RANGE}, confidence threshold {case.CONF_THRESHOLD}, capture {CAPTURE_SAMPLES} samples, "
            f"loop delay {LOOP_DELAY_CLOCKS} clocks, CFR thresholds {case.CFR.thresholds} clip "
            f"{case.CFR.clip_threshold}, backoff {case.BACKOFF_DB} dB")


async def adapt_until(bench, updates, max_jobs, log, chain=0, figures=True):
    """Run jobs until the given number of updates is on air; returns the job results and figures."""
    results, figures_out = [], []
    on_air = 0
    for _ in range(max_jobs):
        result = await bench.job(chain)
        results.append(result)
        log(f"job {len(results)}: {result}")
        if result.end == End.UPDATE:
            on_air += 1
            if figures:
                value, sides, entry = await bench.aclr()
                compared, model, status = await bench.check_lut_on_air(chain, entry, f"after update {on_air}")
                nmse = bench.true_nmse(entry, model)
                figures_out.append((on_air, value, sides, nmse, result.cycles))
                log(f"update {on_air}: ACLR {value:.2f} dBc (sides {sides[0]:.2f}, {sides[1]:.2f}), true NMSE "
                    f"{nmse:.2f} dB, bank {status['active_bank']} on air, {compared} DAC pairs equal to the model "
                    f"with the LUT converted from the coefficient store")
            if on_air == updates:
                break
    return results, figures_out


# Loop check

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def loop_delay_and_uncorrected_aclr(dut):
    """The loop plays the PA model of the DAC output after exactly its delay; ACLR with the identity LUT."""
    bench = AdaptBench(dut, seed=40)
    await bench.start(adapt=False)
    harness = bench.harness
    index = harness.feedback_recorder
    entry = bench.loop.log(8192 + 2 * LOOP_DELAY_CLOCKS + 4 * 128)
    await harness.wait_cycles(LOOP_DELAY_CLOCKS + 2 * 128)
    await harness.start_recorders([index], 8192)
    await harness.wait_recorders([index], 20000)
    await harness.wait_cycles(LOOP_DELAY_CLOCKS + 3 * 128)
    feedback = await harness.dump_recorder(index)
    compared, model, _ = await bench.check_lut_on_air(0, entry, "identity LUT", identity=True)
    dac, clean = log_samples(entry)
    codes = pa.to_feedback(clean)
    offset = feedback.first_cycle - entry["first_cycle"] - LOOP_DELAY_CLOCKS
    expect(0 <= offset, f"feedback recording starts before the loop delay ({offset})")
    pairs = slice(offset, offset + len(feedback.valid))
    expected = np.stack([codes[0][0::2][pairs], codes[1][0::2][pairs], codes[0][1::2][pairs],
                         codes[1][1::2][pairs]], axis=1)
    seen = np.stack([feedback.i0, feedback.q0, feedback.i1, feedback.q1], axis=1)
    mismatch = np.flatnonzero(np.any(seen != expected, axis=1) | (feedback.valid != 1))
    expect(not len(mismatch), f"{len(mismatch)} feedback pairs differ from the PA model "
           f"{LOOP_DELAY_CLOCKS} clocks after the DAC, first at {mismatch[:1]}")
    value, sides = pa.aclr_db(clean, case.CARRIERS)
    dut._log.info(f"{compared} DAC pairs equal to the model, {len(seen)} feedback pairs equal to the PA model "
                  f"{LOOP_DELAY_CLOCKS} clocks later; ACLR with the identity LUT {value:.2f} dBc "
                  f"(sides {sides[0]:.2f}, {sides[1]:.2f}), true NMSE {bench.true_nmse(entry, model):.2f} dB")
    expect(30.0 <= value <= 35.0, f"uncorrected ACLR {value:.2f} dBc outside the 30 to 35 dBc of the PA model")
    await bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def no_job_before_request(dut):
    """With an interval that never expires, enabling adaptation starts no job until ADAPT_JOB."""
    bench = AdaptBench(dut, seed=39)
    await bench.start()
    await bench.harness.wait_cycles(20_000)
    early = dict(bench.early_jobs)
    early[0] += (await bench.quiesce((0,)))[0]
    dut._log.info(f"jobs ended without a request: {early[0]}")
    expect(early[0] == 0, f"{early[0]} jobs ran without a request after adaptation was enabled with the "
           f"interval at {case.INTERVAL_NEVER:#x}")
    await bench.finish()


# (a) predistortion target

@cocotb.test(timeout_time=1200, timeout_unit="ms")
async def predistortion_target(dut):
    """ACLR of the PA output of two NR carriers after three adaptation cycles from an identity LUT."""
    bench = AdaptBench(dut, seed=41)
    await bench.start()
    log = dut._log.info
    log("setup: " + describe_setup(bench))
    before, sides, entry = await bench.aclr()
    compared, model, _ = await bench.check_lut_on_air(0, entry, "identity LUT")
    log(f"before adaptation: ACLR {before:.2f} dBc (sides {sides[0]:.2f}, {sides[1]:.2f}), true NMSE "
        f"{bench.true_nmse(entry, model):.2f} dB, {compared} DAC pairs equal to the model")
    # A cycle is a job that ends with an update. The first job has no baseline and only measures,
    # so three cycles take exactly four jobs, with no hold or reject among them.
    results, figures = await adapt_until(bench, TARGET_CYCLES, max_jobs=TARGET_CYCLES + 1, log=log)
    ends = [r.end.name for r in results]
    expected_ends = [End.MEASURE.name] + [End.UPDATE.name] * TARGET_CYCLES
    expect(ends == expected_ends, f"jobs ended {ends}, expected {expected_ends}")
    cycles = [r.cycles for r in results]
    log(f"ACLR before {before:.2f} dBc, after each cycle {[round(f[1], 2) for f in figures]} dBc; "
        f"ADAPT_CYCLES per job {cycles}; ends {ends}")
    log(f"ACLR after the first {TARGET_CYCLES} jobs, counting the measuring one: {figures[-2][1]:.2f} dBc")
    # The judging of every job against the coefficient manager model
    for number, (result, (end, baseline)) in enumerate(zip(results, bench.replay_judge(results)), start=1):
        expect((result.end, result.cause if result.end == End.REJECT else Cause.NONE) == end,
               f"job {number} ended {result}, the model judges {end[0].name} {end[1].name}")
        if baseline is not None:
            expect(bits(result.status["baseline_nmse"]) == bits(baseline),
                   f"job {number}: CH_ADAPT_BASELINE {float(result.status['baseline_nmse']):.6e}, model "
                   f"{float(baseline):.6e}")
    final = figures[-1][1]
    expect(final >= TARGET_ACLR_DB, f"ACLR {final:.2f} dBc after {TARGET_CYCLES} cycles, target {TARGET_ACLR_DB}")

    # The stricter reading, in which the measuring job counts as one of the three
    strict = figures[-2][1]
    expect(strict >= TARGET_ACLR_DB,
           f"ACLR {strict:.2f} dBc after {TARGET_CYCLES} jobs with the measuring one, target {TARGET_ACLR_DB}")
    await bench.finish()


# (b) robustness

async def measure_noise_power(bench, chain=0):
    """Feedback noise per sample on the 16-bit scale, from a software capture with no transmit signal."""
    dfe = bench.dfe
    await dfe.write("CAP_START", bench.regs["CAP_START"].encode(chain=chain))
    for _ in range(200):
        status = await dfe.read("CAP_STATUS")
        if not bench.field(status, "CAP_STATUS", "BUSY"):
            break
        await bench.harness.wait_cycles(256)
    else:
        raise DfeTestError("the noise capture did not end")
    power = (await dfe.read("CAP_FB_POWER_HI") << 32) | await dfe.read("CAP_FB_POWER_LO")
    slot = bench.field(status, "CAP_STATUS", "SLOT")
    await dfe.write("SLOT_RELEASE", bench.regs["SLOT_RELEASE"].encode(slot=slot))
    return power / CAPTURE_SAMPLES


@cocotb.test(timeout_time=2400, timeout_unit="ms")
async def robustness_noise_and_impairments(dut):
    """30 dB feedback SNR with saturated, dropped and misaligned captures: no update costs more than 1 dB."""
    bench = AdaptBench(dut, seed=42)
    log = dut._log.info
    rng = np.random.default_rng(42)
    # Noise from the first cycle on, with the carriers still idle for the noise capture
    signal_power = (pa.FEEDBACK_SCALE * DRIVE_RMS / pa.INPUT_SCALE) ** 2
    bench.loop.set_noise(SNR_DB, signal_power)
    await bench.start(adapt=False, observation={"sat_limit": 64, "drop_limit": 64})
    bench.loop.drive_gain = 0.0
    await bench.harness.wait_cycles(2048)
    noise = await measure_noise_power(bench)
    bench.loop.drive_gain = 1.0
    expected_noise = 16 * bench.loop.noise_power
    log(f"noise power {noise:.1f} per sample on the 16-bit scale (loop setting {expected_noise:.1f})")
    expect(abs(noise / expected_noise - 1) < 0.2, "the measured noise power is far from the loop's setting")
    await bench.dfe.write("ADAPT_NOISE_POWER", bits(np.float32(noise)))
    await bench.write_adapt(0, enable=True)
    await bench.dfe.commit()

    kinds = ["clean", "clean", "saturate", "sparse_drop", "delay_step", "clean", "misalign", "saturate",
             "drop", "sparse_drop", "delay_step", "clean"]
    _, _, entry = await bench.aclr(LOG_CLOCKS // 2)
    _, model, _ = await bench.check_lut_on_air(0, entry, "start")
    previous = bench.true_nmse(entry, model)
    steps, ends = [], []
    for number, kind in enumerate(kinds):
        start = bench.loop.clock
        if kind == "saturate":
            bench.loop.add_episode("gain", start, IMPAIRED_CLOCKS, value=1.35)
        elif kind == "drop":
            bench.loop.add_episode("drop", start + int(rng.integers(0, 2000)), IMPAIRED_CLOCKS)
        elif kind == "sparse_drop":
            bench.loop.add_episode("drop", start, IMPAIRED_CLOCKS, period=int(rng.integers(90, 110)))
        elif kind == "delay_step":
            # The capture starts a few clocks after the request, so a step this many DAC clocks
            # later reaches the feedback near sample 1,200 of the capture.
            bench.loop.add_episode("delay", start + STEP_CLOCKS, IMPAIRED_CLOCKS, value=40)
        elif kind == "misalign":
            bench.loop.delay_samples = 700
        result = await bench.job()
        bench.loop.episodes.clear()
        bench.loop.delay_samples = 0
        ends.append(f"{kind}: {result}")
        log(f"job {number + 1} ({kind}): {result}")
        if result.end == End.UPDATE:
            _, _, entry = await bench.aclr(LOG_CLOCKS // 2)
            _, model, _ = await bench.check_lut_on_air(0, entry, f"job {number + 1}")
            now = bench.true_nmse(entry, model)
            steps.append(now - previous)
            log(f"  true NMSE {previous:.2f} -> {now:.2f} dB")
            previous = now
        elif result.end in (End.REJECT, End.ABORT, End.HOLD):
            _, _, entry = await bench.aclr(LOG_CLOCKS // 2)
            _, model, _ = await bench.check_lut_on_air(0, entry, f"job {number + 1}")
            previous = bench.true_nmse(entry, model)
    counts = await bench.counts()
    worst = max(steps) if steps else float("nan")
    log(f"{len(kinds)} jobs: {counts}; true NMSE change per committed update {[round(s, 2) for s in steps]} dB, "
        f"worst {worst:.2f} dB")
    expect(steps, "no update was committed, so the robustness target was not exercised")
    expect(worst <= NMSE_STEP_LIMIT_DB, f"an update worsened the true NMSE by {worst:.2f} dB")
    stepped = [e for e in ends if e.startswith("delay_step") and not ("DELAY_STEP" in e or "CONFIDENCE" in e)]
    expect(not stepped, f"a capture with a delay step was not rejected by the alignment: {stepped}")
    await bench.finish()



@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def progress_under_noise(dut):
    """Adaptation from the identity LUT at 30 dB feedback SNR with 2,048-sample captures.

    The ACLR and the true NMSE of the bank on air are taken after every job. The case passes when
    no committed update is more than 1 dB worse than the bank before it, and it logs how many jobs
    the ACLR took to reach the target.
    """
    bench = AdaptBench(dut, seed=43)
    log = dut._log.info
    signal_power = (pa.FEEDBACK_SCALE * DRIVE_RMS / pa.INPUT_SCALE) ** 2
    bench.loop.set_noise(SNR_DB, signal_power)
    await bench.start(adapt=False)
    bench.loop.drive_gain = 0.0
    await bench.harness.wait_cycles(2048)
    noise = await measure_noise_power(bench)
    bench.loop.drive_gain = 1.0
    expected_noise = 16 * bench.loop.noise_power
    log("setup: " + describe_setup(bench))
    log(f"noise power {noise:.1f} per sample on the 16-bit scale (loop setting {expected_noise:.1f})")
    expect(abs(noise / expected_noise - 1) < 0.2, "the measured noise power is far from the loop's setting")
    await bench.dfe.write("ADAPT_NOISE_POWER", bits(np.float32(noise)))
    await bench.write_adapt(0, enable=True)
    await bench.dfe.commit()

    value, sides, entry = await bench.aclr()
    _, model, _ = await bench.check_lut_on_air(0, entry, "identity LUT")
    previous = bench.true_nmse(entry, model)
    log(f"identity LUT: ACLR {value:.2f} dBc (sides {sides[0]:.2f}, {sides[1]:.2f}), true NMSE {previous:.2f} dB")
    steps, figures = [], []
    reached = None
    for number in range(1, PROGRESS_JOB_LIMIT + 1):
        result = await bench.job()
        value, sides, entry = await bench.aclr()
        _, model, status = await bench.check_lut_on_air(0, entry, f"job {number}")
        now = bench.true_nmse(entry, model)
        if result.end == End.UPDATE:
            steps.append(now - previous)
        figures.append((result.end.name, round(value, 2)))
        log(f"job {number}: {result}; ACLR {value:.2f} dBc (sides {sides[0]:.2f}, {sides[1]:.2f}), true NMSE "
            f"{previous:.2f} -> {now:.2f} dB, bank {status['active_bank']} on air")
        previous = now
        if value >= TARGET_ACLR_DB:
            reached = number
            break

    counts = await bench.counts()
    worst = max(steps) if steps else float("nan")
    log(f"{len(figures)} jobs: {counts}; end and ACLR after each job {figures}; true NMSE change per committed "
        f"update {[round(s, 2) for s in steps]} dB, worst {worst:.2f} dB")
    if reached is None:
        log(f"the ACLR did not reach {TARGET_ACLR_DB} dBc within {PROGRESS_JOB_LIMIT} jobs (aim: {PROGRESS_JOB_AIM})")
    else:
        log(f"the ACLR reached {TARGET_ACLR_DB} dBc after job {reached} (aim: within {PROGRESS_JOB_AIM} jobs)")
    expect(steps, "no update was committed, so the robustness target was not exercised")
    expect(worst <= NMSE_STEP_LIMIT_DB, f"an update worsened the true NMSE by {worst:.2f} dB")
    await bench.finish()


# (c) corner cases

async def switch_carriers(bench, enable, chain=0, tone=False):
    """Commit the carriers off (silence) or one carrier with a constant input (a single tone)."""
    config = bench.config[chain]
    if tone:
        config = config.with_carrier(1, enable=False)
    elif not enable:
        config = config.with_carrier(0, enable=False).with_carrier(1, enable=False)
    await bench.dfe.write_chain(chain, config)
    await bench.dfe.commit()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def singular_gram_freezes(dut):
    """Silence fails screening as a flatline before the Gram, and three such rejects freeze the chain
    with the last good bank (DR-6)."""
    bench = AdaptBench(dut, seed=43)
    await bench.start()
    log = dut._log.info
    results, _ = await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    expect(results[-1].end == End.UPDATE, f"no first update: {[str(r) for r in results]}")
    first = await bench.status()
    bench.loop.drive_gain = 0.0
    # Silence on the feedback and a reference with the carriers off
    await switch_carriers(bench, enable=False)
    await bench.harness.wait_cycles(4096)
    rejects = []
    for _ in range(3):
        result = await bench.job()
        rejects.append(result)
        log(f"silence: {result}")
    status = await bench.status()
    irq = await bench.irq_raw()
    log(f"after three rejects: status {status}, IRQ_RAW {irq:#x}")
    # A flat capture ends the job at screening, so the pivot test is never reached.
    expect(all(r.end == End.REJECT and r.cause == Cause.CAPTURE for r in rejects),
           f"silence jobs ended {[str(r) for r in rejects]}, expected REJECT with cause CAPTURE")
    expect(status["frozen"] == 1, "the chain is not frozen after three rejects")
    expect(bench.field(irq, "IRQ_RAW", "FREEZE") & 1, "FREEZE interrupt not raised")
    expect(status["active_bank"] == status["good_bank"], f"a bank other than the last good one is active: {status}")
    expect(first["trial"] == 1, "the first update did not start a trial")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def single_tone_rejected(dut):
    """A single tone is rejected (DR-6), and three rejects freeze the chain with the FREEZE interrupt."""
    bench = AdaptBench(dut, seed=44)
    await bench.start()
    log = dut._log.info
    # A tone correlates almost equally at every lag. With the threshold at 0 it may pass the
    # confidence test and then fails on the delay step or at the pivot test.
    await bench.dfe.write("ADAPT_CONF_THRESHOLD", 0)
    tone = np.full(PLAYER_SAMPLES, 6000 + 0j)
    await bench.dfe.harness.load_player(0, tone.real.astype(np.int64), tone.imag.astype(np.int64))
    await bench.dfe.harness.start_players([0], repeat=True)
    await switch_carriers(bench, enable=True, tone=True)
    await bench.harness.wait_cycles(4096)
    results = []
    for _ in range(3):
        result = await bench.job()
        results.append(result)
        log(f"single tone: {result}")
    status = await bench.status()
    irq = await bench.irq_raw()
    log(f"after three jobs: {status}, IRQ_RAW {irq:#x}")
    causes = (Cause.CONFIDENCE, Cause.DELAY_STEP, Cause.PIVOT)
    expect(all(r.end == End.REJECT and r.cause in causes for r in results),
           f"single-tone jobs ended {[str(r) for r in results]}")
    expect(status["frozen"] == 1 and bench.field(irq, "IRQ_RAW", "FREEZE") & 1, f"not frozen after three rejects: {status}")
    expect(status["active_bank"] == status["good_bank"] == 0, f"the last good bank is not active: {status}")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def pa_fault_mid_adaptation(dut):
    """A PA fault during a trial's job aborts it with no reject and rolls the trial back (DR-1)."""
    bench = AdaptBench(dut, seed=45)
    await bench.start()
    log = dut._log.info
    await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    status = await bench.status()
    expect(status["trial"] == 1, f"no trial after the first update: {status}")
    before = await bench.counts()
    await bench.request()
    await bench.harness.wait_cycles(20_000)
    dut.pa_fault.value = 1
    await bench.harness.wait_cycles(64)
    dut.pa_fault.value = 0
    result = await bench.wait_job()
    after = await bench.counts()
    status = await bench.status()
    log(f"PA fault mid-job: {result}, counts {before} -> {after}, status {status}")
    expect(result.end == End.ABORT, f"job ended {result}, expected ABORT")
    expect(after["rejects"] == before["rejects"], "the abort counted as a reject")
    expect(status["trial"] == 0 and status["active_bank"] == status["good_bank"],
           f"the trial was not rolled back: {status}")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def flatline_and_saturation_capture(dut):
    """A feedback flatline and a saturation during the capture reject with CauseCapture."""
    bench = AdaptBench(dut, seed=46)
    await bench.start()
    log = dut._log.info
    for kind, value in (("flat", 0.0), ("gain", 1.6)):
        bench.loop.add_episode(kind, bench.loop.clock, 400_000, value)
        result = await bench.job()
        bench.loop.episodes.clear()
        log(f"{kind}: {result}")
        expect(result.end == End.REJECT and result.cause == Cause.CAPTURE, f"{kind}: {result}, expected CAPTURE")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def layout_change_mid_stream(dut):
    """A carrier gain commit with a trial on air rolls back and clears the baseline (DR-4)."""
    bench = AdaptBench(dut, seed=47)
    await bench.start()
    log = dut._log.info
    await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    status = await bench.status()
    expect(status["trial"] == 1 and status["baseline"] == 1, f"no trial after the first update: {status}")
    config = bench.config[0].with_carrier(0, gain=10000)
    await bench.dfe.write_chain(0, config)
    await bench.dfe.commit()
    bench.config[0] = config
    status = await bench.status()
    log(f"after the gain commit: {status}")
    expect(status["trial"] == 0 and status["baseline"] == 0, f"trial or baseline kept: {status}")
    expect(status["active_bank"] == status["good_bank"], f"the trial bank stays on air: {status}")
    result = await bench.job()
    log(f"next job: {result}")
    expect(result.end == End.MEASURE, f"the first job after the change ended {result}, expected MEASURE")
    await bench.finish()


# (d) review cases

async def wait_step(bench, wanted, poll, max_clocks=1_000_000, retry=False):
    """Poll ADAPT_STATUS until the running job is in the wanted step.

    With retry, a job that ends before the step (a measurement that forms no baseline yet)
    is followed by a new request.
    """
    waited = 0
    while True:
        step = bench.field(await bench.dfe.read("ADAPT_STATUS"), "ADAPT_STATUS", "STEP")
        if step == wanted:
            return
        if retry and step == 0:
            jobs = bench.field(await bench.dfe.read("CH_ADAPT_COUNT"), "CH_ADAPT_COUNT", "JOBS")
            if jobs != bench.jobs_seen[0]:
                bench.jobs_seen[0] = jobs
                dut_log = bench.dut._log.info
                dut_log(f"job ended before step {wanted}: {await bench.status()}; requesting another")
                await bench.request()
        if waited >= max_clocks:
            raise DfeTestError(f"the job never reached step {wanted} (last seen {step})")
        await bench.harness.wait_cycles(poll)
        waited += poll + 4


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def gain_commit_during_correlation(dut):
    """R2-6: a gain commit while the job correlates aborts it before any bank write."""
    bench = AdaptBench(dut, seed=48)
    await bench.start()
    log = dut._log.info
    await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    before = await bench.status()
    await bench.request()
    await wait_step(bench, 1, poll=256)
    await bench.harness.wait_cycles(10_000)
    config = bench.config[0].with_carrier(1, gain=9000)
    await bench.dfe.write_chain(0, config)
    await bench.dfe.commit()
    bench.config[0] = config
    result = await bench.wait_job()
    status = await bench.status()
    log(f"gain commit during alignment: {result}, status {before} -> {status}")
    expect(result.end == End.ABORT, f"job ended {result}, expected ABORT")
    expect(status["active_bank"] == status["good_bank"] == before["good_bank"], f"banks moved: {status}")
    expect(status["trial"] == 0 and status["baseline"] == 0, f"trial or baseline kept: {status}")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def adaptation_off_during_bank_write(dut):
    """R2-4: clearing the enable during the update step keeps the last good bank and writes it back."""
    bench = AdaptBench(dut, seed=49)
    await bench.start()
    log = dut._log.info
    result = await bench.job()
    expect(result.end == End.MEASURE, f"first job {result}")
    await bench.request()
    # The shadow is written ahead, so only the commit write falls into the update step. Its
    # LUT writes come at the end of the step, about 1,800 clocks from its start.
    await bench.write_adapt(0, enable=False)
    await wait_step(bench, 4, poll=512, retry=True)
    await wait_step(bench, 5, poll=4)
    await bench.harness.wait_cycles(UPDATE_WRITE_OFFSET)
    await bench.dfe.commit()
    result = await bench.wait_job()
    status = await bench.status()
    shadow = bench.field(await bench.dfe.read("CH_DPD_CTRL"), "CH_DPD_CTRL", "LUT_BANK")
    valid = bench.field(await bench.dfe.read("BANK_VALID"), "BANK_VALID", "LUT")
    log(f"enable cleared in the update step: {result}, status {status}, shadow LUT_BANK {shadow}, "
        f"BANK_VALID.LUT {valid:#x}")
    expect(result.end == End.ABORT, f"job ended {result}, expected ABORT from the commit in the update step")
    expect(shadow == status["good_bank"], f"shadow LUT_BANK {shadow}, last good bank {status['good_bank']}")
    if result.end == End.ABORT:
        expect(not (valid >> (status["good_bank"] ^ 1)) & 1, "a part-written bank is still marked valid")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def over_power_during_trial(dut):
    """DR-1: an over-power event with a trial on air rolls the trial back."""
    bench = AdaptBench(dut, seed=50)
    await bench.start()
    log = dut._log.info
    await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    status = await bench.status()
    expect(status["trial"] == 1, f"no trial: {status}")
    await bench.dfe.write("CH_OUT_PEAK_THRESHOLD", 1 << 20)
    await bench.dfe.write("CH_OUT_CTRL", bench.regs["CH_OUT_CTRL"].encode(protect_enable=1))
    await bench.dfe.commit()
    await bench.harness.wait_cycles(2048)
    status = await bench.status()
    irq = await bench.irq_raw()
    log(f"after the over-power: {status}, IRQ_RAW {irq:#x}")
    expect(bench.field(irq, "IRQ_RAW", "PA_FAULT") & 1, "no PA fault latched by the over-power")
    expect(status["trial"] == 0 and status["active_bank"] == status["good_bank"], f"trial kept: {status}")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def failed_captures_during_trial(dut):
    """DR-1: three failed captures during a trial roll it back and freeze the chain on the last good bank."""
    bench = AdaptBench(dut, seed=51)
    await bench.start()
    log = dut._log.info
    await adapt_until(bench, 1, max_jobs=4, log=log, figures=False)
    good = (await bench.status())["good_bank"]
    bench.loop.add_episode("flat", bench.loop.clock, 10_000_000)
    for _ in range(3):
        result = await bench.job()
        log(f"flatline: {result}")
        expect(result.end == End.REJECT and result.cause == Cause.CAPTURE, f"{result}")
    status = await bench.status()
    expect(status["frozen"] == 1 and status["trial"] == 0, f"{status}")
    expect(status["active_bank"] == status["good_bank"] == good, f"{status}")
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def reset_mid_job(dut):
    """Reset in the middle of a job, then a register access in the first cycle after reset."""
    bench = AdaptBench(dut, seed=52)
    await bench.start(keep_axi=True)
    await bench.request()
    await bench.harness.wait_cycles(30_000)
    step = bench.field(await bench.dfe.read("ADAPT_STATUS"), "ADAPT_STATUS", "STEP")
    await bench.harness.reset(8)
    value = await bench.dfe.read("ADAPT_STATUS")
    status = await bench.dfe.read("CH_ADAPT_STATUS")
    dut._log.info(f"reset in step {step}: ADAPT_STATUS {value:#x}, CH_ADAPT_STATUS {status:#x} after reset")
    expect(step != 0, "the job was not running at the reset")
    expect(value == 0 and status == 0, "adaptation state not at its reset value")
    bench.dfe.note_reset()
    await bench.configure()
    result = await bench.job()
    expect(result.end == End.MEASURE, f"first job after the reset ended {result}")
    await bench.finish()
