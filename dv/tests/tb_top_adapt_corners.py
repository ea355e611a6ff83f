"""Closed-loop adaptation corner cases on the one-chain build."""

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from cases import adapt_two_carrier as case
from dfe_env import CYCLE0, DfeTestError, compare_dac, expect, schedule_from
from mtp_model import LATENCY, cfr, coef, engine
from mtp_model.align import farrow_rail
from mtp_model.coef import Cause, End, Verdict, bits
from pa_loop import BLOCK, LOOP_DELAY_CLOCKS
from tb_capture import REF_TAP_LATENCY
from tb_top_adapt_env import MODEL_MARGIN_STROBES, PLAYER_SAMPLES, AdaptBench, start_lut

CAPTURE_SAMPLES = 2048
CAPTURE_PAIRS = CAPTURE_SAMPLES // 2
IMPAIRED_CLOCKS = 400_000
STATUS_POLL_CLOCKS = 96
MAX_JOB_CLOCKS = 600_000

# Constant-envelope stimulus: a smooth random FM carrier well inside the class 3 passband.
# Its reference envelope varies by about 0.3 %, so u|u|^2 lies in the span of u and u|u| to
# within the basis rounding and the pivot test fails at column 2. Its correlation peak is less
# sharp than an NR carrier's (about 1,050 to 1,150 in the alignment model), so the jobs run
# with a lower confidence threshold.
CE_AMPLITUDE = 12000
CE_DEVIATION_HZ = 14e6
CE_SMOOTHING = 16
CE_CONF_THRESHOLD = 768
PIVOT_TAU = float(2.0**-24)


# Judging replay

class JudgeReplay:
    """Ends the coefficient manager model gives for the NMSE values the jobs report.

    ADAPT_NOISE_POWER is 0, so every sigma is 0 and the reported NMSE decides alone. A job
    that goes on to step 4 ends with solve_end, which the caller predicts.
    """

    def __init__(self):
        self.model = coef.CoefModel()

    @property
    def state(self):
        return self.model.chains[0]

    def measured(self, nmse, solve_end=(End.UPDATE, Cause.NONE)):
        verdict = self.model.judge(0, nmse, 0.0, CAPTURE_SAMPLES, coef.SCATTER_RESET)
        if verdict == Verdict.MEASURE:
            end = (End.MEASURE, Cause.NONE)
        elif verdict == Verdict.HOLD:
            end = (End.HOLD, Cause.NONE)
        elif verdict == Verdict.ROLLBACK:
            end = (End.REJECT, Cause.ROLLBACK)
        elif verdict == Verdict.CAPTURE:
            end = (End.REJECT, Cause.CAPTURE)
        else:
            end = solve_end
        if end[0] == End.UPDATE:
            self.model.update(0, np.zeros((coef.MAX_COEFS, 2), dtype=np.float32), case.MU, case.ORDERS)
        self.model.end(0, *end)
        return end

    def rejected(self, cause):
        self.model.end(0, End.REJECT, cause)
        return (End.REJECT, cause)


def check_end(result, expected, label):
    seen = (result.end, result.cause if result.end == End.REJECT else Cause.NONE)
    expect(seen == expected, f"{label}: job ended {result}, the model gives {expected[0].name} {expected[1].name}")


def check_baseline(replay, result, label):
    baseline = replay.state.baseline
    if baseline is not None:
        expect(bits(result.status["baseline_nmse"]) == bits(baseline.mean()),
               f"{label}: CH_ADAPT_BASELINE {float(result.status['baseline_nmse']):.6e}, model "
               f"{float(baseline.mean()):.6e}")


async def first_update(bench, replay, log, max_jobs=4):
    """Jobs until the first update is on air, each checked against the judging model."""
    for number in range(1, max_jobs + 1):
        result = await bench.job()
        log(f"job {number}: {result}")
        check_end(result, replay.measured(result.nmse), f"job {number}")
        check_baseline(replay, result, f"job {number}")
        if result.end == End.UPDATE:
            return
    raise DfeTestError(f"no update in {max_jobs} jobs")


async def clear_irq(bench, name):
    await bench.dfe.write("IRQ_STATUS", bench.regs["IRQ_STATUS"].encode(**{name.lower(): 1}))


async def capture_outcome(bench):
    regs = bench.regs
    word = await bench.dfe.read("CAP_STATUS")
    counts = await bench.dfe.read("CAP_COUNTS")
    power = (await bench.dfe.read("CAP_REF_POWER_HI") << 32) | await bench.dfe.read("CAP_REF_POWER_LO")
    outcome = {name.lower(): regs["CAP_STATUS"].decode(word, name) for name in ("DONE", "FAIL", "DISCARD", "FLAT")}
    outcome["drop"] = regs["CAP_COUNTS"].decode(counts, "DROP")
    outcome["sat"] = regs["CAP_COUNTS"].decode(counts, "SAT")
    outcome["ref_power"] = power
    return outcome


# Chain models with a stimulus or configuration change

def nr_carriers(bench, strobes, chain=0):
    """Per-strobe carrier samples of the looping NR players from the first commit on."""
    carriers = []
    for stream in bench.streams[chain]:
        repeats = -(-strobes // PLAYER_SAMPLES) + 1
        tiled = np.tile(stream.samples, repeats)
        values = np.zeros(strobes, dtype=complex)
        values[bench.k0:] = tiled[: strobes - bench.k0]
        carriers.append(values)
    return carriers


def run_model(bench, carriers, entries, lut):
    schedule = schedule_from(entries)
    return cfr.run_chain_cfr(carriers, schedule, np.stack([np.zeros(255), bench.pulse]), lut=lut).chain


def constant_envelope(seed):
    """One player loop of a smooth random FM carrier whose phase closes over the loop."""
    rng = np.random.default_rng(seed)
    spectrum = np.fft.fft(rng.standard_normal(PLAYER_SAMPLES))
    spectrum[np.abs(np.fft.fftfreq(PLAYER_SAMPLES)) > 1.0 / CE_SMOOTHING] = 0
    frequency = np.fft.ifft(spectrum).real
    frequency *= CE_DEVIATION_HZ / np.std(frequency)
    step = 2 * np.pi * frequency / 122.88e6
    step += (2 * np.pi * np.round(step.sum() / (2 * np.pi)) - step.sum()) / PLAYER_SAMPLES
    wave = CE_AMPLITUDE * np.exp(1j * np.cumsum(step))
    return np.round(wave.real) + 1j * np.round(wave.imag)


def pivot_outcomes(z, starts, phases):
    """First failing pivot column of the Gram of 2,048 aligned reference samples per window and phase."""
    layout = engine.Layout(order=case.ORDERS)
    outcomes = []
    for start in starts:
        for phase in phases:
            u_i = farrow_rail(z.real.astype(np.int64), phase, start, CAPTURE_SAMPLES)
            u_q = farrow_rail(z.imag.astype(np.int64), phase, start, CAPTURE_SAMPLES)
            stream = dict(u_i=u_i, u_q=u_q, y_i=u_i, y_q=u_q, term=np.ones(CAPTURE_SAMPLES, dtype=bool))
            column, _ = engine.pivot_test(engine.normalize(engine.gram(stream, layout)).a, PIVOT_TAU)
            outcomes.append(column)
    return outcomes


# Pivot test at the top level

@cocotb.test(timeout_time=2500, timeout_unit="ms")
async def constant_envelope_pivot_freezes(dut):
    """A constant-envelope capture passes screening and alignment, fails the pivot test, and three rejects freeze."""
    bench = AdaptBench(dut, seed=61)
    await bench.start()
    log = dut._log.info
    replay = JudgeReplay()
    await first_update(bench, replay, log)
    trial = await bench.status()
    expect(trial["trial"] == 1, f"no trial after the first update: {trial}")
    trial_set = await bench.coefficients(0, trial=True)

    # Stimulus switch without a commit, so the baseline and the trial stay
    wave = constant_envelope(61)
    silence = np.zeros(PLAYER_SAMPLES)
    await bench.dfe.write("ADAPT_CONF_THRESHOLD", CE_CONF_THRESHOLD)
    await bench.dfe.commit()
    await bench.harness.load_player(0, wave.real.astype(np.int64), wave.imag.astype(np.int64))
    await bench.harness.load_player(1, silence.astype(np.int64), silence.astype(np.int64))
    await bench.harness.start_players([0, 1], repeat=True)
    await bench.harness.wait_cycles(16)
    switched = [(bench.harness.player_status(port)[2] - bench.strobe0) for port in (0, 1)]
    expect(all(offset % 3 == 0 for offset in switched), f"players restarted off the strobe grid: {switched}")
    switched = [offset // 3 for offset in switched]
    await bench.harness.wait_cycles(LATENCY + LOOP_DELAY_CLOCKS + 4096)

    # The model of the new reference must fail the pivot test in every window and phase
    strobes = switched[0] + 12000
    carriers = nr_carriers(bench, strobes)
    carriers[0][switched[0]:] = np.tile(wave, 2)[: strobes - switched[0]]
    carriers[1][switched[1]:] = 0
    reference = run_model(bench, carriers, [(bench.k0, bench.config[0])], start_lut())
    z = reference.z_i + 1j * reference.z_q
    first = 6 * switched[0] + 2000
    envelope = np.abs(z[first:])
    outcomes = pivot_outcomes(z, [first, first + 9000, first + 20000], [-20, 0, 17, 31])
    log(f"constant envelope: |u| {envelope.mean():.0f}, spread {envelope.std() / envelope.mean():.2%}; "
        f"first failing pivot column per window and phase {outcomes}")
    expect(all(column is not None for column in outcomes), "the model's reference passes the pivot test")

    # Jobs until the chain freezes
    pivots = 0
    for number in range(1, 7):
        result = await bench.job()
        expected = replay.measured(result.nmse, solve_end=(End.REJECT, Cause.PIVOT))
        log(f"constant envelope job {number}: {result}; model {expected[0].name} {expected[1].name}")
        check_end(result, expected, f"constant envelope job {number}")
        check_baseline(replay, result, f"constant envelope job {number}")
        pivots += result.end == End.REJECT and result.cause == Cause.PIVOT
        if replay.state.frozen:
            break
    status = await bench.status()
    irq = await bench.irq_raw()
    counts = await bench.counts()
    good = await bench.coefficients(0, trial=False)
    log(f"after the rejects: {status}, {counts}, IRQ_RAW {irq:#x}")
    expect(pivots == 3, f"{pivots} jobs ended with PIVOT before the freeze, expected 3")
    expect(status["frozen"] == 1, f"not frozen after three rejects: {status}")
    expect(bench.field(irq, "IRQ_RAW", "FREEZE") & 1, "FREEZE interrupt not raised")
    expect(status["trial"] == 0, f"a trial is left after the freeze: {status}")
    expect(status["active_bank"] == status["good_bank"] == replay.state.good_bank,
           f"banks {status}, the model's last good bank is {replay.state.good_bank}")
    accepted = replay.state.good_bank == trial["active_bank"]
    wanted = trial_set if accepted else coef.identity_set()
    expect(np.array_equal(good.view(np.uint32), wanted.view(np.uint32)),
           f"the last good set is not the {'accepted trial' if accepted else 'identity'} set")

    # The last good set's LUT is what the DAC sends
    entry = await bench.capture_log()
    recording = bench.recording(entry)
    strobes = (recording.first_cycle + len(recording.valid) - bench.strobe0 - LATENCY) // 3 + MODEL_MARGIN_STROBES
    carriers = nr_carriers(bench, strobes)
    carriers[0][switched[0]:] = np.tile(wave, -(-strobes // PLAYER_SAMPLES) + 1)[: strobes - switched[0]]
    carriers[1][switched[1]:] = 0
    lut = start_lut()
    lut[status["good_bank"]] = coef.lut_from_coefs(good, case.ORDERS)
    config = replace(bench.config[0], dpd=replace(bench.config[0].dpd, lut_bank=status["good_bank"]))
    model = run_model(bench, carriers, [(bench.k0, config)], lut)
    compared = compare_dac(recording, model, bench.strobe0, label="after the freeze")
    log(f"{compared} DAC pairs equal to the model with the last good set in bank {status['good_bank']}")
    await bench.finish()


# Fully dropped capture

@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def fully_dropped_capture_rejected(dut):
    """A capture whose feedback is dropped from end to end is a counted reject, and nothing is updated."""
    bench = AdaptBench(dut, seed=62)
    await bench.start()
    log = dut._log.info
    replay = JudgeReplay()
    result = await bench.job()
    log(f"job 1: {result}")
    check_end(result, replay.measured(result.nmse), "job 1")
    before = await bench.counts()
    good_before = await bench.coefficients(0, trial=False)
    await clear_irq(bench, "JOB_REJECT")

    # The loop has already answered the blocks up to its clock, so the drop must reach the
    # feedback before the request.
    bench.loop.add_episode("drop", bench.loop.clock, IMPAIRED_CLOCKS)
    await bench.harness.wait_cycles(LOOP_DELAY_CLOCKS + 4 * BLOCK)
    result = await bench.job()
    bench.loop.episodes.clear()
    outcome = await capture_outcome(bench)
    after = await bench.counts()
    status = await bench.status()
    irq = await bench.irq_raw()
    log(f"dropped capture: {result}; capture {outcome}; counts {before} -> {after}; IRQ_RAW {irq:#x}")
    expect(outcome["fail"] == 1 and outcome["drop"] == CAPTURE_SAMPLES,
           f"the capture was not dropped from end to end: {outcome}")
    check_end(result, replay.rejected(Cause.CAPTURE), "dropped capture")
    expect(after["jobs"] == before["jobs"] + 1 and after["rejects"] == before["rejects"] + 1,
           f"the reject was not counted: {before} -> {after}")
    expect(after["updates"] == before["updates"] and after["aborts"] == before["aborts"],
           f"updates or aborts moved: {before} -> {after}")
    expect(status["rejects"] == 1, f"consecutive rejects {status['rejects']}, expected 1")
    expect(bench.field(irq, "IRQ_RAW", "JOB_REJECT"), "JOB_REJECT interrupt not raised")
    expect(status["trial"] == 0 and status["active_bank"] == status["good_bank"] == 0, f"banks moved: {status}")
    good_after = await bench.coefficients(0, trial=False)
    expect(np.array_equal(good_after.view(np.uint32), good_before.view(np.uint32)), "the last good set changed")
    compared, _, _ = await bench.check_lut_on_air(0, await bench.capture_log(), "after the dropped capture",
                                                  identity=True)
    log(f"{compared} DAC pairs equal to the model with the identity LUT")

    # The measurement of job 1 is kept, so the next clean job is judged against it
    result = await bench.job()
    log(f"job 3: {result}")
    check_end(result, replay.measured(result.nmse), "job 3")
    check_baseline(replay, result, "job 3")
    status = await bench.status()
    expect(status["rejects"] == replay.state.rejects, f"consecutive rejects {status['rejects']}, model "
           f"{replay.state.rejects}")
    await bench.finish()


# Commit marker during a capture

async def job_with_status_polls(bench, chain=0):
    """Wait for the chain's job to end, polling CAP_STATUS often enough to see a discard."""
    discards = 0
    waited = 0
    while True:
        word = await bench.dfe.read("CAP_STATUS")
        discards += bench.field(word, "CAP_STATUS", "DISCARD")
        jobs = bench.field(await bench.dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
        if jobs != bench.jobs_seen[chain]:
            break
        if waited >= MAX_JOB_CLOCKS:
            raise DfeTestError(f"no job ended within {waited} clocks")
        await bench.harness.wait_cycles(STATUS_POLL_CLOCKS)
        waited += STATUS_POLL_CLOCKS
    return await bench.wait_job(chain), discards


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def layout_commit_marker_not_straddled(dut):
    """A carrier gain commit whose marker crosses the job's capture window: the kept capture lies after it."""
    bench = AdaptBench(dut, seed=63)
    await bench.start()
    log = dut._log.info
    result = await bench.job()
    log(f"job 1: {result}")
    expect(result.end == End.MEASURE, f"job 1 ended {result}")

    # The marker reaches the reference tap REF_TAP_LATENCY clocks after the commit, so a job
    # requested right after the commit has its capture window running then.
    config = bench.config[0].with_carrier(0, gain=7000)
    await bench.dfe.write_chain(0, config)
    error, access = await bench.dfe.commit_write()
    expect(not error, "commit refused")
    await bench.harness.wait_cycles(8)
    await bench.request()
    requested = bench.harness.cycle()
    result, discards = await job_with_status_polls(bench)
    ended = bench.harness.cycle()
    stamp = await bench.dfe.read("COMMIT_STAMP")
    expect(stamp == bench.dfe.expected_stamp(access), f"COMMIT_STAMP {stamp}, expected "
           f"{bench.dfe.expected_stamp(access)}")
    bench.dfe.last_stamp = stamp
    outcome = await capture_outcome(bench)
    log(f"job 2 after the gain commit at strobe {stamp}: {result}; {discards} status polls saw DISCARD; "
        f"last capture {outcome}")
    expect(result.end == End.MEASURE, f"job 2 ended {result}, expected MEASURE after the cleared baseline")
    expect(discards > 0, "no discard seen, so the marker never crossed the capture window")
    expect(outcome["done"] == 1 and outcome["fail"] == 0, f"the kept capture did not pass: {outcome}")

    # Windows of the reference model whose power equals the kept capture's
    strobes = (ended - bench.strobe0) // 3 + MODEL_MARGIN_STROBES
    model = run_model(bench, nr_carriers(bench, strobes), [(bench.k0, bench.config[0]), (stamp, config)],
                      start_lut())
    power = model.z_i.astype(np.int64) ** 2 + model.z_q.astype(np.int64) ** 2
    pair_power = power[0::2] + power[1::2]
    sums = np.concatenate([[0], np.cumsum(pair_power)])
    window = sums[CAPTURE_PAIRS:] - sums[:-CAPTURE_PAIRS]
    low = requested - bench.strobe0 - REF_TAP_LATENCY
    high = ended - bench.strobe0 - REF_TAP_LATENCY
    matches = low + np.flatnonzero(window[low:high] == outcome["ref_power"])
    marker = 3 * stamp
    unchanged = run_model(bench, nr_carriers(bench, strobes), [(bench.k0, bench.config[0])], start_lut())
    differ = np.flatnonzero((unchanged.z_i != model.z_i) | (unchanged.z_q != model.z_q))
    log(f"marker on pair {marker}, first changed reference pair {differ[0] // 2 if len(differ) else None}; "
        f"window starts with the kept power {matches.tolist()}")
    expect(len(matches) > 0, "no window of the reference model has the kept capture's power")
    straddling = [int(start) for start in matches if start <= marker < start + CAPTURE_PAIRS]
    expect(not straddling, f"the kept capture straddles the marker: windows {straddling}")
    expect(all(start >= marker for start in matches), f"the kept capture lies before the marker: {matches}")
    await bench.finish()


# Write-back into the pending struct

@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def writeback_reaches_pending_commit(dut):
    """Adaptation off mid-job with a second commit pending: the pending commit takes the last good bank."""
    await pending_commit_case(dut, 0)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def writeback_same_clock_as_commit(dut):
    """As above, with the second commit's access cycle in the clock of the write-back (review case RV-5)."""
    await pending_commit_case(dut, 1)


async def pending_commit_case(dut, offset):
    """Second commit written offset clocks after the first one's marker."""
    bench = AdaptBench(dut, seed=64)
    await bench.start(adapt=False, keep_axi=True)
    log = dut._log.info
    regs = bench.regs

    # Bank 1 gets a table of its own, so the DAC output tells the banks apart
    other = coef.identity_set()
    other[0, 0] = np.float32(0.875)
    other_lut = coef.lut_from_coefs(other, case.ORDERS)
    await bench.dfe.import_lut(0, 1, other_lut)
    bench.harness.axi.stop()
    await bench.write_adapt(0, enable=True)
    await bench.dfe.commit()
    bench.jobs_seen[0] = bench.field(await bench.dfe.read("CH_ADAPT_COUNT"), "CH_ADAPT_COUNT", "JOBS")
    result = await bench.job()
    log(f"job 1: {result}")
    expect(result.end == End.MEASURE, f"job 1 ended {result}")

    # Software's shadow names bank 1, and a commit clears the enable while the job aligns. The
    # second commit is written with its access cycle on the first one's marker, the earliest
    # cycle it can be accepted, so its copy of the shadow is taken before any write-back. One
    # clock later its access cycle is the clock of the write-back itself.
    await bench.request()
    step = 0
    for _ in range(400):
        step = bench.field(await bench.dfe.read("ADAPT_STATUS"), "ADAPT_STATUS", "STEP")
        if step == 1:
            break
        await bench.harness.wait_cycles(256)
    expect(step == 1, f"job 2 never reached the alignment step (step {step})")
    await bench.harness.wait_cycles(2000)
    dpd = bench.config[0].dpd
    await bench.dfe.write("CH_DPD_CTRL", regs["CH_DPD_CTRL"].encode(bypass=0, lut_bank=1, branch_en=dpd.branch_en))
    await bench.write_adapt(0, enable=False)
    error, first_access = await bench.dfe.commit_write()
    expect(not error, "the first commit was refused")
    first_stamp = bench.dfe.expected_stamp(first_access)
    marker_cycle = 3 * first_stamp
    while int(dut.tb_cycle.value) - CYCLE0 < marker_cycle + offset - 1:
        await FallingEdge(dut.clk)
    error, second_access = await bench.dfe.commit_write()
    expect(not error, f"the second commit, written in cycle {second_access}, was refused")
    expect(second_access == marker_cycle + offset, f"the second commit was written in cycle {second_access}, "
           f"not {offset} clocks after the marker cycle {marker_cycle} of the first")
    stamp = await bench.dfe.read("COMMIT_STAMP")
    expect(stamp == first_stamp, f"the first commit took effect at strobe {stamp}, expected {first_stamp}")
    bench.dfe.last_stamp = first_stamp
    log(f"first commit at strobe {first_stamp} (marker cycle {marker_cycle}); second commit written in cycle "
        f"{second_access}")
    for _ in range(400):
        if not bench.field(await bench.dfe.read("COMMIT_STATUS"), "COMMIT_STATUS", "PENDING"):
            break
    second_stamp = await bench.dfe.read("COMMIT_STAMP")
    bench.dfe.last_stamp = second_stamp
    result = await bench.wait_job()
    status = await bench.status()
    shadow = bench.field(await bench.dfe.read("CH_DPD_CTRL"), "CH_DPD_CTRL", "LUT_BANK")
    log(f"job 2: {result}; second commit at strobe {second_stamp}; status {status}; shadow LUT_BANK {shadow}")
    expect(second_stamp > first_stamp, f"the second commit did not take effect ({second_stamp})")
    expect(result.end == End.ABORT, f"job 2 ended {result}, expected ABORT")
    expect(status["good_bank"] == 0, f"last good bank {status['good_bank']}")
    expect(shadow == 0, f"shadow LUT_BANK {shadow} after the write-back")

    # Bank 0 (identity) must be on air from the second commit on, not the bank the shadow named
    await bench.harness.wait_cycles(LATENCY + 64)
    entry = await bench.capture_log()
    recording = bench.recording(entry)
    strobes = (recording.first_cycle + len(recording.valid) - bench.strobe0 - LATENCY) // 3 + MODEL_MARGIN_STROBES
    lut = start_lut()
    lut[1] = other_lut
    config = replace(bench.config[0], dpd=replace(dpd, lut_bank=0))
    model = run_model(bench, nr_carriers(bench, strobes), [(bench.k0, config)], lut)
    compared = compare_dac(recording, model, bench.strobe0, label="after the second commit")
    log(f"{compared} DAC pairs equal to the model with bank 0 on air")
    await bench.finish()


# An owned chain and a LUT bank that was never imported (review case RV-6)

@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def adaptation_start_on_invalid_bank_refused(dut):
    """Adaptation enabled in bypass with LUT bank 0 never imported is refused, and bank 1 goes on air."""
    await bypass_case(dut, import_bank0=False)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def owned_bank_after_bypass_cleared(dut):
    """Adaptation enabled in bypass on imported bank 0, then bypass cleared with bank 1 named."""
    await bypass_case(dut, import_bank0=True)


async def bypass_case(dut, import_bank0):
    from dfe_env import Stream
    from tb_top_cfr import import_pulse

    bench = AdaptBench(dut, seed=65)
    dfe = bench.dfe
    await dfe.start()
    await bench.loop.start(bench.harness)
    log = dut._log.info
    regs = bench.regs

    # Bank 1 holds the identity. Bank 0 is either never imported or the identity as well.
    await import_pulse(dfe, 0, 1, bench.pulse)
    await dfe.import_lut(0, 1, start_lut()[1])
    if import_bank0:
        await dfe.write("CH_DPD_CTRL", regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), 0)
        await dfe.commit()
        await dfe.import_lut(0, 0, start_lut()[0])
    await bench.write_observation()
    slots = case.carriers(bench.seed)
    bench.streams[0] = [Stream(index, slots[index], np.zeros(PLAYER_SAMPLES, dtype=np.int64)) for index in range(2)]
    await dfe.load_streams(bench.streams[0])

    # Commit 1: chain on, predistorter bypassed, LUT bank 0, adaptation on (no job is ever due)
    first = case.config(lut_bank=0, bypass=True)
    await dfe.write_chain(0, first)
    await bench.write_adapt(0, enable=True)
    await bench.harness.start_players([s.port for s in bench.streams[0]], repeat=True)
    entries = []
    if import_bank0:
        bench.k0 = await dfe.commit()
        entries.append((bench.k0, first))
        await bench.harness.wait_cycles(4000)
    else:
        error, access = await dfe.commit_write()
        word = await dfe.read("COMMIT_STATUS")
        status = {name: bench.field(word, "COMMIT_STATUS", name) for name in ("REASON", "CHAIN", "PENDING")}
        log(f"commit 1 written in cycle {access}: pslverr {int(error)}, COMMIT_STATUS {status}")
        expect(error, "adaptation started on LUT bank 0, which was never imported")
        expect(status == {"REASON": 3, "CHAIN": 0, "PENDING": 0}, f"COMMIT_STATUS {status} after the refusal")

    # Commit 2: bypass cleared and the valid bank 1 named, with adaptation still on in the shadow
    second = case.config(lut_bank=1, bypass=False)
    await dfe.write_chain(0, second)
    error, access = await dfe.commit_write()
    expect(not error, "commit 2 refused")
    stamp = dfe.expected_stamp(access)
    dfe.last_stamp = stamp
    entries.append((stamp, second))
    if not import_bank0:
        bench.k0 = stamp
    await bench.harness.wait_cycles(3 * 240)
    if not import_bank0:
        bench.strobe0 = dfe.first_accept(bench.streams[0][0].port) - 3 * bench.k0
    else:
        bench.strobe0 = dfe.first_accept(bench.streams[0][0].port) - 3 * entries[0][0]
    status = await bench.status()
    lut_valid = bench.field(await dfe.read("BANK_VALID"), "BANK_VALID", "LUT")
    log(f"commit 2 at strobe {stamp}; CH_ADAPT_STATUS {status}; BANK_VALID.LUT {lut_valid:#x}")
    owned = 0 if import_bank0 else 1
    expect(status["active_bank"] == owned and status["good_bank"] == owned,
           f"active bank {status['active_bank']} and last good bank {status['good_bank']}, expected {owned}")
    expect(lut_valid >> owned & 1, f"the manager drives LUT bank {owned}, which BANK_VALID.LUT {lut_valid:#x} "
           f"shows invalid")

    # The manager's bank holds the identity, so the DAC output is the model's with it on air
    await bench.harness.wait_cycles(LATENCY + 64)
    entry = await bench.capture_log()
    recording = bench.recording(entry)
    strobes = (recording.first_cycle + len(recording.valid) - bench.strobe0 - LATENCY) // 3 + MODEL_MARGIN_STROBES
    model = run_model(bench, nr_carriers(bench, strobes), entries, start_lut())
    compared = compare_dac(recording, model, bench.strobe0, label="after commit 2")
    log(f"{compared} DAC pairs equal to the model with LUT bank {owned} on air")
    await bench.finish()
