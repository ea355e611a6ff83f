"""Closed-loop bench: chain setup, jobs through ADAPT_JOB, the coefficient store and the figures."""

from dataclasses import dataclass, replace

import numpy as np
from scipy import signal

from cases import adapt_two_carrier as case
from dfe_env import Dfe, DfeTestError, Stream, compare_dac, expect, schedule_from
from mtp_harness import Recording
from mtp_model import LATENCY, cfr, coef, pa
from mtp_model.coef import Cause, End, from_bits
from pa_loop import BLOCK, LOOP_DELAY_CLOCKS, PaLoop, log_samples
from tb_top_cfr import import_pulse

MAX_JOB_CLOCKS = 600_000
POLL_CLOCKS = 2048
LOG_CLOCKS = 16384
PLAYER_SAMPLES = 61440
MODEL_MARGIN_STROBES = 1000
SETTLE_CLOCKS = 1024


def start_lut():
    """Both banks as the identity coefficient set gives them: unity on branch 0, zero elsewhere."""
    table = coef.lut_from_coefs(coef.identity_set(), case.ORDERS)
    return np.stack([table, table])


@dataclass
class JobResult:
    chain: int
    end: End
    cause: Cause
    nmse: float
    cycles: int
    status: dict

    def __str__(self):
        cause = f" {self.cause.name}" if self.end == End.REJECT else ""
        where = f", lag {self.status['lag']} phase {self.status['phase']}" if "lag" in self.status else ""
        return f"{self.end.name}{cause} (nmse {self.nmse:.3e}, {self.cycles} clocks{where})"


class AdaptBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.dfe = Dfe(dut, seed=seed)
        self.regs = self.dfe.regs
        self.harness = self.dfe.harness
        self.loop = PaLoop(dut, seed=seed + 1000, chains=self.dfe.chains)
        self.seed = seed
        self.pulse = case.pulse()
        self.config = {}
        self.streams = {}
        self.k0 = None
        self.strobe0 = None
        self.jobs_seen = {}

    # Setup

    async def start(self, chains=(0,), adapt=True, noise_power=0.0, observation=None, keep_axi=False):
        await self.dfe.start()
        await self.loop.start(self.harness)
        await self.configure(chains, adapt, noise_power, observation)
        # The AXI memory runs in Python every clock. Once the tables are in, we stop it to
        # save simulation time, unless the test exports.
        if not keep_axi:
            self.harness.axi.stop()

    async def configure(self, chains=(0,), adapt=True, noise_power=0.0, observation=None):
        """Tables, observation, carriers and adaptation after a reset, ending with one commit."""
        dfe = self.dfe
        await self.load_tables(chains)
        await self.write_observation(noise_power=noise_power, **(observation or {}))
        slots = case.carriers(self.seed)
        flat = []
        for chain in chains:
            self.streams[chain] = [
                Stream(2 * chain + index, slots[index], np.zeros(PLAYER_SAMPLES, dtype=np.int64))
                for index in range(2)
            ]
            flat += self.streams[chain]
        await dfe.load_streams(flat)
        for chain in chains:
            self.config[chain] = case.config()
            await dfe.write_chain(chain, self.config[chain])
            await self.write_adapt(chain, enable=adapt)
        await self.harness.start_players([s.port for s in flat], repeat=True)
        self.k0 = await dfe.commit()
        self.strobe0 = dfe.first_accept(flat[0].port) - 3 * self.k0
        for chain in chains:
            self.jobs_seen[chain] = self.field(await dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
        # Let the DAC output start and come back through the loop before any capture, so no
        # capture sees the zeros ahead of the first sample as a flatline.
        settled = self.strobe0 + 3 * self.k0 + LATENCY + LOOP_DELAY_CLOCKS + SETTLE_CLOCKS
        await self.harness.wait_cycles(max(settled - self.harness.cycle(), 1))
        self.early_jobs = await self.quiesce(chains)

    async def quiesce(self, chains):
        """Wait until no job runs or waits, and take every chain's job count from there.

        Returns the jobs that ended without a request since the counts were last taken.
        """
        waited = 0
        while True:
            word = await self.dfe.read("ADAPT_STATUS")
            if not (self.field(word, "ADAPT_STATUS", "BUSY") or self.field(word, "ADAPT_STATUS", "QUEUED")):
                break
            if waited >= MAX_JOB_CLOCKS:
                raise DfeTestError(f"a job is still running {waited} clocks after the setup (ADAPT_STATUS {word:#x})")
            await self.harness.wait_cycles(POLL_CLOCKS)
            waited += POLL_CLOCKS
        early = {}
        for chain in chains:
            jobs = self.field(await self.dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
            early[chain] = (jobs - self.jobs_seen[chain]) & 0xFFFF
            self.jobs_seen[chain] = jobs
        return early

    async def load_tables(self, chains):
        """Pulse bank 1 and the LUT of the identity set in both banks, bank 0 selected."""
        dfe = self.dfe
        lut = start_lut()
        for chain in chains:
            await import_pulse(dfe, chain, 1, self.pulse)
            await dfe.import_lut(chain, 1, lut[1])
        for chain in chains:
            await dfe.write("CH_DPD_CTRL", self.regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), chain)
        await dfe.commit()
        for chain in chains:
            await dfe.import_lut(chain, 0, lut[0])

    async def write_observation(self, noise_power=0.0, sat_limit=16, drop_limit=16, flat_len=case.FLAT_LEN,
                                lag_range=case.LAG_RANGE, conf=case.CONF_THRESHOLD):
        dfe = self.dfe
        await dfe.write("OBS_SETTLE", 0)
        await dfe.write("OBS_CAP_LEN", 0)
        await dfe.write("OBS_FLAT_LEN", flat_len)
        await dfe.write("OBS_SAT_LIMIT", sat_limit)
        await dfe.write("OBS_DROP_LIMIT", drop_limit)
        await dfe.write("OBS_RATIO", self.regs["OBS_RATIO"].encode(lo=case.RATIO_LO, hi=case.RATIO_HI))
        await dfe.write("OBS_DC", 0)
        await dfe.write("ADAPT_LAG_RANGE", lag_range)
        await dfe.write("ADAPT_CONF_THRESHOLD", conf)
        await dfe.write("ADAPT_PIVOT_THRESHOLD", case.PIVOT_THRESHOLD)
        await dfe.write("ADAPT_LAMBDA", case.LAMBDA)
        await dfe.write("ADAPT_NOISE_POWER", coef.bits(np.float32(noise_power)))

    async def write_adapt(self, chain, enable=True, mu=case.MU, interval=case.INTERVAL_NEVER):
        dfe = self.dfe
        await dfe.write("CH_ADAPT_CTRL", self.regs["CH_ADAPT_CTRL"].encode(enable=int(enable), mu=mu), chain)
        await dfe.write("CH_ADAPT_INTERVAL", interval, chain)
        await dfe.write("CH_ADAPT_ORDER", case.order_word(), chain)

    async def finish(self):
        late = int(self.dut.tb_loop_late.value)
        expect(late == 0, f"{late} PA loop blocks were answered late and played as dropped clocks")

    # Registers

    def field(self, word, register, name):
        return self.regs[register].decode(word, name)

    async def status(self, chain=0):
        word = await self.dfe.read("CH_ADAPT_STATUS", chain)
        names = ("FROZEN", "HOLD", "BASELINE", "TRIAL", "ACTIVE_BANK", "GOOD_BANK", "REJECTS", "CAUSE", "END")
        return {name.lower(): self.field(word, "CH_ADAPT_STATUS", name) for name in names}

    async def counts(self, chain=0):
        count = await self.dfe.read("CH_ADAPT_COUNT", chain)
        rejects = await self.dfe.read("CH_ADAPT_REJECTS", chain)
        return {
            "jobs": self.field(count, "CH_ADAPT_COUNT", "JOBS"),
            "updates": self.field(count, "CH_ADAPT_COUNT", "UPDATES"),
            "rejects": self.field(rejects, "CH_ADAPT_REJECTS", "REJECTS"),
            "aborts": self.field(rejects, "CH_ADAPT_REJECTS", "ABORTS"),
        }

    async def irq_raw(self):
        return await self.dfe.read("IRQ_RAW")

    async def coefficients(self, chain, trial):
        """The 24 complex singles of one set of the coefficient store."""
        out = np.zeros((coef.MAX_COEFS, 2), dtype=np.float32)
        for index in range(coef.MAX_COEFS):
            select = self.regs["ADAPT_COEF_SEL"].encode(index=index, set=int(trial), chain=chain)
            await self.dfe.write("ADAPT_COEF_SEL", select)
            out[index, 0] = from_bits(await self.dfe.read("ADAPT_COEF_RE"))
            out[index, 1] = from_bits(await self.dfe.read("ADAPT_COEF_IM"))
        return out

    # Jobs

    async def request(self, chain=0):
        await self.dfe.write("ADAPT_JOB", self.regs["ADAPT_JOB"].encode(chain=chain))

    async def wait_job(self, chain=0, max_clocks=MAX_JOB_CLOCKS):
        """Wait until the chain's job count moves on, then read how the job ended."""
        waited = 0
        while True:
            jobs = self.field(await self.dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
            if jobs != self.jobs_seen[chain]:
                break
            if waited >= max_clocks:
                step = self.field(await self.dfe.read("ADAPT_STATUS"), "ADAPT_STATUS", "STEP")
                raise DfeTestError(f"chain {chain}: no job ended within {max_clocks} clocks (ADAPT_STATUS step {step})")
            await self.harness.wait_cycles(POLL_CLOCKS)
            waited += POLL_CLOCKS
        expect((jobs - self.jobs_seen[chain]) & 0xFFFF == 1, f"chain {chain}: {jobs - self.jobs_seen[chain]} jobs "
               f"ended between two polls {POLL_CLOCKS} clocks apart")
        self.jobs_seen[chain] = jobs
        status = await self.status(chain)
        nmse = float(from_bits(await self.dfe.read("CH_ADAPT_NMSE", chain)))
        cycles = await self.dfe.read("ADAPT_CYCLES")
        status["baseline_nmse"] = from_bits(await self.dfe.read("CH_ADAPT_BASELINE", chain))
        status["lag"] = self.field(await self.dfe.read("ALIGN_LAG"), "ALIGN_LAG", "LAG")
        phase = self.field(await self.dfe.read("ALIGN_PHASE"), "ALIGN_PHASE", "PHASE")
        status["phase"] = phase - 128 if phase >= 64 else phase
        return JobResult(chain, End(status["end"]), Cause(status["cause"]), nmse, cycles, status)

    async def job(self, chain=0, max_clocks=MAX_JOB_CLOCKS):
        await self.request(chain)
        return await self.wait_job(chain, max_clocks)

    @staticmethod
    def replay_judge(results, orders=case.ORDERS):
        """Ends that the coefficient manager model gives for the NMSE values the jobs reported.

        With ADAPT_NOISE_POWER at 0 every sigma is 0, so the reported NMSE decides the judging
        alone. Returns the expected ends and the model's baseline mean after each job.
        """
        model = coef.CoefModel()
        expected = []
        for result in results:
            verdict = model.judge(0, result.nmse, 0.0, 2048, coef.SCATTER_RESET)
            if verdict == coef.Verdict.MEASURE:
                end = (End.MEASURE, Cause.NONE)
            elif verdict == coef.Verdict.HOLD:
                end = (End.HOLD, Cause.NONE)
            elif verdict == coef.Verdict.ROLLBACK:
                end = (End.REJECT, Cause.ROLLBACK)
            elif verdict == coef.Verdict.CAPTURE:
                end = (End.REJECT, Cause.CAPTURE)
            else:
                end = (End.UPDATE, Cause.NONE)
            if end[0] == End.UPDATE:
                model.update(0, np.zeros((coef.MAX_COEFS, 2), dtype=np.float32), case.MU, orders)
            model.end(0, end[0], end[1])
            state = model.chains[0]
            baseline = state.baseline.mean() if state.baseline is not None else None
            expected.append((end, baseline))
        return expected

    # Figures

    async def capture_log(self, clocks=LOG_CLOCKS):
        entry = self.loop.log(clocks)
        await self.harness.wait_cycles(clocks + 2 * BLOCK)
        expect(self.loop.complete(entry, self.loop.clock), "the PA loop stopped answering blocks")
        return entry

    async def aclr(self, clocks=LOG_CLOCKS):
        entry = await self.capture_log(clocks)
        dac, clean = log_samples(entry)
        value, sides = pa.aclr_db(clean, case.CARRIERS)
        return value, sides, entry

    def model(self, chain, bank, lut_bank_table, strobes):
        """Chain model up to the given strobe, with one LUT bank on air throughout."""
        lut = start_lut()
        lut[bank] = lut_bank_table
        config = replace(self.config[chain], dpd=replace(self.config[chain].dpd, lut_bank=bank))
        schedule = schedule_from([(self.k0, config)])
        carriers = []
        for stream in self.streams[chain]:
            repeats = -(-strobes // PLAYER_SAMPLES) + 1
            tiled = Stream(stream.port, np.tile(stream.samples, repeats), np.zeros(repeats * PLAYER_SAMPLES, dtype=np.int64))
            active = np.arange(strobes) >= self.k0
            values, _ = tiled.per_strobe(active)
            carriers.append(values)
        return cfr.run_chain_cfr(carriers, schedule, np.stack([np.zeros(255), self.pulse]), lut=lut).chain

    def recording(self, entry):
        dac, _ = log_samples(entry)
        pairs = dac.reshape(-1, 2)
        count = len(pairs)
        return Recording(
            first_cycle=entry["first_cycle"], rst_n=np.ones(count, dtype=np.int64),
            valid=np.concatenate(entry["valid"]).astype(np.int64),
            i0=pairs[:, 0].real.astype(np.int64), q0=pairs[:, 0].imag.astype(np.int64),
            i1=pairs[:, 1].real.astype(np.int64), q1=pairs[:, 1].imag.astype(np.int64),
        )

    async def check_lut_on_air(self, chain, entry, label, identity=False):
        """The logged DAC output equals the transmit model with the LUT converted from the store.

        With identity set the model uses the imported identity LUT in the configured bank.
        """
        if identity:
            status = {"active_bank": self.config[chain].dpd.lut_bank, "trial": 0}
            table = start_lut()[0]
        else:
            status = await self.status(chain)
            coefs = await self.coefficients(chain, bool(status["trial"]))
            table = coef.lut_from_coefs(coefs, case.ORDERS)
        recording = self.recording(entry)
        last_cycle = recording.first_cycle + len(recording.valid)
        # The CFR looks ahead, so the model runs well past the window.
        strobes = (last_cycle - self.strobe0 - LATENCY) // 3 + MODEL_MARGIN_STROBES
        model = self.model(chain, status["active_bank"], table, strobes)
        try:
            compared = compare_dac(recording, model, self.strobe0, label=label)
        except DfeTestError as error:
            raise DfeTestError(f"{error}; the recording matches the model best "
                               f"{self.offset_to_model(recording, model)} clocks later (k0 {self.k0})") from None
        return compared, model, status

    def offset_to_model(self, recording, model):
        """Clock offset at which the recorded DAC output correlates best with the model."""
        got = recording.i0 + 1j * recording.q0
        words = model.pairs
        wanted = words[:, 0] + 1j * words[:, 1]
        first = recording.first_cycle - self.strobe0 - LATENCY
        low = max(first - 4096, 0)
        segment = wanted[low : first + len(got) + 4096]
        if len(segment) < len(got):
            return None
        score = np.abs(signal.correlate(segment, got, mode="valid", method="fft"))
        return int(low + np.argmax(score) - first)

    def true_nmse(self, entry, model):
        """NMSE of the clean PA output against the predistorter input, in dB."""
        dac, clean = log_samples(entry)
        first_pair = entry["first_cycle"] - self.strobe0 - LATENCY
        j = 2 * first_pair + np.arange(len(clean))
        reference = model.z_i[j] + 1j * model.z_q[j]
        return pa.nmse_delay_db(reference[8:], clean[8:])
