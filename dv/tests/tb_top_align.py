"""Top-level alignment job while both writers and an export load the capture memory."""

import cocotb
import numpy as np

from dfe_env import DfeTestError, expect
from mtp_model import align, identity_lut
from mtp_model import capture as capmodel
from mtp_model import loopback as lbmodel
from tb_capture import (HOST_BASE, REF_TAP_LATENCY, CaptureBench, CaptureRun, Loopback, check_export_share,
                        simple_capture_setup)

LAG_RANGE = 128
CONF_THRESHOLD = 600
INTERVAL_NEVER = 0xFFFFFF
MACRO_WORDS = 256
SLOT_WORDS = 256
JOB_CLOCKS = 400_000
POLL_CLOCKS = 256
ALLOCATION_SEARCH = 4000


def ram_word(dut, address):
    """A word of the capture memory, read from the RAM flops of the design."""
    macro, word = divmod(address, MACRO_WORDS)
    return int(dut.g_design.u_dut.u_cap.g_macro[macro].u_ram.g_flops.words[word].value)


def slot_samples(dut, slot):
    ref = [ram_word(dut, slot * SLOT_WORDS + w) for w in range(SLOT_WORDS)]
    fb = [ram_word(dut, 1024 + slot * SLOT_WORDS + w) for w in range(SLOT_WORDS)]
    return align.unpack_memory_words(ref), align.unpack_memory_words(fb)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def field(bench, register, name):
    return bench.regs[register].decode(await bench.read(register), name)


async def wait_step(bench, predicate, label, limit=JOB_CLOCKS):
    waited = 0
    while True:
        status = await bench.read("ADAPT_STATUS")
        step = bench.regs["ADAPT_STATUS"].decode(status, "STEP")
        busy = bench.regs["ADAPT_STATUS"].decode(status, "BUSY")
        if predicate(busy, step):
            return step
        if waited >= limit:
            raise DfeTestError(f"{label}: ADAPT_STATUS busy {busy} step {step} after {limit} clocks")
        await bench.harness.wait_cycles(POLL_CLOCKS)
        waited += POLL_CLOCKS


def job_capture_allocation(bench, ref_words, fb_words, first, model):
    """The allocation cycle at which the model capture equals the memory content, or None.

    The reference region alone fixes the candidates, and each one is then checked in full.
    """
    clocks = capmodel.length(0) // 2
    ref_i, ref_q, _ = lbmodel.reference_pairs(model, bench.tx["strobe0"], first + 1, ALLOCATION_SEARCH + clocks,
                                              REF_TAP_LATENCY)
    stream = ((ref_q & 0xFFFF) << 16) | (ref_i & 0xFFFF)
    head = int(ref_words[0])
    for offset in np.flatnonzero(stream[: 2 * ALLOCATION_SEARCH: 2] == head):
        allocation = first + int(offset)
        if not np.array_equal(stream[2 * offset: 2 * offset + 2 * clocks], ref_words):
            continue
        run = CaptureRun(0, allocation - 1, allocation, 0, bench.obs, False)
        expected = bench.expected_capture(run, model)
        if np.array_equal(expected.ref_words & 0xFFFFFFFF, ref_words) and np.array_equal(
                expected.fb_words & 0xFFFFFFFF, fb_words):
            return allocation
    return None


async def align_job_under_load(dut, window, export_budget, rounds, symbols, seed):
    """A software job aligns its capture while captures and exports run at full load."""
    bench = CaptureBench(dut, seed=seed)
    budgets = (4096, 4096, 4096, export_budget)
    k0 = await simple_capture_setup(bench, arbiter=(window, budgets),
                                    loop=Loopback(delay=21, gain=complex(14000, -5000)), symbols=symbols)
    marker = bench.marker_stamp(k0)

    # Adaptation of chain 0, jobs on request only. It starts only on a valid LUT bank, so the
    # chain names an imported bank 1 in bypass. The export share check is sensitive to where
    # the exports fall in the regulator windows, so the import is padded to a whole number of
    # windows and strobes and the exports keep the phase they had without it.
    padded = bench.harness.cycle()
    await bench.import_lut(0, 1, identity_lut()[1])
    await bench.write("CH_DPD_CTRL", bench.regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), 0)
    period = 3 * window
    await bench.harness.wait_cycles(period - (bench.harness.cycle() - padded) % period)
    await bench.write("ADAPT_LAG_RANGE", LAG_RANGE)
    await bench.write("ADAPT_CONF_THRESHOLD", CONF_THRESHOLD)
    await bench.write("CH_ADAPT_ORDER", 1, 0)
    await bench.write("CH_ADAPT_INTERVAL", INTERVAL_NEVER, 0)
    await bench.write("CH_ADAPT_CTRL", bench.regs["CH_ADAPT_CTRL"].encode(enable=1, mu=16), 0)
    before_commit = await bench.cycle_after()
    await bench.commit()
    jobs = await field(bench, "CH_ADAPT_COUNT", "JOBS")

    # The job takes the first free slot, which is slot 0 with every slot free. A job that starts
    # at the enabling commit is a fault, but the rest of the test still runs on it.
    free = await bench.slot_free()
    unrequested = free != 0b1111
    if unrequested:
        dut._log.error("a capture started at the commit that enabled adaptation (slots free %s, CAP_STATUS %#x)",
                       f"{free:#06b}", await bench.read("CAP_STATUS"))
        requested = before_commit
    else:
        await bench.write("ADAPT_JOB", bench.regs["ADAPT_JOB"].encode(chain=0))
        requested = await bench.cycle_after()
    await wait_step(bench, lambda busy, step: busy and step >= 1, "job capture", limit=40000)
    ref_words, fb_words = slot_samples(dut, 0)

    # Full load while the alignment reads
    exports = []
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    pending = (run, bench.expected_capture(run, model))
    slot = await bench.check_outcome(run, pending[1], "round 0")
    steps_seen = set()
    for round_index in range(1, rounds + 1):
        address = HOST_BASE + round_index * 0x10_0000
        bench.monitor.clear()
        steps_seen.add(await field(bench, "ADAPT_STATUS", "STEP"))
        start = await bench.start_export(slot, address)
        run = await bench.start_capture(0)
        await bench.wait_capture(run)
        outcome = await bench.wait_export()
        expect(outcome == "done", f"round {round_index}: export ended with {outcome}")
        exports.append(dict(start=start, beats=list(bench.monitor.w), address=address, expected=pending[1]))
        await bench.release(slot)
        model = bench.transmit_model(run.allocation + 2048)
        pending = (run, bench.expected_capture(run, model))
        slot = await bench.check_outcome(run, pending[1], f"round {round_index}")
    expect(1 in steps_seen, f"the alignment did not overlap the load (steps seen {sorted(steps_seen)})")

    # The job ends
    waited = 0
    while await field(bench, "CH_ADAPT_COUNT", "JOBS") == jobs:
        expect(waited < JOB_CLOCKS, f"no job end within {JOB_CLOCKS} clocks")
        await bench.harness.wait_cycles(4096)
        waited += 4096

    # No capture sample lost: exports and the job's own capture equal the model
    for index, item in enumerate(exports):
        bench.check_host(item["expected"], 0, item["address"], label=f"export {index}")
    model = bench.transmit_model(requested + ALLOCATION_SEARCH + 2048)
    allocation = job_capture_allocation(bench, ref_words, fb_words, requested, model)
    expect(allocation is not None, "the job's capture equals the model capture at no allocation cycle "
           f"from {requested} to {requested + ALLOCATION_SEARCH - 1}")
    dut._log.info("job capture allocated %d clocks after the request", allocation - requested)
    check_export_share(exports, marker, window, export_budget, dut._log)

    # Alignment registers against the model
    expected = align.align(align.unpack_capture(ref_words, fb_words), LAG_RANGE, CONF_THRESHOLD)
    lag_word = await bench.read("ALIGN_LAG")
    phase_word = await bench.read("ALIGN_PHASE")
    conf_word = await bench.read("ALIGN_CONF")
    seen = dict(
        lag=bench.regs["ALIGN_LAG"].decode(lag_word, "LAG"),
        lag_end=bench.regs["ALIGN_LAG"].decode(lag_word, "LAG_END"),
        phase=signed(bench.regs["ALIGN_PHASE"].decode(phase_word, "PHASE"), 7),
        cause=bench.regs["ALIGN_PHASE"].decode(phase_word, "CAUSE"),
        chain=bench.regs["ALIGN_PHASE"].decode(phase_word, "CHAIN"),
        conf=bench.regs["ALIGN_CONF"].decode(conf_word, "CONF"),
        conf_end=bench.regs["ALIGN_CONF"].decode(conf_word, "CONF_END"),
    )
    want = dict(lag=expected.lag, lag_end=expected.lag_end, phase=expected.phase, cause=expected.cause, chain=0,
                conf=expected.conf, conf_end=expected.conf_end)
    wrong = [f"{key} {seen[key]} (model {want[key]})" for key in want if seen[key] != want[key]]
    expect(not wrong, "alignment registers differ: " + ", ".join(wrong))
    expect(expected.cause == align.CAUSE_NONE, f"the model rejects the job's capture with cause {expected.cause}")
    dut._log.info("alignment of the job: lag %d, phase %d/64, confidence %d and %d", expected.lag, expected.phase,
                  expected.conf, expected.conf_end)
    expect(not unrequested, "a job started without a request at the commit that enabled adaptation")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def align_job_under_full_load(dut):
    """Alignment under full load with a regulator window of 256."""
    await align_job_under_load(dut, window=256, export_budget=64, rounds=3, symbols=5, seed=401)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def align_job_under_full_load_window_4096(dut):
    """Alignment under full load with a regulator window of 4,096."""
    await align_job_under_load(dut, window=4096, export_budget=128, rounds=2, symbols=7, seed=402)
