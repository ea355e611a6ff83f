"""Top-level cases on the one-chain build for imports, screening, AXI errors and CFR misses."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from axi_memory import RESP_DECERR
from cases import adapt_two_carrier as adapt_case
from cases import cfr_two_carrier as cfr_case
from dfe_env import Dfe, DfeTestError, compare_dac, expect, schedule_from
from mtp_model import LATENCY, CfrConfig, DpdConfig, align, coef, engine, identity_lut, random_lut
from mtp_model import capture as capmodel
from mtp_model import export as expmodel
from mtp_model.coef import End, Verdict, from_bits
from mtp_model.observation import RATIO_ONE, ObsConfig
from tb_capture import (
    HOST_BASE,
    IRQ_BITS,
    PERMISSIVE,
    CaptureBench,
    CaptureRun,
    Loopback,
    chain_config,
    fast_axi,
)
from tb_top_adapt_env import AdaptBench
from tb_top_adapt_model import CAPTURE_SAMPLES, AlignProbe, check_alignment, check_nmse, job_gain
from tb_top_cfr import check_cfr_counters, import_pulse, model_chain_cfr, nr_streams, play

TARGET_PULSE = 0
TARGET_LUT = 1
TARGET_COEF = 2
TARGET_NONE = 3
REASON_IN_FLIGHT = 1
REASON_BAD_TARGET = 3
END_REJECT = 1
CAUSE_CAPTURE = 1
IRQ_JOB_DONE = 18
IRQ_JOB_REJECT = 19
TABLE_BASE = 0x2_0000_0000
COEF_BASE = 0x4_0000_0000
RECORD_CLOCKS = 12000
POLL = 64

# Predistorter with every branch on and the cross delays, so that an imported table shows
# in the DAC output wherever it differs.
FULL_DPD = dict(branch_en=0xFF, cross_d=(1, 2, 0, 3), cross_e=(2, 0, 3, 1))

# The step bound grows with the condition number, and at the case's lambda of 2^-20 it is
# larger than the whole difference between the imported set and the identity. At 2^-4 the
# bound is far below it.
UPDATE_LAMBDA = 2.0**-4


def unit(dut, name):
    return getattr(dut.g_design.u_dut, name)


async def wait_clocks_until(bench, predicate, limit, label):
    waited = 0
    while not await predicate():
        if waited >= limit:
            raise DfeTestError(f"{label} after {limit} clocks")
        await bench.harness.wait_cycles(POLL)
        waited += POLL


class ReadMonitor:
    """AR and R handshakes at the manager port, each AR with the clock its valid first rose."""

    def __init__(self, dut):
        self.dut = dut
        self.ar = []
        self.r = []
        self.task = cocotb.start_soon(self._run())

    def clear(self):
        self.ar, self.r = [], []

    async def _run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or int(dut.rst_n.value) == 0:
                waiting = None
                continue
            stamp = int(dut.tb_cycle.value)
            if int(dut.m_axi_arvalid.value):
                if waiting is None:
                    waiting = stamp
                if int(dut.m_axi_arready.value):
                    self.ar.append((waiting, stamp, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value)))
                    waiting = None
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.r.append((stamp, int(dut.m_axi_rresp.value), int(dut.m_axi_rlast.value)))


async def import_status(bench):
    word = await bench.read("IMP_STATUS")
    return {name: bench.regs["IMP_STATUS"].decode(word, name) for name in ("BUSY", "REASON", "REFUSED")}


async def lut_on_air(bench, bank, label, symbols=1):
    """Play one NR carrier through the predistorter reading the given bank and compare the DAC output."""
    config = chain_config(dpd=DpdConfig(bypass=False, lut_bank=bank, **FULL_DPD))
    await bench.record([0], RECORD_CLOCKS, on_valid=True)
    await bench.start_chain(0, config, symbols=symbols)
    recording = (await bench.collect([0], max_cycles=200000))[0]
    model = bench.transmit_model(recording.first_cycle + RECORD_CLOCKS)
    compared = compare_dac(recording, model, bench.tx["strobe0"], label=label)
    expect(not np.array_equal(model.y_i, model.z_i), f"{label}: the imported LUT acts as the identity")
    expect(np.abs(recording.i0).max() > 0, f"{label}: the recorded DAC output is zero")
    return compared


# 1. Coefficient import seeds the update

def coefficient_set(orders):
    """A last good set near the identity with every coefficient of the orders set."""
    count = sum(orders)
    rng = np.random.default_rng(81)
    coefs = np.zeros((coef.MAX_COEFS, 2), dtype=np.float32)
    coefs[:count] = rng.uniform(-0.02, 0.02, size=(count, 2)).astype(np.float32)
    coefs[0] = (0.95, 0.04)
    return coefs


async def import_coefficients(bench, chain, coefs, address=COEF_BASE, max_clocks=20000):
    dfe = bench.dfe
    words = np.asarray(coefs, dtype=np.float32).reshape(-1).view("<u4")
    bench.harness.axi.write_bytes(address, words.tobytes())
    await dfe.write("IRQ_STATUS", (1 << IRQ_BITS["imp_done"]) | (1 << IRQ_BITS["imp_error"]))
    await dfe.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
    await dfe.write("IMP_ADDR_HI", address >> 32)
    await dfe.write("IMP_START", bench.regs["IMP_START"].encode(target=TARGET_COEF, chain=chain))

    async def ended():
        return not bench.field(await dfe.read("IMP_STATUS"), "IMP_STATUS", "BUSY")

    await wait_clocks_until(bench, ended, max_clocks, "the coefficient import still runs")
    raw = await dfe.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["imp_done"] & 1 and not raw >> IRQ_BITS["imp_error"] & 1,
           f"coefficient import ended with IRQ_RAW {raw:#x}")


def check_update_from(record, expected, start, layout, label, log):
    """The trial set against start + mu' delta of the model, where start is the imported set."""
    norm = engine.normalize(engine.gram(expected.stream, layout))
    tau = float(from_bits(adapt_case.PIVOT_THRESHOLD))
    failed, _ = engine.pivot_test(norm.a, tau)
    expect(failed is None, f"{label}: the model fails the pivot of column {failed}")
    ended = f"{record['end'].name} {record['cause'].name}"
    expect(record["end"] == End.UPDATE, f"{label} ended {ended}, the model updates")
    solution = engine.step(norm, record["gain"], UPDATE_LAMBDA)
    size = layout.size
    step = adapt_case.MU / 128.0
    delta = np.zeros(coef.MAX_COEFS, dtype=complex)
    delta[:size] = solution.delta

    def as_complex(coefs):
        return coefs[:, 0].astype(np.float64) + 1j * coefs[:, 1].astype(np.float64)

    stored = as_complex(record["trial_set"])
    wanted = as_complex(start) + step * delta
    wanted[size:] = 0
    from_identity = as_complex(coef.identity_set()) + step * delta
    from_identity[size:] = 0
    error = float(np.linalg.norm(stored - wanted))
    limit = step * (solution.bound + solution.b_allowance) + 2.0**-23 * float(np.linalg.norm(wanted))
    apart = float(np.linalg.norm(stored - from_identity))
    log(f"{label}: trial set {error:.3e} from the imported set plus the model step, {apart:.3e} from the identity "
        f"plus the same step, limit {limit:.3e} (|delta| {np.linalg.norm(solution.delta):.3e})")
    expect(float(np.linalg.norm(wanted - from_identity)) > 10 * limit,
           f"{label}: the limit {limit:.3e} cannot tell the imported start from the identity")
    expect(error <= limit, f"{label}: the trial set is {error:.3e} from the imported set plus the step, "
           f"limit {limit:.3e}; it is {apart:.3e} from the identity plus the step")


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def coefficient_import_seeds_update(dut):
    """Imported coefficients become the last good set, and the next update starts from them."""
    bench = AdaptBench(dut, seed=71)
    await bench.start(chains=(0,), adapt=False, keep_axi=True)
    dfe = bench.dfe
    log = dut._log.info

    # Import and read back
    imported = coefficient_set(adapt_case.ORDERS)
    await import_coefficients(bench, 0, imported)
    good = await bench.coefficients(0, trial=False)
    differ = np.flatnonzero(np.any(good.view(np.uint32) != imported.view(np.uint32), axis=1))
    expect(not len(differ), f"the last good set differs from the imported one at indices {differ.tolist()}")
    valid = await dfe.read("BANK_VALID")
    expect(valid == bench.regs["BANK_VALID"].encode(lut=0b11, pulse=0b10),
           f"BANK_VALID {valid:#x} after a coefficient import, which changes no bank")
    bench.harness.axi.stop()

    # Adaptation on, then jobs until one solves
    await dfe.write("ADAPT_LAMBDA", coef.bits(np.float32(UPDATE_LAMBDA)))
    await bench.write_adapt(0, enable=True)
    await dfe.commit()
    await bench.harness.wait_cycles(4096)
    await bench.quiesce((0,))
    probe = AlignProbe(dut)
    manager = coef.CoefModel()
    records = []
    for number in range(1, 5):
        before = len(probe.jobs)
        result = await bench.job(0, max_clocks=900_000)
        records.append(dict(end=result.end, cause=result.cause, nmse=result.nmse, status=result.status,
                            gain=await job_gain(bench), jobs=probe.jobs[before:]))
        log(f"job {number}: {result}")
        if result.end != End.MEASURE:
            records[-1]["trial_set"] = await bench.coefficients(0, trial=True)
            records[-1]["good_set"] = await bench.coefficients(0, trial=False)
            break
    probe.stop()

    layout = engine.Layout(order=adapt_case.ORDERS)
    for number, record in enumerate(records, start=1):
        label = f"job {number}"
        expect(len(record["jobs"]) == 1, f"{label}: the alignment unit took {len(record['jobs'])} jobs")
        expected = check_alignment(record["jobs"][0], adapt_case.LAG_RANGE, adapt_case.CONF_THRESHOLD, label)
        expect(expected.cause == align.CAUSE_NONE, f"{label}: the model rejects the capture ({expected.cause})")
        check_nmse(record["nmse"], record["gain"], expected, label)
        verdict = manager.judge(0, np.float32(record["nmse"]), np.float32(0.0), CAPTURE_SAMPLES, coef.SCATTER_RESET)
        if verdict == Verdict.MEASURE:
            expect(record["end"] == End.MEASURE, f"{label} ended {record['end'].name}, the model measures")
            manager.end(0, End.MEASURE)
            continue
        expect(verdict == Verdict.SOLVE, f"{label}: the model verdict is {verdict.name}")
        check_update_from(record, expected, imported, layout, label, log)
        expect(np.array_equal(record["good_set"].view(np.uint32), imported.view(np.uint32)),
               f"{label}: the last good set changed during the update")
        await bench.finish()
        return
    raise DfeTestError(f"none of {len(records)} jobs reached the solve")


# 2. Power ratio reject in an adaptation job

class StartProbe:
    """Clocks of the scheduler's capture starts, from the register file's command port."""

    def __init__(self, dut):
        self.dut = dut
        self.cmd = unit(dut, "u_cfg").cmd
        expect(len(self.cmd) == CMD_WIDTH, f"cmd is {len(self.cmd)} bits, mtp_cmd_t {CMD_WIDTH}")
        self.starts = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            word = int(self.cmd.value)
            if word >> CMD_CAP_START & 1:
                self.starts.append((int(self.dut.tb_cycle.value), word >> CMD_CAP_CHAIN & 3))


# mtp_cmd_t: cap_start is the top bit, then cap_chain
CMD_WIDTH = 1 + 2 + 1 + 2 + 1 + 2 + 1 + 1 + 40 + 1 + 2 + 2 + 1 + 40
CMD_CAP_START = CMD_WIDTH - 1
CMD_CAP_CHAIN = CMD_WIDTH - 3


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def power_ratio_reject(dut):
    """A job whose capture fails on the power ratio alone is a capture reject, writes no bank and frees its slot."""
    bench = CaptureBench(dut, seed=72)
    await bench.start()
    fast_axi(bench)
    regs = bench.regs

    # The loopback scales the DAC output by |g| / 2^16 = 0.212 into 14 bits, and the capture
    # counts 16 y^2, so F / R is near 0.72 and the window [1.0, 16.0) excludes it.
    obs = ObsConfig(**dict(PERMISSIVE, flat_len=64, sat_limit=16, drop_limit=16, ratio_lo=RATIO_ONE, ratio_hi=0xFFFF))
    await bench.write_obs(obs)
    await bench.start_loopback(Loopback(delay=7, gain=complex(13800, 1500), shift=16))
    await bench.write("IRQ_ENABLE", 0)
    await bench.write("CH_ADAPT_ORDER", adapt_case.order_word())
    await bench.write("CH_ADAPT_INTERVAL", adapt_case.INTERVAL_NEVER)
    await bench.write("CH_ADAPT_CTRL", regs["CH_ADAPT_CTRL"].encode(enable=1, mu=adapt_case.MU))
    # Adaptation starts only on a valid LUT bank, so the chain names an imported bank 1 in bypass
    await bench.import_lut(0, 1, identity_lut()[1])
    await bench.start_chain(0, chain_config(dpd=DpdConfig(lut_bank=1)), symbols=2)
    await bench.harness.wait_cycles(LATENCY + 20)

    before = dict(valid=await bench.read("BANK_VALID"), status=await bench.read("CH_ADAPT_STATUS"),
                  count=await bench.read("CH_ADAPT_COUNT"), rejects=await bench.read("CH_ADAPT_REJECTS"))
    expect(regs["CH_ADAPT_COUNT"].decode(before["count"], "JOBS") == 0, "a job ran before the request")
    lut_writes = LutWriteProbe(dut)
    starts = StartProbe(dut)
    await bench.clear_irq(0xFFFFFF)
    await bench.write("ADAPT_JOB", regs["ADAPT_JOB"].encode(chain=0))

    async def job_ended():
        return regs["CH_ADAPT_COUNT"].decode(await bench.read("CH_ADAPT_COUNT"), "JOBS") != 0

    await wait_clocks_until(bench, job_ended, 20000, "no job ended")
    expect(len(starts.starts) == 1 and starts.starts[0][1] == 0,
           f"capture starts of the scheduler {starts.starts}, expected one for chain 0")

    # Capture outcome against the observation model, with the start in the cycle of cmd.cap_start
    start = starts.starts[0][0]
    run = CaptureRun(0, start, start + 1, obs.cap_len, obs, switch=False, status=await bench.read("CAP_STATUS"))
    model = bench.transmit_model(run.allocation + capmodel.length(run.cap_len))
    expected = bench.expected_capture(run, model)
    screening = expected.screening
    expect(screening.fail and not screening.ratio_ok and not screening.flat
           and screening.sat_count <= obs.sat_limit and screening.drop_count <= obs.drop_limit,
           f"the model does not fail this capture on the ratio alone: {screening}")
    ratio = screening.fb_power * RATIO_ONE / screening.ref_power
    await bench.check_outcome(run, expected, "ratio capture")

    # A capture reject, with no bank written and the slot free again
    status = await bench.read("CH_ADAPT_STATUS")
    count = await bench.read("CH_ADAPT_COUNT")
    rejects = await bench.read("CH_ADAPT_REJECTS")
    decode = regs["CH_ADAPT_STATUS"].decode
    expect(decode(status, "END") == END_REJECT and decode(status, "CAUSE") == CAUSE_CAPTURE,
           f"job ended {decode(status, 'END')} cause {decode(status, 'CAUSE')}, expected reject with cause capture")
    expect(decode(status, "REJECTS") == 1 and not decode(status, "FROZEN") and not decode(status, "TRIAL"),
           f"CH_ADAPT_STATUS {status:#x} after one reject")
    expect(decode(status, "ACTIVE_BANK") == decode(before["status"], "ACTIVE_BANK"),
           f"the active bank moved: {before['status']:#x} -> {status:#x}")
    expect(regs["CH_ADAPT_COUNT"].decode(count, "JOBS") == 1 and regs["CH_ADAPT_COUNT"].decode(count, "UPDATES") == 0,
           f"CH_ADAPT_COUNT {count:#x}")
    expect(regs["CH_ADAPT_REJECTS"].decode(rejects, "REJECTS") == 1, f"CH_ADAPT_REJECTS {rejects:#x}")
    expect(await bench.read("BANK_VALID") == before["valid"], "BANK_VALID changed in a rejected job")
    expect(not lut_writes.count, f"{lut_writes.count} LUT writes by the coefficient manager in a rejected job")
    free = await bench.slot_free()
    expect(free == 0xF, f"SLOT_FREE {free:#x} after the job")
    raw = await bench.read("IRQ_RAW")
    for name, bit in (("CAP_DONE", IRQ_BITS["cap_done"]), ("CAP_FAIL", IRQ_BITS["cap_fail"]),
                      ("JOB_DONE", IRQ_JOB_DONE), ("JOB_REJECT", IRQ_JOB_REJECT)):
        expect(raw >> bit & 1, f"{name} not raised, IRQ_RAW {raw:#x}")
    dut._log.info(f"F / R = {ratio / RATIO_ONE:.3f} against the window [{obs.ratio_lo / RATIO_ONE:.3f}, "
                  f"{obs.ratio_hi / RATIO_ONE:.3f}]: capture failed as the model, job a capture reject")


class LutWriteProbe:
    """Counts handshakes on the coefficient manager's LUT write port."""

    def __init__(self, dut):
        self.dut = dut
        self.manager = unit(dut, "u_coef")
        self.count = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.manager.lut_wr_valid.value) and int(self.manager.lut_wr_ready.value):
                self.count += 1


# 3. Import start refused while another import runs

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def import_refused_while_import_runs(dut):
    """Starts during a slow LUT import get PSLVERR with REASON 1, and the running import ends intact."""
    bench = CaptureBench(dut, seed=73)
    await bench.start()
    reads = ReadMonitor(dut)
    regs = bench.regs
    lut = random_lut(np.random.default_rng(73))
    table = expmodel.lut_table_bytes(lut[1])
    first = TABLE_BASE
    other = TABLE_BASE + 0x10_0000
    bench.axi.write_bytes(other, bytes(range(256)) * 8)

    # A slow import into LUT bank 1
    bench.set_axi(ar=0.3, r=0.15, r_latency=30)
    await bench.clear_irq()
    error = await bench.start_import(0, 1, table, first)
    expect(not error, "the first import start got pslverr")

    # Starts while it runs, each refused without touching the import
    await bench.write("IMP_ADDR_LO", other & 0xFFFFFFFF)
    await bench.write("IMP_ADDR_HI", other >> 32)
    attempts = [
        ("pulse bank 1", dict(target=TARGET_PULSE, chain=0, bank=1), REASON_IN_FLIGHT),
        ("coefficients", dict(target=TARGET_COEF, chain=0), REASON_IN_FLIGHT),
        ("LUT bank 1 again", dict(target=TARGET_LUT, chain=0, bank=1), REASON_IN_FLIGHT),
        ("target 3", dict(target=TARGET_NONE, chain=0), REASON_BAD_TARGET),
    ]
    for label, fields, reason in attempts:
        error = await bench.apb.write(regs["IMP_START"].address(), regs["IMP_START"].encode(**fields))
        status = await import_status(bench)
        expect(error, f"import start of {label} during an import: no pslverr")
        expect(status == dict(BUSY=1, REASON=reason, REFUSED=1),
               f"IMP_STATUS after the refused start of {label}: {status}, expected busy, reason {reason}, refused")

    # The first import ends normally
    outcome = await bench.wait_import()
    expect(outcome == "done", f"the running import ended with {outcome}")
    raw = await bench.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["imp_done"] & 1 and not raw >> IRQ_BITS["imp_error"] & 1, f"IRQ_RAW {raw:#x}")
    status = await import_status(bench)
    expect(status == dict(BUSY=0, REASON=REASON_BAD_TARGET, REFUSED=1), f"IMP_STATUS after the import: {status}")
    await bench.write("IMP_STATUS", regs["IMP_STATUS"].encode(refused=1))
    status = await import_status(bench)
    expect(status["REFUSED"] == 0, f"REFUSED not cleared by writing 1: {status}")
    valid = await bench.read("BANK_VALID")
    expect(valid == regs["BANK_VALID"].encode(lut=0b10, pulse=0),
           f"BANK_VALID {valid:#x}, expected LUT bank 1 of chain 0 only")
    addresses = sorted(address for *_, address, _ in reads.ar)
    beats = sum(length + 1 for *_, length in reads.ar)
    expect(all(first <= a < first + expmodel.LUT_TABLE_BYTES for a in addresses) and beats == 128,
           f"AR bursts {[hex(a) for a in addresses]} with {beats} beats, expected the first table only")
    bench.lut = expmodel.apply_import(np.zeros((2, 8, 64, 2), dtype=np.int64), 1, table)

    # The table is what the predistorter reads
    fast_axi(bench)
    compared = await lut_on_air(bench, 1, "LUT bank 1 after the refused starts")
    dut._log.info(f"four starts refused during the import; {compared} pairs bit-exact through the imported bank")


# 4. DECERR on an import read and an export write

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def decerr_import_and_export(dut):
    """DECERR aborts an import and an export with their error status, and the next transfers complete."""
    bench = CaptureBench(dut, seed=74)
    await bench.start()
    fast_axi(bench)
    reads = ReadMonitor(dut)
    regs = bench.regs
    await bench.write("IRQ_ENABLE", 0x3F00)
    lut = random_lut(np.random.default_rng(74))
    table = expmodel.lut_table_bytes(lut[1])

    # Import with DECERR on beat 48 of 128
    broken = TABLE_BASE
    error_beat = 48
    bench.axi.add_error_range(broken + 16 * error_beat, broken + 16 * (error_beat + 1), resp=RESP_DECERR)
    reads.clear()
    await bench.clear_irq()
    expect(not await bench.start_import(0, 1, table, broken), "import start refused")
    outcome = await bench.wait_import()
    expect(outcome == "error", f"import over a DECERR beat ended with {outcome}")
    raw = await bench.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["imp_error"] & 1 and not raw >> IRQ_BITS["imp_done"] & 1, f"IRQ_RAW {raw:#x}")
    expect(int(dut.irq.value) == 1, "irq low after IMP_ERROR with the interrupt enabled")
    status = await import_status(bench)
    expect(status == dict(BUSY=0, REASON=0, REFUSED=0), f"IMP_STATUS after the aborted import: {status}")
    valid = regs["BANK_VALID"].decode(await bench.read("BANK_VALID"), "LUT")
    expect(not valid >> 1 & 1, "LUT bank 1 of chain 0 valid after an aborted import")
    errors = [stamp for stamp, resp, _ in reads.r if resp == RESP_DECERR]
    expect(errors, "no DECERR beat seen on R")
    late = [entry for entry in reads.ar if entry[0] > errors[0] + 1]
    expect(not late, f"AR requests raised after the DECERR beat: {late}")
    lasts = sum(last for *_, last in reads.r)
    expect(lasts == len(reads.ar), f"{len(reads.ar)} AR bursts but {lasts} last beats taken")

    # The same table from a clean address
    await bench.import_lut(0, 1, lut[1], TABLE_BASE + 0x10_0000)

    # A capture to export
    obs = ObsConfig(**PERMISSIVE)
    await bench.write_obs(obs)
    await bench.start_loopback(Loopback(delay=3, gain=complex(15000, 2000)))
    compared = await lut_on_air(bench, 1, "LUT bank 1 imported after the DECERR", symbols=2)
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + capmodel.length(run.cap_len))
    expected = bench.expected_capture(run, model)
    slot = await bench.check_outcome(run, expected, "capture")
    image = expmodel.export_image(expected.ref_words, expected.fb_words)

    # Export with DECERR on the burst at 4 KB into the region
    address = HOST_BASE + 0x10_0000
    error_low = expmodel.aligned(address) + 0x1000
    bench.axi.add_error_range(error_low, error_low + 0x100, resp=RESP_DECERR)
    bench.monitor.clear()
    await bench.start_export(slot, address)
    outcome = await bench.wait_export()
    expect(outcome == "error", f"export over a DECERR range ended with {outcome}")
    raw = await bench.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["exp_error"] & 1 and not raw >> IRQ_BITS["exp_done"] & 1, f"IRQ_RAW {raw:#x}")
    exp_status = await bench.read("EXP_STATUS")
    expect(exp_status == 0, f"EXP_STATUS {exp_status:#x} after an aborted export, expected idle and not refused")
    decerr = [stamp for stamp, resp in bench.monitor.b if resp == RESP_DECERR]
    expect(decerr, "no DECERR response seen on B")
    abort = decerr[0] + 1
    late_aw = [entry for entry in bench.monitor.aw if entry[0] > abort]
    expect(len(late_aw) <= 1, f"{len(late_aw)} AW handshakes after the abort, at most the one being presented")
    late_data = [beat for beat in bench.monitor.w if beat[0] > abort and beat[2] != 0]
    expect(not late_data, f"{len(late_data)} W beats started after the abort with strobes set")
    expect(len(bench.monitor.b) == len(bench.monitor.aw), "export ended with write responses outstanding")
    # Bursts end on 256-byte boundaries, and every one ahead of the failing burst got OKAY
    before_error = (error_low & ~0xFF) - expmodel.aligned(address)
    expect(bench.axi.read_bytes(expmodel.aligned(address), before_error) == image[:before_error],
           "host bytes ahead of the DECERR burst differ from the model capture")
    expect(bench.axi.read_bytes(error_low, 0x100) == bytes(0x100), "bytes written in the DECERR range")
    await bench.clear_irq()

    # The next export of the same slot is whole
    clean = HOST_BASE + 0x20_0000
    await bench.export(slot, clean)
    bench.check_host(expected, run.cap_len, clean, label="export after the DECERR")
    await bench.release(slot)
    free = await bench.slot_free()
    expect(free == 0xF, f"SLOT_FREE {free:#x} after the exports and the release")
    dut._log.info(f"DECERR aborted the import and the export; {compared} pairs bit-exact through the LUT "
                  "imported next, and the next export equals the model capture")


# 6. CFR peak misses caught by the clipper

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def cfr_miss_into_clipper(dut):
    """One stage with more peaks than generators: the misses and the clips both equal the model."""
    dfe = Dfe(dut, seed=76)
    await dfe.start()
    pulse = cfr_case.pulse_for(cfr_case.LAYOUT_A)
    await import_pulse(dfe, 0, 1, pulse)
    settings = CfrConfig(stages=1, thresholds=(10000, 0, 0), win_half=(2, 0, 0), clip_enable=True,
                         clip_threshold=12000, pulse_bank=1)
    config = cfr_case.chain_config(cfr_case.LAYOUT_A, settings)
    streams = {0: nr_streams(0, cfr_case.LAYOUT_A, 900, symbols=1)[0]}
    length = len(streams[0][0].samples)
    k0, strobe0 = await play(dfe, {0: config}, streams, 3 * length - 3)
    recording = (await dfe.collect([0]))[0]
    model = model_chain_cfr(streams[0], schedule_from([(k0, config)]), k0 + length + 300,
                            np.stack([np.zeros(255), pulse]))
    stage = model.cfr.stages[0]
    missed = stage.peaks[stage.generator < 0]
    caught = int(model.cfr.clipped[missed].sum())
    expect(len(missed) > 0 and caught > 0, f"the model has {len(missed)} misses and clips {caught} of them")
    misses, clips = await check_cfr_counters(dfe, 0, model, "one stage and the clipper")
    expect(misses[0] > 0 and clips > 0, f"miss counter {misses[0]} and clip counter {clips}")
    compared = compare_dac(recording, model.chain, strobe0, label="one stage and the clipper")
    dut._log.info(f"{len(stage.peaks)} peaks, {misses[0]} misses of which the clipper took {caught}, "
                  f"{clips} clips, {compared} pairs bit-exact")
