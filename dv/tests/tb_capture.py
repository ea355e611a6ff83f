"""Top-level capture, export and import tests."""

from dataclasses import dataclass, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dfe_env import CYCLE0, Dfe, DfeTestError, Stream, compare_dac, expect, model_chain, schedule_from
from mtp_harness import FeedbackMode
from mtp_model import LATENCY, CarrierConfig, ChainConfig, DpdConfig, identity_lut, random_lut, stimulus
from mtp_model import capture as capmodel
from mtp_model import export as expmodel
from mtp_model import loopback as lbmodel
from mtp_model import observation
from mtp_model.observation import ObsConfig

# The reference writer taps the predistorter input, which pair n reaches after the DUC,
# CFR and half-band budgets (LatDuc + LatCfr + LatHb).
REF_TAP_LATENCY = 16 + 3 * 200 + 16 + 16
HOST_BASE = 0x1_0000_0F40
IMPORT_LUT = 1
BACKOFF_DB = 15.0
HISTORY_CLOCKS = 1100
EXPORT_IRQ = (1 << 10) | (1 << 11)
IRQ_BITS = dict(cap_done=8, cap_fail=9, exp_done=10, exp_error=11, imp_done=12, imp_error=13)
PERMISSIVE = dict(flat_len=64, sat_limit=0xFFFF, drop_limit=0xFFFF, ratio_lo=0, ratio_hi=0xFFFF)


@dataclass
class Loopback:
    delay: int = 0
    gain: complex = complex(16384, 0)
    shift: int = 16
    noise: np.ndarray = None
    drops: np.ndarray = None


@dataclass
class FileFeedback:
    words: np.ndarray
    loop: bool = True


@dataclass
class CaptureRun:
    chain: int
    start: int
    allocation: int
    cap_len: int
    obs: ObsConfig
    switch: bool
    status: int = 0
    discards: int = 0


class AxiMonitor:
    """AW, W and B handshakes at the manager port, stamped with tb_cycle.

    Each W beat also carries the stamp of the first clock its wvalid was seen, so a test
    can tell beats that started after an event from beats that were already waiting.
    """

    def __init__(self, dut):
        self.dut = dut
        self.aw = []
        self.w = []
        self.b = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def clear(self):
        self.aw, self.w, self.b = [], [], []

    async def _run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or int(dut.rst_n.value) == 0:
                waiting = None
                continue
            stamp = int(dut.tb_cycle.value)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw.append((stamp, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value),
                                int(dut.m_axi_awid.value)))
            if int(dut.m_axi_wvalid.value):
                if waiting is None:
                    waiting = stamp
                if int(dut.m_axi_wready.value):
                    self.w.append((waiting, stamp, int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value)))
                    waiting = None
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b.append((stamp, int(dut.m_axi_bresp.value)))


class CaptureBench(Dfe):
    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed)
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.axi = self.harness.axi
        self.monitor = AxiMonitor(dut)
        self.obs = ObsConfig()
        self.feedback = None
        self.feedback_first = None
        self.tx = None
        self.lut = None

    async def start(self):
        await super().start()
        self.monitor.start()

    # Configuration

    async def write_obs(self, config):
        await self.write("OBS_SETTLE", config.settle)
        await self.write("OBS_CAP_LEN", config.cap_len)
        await self.write("OBS_FLAT_LEN", config.flat_len)
        await self.write("OBS_SAT_LIMIT", config.sat_limit)
        await self.write("OBS_DROP_LIMIT", config.drop_limit)
        await self.write("OBS_RATIO", self.regs["OBS_RATIO"].encode(lo=config.ratio_lo, hi=config.ratio_hi))
        await self.write("OBS_DC", config.dc_shift)
        self.obs = config

    async def write_arbiter(self, window, budgets, weights=(1, 1, 1, 1)):
        await self.write("ARB_WINDOW", window)
        for index, budget in enumerate(budgets):
            await self.write(f"ARB_BUDGET{index}", budget)
        ref, fb, adapt, export = weights
        await self.write("ARB_WEIGHT", self.regs["ARB_WEIGHT"].encode(ref=ref, fb=fb, adapt=adapt, export=export))

    async def start_chain(self, chain, config, symbols=1, seed=None):
        """Play one NR carrier on carrier 0 of a chain and enable it with one commit."""
        samples = stimulus.nr_carrier(seed or self.seed, symbols=symbols, bw_class=3, backoff_db=BACKOFF_DB)
        stream = Stream(2 * chain, samples, np.zeros(len(samples), dtype=np.int64))
        await self.load_streams([stream])
        await self.write_chain(chain, config)
        await self.start_streams([stream])
        k0 = await self.commit()
        strobe0 = self.first_accept(stream.port) - 3 * k0
        expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected {CYCLE0}")
        self.tx = dict(chain=chain, stream=stream, entries=[(k0, config)], strobe0=strobe0)
        return k0

    def marker_stamp(self, k0):
        """tb_cycle in which a commit taken at strobe k0 changes cfg."""
        return CYCLE0 + 3 * k0

    def transmit_model(self, until_stamp, lut=None):
        strobe0 = self.tx["strobe0"]
        total = (until_stamp - strobe0) // 3 + 400
        schedule = schedule_from(self.tx["entries"])
        return model_chain([self.tx["stream"], None], schedule, total, lut=lut if lut is not None else self.lut)

    async def start_loopback(self, loopback):
        self.harness.set_loopback(loopback.delay, loopback.gain, loopback.shift)
        noise = np.zeros((0, 4), dtype=np.int64) if loopback.noise is None else np.asarray(loopback.noise)
        drops = np.zeros(0, dtype=np.int64) if loopback.drops is None else loopback.drops
        await self.harness.load_noise(*noise.reshape(-1, 4).T)
        await self.harness.load_drops(drops)
        await self.harness.start_feedback(FeedbackMode.LOOPBACK)
        await self.harness.wait_cycles(2)
        self.feedback = loopback
        self.feedback_first = self.harness.feedback_first_cycle()

    async def start_file_feedback(self, file_feedback):
        words = np.asarray(file_feedback.words, dtype=np.int64)
        await self.harness.load_feedback_words(*words[:, :4].T, words[:, 4])
        await self.harness.start_feedback(FeedbackMode.FILE_LOOP if file_feedback.loop else FeedbackMode.FILE)
        await self.harness.wait_cycles(2)
        self.feedback = file_feedback
        self.feedback_first = self.harness.feedback_first_cycle()

    # Model of the feedback port and of one capture

    def feedback_model(self, model, first, clocks, selected=None):
        """Feedback port values for clocks first to first + clocks - 1."""
        source = self.feedback
        since = first + np.arange(clocks) - self.feedback_first
        if isinstance(source, FileFeedback):
            index = np.mod(since, len(source.words)) if source.loop else since
            rows = np.zeros((clocks, 5), dtype=np.int64)
            inside = (index >= 0) & (index < len(source.words))
            rows[inside] = source.words[index[inside]]
            return observation.Feedback(rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3], rows[:, 4].astype(bool))
        src_i, src_q = lbmodel.dac_source(model, self.tx["strobe0"], first, clocks, selected)
        result = lbmodel.loopback(src_i, src_q, source.delay, source.gain, source.shift,
                                  self.feedback_first - first, source.noise, source.drops)
        before = since < 0
        result.valid[before] = False
        for rail in (result.i0, result.q0, result.i1, result.q1):
            rail[before] = 0
        return result

    def expected_capture(self, run, model, allocation=None, dc_base=None):
        """Capture words and screening of a run, for the allocation cycle given or the run's own."""
        allocation = run.allocation if allocation is None else allocation
        clocks = capmodel.length(run.cap_len) // 2
        if run.switch:
            base = run.start
        elif run.obs.dc_shift == 0:
            base = allocation
        elif dc_base is not None:
            base = dc_base
        else:
            raise ValueError("DC removal without a chain switch needs the clock its state was last zero")
        first = base - HISTORY_CLOCKS
        end = allocation + 1 + clocks
        selected = None
        if run.switch:
            selected = first + np.arange(end - first) >= run.start + 1
        feedback = self.feedback_model(model, first, end - first, selected)
        dc_clocks = end - base
        clear = np.zeros(dc_clocks, dtype=bool)
        hold = np.zeros(dc_clocks, dtype=bool)
        if run.switch:
            clear[0] = True
            hold[1:1 + run.obs.settle] = True
        rails = observation.dc_remove(feedback.window(base - first, dc_clocks), run.obs.dc_shift, clear, hold)
        rails = observation.cut_rails(rails, allocation + 1 - base, clocks)
        window = feedback.window(allocation + 1 - first, clocks)
        ref_i, ref_q, _ = lbmodel.reference_pairs(model, self.tx["strobe0"], allocation + 1, clocks,
                                                  REF_TAP_LATENCY)
        return observation.capture(ref_i, ref_q, window, rails, run.obs)

    # Capture, export and slots

    async def start_capture(self, chain, obs_sel_before=0):
        """Write CAP_START and return the run, with the allocation cycle the specification gives."""
        error = await self.apb.write(self.regs["CAP_START"].address(), self.regs["CAP_START"].encode(chain=chain))
        start = await self.cycle_after()
        expect(not error, "CAP_START got pslverr")
        switch = chain != obs_sel_before
        settle = self.obs.settle if switch else 0
        allocation = start + 1 + settle
        return CaptureRun(chain, start, allocation, self.obs.cap_len, self.obs, switch)

    async def wait_capture(self, run, max_cycles=40000, poll=8):
        """Poll CAP_STATUS until the command ends, counting the discards seen on the way."""
        waited = 0
        last_discard = False
        while True:
            status = await self.read("CAP_STATUS")
            discard = bool(self.regs["CAP_STATUS"].decode(status, "DISCARD"))
            if discard and not last_discard:
                run.discards += 1
            last_discard = discard
            if not self.regs["CAP_STATUS"].decode(status, "BUSY") and waited > 0:
                run.status = status
                return status
            if waited >= max_cycles:
                raise DfeTestError(f"capture on chain {run.chain} still busy {max_cycles} clocks after its start "
                                   f"(CAP_STATUS {status:#x})")
            await self.harness.wait_cycles(poll)
            waited += poll + 3

    async def capture(self, chain, obs_sel_before=0):
        run = await self.start_capture(chain, obs_sel_before)
        await self.wait_capture(run)
        return run

    def status_field(self, status, name):
        return self.regs["CAP_STATUS"].decode(status, name)

    async def check_outcome(self, run, expected, label):
        """CAP_STATUS, CAP_COUNTS and the power registers against the model's screening."""
        screening = expected.screening
        status = run.status
        counts = await self.read("CAP_COUNTS")
        ref_power = await self.read("CAP_REF_POWER_LO") | (await self.read("CAP_REF_POWER_HI") << 32)
        fb_power = await self.read("CAP_FB_POWER_LO") | (await self.read("CAP_FB_POWER_HI") << 32)
        seen = dict(
            done=self.status_field(status, "DONE"),
            fail=self.status_field(status, "FAIL"),
            flat=self.status_field(status, "FLAT"),
            sat=self.regs["CAP_COUNTS"].decode(counts, "SAT"),
            drop=self.regs["CAP_COUNTS"].decode(counts, "DROP"),
            ref_power=ref_power,
            fb_power=fb_power,
        )
        want = dict(
            done=1,
            fail=int(screening.fail),
            flat=int(screening.flat),
            sat=min(screening.sat_count, 0xFFFF),
            drop=min(screening.drop_count, 0xFFFF),
            ref_power=screening.ref_power,
            fb_power=screening.fb_power,
        )
        wrong = [f"{key} {seen[key]} (model {want[key]})" for key in want if seen[key] != want[key]]
        expect(not wrong, f"{label}: capture outcome differs: " + ", ".join(wrong))
        return self.status_field(status, "SLOT")

    async def release(self, slot):
        await self.write("SLOT_RELEASE", self.regs["SLOT_RELEASE"].encode(slot=slot))

    async def slot_free(self):
        return self.status_field(await self.read("CAP_STATUS"), "SLOT_FREE")

    async def clear_irq(self, mask=0x3F00):
        await self.write("IRQ_STATUS", mask)

    async def start_export(self, slot, address=HOST_BASE, ref=True, fb=True):
        await self.clear_irq(EXPORT_IRQ)
        await self.write("EXP_ADDR_LO", address & 0xFFFFFFFF)
        await self.write("EXP_ADDR_HI", address >> 32)
        word = self.regs["EXP_START"].encode(slot=slot, ref=int(ref), fb=int(fb))
        error = await self.apb.write(self.regs["EXP_START"].address(), word)
        start = await self.cycle_after()
        expect(not error, "EXP_START got pslverr")
        return start

    async def wait_export(self, max_cycles=200000, poll=64):
        """Wait for EXP_DONE or EXP_ERROR in IRQ_RAW and EXP_STATUS.BUSY low; returns 'done' or 'error'."""
        waited = 0
        while True:
            raw = await self.read("IRQ_RAW")
            busy = self.regs["EXP_STATUS"].decode(await self.read("EXP_STATUS"), "BUSY")
            done = raw >> IRQ_BITS["exp_done"] & 1
            error = raw >> IRQ_BITS["exp_error"] & 1
            if (done or error) and not busy:
                expect(not (done and error), f"export raised EXP_DONE and EXP_ERROR together (IRQ_RAW {raw:#x})")
                return "done" if done else "error"
            if waited >= max_cycles:
                raise DfeTestError(f"export still running after {max_cycles} clocks (IRQ_RAW {raw:#x}, "
                                   f"busy {busy}, {len(self.monitor.w)} W beats seen)")
            await self.harness.wait_cycles(poll)
            waited += poll

    async def export(self, slot, address=HOST_BASE, ref=True, fb=True):
        start = await self.start_export(slot, address, ref, fb)
        outcome = await self.wait_export()
        expect(outcome == "done", f"export of slot {slot} ended with {outcome}")
        return start

    def check_host(self, expected, cap_len, address=HOST_BASE, ref=True, fb=True, label=""):
        """Host bytes of an export against the model capture, sample by sample."""
        image = expmodel.export_image(expected.ref_words, expected.fb_words, ref, fb)
        got = self.axi.read_bytes(expmodel.aligned(address), len(image))
        if got == image:
            return len(image) // 4
        want_words = expmodel.words_from_image(image)
        got_words = expmodel.words_from_image(got)
        bad = np.flatnonzero(want_words != got_words)
        n = capmodel.length(cap_len)
        first = int(bad[0])
        region = "reference" if ref and first < n else "feedback"
        sample = first % n
        raise DfeTestError(
            f"{label}: {len(bad)} of {len(want_words)} exported samples differ; first is {region} sample "
            f"{sample}: host {int(got_words[first]):#010x}, model {int(want_words[first]):#010x}"
            + self.alignment_hint(expected, got_words, n, ref))

    def alignment_hint(self, expected, got_words, n, ref):
        """A note on the clock shift at which the exported reference matches the model, if any."""
        if not ref:
            return ""
        want = expected.ref_words
        for shift in range(1, 65):
            for sign in (1, -1):
                offset = 2 * shift * sign
                lo, hi = max(0, offset), min(n, n + offset)
                if hi - lo > n // 2 and np.array_equal(got_words[lo:hi], want[lo - offset:hi - offset]):
                    return f"; the exported reference matches the model {offset // 2:+d} clocks off"
        return ""

    def check_bursts(self, aw_log, address, beats, label):
        want = expmodel.bursts(address, beats)
        got = [(addr, length + 1) for _, addr, length, _ in aw_log]
        expect(got == want, f"{label}: AW bursts {got[:4]}... ({len(got)}), expected {want[:4]}... ({len(want)})")
        ids = {awid for *_, awid in aw_log}
        expect(ids <= {0}, f"{label}: export AW IDs {sorted(ids)}, specified 0")

    # Import

    async def start_import(self, chain, bank, table, address=0x2_0000_0000):
        self.axi.write_bytes(address, table)
        await self.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
        await self.write("IMP_ADDR_HI", address >> 32)
        word = self.regs["IMP_START"].encode(target=IMPORT_LUT, chain=chain, bank=bank)
        error = await self.apb.write(self.regs["IMP_START"].address(), word)
        return error

    async def wait_import(self, max_cycles=100000, poll=64):
        waited = 0
        while True:
            status = await self.read("IMP_STATUS")
            raw = await self.read("IRQ_RAW")
            if not self.regs["IMP_STATUS"].decode(status, "BUSY"):
                done = raw >> IRQ_BITS["imp_done"] & 1
                error = raw >> IRQ_BITS["imp_error"] & 1
                expect(done or error, f"import ended with neither IMP_DONE nor IMP_ERROR (IRQ_RAW {raw:#x})")
                return "error" if error else "done"
            if waited >= max_cycles:
                raise DfeTestError(f"import still busy after {max_cycles} clocks (IMP_STATUS {status:#x}, "
                                   f"{len(self.axi.read_log)} AR bursts)")
            await self.harness.wait_cycles(poll)
            waited += poll

    async def import_lut(self, chain, bank, bank_lut, address=0x2_0000_0000):
        await self.clear_irq((1 << IRQ_BITS["imp_done"]) | (1 << IRQ_BITS["imp_error"]))
        table = expmodel.lut_table_bytes(bank_lut)
        error = await self.start_import(chain, bank, table, address)
        if error:
            raise DfeTestError(f"import into LUT bank {bank} of chain {chain} refused "
                               f"(IMP_STATUS {await self.read('IMP_STATUS'):#x})")
        outcome = await self.wait_import()
        expect(outcome == "done", f"import into LUT bank {bank} of chain {chain} ended with {outcome}")
        valid = self.regs["BANK_VALID"].decode(await self.read("BANK_VALID"), "LUT")
        expect(valid >> (2 * chain + bank) & 1, f"LUT bank {bank} of chain {chain} invalid after its import")
        base = np.zeros((2, 8, 64, 2), dtype=np.int64) if self.lut is None else self.lut
        self.lut = expmodel.apply_import(base, bank, table)

    def set_axi(self, **settings):
        """Change the AXI memory's latencies and ready or valid probabilities."""
        for name in ("b_latency", "r_latency"):
            if name in settings:
                setattr(self.axi, name, settings.pop(name))
        for name, value in settings.items():
            self.axi.probability[name] = value


def fast_axi(bench):
    bench.set_axi(aw=1.0, w=1.0, ar=1.0, b=1.0, r=1.0, b_latency=2, r_latency=4)


def chain_config(gain=15000, dpd=None):
    return ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 3, stimulus.fcw_for(10e6), gain), CarrierConfig()),
        dpd=dpd or DpdConfig(),
    )


def small_noise(rng, count, offset=(0, 0), spread=24):
    noise = rng.integers(-spread, spread + 1, size=(count, 4))
    noise[:, 0] += offset[0]
    noise[:, 2] += offset[0]
    noise[:, 1] += offset[1]
    noise[:, 3] += offset[1]
    return noise


async def simple_capture_setup(bench, obs=None, chain=0, loop=None, arbiter=None, symbols=2):
    """Chain transmitting, loopback running and the observation settings committed."""
    await bench.start()
    fast_axi(bench)
    await bench.write_obs(obs or ObsConfig(**PERMISSIVE))
    if arbiter:
        await bench.write_arbiter(*arbiter)
    await bench.start_loopback(loop or Loopback(delay=3, gain=complex(15000, 2000)))
    k0 = await bench.start_chain(chain, chain_config(), symbols=symbols)
    # Let the commit marker pass the reference tap before any capture starts.
    await bench.harness.wait_cycles(LATENCY + 20)
    return k0


async def capture_and_check(bench, chain, obs_sel_before, label, export=True, address=HOST_BASE, dc_base=None):
    run = await bench.capture(chain, obs_sel_before)
    model = bench.transmit_model(run.allocation + capmodel.length(run.cap_len))
    expected = bench.expected_capture(run, model, dc_base=dc_base)
    slot = await bench.check_outcome(run, expected, label)
    if export:
        await bench.export(slot, address)
        bench.check_host(expected, run.cap_len, address, label=label)
    return run, expected, slot


# 1. Bit-exact capture and export

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def capture_export_bit_exact(dut):
    """A chain switch with settle and DC removal, both regions exported and compared with the model."""
    bench = CaptureBench(dut, seed=301)
    obs = ObsConfig(settle=100, cap_len=0, flat_len=16, ratio_lo=2048, ratio_hi=8192, dc_shift=4)
    loop = Loopback(delay=37, gain=complex(15000, 2500), shift=16,
                    noise=small_noise(bench.rng, 1000, offset=(300, -150)))
    await simple_capture_setup(bench, obs=obs, chain=2, loop=loop)

    await bench.harness.start_recorders([bench.harness.feedback_recorder], 1400)
    bench.monitor.clear()
    run, expected, slot = await capture_and_check(bench, 2, 0, "chain 2 capture")
    expect(not expected.screening.fail, "the model fails this capture, so the test does not check a pass")
    expect(slot == 0, f"first capture took slot {slot}, expected 0")
    expect(int(dut.tb_obs_sel.value) == 2, f"obs_sel {int(dut.tb_obs_sel.value)} after a capture of chain 2")
    bench.check_bursts(bench.monitor.aw, HOST_BASE, expmodel.export_beats(0, True, True), "export")

    # The recorded port must match the loopback model, or the comparison above means nothing.
    recording = await bench.harness.dump_recorder(bench.harness.feedback_recorder)
    model = bench.transmit_model(run.allocation + 2048)
    selected = recording.first_cycle + np.arange(len(recording.valid)) >= run.start + 1
    history = HISTORY_CLOCKS
    feedback = bench.feedback_model(model, recording.first_cycle - history, len(recording.valid) + history,
                                    np.concatenate([np.zeros(history, dtype=bool), selected]))
    feedback = feedback.window(history, len(recording.valid))
    for name in ("i0", "q0", "i1", "q1"):
        bad = np.flatnonzero(getattr(recording, name) != getattr(feedback, name))
        if len(bad):
            raise DfeTestError(f"feedback port {name} differs from the loopback model at clock "
                               f"{recording.first_cycle + int(bad[0])}")
    expect(np.array_equal(recording.valid.astype(bool), feedback.valid), "feedback valid differs from the model")
    dut._log.info("capture of chain 2 bit-exact in both regions, %d bursts", len(bench.monitor.aw))


# 2. Full load and export share

def check_export_share(exports, marker, window, budget, log):
    """Words each export moved in every whole regulator window it spans, against its budget.

    Every item of exports holds the export's start cycle and its W beats from the AxiMonitor.
    The regulator runs windows of 4,096 clocks until the marker cycle and of window clocks after it.
    """
    last = max(item["beats"][-1][1] for item in exports) + 1
    settings = np.where(np.arange(CYCLE0, last) >= marker, window, 4096)
    starts = capmodel.window_starts(settings, CYCLE0)
    tolerance = 0.02 * budget
    judged, worst = 0, 0
    for item in exports:
        beats = item["beats"]
        expect(len(beats) == expmodel.export_beats(0, True, True), f"{len(beats)} W beats in one export")
        completed = np.array([stamp for _, stamp, _, _ in beats[1::2]])
        last_beat = beats[-1][1]
        for begin, end in zip(starts[:-1], starts[1:]):
            if end - begin != window or begin < item["start"] + 8 or last_beat <= end + 64:
                continue
            words = int(np.sum((completed >= begin) & (completed < end)))
            deviation = abs(words - budget)
            worst = max(worst, deviation)
            judged += 1
            expect(deviation <= tolerance,
                   f"window {begin}..{end - 1}: export moved {words} words, budget {budget}, "
                   f"allowed deviation {tolerance:.2f}")
    expect(judged >= 3, f"only {judged} windows of {window} clocks lay inside an export")
    log.info("window %d: %d windows judged, export budget %d, largest deviation %d words (%.2f%% of the budget)",
             window, judged, budget, worst, 100.0 * worst / budget)


async def full_load(dut, window, export_budget, rounds, symbols, seed):
    bench = CaptureBench(dut, seed=seed)
    budgets = (4096, 4096, 4096, export_budget)
    k0 = await simple_capture_setup(bench, arbiter=(window, budgets), symbols=symbols)
    marker = bench.marker_stamp(k0)

    exports = []
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    pending = (run, bench.expected_capture(run, model))
    slot = await bench.check_outcome(run, pending[1], "round 0")
    for round_index in range(1, rounds + 1):
        address = HOST_BASE + round_index * 0x10_0000
        bench.monitor.clear()
        start = await bench.start_export(slot, address)
        run = await bench.start_capture(0)
        await bench.wait_capture(run)
        outcome = await bench.wait_export()
        expect(outcome == "done", f"round {round_index}: export ended with {outcome}")
        exports.append(dict(start=start, beats=list(bench.monitor.w), address=address, expected=pending[1],
                            cap_len=pending[0].cap_len))
        await bench.release(slot)
        model = bench.transmit_model(run.allocation + 2048)
        pending = (run, bench.expected_capture(run, model))
        slot = await bench.check_outcome(run, pending[1], f"round {round_index}")

    # No sample lost: every export equals the model capture
    for index, item in enumerate(exports):
        bench.check_host(item["expected"], item["cap_len"], item["address"], label=f"export {index}")

    check_export_share(exports, marker, window, export_budget, dut._log)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def full_load_window_256(dut):
    """Both writers capture while export saturates, regulator window 256."""
    await full_load(dut, window=256, export_budget=64, rounds=3, symbols=2, seed=302)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def full_load_window_4096(dut):
    """Both writers capture while export saturates, regulator window 4,096."""
    await full_load(dut, window=4096, export_budget=128, rounds=2, symbols=4, seed=303)


# 3. AXI backpressure and error responses

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def writer_budget_zero(dut):
    """Both writer budgets at 0, once alone and once beside an export: every capture ends and
    both exports match the model."""
    bench = CaptureBench(dut, seed=304)
    await simple_capture_setup(bench, arbiter=(256, (0, 0, 4096, 4096)))

    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    first = bench.expected_capture(run, model)
    first_len = run.cap_len
    slot = await bench.check_outcome(run, first, "budget 0, alone")

    # Second capture while the first one is exported, so the export reader competes
    await bench.start_export(slot, HOST_BASE)
    run = await bench.start_capture(0)
    await bench.wait_capture(run)
    outcome = await bench.wait_export()
    expect(outcome == "done", f"export ended with {outcome}")
    bench.check_host(first, first_len, HOST_BASE, label="budget 0, first capture")
    await bench.release(slot)
    model = bench.transmit_model(run.allocation + 2048)
    second = bench.expected_capture(run, model)
    slot = await bench.check_outcome(run, second, "budget 0, beside an export")
    await bench.export(slot, HOST_BASE + 0x10_0000)
    bench.check_host(second, run.cap_len, HOST_BASE + 0x10_0000, label="budget 0, second capture")
    dut._log.info("two captures with writer budgets of 0 ended and were exported bit-exact")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def axi_backpressure_and_errors(dut):
    """Slow and erroring write and read channels, with status, IRQ_RAW and the irq pin."""
    bench = CaptureBench(dut, seed=304)
    await simple_capture_setup(bench)
    await bench.write("IRQ_ENABLE", 0x3F00)

    # Export under backpressure on AW, W and B
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    expected = bench.expected_capture(run, model)
    slot = await bench.check_outcome(run, expected, "slow export")
    await bench.clear_irq()
    bench.set_axi(aw=0.3, w=0.4, b=0.3, b_latency=25)
    bench.monitor.clear()
    await bench.export(slot)
    bench.check_host(expected, 0, label="slow export")
    bench.check_bursts(bench.monitor.aw, HOST_BASE, 1024, "slow export")
    expect(int(dut.irq.value) == 1, "irq low after EXP_DONE with the interrupt enabled")
    await bench.clear_irq()
    await FallingEdge(dut.clk)
    expect(int(dut.irq.value) == 0, "irq still high after clearing IRQ_STATUS")

    # Export with an error response in the middle
    address = HOST_BASE + 0x10_0000
    error_low = expmodel.aligned(address) + 0x1000
    bench.axi.add_error_range(error_low, error_low + 0x100)
    bench.monitor.clear()
    await bench.start_export(slot, address)
    outcome = await bench.wait_export()
    expect(outcome == "error", f"export over an error range ended with {outcome}")
    raw = await bench.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["exp_error"] & 1 and not raw >> IRQ_BITS["exp_done"] & 1,
           f"IRQ_RAW {raw:#x} after an export error")
    expect(int(dut.irq.value) == 1, "irq low after EXP_ERROR with the interrupt enabled")
    errors = [stamp for stamp, resp in bench.monitor.b if resp >= 2]
    expect(errors, "no error response was seen on B")
    abort = errors[0] + 1
    late_aw = [entry for entry in bench.monitor.aw if entry[0] > abort]
    expect(len(late_aw) <= 1, f"{len(late_aw)} AW handshakes after the abort, at most the one being presented")
    late_data = [beat for beat in bench.monitor.w if beat[0] > abort and beat[2] != 0]
    expect(not late_data, f"{len(late_data)} W beats started after the abort with strobes set")
    expect(len(bench.monitor.b) == len(bench.monitor.aw), "export ended with write responses outstanding")
    expect(bench.axi.read_bytes(error_low, 0x100) == bytes(0x100), "bytes written in the error range")
    await bench.clear_irq()

    # The slot went back to its holder and can be released
    await bench.release(slot)
    free = await bench.slot_free()
    expect(free == 0xF, f"SLOT_FREE {free:#x} after the failed export and the release")

    # Import with a read error leaves the bank invalid, and a commit selecting it is refused
    table_address = 0x3_0000_0000
    bench.axi.add_error_range(table_address + 0x300, table_address + 0x310)
    await bench.clear_irq()
    error = await bench.start_import(0, 1, expmodel.lut_table_bytes(identity_lut()[1]), table_address)
    expect(not error, "import start refused")
    outcome = await bench.wait_import()
    expect(outcome == "error", f"import over an error range ended with {outcome}")
    expect(int(dut.irq.value) == 1, "irq low after IMP_ERROR with the interrupt enabled")
    valid = bench.regs["BANK_VALID"].decode(await bench.read("BANK_VALID"), "LUT")
    expect(not valid >> 1 & 1, "LUT bank 1 of chain 0 valid after an aborted import")
    await bench.write_chain(0, chain_config(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1)))
    error, _ = await bench.commit_write()
    status = await bench.read("COMMIT_STATUS")
    expect(error and bench.regs["COMMIT_STATUS"].decode(status, "REASON") == 3
           and bench.regs["COMMIT_STATUS"].decode(status, "CHAIN") == 0,
           f"commit selecting the aborted bank: pslverr {int(error)}, COMMIT_STATUS {status:#x}")

    # The same import under read backpressure succeeds
    bench.set_axi(ar=0.3, r=0.3, r_latency=30)
    await bench.import_lut(0, 1, identity_lut()[1])
    await bench.commit()
    dut._log.info("slow export, export error, import error and slow import behaved as specified")


# 4. LUT import and the predistorter path

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def lut_import_then_dpd_path(dut):
    """An identity LUT imported under backpressure, then a random LUT, both through the actuator."""
    bench = CaptureBench(dut, seed=305)
    await bench.start()
    bench.set_axi(ar=0.5, r=0.5, r_latency=12)
    await bench.import_lut(0, 1, identity_lut()[1])

    identity = chain_config(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1))
    await bench.record([0], 60000, on_valid=True)
    await bench.start_chain(0, identity, symbols=5)
    await bench.harness.wait_cycles(2000)

    rng = np.random.default_rng(305)
    lut = random_lut(rng)
    await bench.import_lut(0, 0, lut[0])
    full = chain_config(dpd=DpdConfig(bypass=False, lut_bank=0, branch_en=0xFF, cross_d=(1, 2, 0, 3),
                                      cross_e=(2, 0, 3, 1)))
    await bench.write_chain(0, full)
    k1 = await bench.commit()
    bench.tx["entries"].append((k1, full))
    recording = (await bench.collect([0], max_cycles=200000))[0]
    model = bench.transmit_model(recording.first_cycle + 60000)
    expect(np.array_equal(model.y_i[: 6 * k1], model.z_i[: 6 * k1]), "the identity LUT model is not the identity")
    compared = compare_dac(recording, model, bench.tx["strobe0"], label="imported LUTs")
    expect(compared > 3 * (k1 - bench.tx["entries"][0][0]), "the recording ends before the second LUT took effect")
    dut._log.info("%d pairs bit-exact through imported identity and random LUTs", compared)


# 5. Commits against imports

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dr2_commit_during_slow_import(dut):
    """A commit selecting a bank while a slowed import writes it is refused, and the output is unaffected."""
    bench = CaptureBench(dut, seed=306)
    await bench.start()
    fast_axi(bench)
    await bench.import_lut(0, 1, identity_lut()[1])
    first = chain_config(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1))
    await bench.record([0], 60000, on_valid=True)
    await bench.start_chain(0, first, symbols=5)

    bench.set_axi(ar=0.2, r=0.05, r_latency=40)
    lut = random_lut(np.random.default_rng(306))
    await bench.clear_irq()
    error = await bench.start_import(0, 0, expmodel.lut_table_bytes(lut[0]))
    expect(not error, "import into the unselected bank 0 refused")
    second = chain_config(dpd=DpdConfig(bypass=False, lut_bank=0, branch_en=0x3))
    await bench.write_chain(0, second)
    refused = 0
    for _ in range(3):
        await bench.harness.wait_cycles(300)
        busy = bench.regs["IMP_STATUS"].decode(await bench.read("IMP_STATUS"), "BUSY")
        expect(busy, "the import finished before the commit could be tried; slow it further")
        error, _ = await bench.commit_write()
        status = await bench.read("COMMIT_STATUS")
        expect(error and bench.regs["COMMIT_STATUS"].decode(status, "REASON") == 3,
               f"commit during the import: pslverr {int(error)}, COMMIT_STATUS {status:#x}")
        refused += 1
    expect(len(bench.axi.read_log) > 0, "no AR burst was issued before the refused commits")

    outcome = await bench.wait_import()
    expect(outcome == "done", f"slow import ended with {outcome}")
    bench.lut = expmodel.apply_import(bench.lut, 0, expmodel.lut_table_bytes(lut[0]))
    k1 = await bench.commit()
    bench.tx["entries"].append((k1, second))
    recording = (await bench.collect([0], max_cycles=200000))[0]
    model = bench.transmit_model(recording.first_cycle + 60000)
    compared = compare_dac(recording, model, bench.tx["strobe0"], label="DR-2")
    expect(compared > 3 * k1 - 3 * bench.tx["entries"][0][0], "the recording ends before the accepted commit")
    dut._log.info("%d commits refused during the import, %d pairs bit-exact", refused, compared)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def r2_5_commit_before_import_writes(dut):
    """A commit selecting a bank whose import was accepted but has written nothing is refused."""
    bench = CaptureBench(dut, seed=307)
    await bench.start()
    bench.set_axi(ar=1.0, r=1.0, r_latency=3000)
    await bench.clear_irq()
    error = await bench.start_import(0, 1, expmodel.lut_table_bytes(identity_lut()[1]))
    accepted = await bench.cycle_after()
    expect(not error, "import start refused")
    await bench.write_chain(0, chain_config(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1)))
    error, access = await bench.commit_write()
    status = await bench.read("COMMIT_STATUS")
    expect(access + CYCLE0 - accepted < 3000, "the commit came after the first read data could arrive")
    expect(error and bench.regs["COMMIT_STATUS"].decode(status, "REASON") == 3
           and bench.regs["COMMIT_STATUS"].decode(status, "CHAIN") == 0,
           f"commit before any import write: pslverr {int(error)}, COMMIT_STATUS {status:#x}")
    expect(not bench.regs["COMMIT_STATUS"].decode(status, "PENDING"), "the refused commit left a pending struct")
    valid = bench.regs["BANK_VALID"].decode(await bench.read("BANK_VALID"), "LUT")
    expect(not valid & 0b10, "LUT bank 1 valid while its import has written nothing")
    outcome = await bench.wait_import()
    expect(outcome == "done", f"import ended with {outcome}")
    await bench.commit()


# 6. Capture length change while slots are owned

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dr7_length_change_with_owned_slots(dut):
    """A new capture length waits until no slot is held by software or owned by an export."""
    bench = CaptureBench(dut, seed=308)
    await simple_capture_setup(bench, symbols=6)
    captures = {}
    for expected_slot in range(3):
        run = await bench.capture(0)
        model = bench.transmit_model(run.allocation + 2048)
        expected = bench.expected_capture(run, model)
        slot = await bench.check_outcome(run, expected, f"capture {expected_slot}")
        expect(slot == expected_slot, f"capture took slot {slot}, expected {expected_slot}")
        captures[slot] = expected

    bench.set_axi(w=0.12)
    await bench.start_export(1)
    await bench.write("OBS_CAP_LEN", 2)
    await bench.commit()
    # A capture that the marker crosses would be discarded, so let it pass the tap first.
    await bench.harness.wait_cycles(LATENCY + 20)
    free = await bench.slot_free()
    expect(free == 0b1000, f"SLOT_FREE {free:#06b} after the length change request, expected 0b1000")

    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    expected = bench.expected_capture(run, model)
    slot = await bench.check_outcome(run, expected, "capture at the old length")
    expect(slot == 3, f"capture after the length request took slot {slot}, expected 3 at the old length")
    captures[3] = expected
    for slot in (0, 1, 2):
        await bench.release(slot)
    free = await bench.slot_free()
    busy = bench.regs["EXP_STATUS"].decode(await bench.read("EXP_STATUS"), "BUSY")
    expect(busy, "the slow export ended before the slots were released, so the test held nothing")
    expect(free == 0b0101, f"SLOT_FREE {free:#06b} with slot 1 exported and slot 3 held, expected 0b0101")

    outcome = await bench.wait_export()
    expect(outcome == "done", f"export of slot 1 ended with {outcome}")
    bench.check_host(captures[1], 0, label="old slot 1")
    free = await bench.slot_free()
    expect(free == 0b0111, f"SLOT_FREE {free:#06b} with slot 3 still held, expected 0b0111")

    fast_axi(bench)
    address = HOST_BASE + 0x10_0000
    await bench.export(3, address)
    bench.check_host(captures[3], 0, address, label="old slot 3")
    await bench.release(3)
    await bench.harness.wait_cycles(4)
    free = await bench.slot_free()
    expect(free == 0b0001, f"SLOT_FREE {free:#06b} once every slot was free, expected 0b0001 at 8,192 samples")

    bench.obs = replace(bench.obs, cap_len=2)
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 8192)
    expected = bench.expected_capture(run, model)
    slot = await bench.check_outcome(run, expected, "capture at 8,192 samples")
    expect(slot == 0, f"capture at the new length took slot {slot}")
    address = HOST_BASE + 0x20_0000
    await bench.export(0, address)
    bench.check_host(expected, 2, address, label="new slot 0")


# 7. Reset in mid-capture and mid-export

async def reset_mid_capture(bench):
    """Reset inside a capture window, then read CAP_STATUS with its setup phase in the first clock."""
    await bench.start_capture(0)
    await bench.harness.wait_cycles(400)
    await bench.harness.reset(6)
    bench.note_reset()
    status, error = await bench.apb.read(bench.regs["CAP_STATUS"].address())
    expect(not error, "CAP_STATUS read in the first clock after reset got pslverr")
    expect(status == 0xF000, f"CAP_STATUS {status:#x} right after a reset in mid-capture, expected idle with "
                             "every slot free")
    expect(int(bench.dut.irq.value) == 0, "irq high after reset")

    # With the reset configuration every chain is off, so the reference is zero and the loopback,
    # which has no noise or drops here, gives zeros with valid high. The receiver model is not
    # reset, so its start stamp belongs to the old tb_cycle count and is moved out of the way.
    bench.obs = ObsConfig()
    bench.tx["entries"] = []
    bench.feedback_first = -(1 << 30)


async def zero_capture(bench, label):
    run = await bench.start_capture(0)
    await bench.wait_capture(run)
    model = bench.transmit_model(run.allocation + 2048)
    expected = bench.expected_capture(run, model)
    expect(not expected.ref_words.any() and not expected.fb_words.any(), "the model capture after reset is not zero")
    slot = await bench.check_outcome(run, expected, label)
    expect(slot == 0, f"{label} took slot {slot}")
    return expected


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_capture_and_export(dut):
    """Resets during a capture and during an export, each followed by an access in the first clock."""
    bench = CaptureBench(dut, seed=309)
    await simple_capture_setup(bench)
    await reset_mid_capture(bench)

    expected = await zero_capture(bench, "capture after reset")

    bench.set_axi(w=0.2)
    bench.monitor.clear()
    await bench.start_export(0)
    await bench.harness.wait_cycles(200)
    expect(len(bench.monitor.w) > 0, "no W beat before the reset, so the reset did not hit an export")
    await bench.harness.reset(6)
    bench.note_reset()
    bench.monitor.clear()
    error = await bench.apb.write(bench.regs["EXP_START"].address(),
                                  bench.regs["EXP_START"].encode(slot=0, ref=1, fb=1))
    expect(not error, "EXP_START in the first clock after reset got pslverr")
    await bench.harness.wait_cycles(50)
    raw = await bench.read("IRQ_RAW")
    expect(raw >> IRQ_BITS["exp_error"] & 1, f"IRQ_RAW {raw:#x}: an export of a slot freed by reset was not refused")
    exp_status = await bench.read("EXP_STATUS")
    busy = bench.regs["EXP_STATUS"].decode(exp_status, "BUSY")
    expect(bench.regs["EXP_STATUS"].decode(exp_status, "REFUSED"), f"EXP_STATUS {exp_status:#x} after a refused start")
    expect(not busy and not bench.monitor.aw and not bench.monitor.w,
           f"export after reset: busy {busy}, {len(bench.monitor.aw)} AW, {len(bench.monitor.w)} W")
    free = await bench.slot_free()
    expect(free == 0xF, f"SLOT_FREE {free:#x} after a reset in mid-export")

    # The block works normally again
    fast_axi(bench)
    await zero_capture(bench, "second capture after reset")
    await bench.export(0)
    bench.check_host(expected, 0, label="export after reset")
    exp_status = await bench.read("EXP_STATUS")
    expect(not bench.regs["EXP_STATUS"].decode(exp_status, "REFUSED"),
           f"EXP_STATUS {exp_status:#x} after an export that moved data")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reference_after_reset_is_zero(dut):
    """A capture started in the first clocks after reset sees a zero reference on a disabled chain."""
    bench = CaptureBench(dut, seed=312)
    await simple_capture_setup(bench)
    await reset_mid_capture(bench)
    await zero_capture(bench, "capture in the first clocks after reset")


# 8. Screening and the commit marker

async def screened_capture(bench, label, expect_fail=True):
    run = await bench.capture(0)
    model = bench.transmit_model(run.allocation + 2048)
    expected = bench.expected_capture(run, model)
    expect(expected.screening.fail == expect_fail, f"{label}: the model gives fail {expected.screening.fail}")
    slot = await bench.check_outcome(run, expected, label)
    raw = await bench.read("IRQ_RAW")
    expect(bool(raw >> IRQ_BITS["cap_fail"] & 1) == expect_fail, f"{label}: IRQ_RAW {raw:#x}")
    await bench.export(slot)
    bench.check_host(expected, 0, label=label)
    await bench.release(slot)
    await bench.clear_irq()
    return expected.screening


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def screening_saturated_dropped_flatline(dut):
    """Saturated, dropped and flatlined captures fail with the model's counts, and their marks are exported."""
    bench = CaptureBench(dut, seed=310)
    obs = ObsConfig(flat_len=64, sat_limit=0, drop_limit=0, ratio_lo=0, ratio_hi=0xFFFF)
    await simple_capture_setup(bench, obs=obs, symbols=4)

    await bench.start_loopback(Loopback(delay=5, gain=complex(30000, 0), shift=15))
    saturated = await screened_capture(bench, "saturated")
    expect(saturated.sat_count > 0 and saturated.drop_count == 0 and not saturated.flat,
           f"saturated case: {saturated}")

    drops = np.zeros(257, dtype=np.int64)
    drops[[3, 100, 101, 200]] = 1
    await bench.start_loopback(Loopback(delay=5, gain=complex(12000, 0), shift=16, drops=drops))
    dropped = await screened_capture(bench, "dropped")
    expect(dropped.drop_count > 0 and dropped.sat_count == 0 and not dropped.flat, f"dropped case: {dropped}")

    rng = np.random.default_rng(310)
    words = np.zeros((3000, 5), dtype=np.int64)
    words[:, :4] = rng.integers(-4000, 4000, size=(3000, 4))
    words[:, 4] = 1
    words[400:440, :4] = (77, -5, 77, -5)
    await bench.start_file_feedback(FileFeedback(words))
    flat = await screened_capture(bench, "flatline")
    expect(flat.flat and flat.sat_count == 0 and flat.drop_count == 0, f"flatline case: {flat}")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commit_marker_discards_capture(dut):
    """A commit marker crossing the reference tap discards the capture, which is retried under the new setting."""
    bench = CaptureBench(dut, seed=311)
    obs = ObsConfig(settle=50, flat_len=64, ratio_lo=0, ratio_hi=0xFFFF, sat_limit=0xFFFF, drop_limit=0xFFFF,
                    dc_shift=3)
    await simple_capture_setup(bench, obs=obs, chain=1, loop=Loopback(delay=11, gain=complex(14000, -3000)),
                               symbols=3)

    changed = chain_config(gain=11000)
    await bench.write_chain(1, changed)
    error, access = await bench.commit_write()
    expect(not error, "gain commit refused")
    run = await bench.start_capture(1)
    await bench.wait_capture(run)
    k1 = await bench.read("COMMIT_STAMP")
    expect(k1 == bench.expected_stamp(access), f"gain commit at strobe {k1}, expected {bench.expected_stamp(access)}")
    bench.last_stamp = k1
    bench.tx["entries"].append((k1, changed))
    marker_at_tap = bench.marker_stamp(k1) + REF_TAP_LATENCY
    pair = marker_at_tap - (run.allocation + 1)
    expect(0 <= pair < 1024, f"the marker reaches the tap at window pair {pair}, outside the window")
    expect(run.discards >= 1, f"no discard seen (CAP_STATUS {run.status:#x})")

    model = bench.transmit_model(marker_at_tap + 4000)
    slot = bench.status_field(run.status, "SLOT")
    await bench.export(slot)
    host = expmodel.words_from_image(bench.axi.read_bytes(expmodel.aligned(HOST_BASE), 2 * 4 * 2048))
    earliest = run.allocation + pair + 4
    matches = []
    for retry in range(earliest, earliest + 24):
        expected = bench.expected_capture(run, model, allocation=retry)
        if np.array_equal(host, np.concatenate([expected.ref_words, expected.fb_words])):
            matches.append((retry, expected))
    expect(matches, f"the exported capture matches no retry allocation from cycle {earliest} on")
    retry, expected = matches[0]
    await bench.check_outcome(run, expected, "retried capture")
    expect(retry + 1 > marker_at_tap, "the retried window starts before the marker")
    dut._log.info("marker at window pair %d, retry allocated %d clocks after the earliest allowed cycle",
                  pair, retry - earliest)
