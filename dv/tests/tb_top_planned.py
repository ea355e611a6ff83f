"""Closed-loop review cases: delay step, noisy judging, commit marker, capture length and late aborts."""

from dataclasses import dataclass, field
from dataclasses import replace as copy_of

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from cases import adapt_two_carrier as case
from dfe_env import DfeTestError, compare_dac, expect
from mtp_model import LATENCY, align, coef, engine, observation, pa
from mtp_model.coef import Cause, End, Verdict, bits, from_bits
from tb_capture import REF_TAP_LATENCY
from tb_top_adapt_corners import (
    JudgeReplay,
    capture_outcome,
    check_baseline,
    check_end,
    clear_irq,
    first_update,
    nr_carriers,
    run_model,
)
from tb_top_adapt_env import MODEL_MARGIN_STROBES, AdaptBench, start_lut
from tb_top_adapt_four import export_once
from tb_top_adapt_model import RecordingLoop, check_alignment, check_nmse, feedback_sample_words, unpack_job, unpack_result
from tb_top_align import ram_word
from tb_top_features import CMD_CAP_CHAIN, CMD_CAP_START, CMD_WIDTH, unit

STATUS_POLL_CLOCKS = 96
MAX_JOB_CLOCKS = 900_000
IMPAIRED_CLOCKS = 400_000
HOST_BASE = 0x1_0000_0000

# The loop's lag is about 344 samples, so these are the smallest ranges that hold it, with
# the stepped lag for the delay step case.
LAG_RANGE = 368
STEP_LAG_RANGE = 400

# Delay step
STEP_SAMPLES = 40
STEP_AT = 1200
STEP_SLACK = 2

# Noisy judging. The bank on air is placed from the models at about BASELINE_SIGMAS standard
# errors of one 8,192-sample capture, where the judge needs several captures for any decision.
# Captures of 8,192 samples halve the scatter of the distortion from one window of the waveform
# to the next (7% against 13% at 2,048 in the model).
SNR_DB = 30.0
DRIVE_RMS = 5450.0
NOISY_CAP_LEN = 2
NOISY_SAMPLES = 2048 << NOISY_CAP_LEN
BASELINE_SIGMAS = 12.0
WORSE_DB = 2.0
TRIAL_CAPTURES = 8
MODEL_ADAPT_CYCLES = 3
MODEL_FIRST = 12_000
MODEL_SPAN = 120_000
MODEL_STROBES = 24_000
DECISION_MARGIN = 1e-3

# The design measures a bank at the fine phase it finds, which is not zero delay, so banks are
# placed by the mean NMSE that the alignment and NMSE models give on noise-free model captures
# of the loop's lag.
LOOP_LAG = 344
PLACEMENT_WINDOWS = 8

# Commit marker
RETRY_CLOCKS = 32

# Capture length
NEW_CAP_LEN = 2
SLOT_FREE_OLD = 0b1111
SLOT_FREE_NEW = 0b0001
GATE_CLOCKS = 8192
SOLVE_ATTEMPTS = 8


# Probe of the alignment unit, at every capture length

@dataclass
class ProbedJob:
    cycle: int
    chain: int
    slot: int
    samples: int
    ref: np.ndarray
    fb: np.ndarray
    result: dict = None
    streams: list = field(default_factory=list)


def slot_words(dut, slot, samples):
    """Both regions of a slot as the capture memory holds them, as 32-bit sample words."""
    words = samples // 8
    ref = [ram_word(dut, slot * words + w) for w in range(words)]
    fb = [ram_word(dut, 1024 + slot * words + w) for w in range(words)]
    return align.unpack_memory_words(ref), align.unpack_memory_words(fb)


class SlotProbe:
    """Every job the alignment unit takes, with its slot as read at that moment, its result and its streams."""

    def __init__(self, dut):
        self.dut = dut
        self.unit = dut.g_design.u_dut.u_align
        self.jobs = []
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        unit = self.unit
        cycle = self.dut.tb_cycle
        edge = FallingEdge(self.dut.clk)

        # Handles looked up once, because a lookup per clock costs more than the reads
        job_valid, job_ready, job = unit.job_valid, unit.job_ready, unit.job
        result_valid, result = unit.result_valid, unit.result
        stream_start, stream_valid, stream_ready, stream = (
            unit.stream_start, unit.stream_valid, unit.stream_ready, unit.stream)

        beats = None
        while True:
            await edge
            if int(job_valid.value) and int(job_ready.value):
                fields = unpack_job(int(job.value))
                samples = 2048 << min(fields["cap_len"], 2)
                ref, fb = slot_words(self.dut, fields["slot"], samples)
                self.jobs.append(ProbedJob(int(cycle.value), fields["chain"], fields["slot"], samples, ref, fb))
                beats = None
            if not self.jobs:
                continue
            current = self.jobs[-1]
            if int(result_valid.value):
                expect(current.result is None, f"a second alignment result for the job of cycle {current.cycle}")
                current.result = unpack_result(int(result.value))
            if int(stream_start.value):
                beats = []
                current.streams.append(beats)
            if beats is not None and int(stream_valid.value) and int(stream_ready.value):
                beats.append(int(stream.value))

def recording_bench(dut, seed):
    bench = AdaptBench(dut, seed=seed)
    bench.loop = RecordingLoop(dut, seed=seed + 1000, chains=bench.dfe.chains)
    return bench


# Capture windows

def reference_model(bench, strobes, entries=None):
    """Predistorter input (I and Q rows) of the chain model, with the given commits."""
    entries = entries or [(bench.k0, bench.config[0])]
    chain = run_model(bench, nr_carriers(bench, strobes), entries, start_lut())
    return np.stack([np.asarray(chain.z_i, dtype=np.int64), np.asarray(chain.z_q, dtype=np.int64)])


def reference_words(z, strobe0, first, clocks):
    """Sample words {Q, I} at the reference tap over the clocks from first."""
    pair = first + np.arange(clocks) - strobe0 - REF_TAP_LATENCY
    if pair[-1] >= z.shape[1] // 2:
        raise DfeTestError("the transmit model is too short for the capture")
    index = np.stack([2 * pair, 2 * pair + 1], axis=1).reshape(-1)
    inside = np.repeat(pair >= 0, 2)
    i = np.where(inside, z[0][np.maximum(index, 0)], 0).astype(np.int64)
    q = np.where(inside, z[1][np.maximum(index, 0)], 0).astype(np.int64)
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def feedback_window(fb, fb_first, fb_pairs):
    """Clock of the first window pair, from the feedback region alone, or None."""
    played = feedback_sample_words(fb_pairs)
    pairs = len(fb) // 2
    candidates = np.flatnonzero((played[0 : len(played) - 2 * pairs + 1 : 2] == fb[0])
                                & (played[1 : len(played) - 2 * pairs + 2 : 2] == fb[1]))
    for start in candidates.tolist():
        if np.array_equal(played[2 * start : 2 * start + len(fb)], fb):
            return fb_first + start
    return None


def played_window(ref, fb, z, strobe0, fb_first, fb_pairs):
    """Clock of the first window pair where both regions equal the played streams, or None."""
    first = feedback_window(fb, fb_first, fb_pairs)
    if first is None:
        return None
    expected = reference_words(z, strobe0, first, len(ref) // 2)
    return first if np.array_equal(expected, np.asarray(ref, dtype=np.int64)) else None


# Noisy judging

def model_chain(bench, coefs):
    """Predistorter input and clean PA output of the chain model with coefs in the bank on air."""
    lut = start_lut()
    lut[0] = coef.lut_from_coefs(coefs, case.ORDERS)
    chain = run_model(bench, nr_carriers(bench, bench.k0 + MODEL_STROBES), [(bench.k0, bench.config[0])], lut)
    z = np.asarray(chain.z_i, dtype=np.int64) + 1j * np.asarray(chain.z_q, dtype=np.int64)
    dac = np.asarray(chain.dac_i, dtype=float) + 1j * np.asarray(chain.dac_q, dtype=float)
    return z, pa.apply(dac / pa.INPUT_SCALE)


def model_nmse(bench, coefs):
    """NMSE of the clean PA output against the predistorter input, and the output power."""
    z, clean = model_chain(bench, coefs)
    first = 6 * bench.k0 + MODEL_FIRST
    u = z[first : first + MODEL_SPAN]
    y = clean[first : first + MODEL_SPAN]
    return 1.0 - abs(np.vdot(u, y)) ** 2 / (np.vdot(y, y).real * np.vdot(u, u).real), float(np.mean(abs(y) ** 2))


def aligned_nmse(bench, coefs, samples=NOISY_SAMPLES, windows=PLACEMENT_WINDOWS):
    """Mean corrected NMSE of noise-free model captures of the bank, at the lag and phase the alignment model finds."""
    z, clean = model_chain(bench, coefs)
    first = 6 * bench.k0 + MODEL_FIRST
    starts = np.linspace(first + LOOP_LAG, first + MODEL_SPAN - samples, windows).astype(np.int64)
    values = []
    for start in starts.tolist():
        u = z[start : start + samples]
        code_i, code_q = pa.to_feedback(clean[start - LOOP_LAG : start - LOOP_LAG + samples])
        fb_words, _ = observation.feedback_words(code_i, code_q, np.zeros(samples, dtype=bool), code_i, code_q)
        ref_words = ((u.imag.astype(np.int64) & 0xFFFF) << 16) | (u.real.astype(np.int64) & 0xFFFF)
        found = align.align(align.unpack_capture(ref_words, fb_words), LAG_RANGE, case.CONF_THRESHOLD)
        expect(found.cause == align.CAUSE_NONE and found.lag == LOOP_LAG,
               f"a model capture of the bank aligns with cause {found.cause} at lag {found.lag}")
        values.append(engine.nmse_task(found.syu_re, found.syu_im, found.suu, found.syy, found.count, 0.0).nmse)
    return float(np.mean(values))


def model_adapted_set(bench):
    """Coefficients after a few cycles of the adaptation through the models, from the identity."""
    layout = engine.Layout(order=case.ORDERS)
    coefs = coef.identity_set()
    for cycle in range(MODEL_ADAPT_CYCLES):
        z, clean = model_chain(bench, coefs)
        first = 6 * bench.k0 + MODEL_FIRST + 4096 * cycle
        code_i, code_q = pa.to_feedback(clean[first : first + 2048])
        u = z[first : first + 2048]
        stream = dict(u_i=u.real.astype(np.int64), u_q=u.imag.astype(np.int64), y_i=code_i << 2, y_q=code_q << 2,
                      term=np.arange(2048) >= 4)
        y = (code_i + 1j * code_q) * 4
        gain = np.vdot(u, y) / np.vdot(u, u)
        delta = engine.step(engine.normalize(engine.gram(stream, layout)), gain, float(from_bits(case.LAMBDA))).delta
        coefs = coef.damped_update(coefs, np.stack([delta.real, delta.imag], axis=1), 128, sum(case.ORDERS))
    return coefs


def blend(adapted, weight):
    identity = coef.identity_set().astype(np.float64)
    return (identity + weight * (adapted.astype(np.float64) - identity)).astype(np.float32)


def weight_for(bench, adapted, target, low=0.0, high=1.0):
    """Blend weight whose aligned model NMSE is the target, by bisection (the NMSE falls with the weight)."""
    for _ in range(14):
        middle = (low + high) / 2
        if aligned_nmse(bench, blend(adapted, middle)) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def decision_margin(state, nmse, sigma, samples, scatter):
    """Relative distance of d * d from 9 * var for a capture added to the trial, as the judge forms them."""
    if state.baseline is None or state.trial is None:
        return np.inf
    trial = copy_of(state.trial)
    trial.take(np.float32(nmse), state.variance_of(nmse, sigma, samples, scatter))
    difference = coef.fsub(trial.mean(), coef.fmul(coef.MEAN_LIMIT, state.baseline.mean()))
    spread = coef.fadd(trial.variance(), coef.fmul(coef.VARIANCE_WEIGHT, state.baseline.variance()))
    left = float(coef.fmul(difference, difference))
    right = float(coef.fmul(coef.NINE, spread))
    return abs(left - right) / right


async def import_coefficients(bench, chain, coefs, address=0x20000, max_cycles=20000):
    """Load a chain's last good set through the AXI manager, with its adaptation off."""
    dfe = bench.dfe
    words = np.asarray(coefs, dtype=np.float32).reshape(-1).view("<u4")
    bench.harness.axi.write_bytes(address, words.tobytes())
    await dfe.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
    await dfe.write("IMP_ADDR_HI", address >> 32)
    start = bench.regs["IMP_START"].encode(target=2, chain=chain)
    error = await dfe.apb.write(bench.regs["IMP_START"].address(), start)
    expect(not error, f"coefficient import refused (IMP_STATUS {await dfe.read('IMP_STATUS'):#x})")
    waited = 0
    while bench.field(await dfe.read("IMP_STATUS"), "IMP_STATUS", "BUSY"):
        if waited >= max_cycles:
            raise DfeTestError("the coefficient import did not end")
        await bench.harness.wait_cycles(256)
        waited += 256


async def noisy_bench(dut, seed, cap_len=NOISY_CAP_LEN):
    """Chain at 30 dB feedback SNR, adaptation off, with ADAPT_NOISE_POWER from an 8,192-sample noise capture."""
    bench = AdaptBench(dut, seed=seed)
    signal_power = (pa.FEEDBACK_SCALE * DRIVE_RMS / pa.INPUT_SCALE) ** 2
    bench.loop.set_noise(SNR_DB, signal_power)
    await bench.start(adapt=False, keep_axi=True, observation={"lag_range": LAG_RANGE})
    await bench.dfe.write("OBS_CAP_LEN", NOISY_CAP_LEN)
    await bench.dfe.commit()
    bench.loop.drive_gain = 0.0
    await bench.harness.wait_cycles(2048)
    # The noise alone fails the power ratio screening, which leaves its power intact
    slot = await software_capture(bench, screened=False)
    power = (await bench.dfe.read("CAP_FB_POWER_HI") << 32) | await bench.dfe.read("CAP_FB_POWER_LO")
    await release(bench, slot)
    noise = np.float32(power / NOISY_SAMPLES)
    bench.loop.drive_gain = 1.0
    await bench.dfe.write("ADAPT_NOISE_POWER", bits(noise))
    if cap_len != NOISY_CAP_LEN:
        await bench.dfe.write("OBS_CAP_LEN", cap_len)
        await bench.dfe.commit()
    return bench, noise


async def noisy_setup(dut, seed, trial_db, cap_len=NOISY_CAP_LEN, scatter=coef.SCATTER_RESET):
    """A noisy chain with a bank from the models on air, adaptation on and mu = 0.

    With mu = 0 the first update puts the last good set itself under trial. The LUT on air is
    imported apart from that set, so the trial is the bank on air when trial_db is 0, and a
    set trial_db worse (less far from the identity) or better (nearer the adapted set) otherwise.
    """
    log = dut._log.info
    bench, noise = await noisy_bench(dut, seed, cap_len)
    adapted = model_adapted_set(bench)
    _, power = model_nmse(bench, coef.identity_set())
    identity_nmse = aligned_nmse(bench, coef.identity_set())
    adapted_nmse = aligned_nmse(bench, adapted)
    count = NOISY_SAMPLES - 7 - LOOP_LAG
    ratio = float(noise) / (16 * pa.FEEDBACK_SCALE**2 * power)
    sigma = 2 * ratio / np.sqrt(count)
    target = BASELINE_SIGMAS * sigma
    expect(adapted_nmse < target < identity_nmse, f"the models cannot place the bank at {target:.3e} (identity "
           f"{identity_nmse:.3e}, adapted {adapted_nmse:.3e})")
    weight = weight_for(bench, adapted, target)
    bank_set = blend(adapted, weight)
    bank_nmse = aligned_nmse(bench, bank_set)
    description = (f"noise {float(noise):.1f} per sample, noise ratio {ratio:.3e}, standard error of one "
                   f"{NOISY_SAMPLES}-sample capture about {sigma:.3e}; aligned model NMSE identity "
                   f"{identity_nmse:.3e}, adapted {adapted_nmse:.3e}, bank on air {bank_nmse:.3e} "
                   f"(weight {weight:.4f})")
    good_set = bank_set
    if trial_db:
        goal = bank_nmse * 10 ** (trial_db / 10)
        trial_weight = weight_for(bench, adapted, goal, high=weight) if trial_db > 0 else \
            weight_for(bench, adapted, goal, low=weight)
        good_set = blend(adapted, trial_weight)
        trial_nmse = aligned_nmse(bench, good_set)
        description += (f", trial {trial_nmse:.3e} (weight {trial_weight:.4f}, "
                        f"{10 * np.log10(trial_nmse / bank_nmse):+.2f} dB)")
    log(description + f"; captures of {2048 << cap_len} samples, ADAPT_JUDGE_SCATTER {float(scatter)}")

    # Tables and the last good set, then adaptation on with mu = 0
    lut = coef.lut_from_coefs(bank_set, case.ORDERS)
    dfe = bench.dfe
    await dfe.write("CH_DPD_CTRL", bench.regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), 0)
    await dfe.commit()
    await dfe.import_lut(0, 0, lut)
    await import_coefficients(bench, 0, good_set)
    bench.harness.axi.stop()
    reset_scatter = await dfe.read("ADAPT_JUDGE_SCATTER")
    expect(reset_scatter == bits(coef.SCATTER_RESET), f"ADAPT_JUDGE_SCATTER reads {reset_scatter:#x} after reset")
    await dfe.write("ADAPT_JUDGE_SCATTER", bits(np.float32(scatter)))
    bench.judge_scatter = np.float32(scatter)
    await dfe.write_chain(0, bench.config[0])
    await bench.write_adapt(0, enable=True, mu=0)
    await dfe.commit()
    stored = await bench.coefficients(0, trial=False)
    expect(np.array_equal(stored.view(np.uint32), good_set.view(np.uint32)),
           "the last good set read back differs from the imported one")
    return bench, noise, bank_set, good_set


async def judged_job(bench, probe, replay, noise, label, log):
    """One job, its alignment and NMSE against the models, and its end against the judge replayed with the model's sigma.

    Returns the end and whether the replay could tell the end.
    """
    taken = len(probe.jobs)
    result = await bench.job()
    expect(len(probe.jobs) == taken + 1, f"{label}: the alignment unit took {len(probe.jobs) - taken} jobs")
    job = probe.jobs[-1]
    expected = check_alignment(job, LAG_RANGE, case.CONF_THRESHOLD, label)
    expect(expected.cause == align.CAUSE_NONE, f"{label}: the model rejects the capture (cause {expected.cause})")
    model = engine.nmse_task(expected.syu_re, expected.syu_im, expected.suu, expected.syy, expected.count, noise)
    expect(engine.within_nmse_bound(result.nmse, model.nmse), f"{label}: NMSE {result.nmse:.6e}, model {model.nmse:.6e}")
    sigma = np.float32(model.sigma)
    state = replay.state
    had_trial = state.trial is not None
    margin = decision_margin(state, result.nmse, sigma, job.samples, bench.judge_scatter)
    verdict = replay.model.judge(0, np.float32(result.nmse), sigma, job.samples, bench.judge_scatter)
    if verdict == Verdict.MEASURE:
        end = (End.MEASURE, Cause.NONE)
    elif verdict == Verdict.HOLD:
        end = (End.HOLD, Cause.NONE)
    elif verdict == Verdict.ROLLBACK:
        end = (End.REJECT, Cause.ROLLBACK)
    else:
        end = (End.UPDATE, Cause.NONE)
    if end[0] == End.UPDATE:
        replay.model.update(0, np.zeros((coef.MAX_COEFS, 2), dtype=np.float32), 0, case.ORDERS)
    told = margin > DECISION_MARGIN
    seen = (result.end, result.cause if result.end == End.REJECT else Cause.NONE)
    trial = replay.state.trial
    log(f"{label}: {result}; model NMSE {model.nmse:.4e} sigma {model.sigma:.3e}; replay {end[0].name} {end[1].name}"
        + (f", trial mean of {trial.count} {float(trial.mean()):.4e}" if trial is not None and trial.count else "")
        + (f", decision margin {margin:.2e}" if had_trial else ""))
    if told:
        expect(seen == end, f"{label}: job ended {result}, the judge replayed with the model's sigma gives "
               f"{end[0].name} {end[1].name}")
    else:
        log(f"{label}: the decision is within {DECISION_MARGIN} of its threshold, so its end is not compared")
        end = seen
    replay.model.end(0, *end)
    check_baseline(replay, result, label)
    return result, told


async def trial_on_air(bench, probe, replay, noise, log, max_jobs=4):
    """Jobs until the first update, which puts the last good set under trial with mu = 0."""
    for number in range(1, max_jobs + 1):
        result, _ = await judged_job(bench, probe, replay, noise, f"job {number}", log)
        if result.end == End.UPDATE:
            status = await bench.status()
            expect(status["trial"] == 1 and status["active_bank"] == 1, f"no trial in bank 1 after the update: {status}")
            return number
    raise DfeTestError(f"no update in {max_jobs} jobs")


async def noisy_trial(dut, seed, trial_db, cap_len=NOISY_CAP_LEN, max_jobs=4):
    """A noisy chain judged job by job until its last good set is under trial."""
    log = dut._log.info
    bench, noise, bank_set, good_set = await noisy_setup(dut, seed, trial_db, cap_len)
    probe = SlotProbe(dut)
    replay = JudgeReplay()
    replay.model.import_good(0, slice(None), good_set)
    replay.model.enable(0, 0)
    first = await trial_on_air(bench, probe, replay, noise, log, max_jobs)
    trial_set = await bench.coefficients(0, trial=True)
    expect(np.array_equal(trial_set.view(np.uint32), good_set.view(np.uint32)),
           "with mu = 0 the trial set differs from the imported last good set")
    return bench, probe, replay, noise, first


async def trial_outcome(bench, probe, replay, noise, first, log):
    """Jobs until the judge accepts or rejects the trial, or rolls it back undecided at its eighth capture.

    Returns the outcome (accepted, rejected or undecided) and the trial captures it took.
    """
    for capture in range(1, TRIAL_CAPTURES + 1):
        label = f"job {first + capture}"
        result, _ = await judged_job(bench, probe, replay, noise, label, log)
        if result.end == End.REJECT:
            expect(result.cause == Cause.ROLLBACK, f"{label}: the trial ended {result}, not judged")
            return "rejected", capture
        if result.end == End.UPDATE:
            return "accepted", capture
        expect(result.end == End.HOLD, f"{label}: the trial ended {result}")
        if replay.state.trial is None:
            return "undecided", capture
    raise DfeTestError(f"the trial was still on air after {TRIAL_CAPTURES} captures")


async def check_chain_state(bench, replay, label):
    """CH_ADAPT_STATUS and the reject count against the coefficient manager model."""
    status = await bench.status()
    counts = await bench.counts()
    state = replay.state
    want = dict(frozen=int(state.frozen), hold=int(state.hold), baseline=int(state.baseline is not None),
                trial=int(state.trial is not None), active_bank=state.active_bank, good_bank=state.good_bank,
                rejects=state.rejects)
    wrong = [f"{name} {status[name]} (model {value})" for name, value in want.items() if status[name] != value]
    expect(not wrong, f"{label}: CH_ADAPT_STATUS differs from the model: " + ", ".join(wrong))
    expect(counts["rejects"] == state.reject_total, f"{label}: {counts['rejects']} rejects counted, model "
           f"{state.reject_total}")
    return status, counts


# 1. Delay step with no baseline

@cocotb.test(timeout_time=2500, timeout_unit="ms")
async def delay_step_without_baseline(dut):
    """R2-1: a delay step at sample 1,200 with only a measurement is a DELAY_STEP reject that forms no baseline."""
    bench = recording_bench(dut, seed=71)
    await bench.start(observation={"lag_range": STEP_LAG_RANGE})
    log = dut._log.info
    harness = bench.harness
    probe = SlotProbe(dut)
    replay = JudgeReplay()

    # Clean job, which also gives the clocks from the request to the window
    await bench.request()
    requested = harness.cycle()
    result = await bench.wait_job()
    log(f"job 1: {result}")
    check_end(result, replay.measured(result.nmse), "job 1")
    reported = [result.nmse]
    fb_first, fb_pairs = bench.loop.feedback()
    window = feedback_window(probe.jobs[0].fb, fb_first, fb_pairs)
    expect(window is not None, "job 1: the feedback region matches no window of the played feedback")
    offset = window - requested

    # Step job, with the step placed from that offset
    before = await bench.counts()
    await clear_irq(bench, "JOB_REJECT")
    await bench.request()
    requested = harness.cycle()
    step_clock = requested + offset + STEP_AT // 2 - fb_first
    bench.loop.add_episode("delay", step_clock, IMPAIRED_CLOCKS, value=STEP_SAMPLES)
    result = await bench.wait_job()
    bench.loop.episodes.clear()
    reported.append(result.nmse)
    after = await bench.counts()
    status = await bench.status()
    lags = await bench.dfe.read("ALIGN_LAG")
    cause = bench.field(await bench.dfe.read("ALIGN_PHASE"), "ALIGN_PHASE", "CAUSE")
    irq = await bench.irq_raw()
    log(f"job 2 (delay step): {result}; status {status}; counts {before} -> {after}")
    check_end(result, replay.rejected(Cause.DELAY_STEP), "job 2")
    expect(status["baseline"] == 0 and status["trial"] == 0, f"job 2 left a baseline or a trial: {status}")
    expect(status["active_bank"] == status["good_bank"] == 0, f"banks moved: {status}")
    expect(after["rejects"] == before["rejects"] + 1 and after["updates"] == before["updates"],
           f"the reject was not counted alone: {before} -> {after}")
    expect(status["rejects"] == 1, f"consecutive rejects {status['rejects']}, expected 1")
    expect(bench.field(irq, "IRQ_RAW", "JOB_REJECT") & 1, "JOB_REJECT interrupt not raised")

    # Where the step landed in the capture
    fb_first, fb_pairs = bench.loop.feedback()
    window = feedback_window(probe.jobs[1].fb, fb_first, fb_pairs)
    expect(window is not None, "job 2: the feedback region matches no window of the played feedback")
    landed = 2 * (fb_first + step_clock - window)
    log(f"job 2: window from clock {window}, delay step of {STEP_SAMPLES} samples at feedback sample {landed}")
    expect(abs(landed - STEP_AT) <= STEP_SLACK, f"the delay step landed at feedback sample {landed}, not {STEP_AT}")

    # Clean job: judged against job 1 alone
    result = await bench.job()
    reported.append(result.nmse)
    log(f"job 3: {result}")
    check_end(result, replay.measured(result.nmse), "job 3")
    check_baseline(replay, result, "job 3")
    expect(replay.state.baseline is not None, "the model formed no baseline from jobs 1 and 3")

    # Every capture against the played streams, and every alignment against the model
    expect(len(probe.jobs) == 3, f"the alignment unit took {len(probe.jobs)} jobs, expected 3")
    fb_first, fb_pairs = bench.loop.feedback()
    strobes = (probe.jobs[-1].cycle - bench.strobe0) // 3 + MODEL_MARGIN_STROBES
    z = reference_model(bench, strobes)
    for number, job in enumerate(probe.jobs, start=1):
        label = f"job {number}"
        window = played_window(job.ref, job.fb, z, bench.strobe0, fb_first, fb_pairs)
        expect(window is not None, f"{label}: the capture equals the played streams at no window")
        expected = check_alignment(job, STEP_LAG_RANGE, case.CONF_THRESHOLD, label)
        log(f"{label}: model cause {expected.cause}, lags {expected.lag}/{expected.lag_end}, conf "
            f"{expected.conf}/{expected.conf_end}, {len(job.streams)} streams")
        if number == 2:
            expect(expected.cause == align.CAUSE_DELAY_STEP, f"the model gives cause {expected.cause} for the "
                   "stepped capture, so the stimulus does not show the case")
            expect(bench.field(lags, "ALIGN_LAG", "LAG") == expected.lag
                   and bench.field(lags, "ALIGN_LAG", "LAG_END") == expected.lag_end and cause == expected.cause,
                   f"ALIGN_LAG {lags:#x} and cause {cause} after job 2, model lags {expected.lag}/{expected.lag_end}")
        else:
            check_nmse(reported[number - 1], None, expected, label)
    await bench.finish()


# 2. Judging at 30 dB feedback SNR

@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def noisy_unchanged_bank_held(dut):
    """R2-2: at 30 dB SNR an unchanged bank under trial is never rolled back with a reject over eight captures."""
    log = dut._log.info
    bench, probe, replay, noise, first = await noisy_trial(dut, 72, 0.0)

    # Accepted trials put the same set under trial again
    ends = []
    for number in range(first + 1, first + 1 + TRIAL_CAPTURES):
        result, _ = await judged_job(bench, probe, replay, noise, f"job {number}", log)
        ends.append(result)
        expect(not (result.end == End.REJECT), f"job {number}: the unchanged bank was rejected: {result}")
        if replay.state.hold:
            break
    status, counts = await check_chain_state(bench, replay, "after the trial")
    log(f"trial ends {[str(r) for r in ends]}; status {status}; counts {counts}")
    expect(counts["rejects"] == 0, f"{counts['rejects']} rejects with an unchanged bank")
    expect(status["frozen"] == 0, "the chain froze with an unchanged bank")
    await bench.finish()


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def noisy_worse_bank_rolled_back(dut):
    """DR-5: at 30 dB SNR a bank 2 dB worse under trial is rolled back and never becomes the last good bank."""
    log = dut._log.info
    bench, probe, replay, noise, first = await noisy_trial(dut, 73, WORSE_DB)
    outcome, captures = await trial_outcome(bench, probe, replay, noise, first, log)
    status, counts = await check_chain_state(bench, replay, "after the trial")
    log(f"outcome {outcome} after {captures} trial captures; status {status}; counts {counts}")
    expect(outcome != "accepted", f"the worse bank was accepted at its trial capture {captures}")
    expect(status["trial"] == 0 and status["active_bank"] == status["good_bank"] == 0,
           f"the worse bank stays on air: {status}")
    if outcome == "rejected":
        expect(status["cause"] == Cause.ROLLBACK and status["rejects"] == 1, f"the rollback is not a reject: {status}")
    else:
        expect(captures == TRIAL_CAPTURES and counts["rejects"] == 0,
               f"the undecided rollback came at trial capture {captures} with counts {counts}")
    await bench.finish()


# 3. Commit marker across a capture with a trial on air

@cocotb.test(timeout_time=2500, timeout_unit="ms")
async def commit_marker_across_capture_with_trial(dut):
    """DR-4: a gain commit whose marker crosses a running capture, with a trial on air."""
    bench = recording_bench(dut, seed=74)
    await bench.start(observation={"lag_range": LAG_RANGE})
    log = dut._log.info
    harness = bench.harness
    probe = SlotProbe(dut)
    replay = JudgeReplay()
    for number in range(1, 5):
        result = await bench.job()
        log(f"job {number}: {result}")
        check_end(result, replay.measured(result.nmse), f"job {number}")
        if result.end == End.UPDATE:
            break
    status = await bench.status()
    expect(status["trial"] == 1 and status["baseline"] == 1, f"no trial after the first update: {status}")
    before = await bench.counts()
    await clear_irq(bench, "JOB_REJECT")

    # The new gain waits in the shadow, and the commit follows once the capture runs
    original = bench.config[0]
    config = original.with_carrier(0, gain=7000)
    await bench.dfe.write_chain(0, config)
    await bench.request()
    requested = harness.cycle()
    busy = False
    for _ in range(8):
        if bench.field(await bench.dfe.read("CAP_STATUS"), "CAP_STATUS", "BUSY"):
            busy = True
            break
    expect(busy, "the job's capture did not start")
    error, access = await bench.dfe.commit_write()
    expect(not error, "commit refused")
    stamp = bench.dfe.expected_stamp(access)
    tap = bench.strobe0 + REF_TAP_LATENCY + 3 * stamp
    expect(tap < requested + 1024, f"the marker reaches the tap in clock {tap}, after every window that starts "
           f"with the request in clock {requested}")
    await harness.wait_cycles(max(bench.strobe0 + 3 * (stamp + 2) - harness.cycle(), 1))
    rolled = await bench.status()

    # Wait for the end, watching for the discard
    discards = 0
    waited = 0
    while True:
        discards += bench.field(await bench.dfe.read("CAP_STATUS"), "CAP_STATUS", "DISCARD")
        jobs = bench.field(await bench.dfe.read("CH_ADAPT_COUNT"), "CH_ADAPT_COUNT", "JOBS")
        if jobs != bench.jobs_seen[0]:
            break
        if waited >= MAX_JOB_CLOCKS:
            raise DfeTestError(f"no job ended within {waited} clocks")
        await harness.wait_cycles(STATUS_POLL_CLOCKS)
        waited += STATUS_POLL_CLOCKS
    result = await bench.wait_job()
    after = await bench.counts()
    status = await bench.status()
    irq = await bench.irq_raw()
    outcome = await capture_outcome(bench)
    seen_stamp = await bench.dfe.read("COMMIT_STAMP")
    expect(seen_stamp == stamp, f"COMMIT_STAMP {seen_stamp}, expected {stamp}")
    bench.dfe.last_stamp = stamp
    bench.config[0] = config
    log(f"commit at strobe {stamp} (marker at the tap in clock {tap}, request in clock {requested}); status after "
        f"the marker {rolled}; job: {result}; {discards} polls saw DISCARD; last capture {outcome}; counts {before} -> "
        f"{after}; status {status}")

    # Rollback and a cleared baseline at the commit, then a plain measurement
    replay.model.tx_change(0)
    expect(rolled["trial"] == 0 and rolled["baseline"] == 0 and rolled["active_bank"] == rolled["good_bank"] == 0,
           f"the commit did not roll the trial back and clear the baseline: {rolled}")
    check_end(result, replay.measured(result.nmse), "job after the commit")
    expect(discards > 0, "no discard seen, so the marker never crossed the capture")
    expect(outcome["done"] == 1 and outcome["fail"] == 0, f"the kept capture did not pass: {outcome}")
    expect(after["rejects"] == before["rejects"] and after["aborts"] == before["aborts"],
           f"the discard counted as a reject or an abort: {before} -> {after}")
    expect(after["jobs"] == before["jobs"] + 1, f"{after['jobs'] - before['jobs']} jobs ended for one request")
    expect(not bench.field(irq, "IRQ_RAW", "JOB_REJECT") & 1, "JOB_REJECT interrupt raised")
    expect(status["active_bank"] == status["good_bank"] == 0 and status["trial"] == 0, f"banks after the job: {status}")

    # The kept capture is the retry, whole and after the marker
    job = probe.jobs[-1]
    fb_first, fb_pairs = bench.loop.feedback()
    strobes = (job.cycle - bench.strobe0) // 3 + MODEL_MARGIN_STROBES
    z = reference_model(bench, strobes, [(bench.k0, original), (stamp, config)])
    window = played_window(job.ref, job.fb, z, bench.strobe0, fb_first, fb_pairs)
    expect(window is not None, "the kept capture equals the played streams at no window")
    log(f"kept window from clock {window}, {window - tap} clocks after the marker reached the tap")
    expect(0 < window - tap <= RETRY_CLOCKS, f"the kept window starts {window - tap} clocks after the marker, "
           f"not within {RETRY_CLOCKS}")
    expected = check_alignment(job, LAG_RANGE, case.CONF_THRESHOLD, "kept capture")
    check_nmse(result.nmse, None, expected, "kept capture")

    # The last good bank on air with the new gain
    entry = await bench.capture_log()
    recording = bench.recording(entry)
    strobes = (recording.first_cycle + len(recording.valid) - bench.strobe0 - LATENCY) // 3 + MODEL_MARGIN_STROBES
    model = run_model(bench, nr_carriers(bench, strobes), [(bench.k0, original), (stamp, config)], start_lut())
    compared = compare_dac(recording, model, bench.strobe0, label="after the commit")
    log(f"{compared} DAC pairs equal to the model with the identity bank and the new gain")
    await bench.finish()


# 4. Capture length change while the engine owns a slot

async def software_capture(bench, screened=True):
    dfe = bench.dfe
    await dfe.write("CAP_START", bench.regs["CAP_START"].encode(chain=0))
    for _ in range(400):
        status = await dfe.read("CAP_STATUS")
        if not bench.field(status, "CAP_STATUS", "BUSY"):
            break
        await bench.harness.wait_cycles(64)
    else:
        raise DfeTestError("a software capture did not end")
    expect(bench.field(status, "CAP_STATUS", "DONE"), f"a software capture found no slot (CAP_STATUS {status:#x})")
    expect(not (screened and bench.field(status, "CAP_STATUS", "FAIL")),
           f"a software capture failed screening (CAP_STATUS {status:#x})")
    return bench.field(status, "CAP_STATUS", "SLOT")


async def slot_free(bench):
    return bench.field(await bench.dfe.read("CAP_STATUS"), "CAP_STATUS", "SLOT_FREE")


async def release(bench, slot):
    await bench.dfe.write("SLOT_RELEASE", bench.regs["SLOT_RELEASE"].encode(slot=slot))


async def adapt_step(bench):
    return bench.field(await bench.dfe.read("ADAPT_STATUS"), "ADAPT_STATUS", "STEP")


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def capture_length_change_during_solve(dut):
    """DR-7: a length change while the job's slot is in use waits for every slot to be free."""
    bench = recording_bench(dut, seed=75)
    await bench.start(observation={"lag_range": LAG_RANGE}, keep_axi=True)
    log = dut._log.info
    harness = bench.harness
    dfe = bench.dfe
    probe = SlotProbe(dut)
    replay = JudgeReplay()
    result = await bench.job()
    log(f"job 1: {result}")
    check_end(result, replay.measured(result.nmse), "job 1")
    reported = [result.nmse]

    # Slot 0 held, so the next job takes slot 1. A job that only measures is followed by
    # another until one reaches its solve step.
    held = await software_capture(bench)
    expect(held == 0, f"the held capture took slot {held}")
    for attempt in range(SOLVE_ATTEMPTS):
        await bench.request()
        waited = 0
        while (step := await adapt_step(bench)) != 4:
            jobs = bench.field(await dfe.read("CH_ADAPT_COUNT"), "CH_ADAPT_COUNT", "JOBS")
            if jobs != bench.jobs_seen[0]:
                break
            expect(waited < MAX_JOB_CLOCKS, "the job never reached its solve step")
            await harness.wait_cycles(64)
            waited += 64
        if step == 4:
            break
        result = await bench.wait_job()
        log(f"job {len(reported) + 1}: {result}, before the solve step")
        check_end(result, replay.measured(result.nmse), f"job {len(reported) + 1}")
        reported.append(result.nmse)
    else:
        raise DfeTestError("no job reached its solve step")
    solving = len(reported) + 1
    job_slot = probe.jobs[-1].slot
    expect(job_slot == 1, f"job {solving} took slot {job_slot}, expected 1")

    # Length change while the engine reads slot 1, then a software capture at the old length
    await release(bench, held)
    await dfe.write("OBS_CAP_LEN", NEW_CAP_LEN)
    await dfe.commit()
    await harness.wait_cycles(LATENCY + 20)
    free = await slot_free(bench)
    log(f"length change requested in the solve step of job {solving}: SLOT_FREE {free:#06b}")
    expect(free == SLOT_FREE_OLD & ~(1 << job_slot), f"SLOT_FREE {free:#06b} while job {solving} owns slot {job_slot}")
    started = harness.cycle()
    other = await software_capture(bench)
    step = await adapt_step(bench)
    free = await slot_free(bench)
    log(f"software capture from clock {started} took slot {other}; step now {step}, SLOT_FREE {free:#06b}")
    expect(step == 4, f"the software capture ended with job {solving} in step {step}, not in its solve step")
    expect(other == 0, f"the software capture took slot {other}, expected slot 0 of the old length")
    expect(free == SLOT_FREE_OLD & ~(1 << job_slot) & ~(1 << other), f"SLOT_FREE {free:#06b} during the solve")
    result = await bench.wait_job()
    log(f"job {solving}: {result}")
    check_end(result, replay.measured(result.nmse), f"job {solving}")
    check_baseline(replay, result, f"job {solving}")
    reported.append(result.nmse)
    free = await slot_free(bench)
    expect(free == SLOT_FREE_OLD & ~(1 << other), f"SLOT_FREE {free:#06b} after job {solving} with slot {other} held")

    # No scheduled capture while the new length waits
    jobs = bench.jobs_seen[0]
    await bench.request()
    await harness.wait_cycles(GATE_CLOCKS)
    busy = bench.field(await dfe.read("CAP_STATUS"), "CAP_STATUS", "BUSY")
    count = bench.field(await dfe.read("CH_ADAPT_COUNT"), "CH_ADAPT_COUNT", "JOBS")
    expect(not busy and count == jobs and len(probe.jobs) == solving,
           f"a capture ran while the new length waited (busy {busy}, jobs {count - jobs} more)")

    # Export of the held capture at the old length
    await export_once(bench, other, HOST_BASE)
    exported = np.frombuffer(harness.axi.read_bytes(HOST_BASE, 2 * 2048 * 4), dtype="<u4").astype(np.int64)
    ref_words, fb_words = slot_words(dut, other, 2048)
    expect(np.array_equal(exported[:2048], ref_words) and np.array_equal(exported[2048:], fb_words),
           "the export differs from the slot")
    await release(bench, other)
    await harness.wait_cycles(8)
    free = await slot_free(bench)
    expect(free in (SLOT_FREE_NEW, 0), f"SLOT_FREE {free:#06b} once every slot was free")

    # The waiting job runs at the new length
    result = await bench.wait_job()
    log(f"job {solving + 1}: {result}")
    check_end(result, replay.measured(result.nmse), f"job {solving + 1}")
    reported.append(result.nmse)
    expect(len(probe.jobs) == solving + 1 and probe.jobs[-1].samples == 2048 << NEW_CAP_LEN,
           f"job {solving + 1} was not captured at {2048 << NEW_CAP_LEN} samples")

    # Captures and export against the played streams, alignment and Gram inputs against the model
    fb_first, fb_pairs = bench.loop.feedback()
    strobes = (probe.jobs[-1].cycle - bench.strobe0) // 3 + MODEL_MARGIN_STROBES
    z = reference_model(bench, strobes)
    window = played_window(exported[:2048], exported[2048:], z, bench.strobe0, fb_first, fb_pairs)
    expect(window is not None, "the exported capture equals the played streams at no window")
    log(f"exported capture from clock {window}, equal to the played streams")
    for number, job in enumerate(probe.jobs, start=1):
        label = f"job {number}"
        window = played_window(job.ref, job.fb, z, bench.strobe0, fb_first, fb_pairs)
        expect(window is not None, f"{label}: the capture equals the played streams at no window")
        expected = check_alignment(job, LAG_RANGE, case.CONF_THRESHOLD, label)
        check_nmse(reported[number - 1], None, expected, label)
        log(f"{label}: {job.samples} samples in slot {job.slot} from clock {window}; lag {expected.lag}, "
            f"{expected.count} terms, {len(job.streams)} streams equal to the model")
    expect(len(probe.jobs[solving - 1].streams) >= 1, f"job {solving} streamed nothing, so no Gram input was compared")
    await bench.finish()


# 5. Aborts that come just before the manager takes the job

# A capture ends at the earliest 1 + N/2 + 16 clocks after its start. The late commit lands
# 300 clocks before that, so its marker reaches the reference tap after the window has closed.
CAPTURE_PAIRS = 1024
CAPTURE_END_CLOCKS = 1 + CAPTURE_PAIRS + 16
COMMIT_BEFORE_END = 300
ABORT_CLOCKS = 1200
LATE_GAIN = 7000
PIN_FAULT_AT = 400
PIN_FAULT_CLOCKS = 32
CLEAR_AFTER = 8
EVENT_POLL_CLOCKS = 16


class JobEvents:
    """Scheduler capture starts, transmit changes, and the manager's job takes, job ends and LUT writes, by clock."""

    def __init__(self, dut):
        self.dut = dut
        self.cfg = unit(dut, "u_cfg")
        self.manager = unit(dut, "u_coef")
        expect(len(self.cfg.cmd) == CMD_WIDTH, f"cmd is {len(self.cfg.cmd)} bits, mtp_cmd_t {CMD_WIDTH}")
        self.starts = []
        self.tx_changes = []
        self.taken = []
        self.ends = []
        self.lut_writes = []
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        cfg = self.cfg
        manager = self.manager
        while True:
            await FallingEdge(self.dut.clk)
            cycle = int(self.dut.tb_cycle.value)
            word = int(cfg.cmd.value)
            if word >> CMD_CAP_START & 1:
                self.starts.append((cycle, word >> CMD_CAP_CHAIN & 3))
            change = int(cfg.tx_change.value)
            if change:
                self.tx_changes.append((cycle, change))
            if int(manager.job_valid.value) and int(manager.job_ready.value):
                self.taken.append(cycle)
            if int(manager.job_end_valid.value):
                self.ends.append((cycle, int(manager.job_end_chain.value)))
            if int(manager.lut_wr_valid.value) and int(manager.lut_wr_ready.value):
                self.lut_writes.append(cycle)

    async def capture_start(self, bench, chain, since, max_clocks=MAX_JOB_CLOCKS):
        """Clock of the chain's first scheduled capture start from the clock since."""
        waited = 0
        while True:
            found = [cycle for cycle, started in self.starts if started == chain and cycle >= since]
            if found:
                return found[0]
            expect(waited < max_clocks, f"no capture of chain {chain} started within {max_clocks} clocks")
            await bench.harness.wait_cycles(2)
            waited += 2

    async def take_after(self, bench, since, discards=None, max_clocks=MAX_JOB_CLOCKS):
        """Clock of the first job take from the clock since, polling CAP_STATUS.DISCARD on the way."""
        waited = 0
        while True:
            found = [cycle for cycle in self.taken if cycle >= since]
            if found:
                return found[0]
            if discards is not None:
                discards.append(bench.field(await bench.dfe.read("CAP_STATUS"), "CAP_STATUS", "DISCARD"))
            expect(waited < max_clocks, f"no job was taken within {max_clocks} clocks")
            await bench.harness.wait_cycles(EVENT_POLL_CLOCKS)
            waited += EVENT_POLL_CLOCKS

    def change_after(self, since, mask=None):
        """Clock and chain mask of the first transmit change from the clock since."""
        for cycle, value in self.tx_changes:
            if cycle >= since and (mask is None or value & mask):
                return cycle, value
        return None, None

    def end_after(self, since, chain):
        ends = [cycle for cycle, ended in self.ends if cycle >= since and ended == chain]
        return ends[0] if ends else None


async def check_abort(bench, replay, result, before, label, chain=0):
    """An abort with no reject, no JOB_REJECT interrupt, no trial and no baseline, against the model."""
    after = await bench.counts(chain)
    status = await bench.status(chain)
    irq = await bench.irq_raw()
    bench.dut._log.info(f"{label}: counts {before} -> {after}; status {status}; IRQ_RAW {irq:#x}")
    expect(result.end == End.ABORT, f"{label}: job ended {result}, expected ABORT")
    expect(after["rejects"] == before["rejects"] and after["aborts"] == before["aborts"] + 1,
           f"{label}: counts {before} -> {after}, expected one more abort and no reject")
    expect(after["jobs"] == before["jobs"] + 1 and after["updates"] == before["updates"],
           f"{label}: counts {before} -> {after}, expected one job and no update")
    expect(not bench.field(irq, "IRQ_RAW", "JOB_REJECT") and bench.field(irq, "IRQ_RAW", "JOB_DONE"),
           f"{label}: IRQ_RAW {irq:#x}, expected JOB_DONE without JOB_REJECT")
    state = replay.state
    want = dict(frozen=int(state.frozen), baseline=0, trial=0, active_bank=state.active_bank,
                good_bank=state.good_bank, rejects=state.rejects)
    wrong = [f"{name} {status[name]} (model {value})" for name, value in want.items() if status[name] != value]
    expect(not wrong, f"{label}: CH_ADAPT_STATUS differs from the model: " + ", ".join(wrong))
    expect(not bench.field(irq, "IRQ_RAW", "FREEZE") >> chain & 1, f"{label}: FREEZE raised, IRQ_RAW {irq:#x}")
    return after, status


async def measured_afresh(bench, replay, log, first_number):
    """The job after an abort measures with no baseline, and the one after it ends as the model judges."""
    result = await bench.job()
    label = f"job {first_number}"
    log(f"{label}: {result}")
    expected = replay.measured(result.nmse)
    expect(expected == (End.MEASURE, Cause.NONE), f"{label}: the model gives {expected[0].name} after the abort")
    check_end(result, expected, label)
    expect(result.status["baseline"] == 0, f"{label}: a baseline after the first measurement: {result.status}")
    label = f"job {first_number + 1}"
    result = await bench.job()
    log(f"{label}: {result}")
    check_end(result, replay.measured(result.nmse), label)
    check_baseline(replay, result, label)
    await check_chain_state(bench, replay, f"after {label}")


@cocotb.test(timeout_time=2500, timeout_unit="ms")
async def commit_late_in_capture(dut):
    """A gain commit in the last clocks of the capture, whose marker misses the window, aborts the job."""
    bench = AdaptBench(dut, seed=76)
    await bench.start()
    log = dut._log.info
    harness = bench.harness
    replay = JudgeReplay()
    await first_update(bench, replay, log)
    status = await bench.status()
    expect(status["trial"] == 1 and status["baseline"] == 1, f"no trial after the first update: {status}")
    number = replay.state.jobs + 1
    events = JobEvents(dut)
    before = await bench.counts()
    await clear_irq(bench, "JOB_REJECT")
    await clear_irq(bench, "JOB_DONE")

    # The new gain waits in the shadow, so only the commit write lands late in the capture
    config = bench.config[0].with_carrier(0, gain=LATE_GAIN)
    await bench.dfe.write_chain(0, config)
    requested = harness.cycle()
    await bench.request()
    start = await events.capture_start(bench, 0, requested)
    late = start + CAPTURE_END_CLOCKS - COMMIT_BEFORE_END
    await harness.wait_cycles(max(late - harness.cycle(), 1))
    error, access = await bench.dfe.commit_write()
    expect(not error, "commit refused")
    stamp = bench.dfe.expected_stamp(access)
    bench.dfe.last_stamp = stamp
    bench.config[0] = config
    replay.model.tx_change(0)
    discards = []
    taken = await events.take_after(bench, start, discards)
    outcome = await capture_outcome(bench)
    result = await bench.wait_job()
    end = events.end_after(taken, 0)
    change, _ = events.change_after(start, 1)
    tap = bench.strobe0 + REF_TAP_LATENCY + 3 * stamp
    window_last = start + 1 + CAPTURE_PAIRS
    log(f"job {number}: capture start {start}, commit access {access}, transmit change {change}, marker at the tap "
        f"{tap} (window ends {window_last}), taken {taken}, ended {end}; last capture {outcome}, "
        f"{sum(discards)} polls saw DISCARD; {result}")

    # The stimulus: a commit after the start, before the take, whose marker misses the window
    expect(change is not None and start < change < taken, f"the transmit change in clock {change} is not between "
           f"the capture start {start} and the take {taken}")
    expect(tap > window_last, f"the marker reaches the tap in clock {tap}, inside the window ending {window_last}")
    expect(not any(discards) and outcome["done"] and not outcome["discard"],
           f"the capture was discarded: {outcome}, {sum(discards)} polls saw DISCARD")
    expect(taken - start < CAPTURE_END_CLOCKS + CAPTURE_PAIRS, f"the job was taken {taken - start} clocks after "
           "its capture start, so the capture ran twice")

    # An abort that ends soon after the take and writes no bank
    replay.model.end(0, End.ABORT)
    await check_abort(bench, replay, result, before, f"job {number}")
    expect(end is not None and end - taken <= ABORT_CLOCKS, f"the job ended in clock {end}, taken in {taken}")
    expect(result.cycles <= taken - start + ABORT_CLOCKS, f"ADAPT_CYCLES {result.cycles} for a job taken "
           f"{taken - start} clocks after its capture start")
    writes = [cycle for cycle in events.lut_writes if cycle >= start]
    expect(not writes, f"{len(writes)} LUT writes from clock {writes[0] if writes else None} in the aborted job")
    await measured_afresh(bench, replay, log, number + 1)
    await bench.finish()


@cocotb.test(timeout_time=2500, timeout_unit="ms")
async def pin_fault_cleared_before_take(dut):
    """A PA pin fault during the capture, cleared before the take, aborts the job and does not freeze the chain."""
    bench = AdaptBench(dut, seed=78)
    await bench.start()
    log = dut._log.info
    harness = bench.harness
    dfe = bench.dfe
    replay = JudgeReplay()
    result = await bench.job()
    log(f"job 1: {result}")
    check_end(result, replay.measured(result.nmse), "job 1")

    # Two capture rejects, so that one more would freeze the chain
    for number in (2, 3):
        bench.loop.add_episode("flat", bench.loop.clock, IMPAIRED_CLOCKS, 0.0)
        result = await bench.job()
        bench.loop.episodes.clear()
        log(f"job {number}: {result}")
        check_end(result, replay.rejected(Cause.CAPTURE), f"job {number}")
    status, before = await check_chain_state(bench, replay, "after two capture rejects")
    expect(status["rejects"] == 2 and not status["frozen"], f"not two rejects short of a freeze: {status}")
    events = JobEvents(dut)
    for name in ("JOB_REJECT", "JOB_DONE", "FREEZE", "PA_FAULT"):
        await clear_irq(bench, name)

    # Pin fault in the window, cleared well before the capture ends
    requested = harness.cycle()
    await bench.request()
    start = await events.capture_start(bench, 0, requested)
    await harness.wait_cycles(max(start + PIN_FAULT_AT - harness.cycle(), 1))
    dut.pa_fault.value = 1
    raised = harness.cycle()
    await harness.wait_cycles(PIN_FAULT_CLOCKS)
    latched = await dfe.read("PA_STATUS")
    dut.pa_fault.value = 0
    await harness.wait_cycles(CLEAR_AFTER)
    await dfe.write("PA_CLEAR", bench.regs["PA_CLEAR"].encode(clear=1))
    cleared = await dfe.read("PA_STATUS")
    cleared_at = harness.cycle()
    replay.model.pa_fault(0)
    taken = await events.take_after(bench, start)
    outcome = await capture_outcome(bench)
    result = await bench.wait_job()
    end = events.end_after(taken, 0)
    log(f"job 4: capture start {start}, pin high from {raised} for {PIN_FAULT_CLOCKS} clocks, PA_STATUS {latched:#x} "
        f"then {cleared:#x} in clock {cleared_at}, taken {taken}, ended {end}; last capture {outcome}; {result}")
    expect(bench.field(latched, "PA_STATUS", "FAULT") & 1 and bench.field(latched, "PA_STATUS", "PIN") & 1,
           f"the pin fault did not latch: PA_STATUS {latched:#x}")
    expect(not bench.field(cleared, "PA_STATUS", "FAULT") & 1, f"PA_CLEAR left PA_STATUS {cleared:#x}")
    expect(start < raised and cleared_at < taken, f"the fault from clock {raised} to its clear in {cleared_at} is not "
           f"between the capture start {start} and the take {taken}")

    # An abort that keeps the two rejects and writes no bank
    replay.model.end(0, End.ABORT)
    after, status = await check_abort(bench, replay, result, before, "job 4")
    expect(status["rejects"] == 2 and not status["frozen"], f"the abort changed the reject count: {status}")
    expect(end is not None and end - taken <= ABORT_CLOCKS, f"the job ended in clock {end}, taken in {taken}")
    writes = [cycle for cycle in events.lut_writes if cycle >= start]
    expect(not writes, f"{len(writes)} LUT writes in the aborted job")
    await measured_afresh(bench, replay, log, 5)
    await bench.finish()


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def commit_while_job_queued(dut):
    """A gain commit of chain 1 while its captured job waits behind a job of chain 0 aborts it."""
    bench = AdaptBench(dut, seed=77)
    expect(bench.dfe.chains >= 2, "a job queues behind another chain's only, so the case needs two chains")
    await bench.start(chains=(0, 1))
    log = dut._log.info
    harness = bench.harness
    dfe = bench.dfe
    replays = {0: JudgeReplay(), 1: JudgeReplay()}
    events = JobEvents(dut)
    before = {chain: await bench.counts(chain) for chain in (0, 1)}
    await clear_irq(bench, "JOB_REJECT")
    config = bench.config[1].with_carrier(0, gain=LATE_GAIN)
    await dfe.write_chain(1, config)

    # Chain 0 in the engine, chain 1 captured and queued
    requested = harness.cycle()
    await bench.request(0)
    first = await events.capture_start(bench, 0, requested)
    await bench.request(1)
    second = await events.capture_start(bench, 1, first)
    waited = 0
    while True:
        word = await dfe.read("ADAPT_STATUS")
        queued = bench.field(word, "ADAPT_STATUS", "QUEUED")
        if queued and bench.field(word, "ADAPT_STATUS", "BUSY"):
            break
        expect(waited < MAX_JOB_CLOCKS, f"chain 1's job never queued (ADAPT_STATUS {word:#x})")
        await harness.wait_cycles(EVENT_POLL_CLOCKS)
        waited += EVENT_POLL_CLOCKS
    expect(bench.field(word, "ADAPT_STATUS", "CHAIN") == 0, f"the running job is not chain 0's: {word:#x}")
    error, access = await dfe.commit_write()
    expect(not error, "commit refused")
    still = await dfe.read("ADAPT_STATUS")
    dfe.last_stamp = dfe.expected_stamp(access)
    bench.config[1] = config
    replays[1].model.tx_change(0)

    result = await bench.wait_job(0)
    log(f"chain 0: {result}")
    ended = await bench.wait_job(1)
    change, mask = events.change_after(first)
    took = [cycle for cycle in events.taken if cycle >= first]
    chain_ends = [(cycle, chain) for cycle, chain in events.ends if cycle >= first]
    end = events.end_after(first, 1)
    log(f"captures from {first} (chain 0) and {second} (chain 1); queued with ADAPT_STATUS {word:#x}, commit access "
        f"{access}, then {still:#x}; transmit change {change} mask {mask:#b}; takes {took}; ends {chain_ends}; "
        f"chain 1: {ended}")

    # Only chain 1 changed, while its job waited
    expect(mask == 0b10, f"transmit change mask {mask}, expected chain 1 only")
    expect(bench.field(still, "ADAPT_STATUS", "QUEUED") and bench.field(still, "ADAPT_STATUS", "CHAIN") == 0,
           f"chain 1's job was no longer queued after the commit: {still:#x}")
    expect(len(took) == 2 and took[0] < second < change < took[1], f"takes {took}, capture of chain 1 from "
           f"{second}, transmit change {change}")

    # Chain 0 as the model judges it, chain 1 aborted without a bank write
    check_end(result, replays[0].measured(result.nmse), "chain 0")
    replays[1].model.end(0, End.ABORT)
    await check_abort(bench, replays[1], ended, before[1], "chain 1", chain=1)
    expect(end is not None and end - took[1] <= ABORT_CLOCKS, f"chain 1's job ended in clock {end}, taken in {took[1]}")
    writes = [cycle for cycle in events.lut_writes if cycle >= change]
    expect(not writes, f"{len(writes)} LUT writes after the commit")
    await bench.finish()
