"""Adaptation captures, alignment and a 24-coefficient job at the top level, against the model."""

import pickle
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from cases import adapt_two_carrier as case
from dfe_env import DfeTestError, Stream, expect, schedule_from
from mtp_model import align, cfr, coef, engine
from mtp_model.coef import Cause, End, Verdict, from_bits
from pa_loop import BLOCK, LOOP_DELAY_CLOCKS, PaLoop
from tb_capture import REF_TAP_LATENCY
from tb_top_adapt_env import PLAYER_SAMPLES, AdaptBench, start_lut
from tb_top_adapt_four import export_once
from tb_top_align import slot_samples

CAPTURE_SAMPLES = 2048
WINDOW_CLOCKS = CAPTURE_SAMPLES // 2
POLL_CLOCKS = 2048
HOST_BASE = 0x1_0000_0000
MODEL_MARGIN_STROBES = 1000
MAX_CLOCKS = 1_500_000

# Sparse impairments of the feedback, so that captures carry both marks but stay within the
# screening limits of 16 saturated and 16 dropped samples: one dropped clock in 397 and one
# clock in 509 driven far into saturation.
DROP_PERIOD = 397
SATURATE_PERIOD = 509
SATURATE_GAIN = 8.0

# Feedback pair word of the PA loop: {valid, Q1, I1, Q0, I0}, 14 bits a rail
RAIL_BITS = 14
RAIL_MIN = -(1 << (RAIL_BITS - 1))
RAIL_MAX = (1 << (RAIL_BITS - 1)) - 1

# 24 coefficients with every cross branch in use. Each cross branch takes a sample delay
# apart from its envelope delay, because with d = e it would repeat powers of a memory branch
# and the Gram would be singular.
CROSS_ORDERS = (3, 3, 3, 3, 3, 3, 3, 3)
CROSS_D = (0, 3, 1, 2)
CROSS_E = (3, 0, 2, 1)
# The step bound grows with the condition number, which lambda = 2^-20 leaves near 1e6, and
# then the bound exceeds the step itself. At 2^-4 the bound is about 1e-3 of the step for
# these captures, and leaving the cross branches out moves the step by about a third of it.
CROSS_LAMBDA = 2.0**-4
# Rounding of the single-precision pivots, as a multiple of M * 2^-24 * A'[j][j]
PIVOT_ROUNDING = 8


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_job(word):
    return dict(chain=(word >> 6) & 3, slot=(word >> 4) & 3, cap_len=(word >> 2) & 3, software=(word >> 1) & 1,
                cap_fail=word & 1)


RESULT_FIELDS = (("count", 14, False), ("syy", 48, False), ("suu", 48, False), ("syu_im", 48, True),
                 ("syu_re", 48, True), ("conf_end", 16, False), ("conf", 16, False), ("phase", 7, True),
                 ("lag_end", 10, False), ("lag", 10, False), ("cause", 3, False), ("aborted", 1, False),
                 ("slot", 2, False), ("chain", 2, False))


def unpack_result(word):
    """mtp_align_result_t, whose last field sits in the low bits."""
    out = {}
    for name, width, is_signed in RESULT_FIELDS:
        value = word & ((1 << width) - 1)
        out[name] = signed(value, width) if is_signed else value
        word >>= width
    return out


# Probe of the alignment unit's ports

@dataclass
class AlignJob:
    cycle: int
    chain: int
    slot: int
    ref: np.ndarray
    fb: np.ndarray
    result: dict = None
    streams: list = field(default_factory=list)


class AlignProbe:
    """Keeps every job the alignment unit accepts with its slot as the memory holds it, its result and its streams."""

    def __init__(self, dut):
        self.dut = dut
        self.unit = dut.g_design.u_dut.u_align
        self.jobs = []
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        unit = self.unit
        beats = None
        while True:
            await FallingEdge(self.dut.clk)
            if int(unit.job_valid.value) and int(unit.job_ready.value):
                job = unpack_job(int(unit.job.value))
                # The job owns the slot until it ends, so the words read here are the capture it aligns.
                ref, fb = slot_samples(self.dut, job["slot"])
                self.jobs.append(AlignJob(int(self.dut.tb_cycle.value), job["chain"], job["slot"], ref, fb))
            if not self.jobs:
                continue
            current = self.jobs[-1]
            if int(unit.result_valid.value):
                expect(current.result is None, f"a second alignment result for the job of cycle {current.cycle}")
                current.result = unpack_result(int(unit.result.value))
            if int(unit.stream_start.value):
                beats = []
                current.streams.append(beats)
            if beats is not None and int(unit.stream_valid.value) and int(unit.stream_ready.value):
                beats.append(int(unit.stream.value))

    def stop(self):
        self.task.cancel()


def save_run(name, **data):
    """Keep what a test compared in its run folder, for failure analysis."""
    with open(name, "wb") as out:
        pickle.dump(data, out)


# Feedback words as the PA loop played them

class RecordingLoop(PaLoop):
    """The PA loop, also keeping every feedback block with the clock it is played in."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.played = []

    def process(self, words, valid, chain, first_cycle=0):
        answer = super().process(words, valid, chain, first_cycle)
        self.played.append((first_cycle + LOOP_DELAY_CLOCKS, answer.copy()))
        return answer

    def feedback(self):
        """(first cycle, one feedback pair word per clock) over every block played so far."""
        first = self.played[0][0]
        for index, (cycle, _) in enumerate(self.played):
            if cycle != first + index * BLOCK:
                raise DfeTestError(f"feedback block {index} starts at cycle {cycle}, not {first + index * BLOCK}")
        return first, np.concatenate([words for _, words in self.played])


def feedback_sample_words(pairs):
    """Capture feedback words {Q, I} of a run of pair words, two samples a pair, with the drop and saturation marks.

    DC removal is off (OBS_DC = 0), so a sample is written as it arrives.
    """
    pairs = np.asarray(pairs, dtype=np.int64)
    rails = [signed_rails(pairs >> (RAIL_BITS * k)) for k in range(4)]
    dropped = ((pairs >> (4 * RAIL_BITS)) & 1) == 0
    i = np.stack([rails[0], rails[2]], axis=1).reshape(-1)
    q = np.stack([rails[1], rails[3]], axis=1).reshape(-1)
    dropped = np.repeat(dropped, 2)
    saturated = ~dropped & ((i == RAIL_MIN) | (i == RAIL_MAX) | (q == RAIL_MIN) | (q == RAIL_MAX))
    rail_i = np.where(dropped, 0x0002, ((i << 2) & 0xFFFF) | saturated.astype(np.int64))
    rail_q = np.where(dropped, 0, (q << 2) & 0xFFFF)
    return (rail_q << 16) | rail_i


def signed_rails(values):
    values = np.asarray(values, dtype=np.int64) & ((1 << RAIL_BITS) - 1)
    return np.where(values >= 1 << (RAIL_BITS - 1), values - (1 << RAIL_BITS), values)


# Transmit model of the predistorter input

def chain_reference(bench, chain, strobes):
    """Predistorter input of the chain's transmit model from the commit of its carriers, up to the given strobe."""
    carriers = []
    for stream in bench.streams[chain]:
        repeats = -(-strobes // PLAYER_SAMPLES) + 1
        tiled = Stream(stream.port, np.tile(stream.samples, repeats), np.zeros(repeats * PLAYER_SAMPLES, dtype=np.int64))
        values, _ = tiled.per_strobe(np.arange(strobes) >= bench.k0)
        carriers.append(values)
    schedule = schedule_from([(bench.k0, bench.config[chain])])
    model = cfr.run_chain_cfr(carriers, schedule, np.stack([np.zeros(255), bench.pulse]), lut=start_lut()).chain
    return np.stack([np.asarray(model.z_i, dtype=np.int64), np.asarray(model.z_q, dtype=np.int64)])


def reference_words(z, strobe0, first, clocks):
    """Reference sample words {Q, I} of the clocks from first, two a clock.

    z holds the predistorter input (I and Q rows), whose pair n reaches the tap at clock
    strobe0 + REF_TAP_LATENCY + n.
    """
    pair = first + np.arange(clocks) - strobe0 - REF_TAP_LATENCY
    if pair[-1] >= z.shape[1] // 2:
        raise DfeTestError("the transmit model is too short for the capture")
    index = np.stack([2 * pair, 2 * pair + 1], axis=1).reshape(-1)
    inside = np.repeat(pair >= 0, 2)
    i = np.where(inside, z[0][np.maximum(index, 0)], 0).astype(np.int64)
    q = np.where(inside, z[1][np.maximum(index, 0)], 0).astype(np.int64)
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def find_window(job, z, strobe0, fb_first, fb_pairs, earliest):
    """First clock of the window where both regions of the capture equal the streams, or None.

    The candidates come from the reference alone. Each is then checked in full, reference and
    feedback at the same clocks, so a capture whose regions were taken apart in time fails.
    Returns the clock and, for the report, the best count of equal words over the candidates.
    """
    last = job.cycle - WINDOW_CLOCKS
    low = max(earliest, fb_first)
    if last < low:
        return None, 0
    expected = reference_words(z, strobe0, low, last - low + WINDOW_CLOCKS)
    starts = np.flatnonzero((expected[0 : 2 * (last - low + 1) : 2] == job.ref[0])
                            & (expected[1 : 2 * (last - low + 1) + 1 : 2] == job.ref[1]))
    best = 0
    for offset in starts.tolist():
        first = low + offset
        ref = expected[2 * offset : 2 * offset + CAPTURE_SAMPLES]
        index = first - fb_first
        fb = feedback_sample_words(fb_pairs[index : index + WINDOW_CLOCKS])
        equal = int(np.sum(ref == job.ref)) + int(np.sum(fb == job.fb))
        best = max(best, equal)
        if equal == 2 * CAPTURE_SAMPLES:
            return first, equal
    return None, best


# Checks against the alignment model

def check_alignment(job, lag_range, conf_threshold, label, partial=False):
    """Result fields and streams of one job against the model run on the words of its slot; returns the model.

    With partial set, a stream may stop short, as it does for a job still running.
    """
    expected = align.align(align.unpack_capture(job.ref, job.fb), lag_range, conf_threshold)
    expect(job.result is not None, f"{label}: the alignment unit gave no result")
    seen = job.result
    want = dict(chain=job.chain, slot=job.slot, aborted=0, cause=expected.cause, lag=expected.lag,
                lag_end=expected.lag_end, phase=expected.phase, conf=expected.conf, conf_end=expected.conf_end,
                syu_re=expected.syu_re, syu_im=expected.syu_im, suu=expected.suu, syy=expected.syy,
                count=expected.count)
    wrong = [f"{name} {seen[name]} (model {value})" for name, value in want.items() if seen[name] != value]
    expect(not wrong, f"{label}: alignment result differs from the model: " + ", ".join(wrong))
    if expected.cause != align.CAUSE_NONE:
        expect(not job.streams, f"{label}: a stream after a rejected alignment")
        return expected
    beats = align.stream_words(expected.stream)
    for number, stream in enumerate(job.streams):
        if partial:
            beats = beats[: len(stream)]
        expect(len(stream) == len(beats), f"{label}: stream {number} has {len(stream)} beats, the model {len(beats)}")
        differ = [k for k, (a, b) in enumerate(zip(stream, beats)) if a != b]
        expect(not differ, f"{label}: stream {number} differs from the model in {len(differ)} beats, first at beat "
               f"{differ[0] if differ else None}")
    return expected


def check_nmse(bench_nmse, gain, expected, label):
    """CH_ADAPT_NMSE and the job's gain against the NMSE task of the model on the alignment sums.

    ALIGN_GAIN holds the gain of the last NMSE task of any chain, so with jobs of several
    chains in flight the gain is not checked.
    """
    model = engine.nmse_task(expected.syu_re, expected.syu_im, expected.suu, expected.syy, expected.count, 0.0)
    expect(engine.within_nmse_bound(float(bench_nmse), model.nmse),
           f"{label}: NMSE {float(bench_nmse):.6e}, model {model.nmse:.6e}")
    if gain is not None:
        expect(engine.within_gain_bound(gain, model.gain), f"{label}: gain {gain}, model {model.gain}")
    return model


async def job_gain(bench):
    re = from_bits(await bench.dfe.read("ALIGN_GAIN_RE"))
    im = from_bits(await bench.dfe.read("ALIGN_GAIN_IM"))
    return complex(float(re), float(im))


def chain_strobe0(bench, chain):
    return bench.dfe.first_accept(bench.streams[chain][0].port) - 3 * bench.k0


# Every capture of four chains, with its alignment

@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def four_chain_captures_against_streams(dut):
    """Every adaptation capture of four chains equals the streams the harness played, and its alignment the model."""
    bench = AdaptBench(dut, seed=62)
    bench.loop = RecordingLoop(dut, seed=bench.seed + 1000, chains=bench.dfe.chains)
    chains = tuple(range(bench.dfe.chains))
    await bench.start(chains=chains, adapt=False, keep_axi=True)
    dfe = bench.dfe
    harness = bench.harness
    log = dut._log.info
    probe = AlignProbe(dut)

    # One software capture of chain 0, exported again and again beside the jobs
    await dfe.write("CAP_START", bench.regs["CAP_START"].encode(chain=0))
    for _ in range(200):
        status = await dfe.read("CAP_STATUS")
        if not bench.field(status, "CAP_STATUS", "BUSY"):
            break
        await harness.wait_cycles(256)
    held = bench.field(status, "CAP_STATUS", "SLOT")
    expect(bench.field(status, "CAP_STATUS", "DONE") and not bench.field(status, "CAP_STATUS", "FAIL"),
           f"the held capture failed (CAP_STATUS {status:#x})")
    await export_once(bench, held, HOST_BASE)
    first_export = harness.axi.read_bytes(HOST_BASE, 2 * CAPTURE_SAMPLES * 4)
    earliest = harness.cycle()

    # Sparse drops and saturation on the feedback
    bench.loop.add_episode("drop", bench.loop.clock, 10 * MAX_CLOCKS, period=DROP_PERIOD)
    bench.loop.add_episode("gain", bench.loop.clock, 10 * MAX_CLOCKS, value=SATURATE_GAIN, period=SATURATE_PERIOD)

    # Every chain is due at once and stays due, so jobs run back to back in round robin until
    # each chain has ended one and some job has solved, which is the one that streams.
    for chain in chains:
        await bench.write_adapt(chain, enable=True, interval=1)
    await dfe.commit()
    ends = {chain: [] for chain in chains}
    seen = {chain: bench.jobs_seen[chain] for chain in chains}
    exports = 0
    solved = False
    while not (solved and all(ends.values())):
        await export_once(bench, held, HOST_BASE + 0x10_0000)
        exports += 1
        expect(harness.axi.read_bytes(HOST_BASE + 0x10_0000, 2 * CAPTURE_SAMPLES * 4) == first_export,
               f"export {exports} of the held slot differs from the first one")
        for chain in chains:
            jobs = bench.field(await dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
            if jobs != seen[chain]:
                expect((jobs - seen[chain]) & 0xFFFF == 1, f"chain {chain}: two jobs ended between polls")
                status = await bench.status(chain)
                end = (End(status["end"]), Cause(status["cause"]))
                expect(end[0] != End.REJECT or end[1] not in (Cause.CAPTURE, Cause.CONFIDENCE, Cause.DELAY_STEP),
                       f"chain {chain}: a job failed its capture or alignment ({end[0].name} {end[1].name})")
                ends[chain].append(dict(end=end, nmse=from_bits(await dfe.read("CH_ADAPT_NMSE", chain))))
                solved |= end[0] == End.UPDATE or end == (End.REJECT, Cause.PIVOT)
                seen[chain] = jobs
        if harness.cycle() > MAX_CLOCKS:
            raise DfeTestError(f"after {harness.cycle()} clocks the job ends per chain are {ends}")
    probe.stop()
    log(f"{exports} exports of the held slot intact; ends "
        f"{ {c: [(e['end'][0].name, e['end'][1].name) for e in ends[c]] for c in chains} }")

    # The predistorter input of every chain from the model, one run per distinct start
    fb_first, fb_pairs = bench.loop.feedback()
    strobe0 = {chain: chain_strobe0(bench, chain) for chain in chains}
    strobes = (max(job.cycle for job in probe.jobs) - min(strobe0.values())) // 3 + MODEL_MARGIN_STROBES
    references = {}
    for chain in chains:
        key = (strobe0[chain], bench.config[chain])
        if key not in references:
            references[key] = chain_reference(bench, chain, strobes)
    z = {chain: references[(strobe0[chain], bench.config[chain])] for chain in chains}
    data = dict(jobs=probe.jobs, ends=ends, z=z, strobe0=strobe0, fb_first=fb_first, fb_pairs=fb_pairs,
                earliest=earliest)
    save_run("four_chain_captures.pkl", **data)
    check_four_chain(data, log)
    await bench.finish()


def check_four_chain(data, log):
    """Every capture against the played streams, and each finished job's alignment and NMSE against the model."""
    jobs, ends = data["jobs"], data["ends"]
    streamed = 0
    marks = dict(drop=0, saturate=0)
    for chain in sorted(ends):
        aligned = [job for job in jobs if job.chain == chain]
        expect(len(aligned) >= len(ends[chain]), f"chain {chain}: {len(ends[chain])} ends, {len(aligned)} alignments")
        for number, job in enumerate(aligned):
            label = f"chain {chain} job {number} (slot {job.slot})"
            window, best = find_window(job, data["z"][chain], data["strobe0"][chain], data["fb_first"],
                                       data["fb_pairs"], data["earliest"])
            expect(window is not None, f"{label}: the capture equals the played streams at no window; at best "
                   f"{best} of {2 * CAPTURE_SAMPLES} words")
            marks["drop"] += int(np.sum(job.fb == 0x0002))
            marks["saturate"] += int(np.sum(job.fb & 1))

            # Jobs still running at the end are checked as far as they got
            if number >= len(ends[chain]):
                if job.result is not None:
                    check_alignment(job, case.LAG_RANGE, case.CONF_THRESHOLD, label, partial=True)
                log(f"{label}: window from clock {window}, still running at the end")
                continue
            expected = check_alignment(job, case.LAG_RANGE, case.CONF_THRESHOLD, label)
            check_nmse(ends[chain][number]["nmse"], None, expected, label)
            streamed += len(job.streams)
            log(f"{label}: window from clock {window}, {job.cycle - window - WINDOW_CLOCKS} clocks before the "
                f"alignment took it; lag {expected.lag} phase {expected.phase} conf {expected.conf}/"
                f"{expected.conf_end}, {expected.count} terms, NMSE and {len(job.streams)} streams equal to the model")
    log(f"marked feedback samples in the captures: {marks['drop']} dropped, {marks['saturate']} saturated")
    expect(marks["drop"] and marks["saturate"], f"the captures carry too few marks to check them ({marks})")
    expect(streamed >= 1, "no finished job streamed, so no aligned stream was compared")


# A job of 24 coefficients with all four cross terms

def order_word(orders):
    return sum(order << (3 * branch) for branch, order in enumerate(orders))


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def cross_term_job_24_coefficients(dut):
    """A job with 24 coefficients and four cross branches: end, NMSE and coefficient store against the model."""
    bench = AdaptBench(dut, seed=63)
    await bench.start(chains=(0,), adapt=False)
    dfe = bench.dfe
    log = dut._log.info
    probe = AlignProbe(dut)

    # Every branch on, with the cross delays, and the orders for 24 coefficients
    layout = engine.Layout(order=CROSS_ORDERS, cross_d=CROSS_D, cross_e=CROSS_E)
    expect(layout.size == coef.MAX_COEFS, f"the layout has {layout.size} coefficients")
    config = bench.config[0]
    bench.config[0] = replace(config, dpd=replace(config.dpd, branch_en=0xFF, cross_d=CROSS_D, cross_e=CROSS_E))
    await dfe.write_chain(0, bench.config[0])
    await dfe.write("CH_ADAPT_CTRL", bench.regs["CH_ADAPT_CTRL"].encode(enable=1, mu=case.MU), 0)
    await dfe.write("CH_ADAPT_INTERVAL", case.INTERVAL_NEVER, 0)
    await dfe.write("CH_ADAPT_ORDER", order_word(CROSS_ORDERS), 0)
    await dfe.write("ADAPT_LAMBDA", coef.bits(np.float32(CROSS_LAMBDA)))
    await dfe.commit()
    await bench.harness.wait_cycles(4096)
    await bench.quiesce((0,))

    # Jobs until one solves: the first only measures, and the second forms the baseline
    records = []
    before = len(probe.jobs)
    for _ in range(4):
        result = await bench.job(0, max_clocks=900_000)
        record = dict(end=result.end, cause=result.cause, nmse=result.nmse, status=result.status,
                      gain=await job_gain(bench), jobs=probe.jobs[before:])
        before = len(probe.jobs)
        records.append(record)
        log(f"job {len(records)}: {result}")
        if result.end != End.MEASURE:
            record["trial_set"] = await bench.coefficients(0, trial=True)
            record["good_set"] = await bench.coefficients(0, trial=False)
            break
    save_run("cross_term_job.pkl", records=records)
    check_cross_job(records, log)
    await bench.finish()


def check_cross_job(records, log, layout=None):
    """Ends, NMSE and the coefficient store of the jobs against the alignment, engine and manager models."""
    layout = layout or engine.Layout(order=CROSS_ORDERS, cross_d=CROSS_D, cross_e=CROSS_E)
    manager = coef.CoefModel()
    for number, record in enumerate(records, start=1):
        label = f"job {number}"
        expect(len(record["jobs"]) == 1, f"{label}: the alignment unit took {len(record['jobs'])} jobs")
        job = record["jobs"][0]
        expected = check_alignment(job, case.LAG_RANGE, case.CONF_THRESHOLD, label)
        expect(expected.cause == align.CAUSE_NONE, f"{label}: the model rejects the capture with cause {expected.cause}")
        nmse = check_nmse(record["nmse"], record["gain"], expected, label)
        verdict = manager.judge(0, np.float32(record["nmse"]), np.float32(0.0), CAPTURE_SAMPLES, coef.SCATTER_RESET)
        ended = f"{record['end'].name} {record['cause'].name}"
        log(f"{label}: ended {ended}; model NMSE {nmse.nmse:.6e}, verdict {verdict.name}")
        if verdict == Verdict.MEASURE:
            expect(record["end"] == End.MEASURE, f"{label} ended {ended}, the model measures")
            manager.end(0, End.MEASURE)
            continue
        expect(verdict == Verdict.SOLVE, f"{label}: the model verdict is {verdict.name}")
        expect(len(job.streams) == 1, f"{label}: {len(job.streams)} aligned streams for one solve")
        check_cross_solve(record, expected, manager, layout, label, log)
        return
    raise DfeTestError(f"none of {len(records)} jobs of the 24-coefficient layout reached the solve")


def check_cross_solve(record, expected, manager, layout, label, log):
    """The pivot test, the end and the trial set of a solving job against the model's float64 step."""
    gram = engine.gram(expected.stream, layout)
    norm = engine.normalize(gram)
    tau = float(from_bits(case.PIVOT_THRESHOLD))
    failed, pivots = engine.pivot_test(norm.a, tau)
    diagonal = np.diag(norm.a).real
    amax = float(np.max(diagonal))
    margin = [abs(d - tau) * amax / (PIVOT_ROUNDING * layout.size * 2.0**-24 * diagonal[j])
              for j, d in enumerate(pivots)]
    log(f"{label}: smallest pivot {min(pivots):.3e} of amax against {tau:.3e}, closest pivot "
        f"{min(margin):.1f} times its rounding from the threshold")
    expect(min(margin) > 1, f"{label}: a pivot lies within single-precision rounding of the threshold, so the "
           "model cannot tell the outcome")
    ended = f"{record['end'].name} {record['cause'].name}"
    if failed is not None:
        expect(record["end"] == End.REJECT and record["cause"] == Cause.PIVOT,
               f"{label} ended {ended}, the model fails the pivot of column {failed}")
        return
    expect(record["end"] == End.UPDATE, f"{label} ended {ended}, the model updates")
    baseline = manager.chains[0].baseline.mean()
    seen_baseline = record["status"]["baseline_nmse"]
    expect(coef.bits(seen_baseline) == coef.bits(baseline),
           f"{label}: CH_ADAPT_BASELINE {float(seen_baseline):.6e}, model {float(baseline):.6e}")
    expect(record["status"]["trial"] == 1, f"{label}: no trial after the update ({record['status']})")
    solution = engine.step(norm, record["gain"], CROSS_LAMBDA)

    # The check must be able to see the cross branches: leaving them out moves the step by
    # far more than the bound.
    memory = sum(layout.order[: engine.MEMORY_BRANCHES])
    reduced = engine.Normalized(norm.exponent, norm.a[:memory, :memory], norm.u[:memory], norm.y[:memory])
    without = np.zeros(layout.size, dtype=complex)
    without[:memory] = engine.step(reduced, record["gain"], CROSS_LAMBDA).delta
    sensitivity = float(np.linalg.norm(solution.delta - without))

    # The trial set against c + mu' delta, within the step bound and the rounding of the add
    good = coef.identity_set()
    start = good[:, 0].astype(np.float64) + 1j * good[:, 1].astype(np.float64)
    stored = record["trial_set"][:, 0].astype(np.float64) + 1j * record["trial_set"][:, 1].astype(np.float64)
    step = case.MU / 128.0
    wanted = start + step * solution.delta
    error = float(np.linalg.norm(stored - wanted))
    limit = step * (solution.bound + solution.b_allowance) + 2.0**-23 * float(np.linalg.norm(wanted))
    log(f"{label}: trial set {error:.3e} from the float64 step, limit {limit:.3e} (kappa {solution.kappa:.3e}, "
        f"|delta| {np.linalg.norm(solution.delta):.3e}, the step without the cross branches {sensitivity:.3e} away)")
    expect(step * sensitivity > 10 * limit, f"{label}: the limit {limit:.3e} would not see the cross branches "
           f"({step * sensitivity:.3e})")
    expect(error <= limit, f"{label}: the trial set is {error:.3e} from the model step, limit {limit:.3e}")
    expect(np.array_equal(record["good_set"], good), f"{label}: the last good set is no longer the identity")
