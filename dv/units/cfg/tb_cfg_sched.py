"""Directed cocotb tests of the job scheduler and the adaptation registers of mtp_cfg.

The observation path, the capture memory and the coefficient manager are small Python
stand-ins. Expected values follow the configuration unit specification (sections Job
scheduler, Adaptation registers, Coefficient manager and LUT banks)."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cfg_model import parse_header

CLOCK_PS = 2712
TICK = 16

# Bit fields, most significant first
CMD_FIELDS = [("cap_start", 1), ("cap_chain", 2), ("slot_release", 1), ("slot_release_idx", 2),
              ("exp_start", 1), ("exp_slot", 2), ("exp_ref", 1), ("exp_fb", 1), ("exp_addr", 40),
              ("imp_start", 1), ("imp_target", 2), ("imp_chain", 2), ("imp_bank", 1),
              ("imp_addr", 40)]
STATUS_FIELDS = [("cap_busy", 1), ("cap_done", 1), ("cap_fail", 1), ("cap_discard", 1),
                 ("cap_slot", 2), ("cap_sat_count", 16), ("cap_drop_count", 16),
                 ("cap_ref_power", 48), ("cap_fb_power", 48), ("cap_flat", 1), ("slot_free", 4),
                 ("exp_busy", 1), ("exp_done", 1), ("exp_error", 1), ("exp_refused", 1),
                 ("imp_busy", 1), ("imp_done", 1), ("imp_error", 1)]
JOB_FIELDS = [("chain", 2), ("slot", 2), ("cap_len", 2), ("software", 1), ("cap_fail", 1)]
COEF_STATUS_FIELDS = [("frozen", 1), ("hold", 1), ("baseline", 1), ("trial", 1),
                      ("active_bank", 1), ("good_bank", 1), ("rejects", 2), ("last_cause", 3),
                      ("last_end", 3), ("jobs", 16), ("updates", 16), ("reject_total", 16),
                      ("aborts", 16), ("nmse", 32), ("baseline_nmse", 32)]
ALIGN_FIELDS = [("chain", 2), ("slot", 2), ("aborted", 1), ("cause", 3), ("lag", 10),
                ("lag_end", 10), ("phase", 7), ("conf", 16), ("conf_end", 16), ("syu_re", 48),
                ("syu_im", 48), ("suu", 48), ("syy", 48), ("count", 14)]
NMSE_FIELDS = [("aborted", 1), ("nmse", 32), ("sigma", 32), ("gain_im", 32), ("gain_re", 32)]
END_REJECT = 1
END_UPDATE = 0


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


class Env:
    """APB requester, observation and capture stand-in, and a coefficient manager stand-in."""

    def __init__(self, dut, seed=1, capture_clocks=300, job_clocks=500):
        self.dut = dut
        self.rng = random.Random(seed)
        self.regs = parse_header()
        self.chains = int(dut.NumChains.value)
        self.cycle = 0
        self.capture_clocks = capture_clocks
        self.job_clocks = job_clocks
        self.eff_len = 0
        self.slot_free = 0xF
        self.cap_busy = False
        self.cap_end = None
        self.cap_chain = 0
        self.cap_outcome = "done"
        self.starts = []
        self.jobs = []
        self.job_ends = []
        self.job = None
        self.job_ready = True
        self.coef_status = [dict() for _ in range(4)]
        self.pulses = {}
        self.pa_status = 0
        self.in_reset = False
        self.apb = None
        self.watch = []
        self.has_job_abort = hasattr(dut, "job_abort")

    # Register map

    def addr(self, name, chain=0):
        reg = self.regs[name]
        return reg["offset"] + chain * reg["stride"]

    def encode(self, name, **fields):
        word = 0
        for field, value in fields.items():
            info = self.regs[name]["fields"][field.upper()]
            word |= (value << info["shift"]) & info["mask"]
        return word

    def decode(self, name, word, field):
        info = self.regs[name]["fields"][field.upper()]
        return (word & info["mask"]) >> info["shift"]

    # Clock

    async def start(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "events",
                     "cmd_status", "pa_status", "pa_fault_set", "eff_len", "job_ready",
                     "job_end_valid", "job_end_chain", "job_end", "job_busy", "job_chain",
                     "job_step", "coef_status", "coef_rd_data", "align_result_valid",
                     "align_result", "nmse_done", "nmse_result", "lut_bank_own", "lut_bank_sel",
                     "lut_bank_writeback", "lut_write_begin", "lut_write_end"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await self.reset(3)
        # A commit that starts adaptation on an invalid LUT bank is refused, and bank 0 is
        # selected from reset, so no import can fill it. We mark it valid through the
        # manager's write-end input instead.
        self.pulse(lut_write_end=sum(1 << (2 * chain) for chain in range(self.chains)))
        await self.cycles(1)

    async def reset(self, cycles):
        self.in_reset = True
        self.cap_busy = False
        self.cap_end = None
        self.job = None
        self.slot_free = 0xF
        self.eff_len = 0
        for _ in range(cycles):
            await self.tick()
        self.in_reset = False

    def pulse(self, **values):
        self.pulses.update(values)

    async def tick(self):
        """One clock: drive inputs after the falling edge, sample outputs before the rising one."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(not self.in_reset)
        status = {"slot_free": self.slot_free, "cap_busy": int(self.cap_busy)}
        pulses, self.pulses = self.pulses, {}

        # Capture outcome of the stand-in observation path
        if self.cap_end is not None and self.cycle == self.cap_end:
            if self.cap_outcome == "noslot":
                status.update(cap_fail=1)
            else:
                slot = (self.slot_free & -self.slot_free).bit_length() - 1
                self.slot_free &= ~(1 << slot)
                status.update(cap_done=1, cap_slot=slot, cap_fail=int(self.cap_outcome == "fail"))
            status["cap_busy"] = 1
            self.cap_busy = False
            self.cap_end = None
        status.update({k: v for k, v in pulses.items() if k in dict(STATUS_FIELDS)})
        dut.cmd_status.value = pack(STATUS_FIELDS, status)
        dut.eff_len.value = self.eff_len
        dut.pa_status.value = self.pa_status
        dut.coef_status.value = sum(pack(COEF_STATUS_FIELDS, self.coef_status[c]) << (142 * c)
                                    for c in range(self.chains))

        # Coefficient manager stand-in, one job at a time
        end = self.job is not None and self.cycle >= self.job["end"]
        dut.job_end_valid.value = int(end)
        dut.job_busy.value = int(self.job is not None)
        if self.job is not None:
            dut.job_chain.value = self.job["chain"]
            dut.job_step.value = 1
        else:
            dut.job_step.value = 0
        if end:
            dut.job_end_chain.value = self.job["chain"]
            dut.job_end.value = self.job.get("end_kind", END_UPDATE)
            self.job_ends.append((self.cycle, self.job["chain"]))
            self.slot_free |= 1 << self.job["slot"]
            self.job = None
        ready = self.job_ready and self.job is None and not end
        dut.job_ready.value = int(ready)
        for name in ("align_result_valid", "nmse_done", "lut_bank_writeback", "lut_write_begin",
                     "lut_write_end"):
            getattr(dut, name).value = pulses.get(name, 0)
        if "align_result" in pulses:
            dut.align_result.value = pulses["align_result"]
        if "nmse_result" in pulses:
            dut.nmse_result.value = pulses["nmse_result"]
        for name in ("lut_bank_own", "lut_bank_sel", "coef_rd_data"):
            if name in pulses:
                getattr(dut, name).value = pulses[name]

        # APB
        self.drive_apb()

        await ReadOnly()
        if not self.in_reset:
            self.sample(ready)
        self.cycle += 1

    def drive_apb(self):
        dut = self.dut
        req = self.apb
        if req is None:
            dut.psel.value = 0
            dut.penable.value = 0
            return
        dut.psel.value = 1
        dut.penable.value = int(req["phase"] == "access")
        dut.paddr.value = req["addr"]
        dut.pwrite.value = req["write"]
        dut.pwdata.value = req["data"]
        dut.pstrb.value = 0xF

    def sample(self, job_ready):
        dut = self.dut
        cmd = unpack(CMD_FIELDS, int(dut.cmd.value))
        if cmd["cap_start"]:
            self.starts.append((self.cycle, cmd["cap_chain"]))
            if not self.cap_busy:
                self.cap_busy = True
                self.cap_chain = cmd["cap_chain"]
                self.cap_end = self.cycle + self.capture_clocks
        if int(dut.job_valid.value) and job_ready:
            job = unpack(JOB_FIELDS, int(dut.job.value))
            job["abort"] = int(dut.job_abort.value) if self.has_job_abort else 0
            job["cycle"] = self.cycle
            job["end"] = self.cycle + self.job_clocks
            self.jobs.append(job)
            self.job = job
        for watch in self.watch:
            watch(self.cycle)
        req = self.apb
        if req is not None:
            if req["phase"] == "access" and int(dut.pready.value):
                req["rdata"] = int(dut.prdata.value)
                req["error"] = int(dut.pslverr.value)
                req["cycle"] = self.cycle
                req["done"] = True
                self.apb = None
            elif req["phase"] == "setup":
                req["phase"] = "access"

    async def transfer(self, write, addr, data=0):
        req = {"write": write, "addr": addr, "data": data, "phase": "setup", "done": False}
        while self.apb is not None:
            await self.tick()
        self.apb = req
        while not req["done"]:
            await self.tick()
        return req

    async def write(self, name, data, chain=0):
        req = await self.transfer(1, self.addr(name, chain), data)
        return req["error"]

    async def read(self, name, chain=0):
        req = await self.transfer(0, self.addr(name, chain))
        assert req["error"] == 0, f"{name} read error"
        return req["rdata"]

    async def cycles(self, count):
        for _ in range(count):
            await self.tick()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        assert condition(), f"cycle {self.cycle}: watchdog of {limit} clocks waiting for {what}"

    async def commit(self):
        assert await self.write("COMMIT", 1) == 0, "commit refused"
        await self.cycles(6)

    async def setup_chain(self, chain, interval, orders=(1, 0, 0, 0, 0, 0, 0, 0), adapt=1):
        order = sum(o << (3 * b) for b, o in enumerate(orders))
        assert await self.write("CH_ADAPT_ORDER", order, chain) == 0
        assert await self.write("CH_ADAPT_INTERVAL", interval, chain) == 0
        assert await self.write("CH_ADAPT_CTRL", self.encode("CH_ADAPT_CTRL", enable=adapt, mu=64),
                                chain) == 0
        assert await self.write("CH_CTRL", 1, chain) == 0


def gaps_ok(env, interval):
    """A chain's next capture starts no earlier than 16 (interval - 1) + 3 clocks after its job
    end, and no later than 16 (interval - 1) + 18 when nothing else held the observation path."""
    low = TICK * (interval - 1) + 3
    high = TICK * (interval - 1) + 18
    checked = 0
    for end_cycle, chain in env.job_ends:
        later = [s for s, c in env.starts if c == chain and s > end_cycle]
        if not later:
            continue
        gap = later[0] - end_cycle
        assert gap >= low, f"chain {chain} restarted {gap} clocks after its job end"
        busy = [s for s, c in env.starts if c != chain and end_cycle - env.capture_clocks < s < later[0]]
        queued = [j for j in env.jobs if j["cycle"] > end_cycle and j["cycle"] < later[0]]
        if not busy and not queued:
            assert gap <= high, f"chain {chain} restarted {gap} clocks after its job end"
            checked += 1
    return checked


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def round_robin_and_interval(dut):
    """Due chains are captured in round robin, one job queued, and each waits its interval."""
    env = Env(dut, capture_clocks=200, job_clocks=700)
    await env.start()
    chains = env.chains
    interval = 40
    markers = []
    env.watch.append(lambda cycle: markers.append(cycle) if int(dut.marker.value) else None)
    for chain in range(chains):
        await env.setup_chain(chain, interval)
    await env.commit()
    await env.wait_for(lambda: len(env.job_ends) >= 3 * chains, 40000, "three rounds of jobs")

    # The enabling commit loads every timer, so the first capture waits the interval
    first = env.starts[0][0] - markers[0]
    low, high = TICK * (interval - 1) + 3, TICK * (interval - 1) + 18
    assert low <= first <= high, f"first capture {first} clocks after the enabling marker"

    order = [c for _, c in env.starts]
    assert order[:chains] == list(range(chains)), f"first round {order[:chains]}"
    assert all(job["chain"] == c for job, (_, c) in zip(env.jobs, env.starts)), "job chain"
    assert all(job["software"] == 0 and job["cap_fail"] == 0 for job in env.jobs)
    checked = gaps_ok(env, interval)
    if chains == 1:
        assert checked >= 2, "no restart was timed against the interval"

    # A capture runs while the manager works on another chain's job, but none while one waits
    if chains > 1:
        overlap = [s for s, _ in env.starts[1:] if any(j["cycle"] < s < j["end"] for j in env.jobs)]
        assert overlap, "no capture ran beside a job"
    for job in env.jobs:
        waits = [s for s, _ in env.starts if s > job["cycle"] - env.capture_clocks and s < job["cycle"]]
        assert len(waits) <= 1

    # ADAPT_CYCLES of the last job, from its capture start to its end
    await env.cycles(3)
    last_end, last_chain = env.job_ends[-1]
    start = max(s for s, c in env.starts if c == last_chain and s < last_end)
    cycles = await env.read("ADAPT_CYCLES")
    assert cycles == last_end - start, f"ADAPT_CYCLES {cycles}, expected {last_end - start}"
    raw = await env.read("IRQ_RAW")
    assert env.decode("IRQ_RAW", raw, "JOB_DONE") == 1
    assert env.decode("IRQ_RAW", raw, "JOB_REJECT") == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def queue_and_status(dut):
    """With the manager busy, exactly one captured job waits and no capture starts meanwhile."""
    env = Env(dut, capture_clocks=100, job_clocks=300)
    await env.start()
    env.job_ready = False
    for chain in range(env.chains):
        await env.setup_chain(chain, 0)
    await env.commit()
    await env.wait_for(lambda: len(env.starts) == 1 and not env.cap_busy, 2000, "first capture")
    await env.cycles(500)
    assert len(env.starts) == 1, f"{len(env.starts)} captures with a job waiting"
    status = await env.read("ADAPT_STATUS")
    assert env.decode("ADAPT_STATUS", status, "QUEUED") == 1
    assert env.decode("ADAPT_STATUS", status, "BUSY") == 0
    env.job_ready = True
    await env.wait_for(lambda: env.job is not None, 100, "job taken")
    status = await env.read("ADAPT_STATUS")
    assert env.decode("ADAPT_STATUS", status, "QUEUED") == 0
    assert env.decode("ADAPT_STATUS", status, "BUSY") == 1
    assert env.decode("ADAPT_STATUS", status, "CHAIN") == env.jobs[0]["chain"]
    await env.wait_for(lambda: len(env.starts) >= 2, env.job_clocks + 100,
                       "next capture after the queue empties")
    if env.chains > 1:
        assert env.starts[1][0] < env.jobs[0]["end"], "no capture beside the running job"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def capture_outcomes(dut):
    """A failed screening becomes a job with cap_fail, a missing slot is retried and no job."""
    env = Env(dut, capture_clocks=80, job_clocks=200)
    await env.start()
    await env.setup_chain(0, 0)
    await env.commit()
    env.cap_outcome = "noslot"
    await env.wait_for(lambda: len(env.starts) >= 3, 2000, "retries after a missing slot")
    assert not env.jobs, "a capture without a slot became a job"
    assert all(c == 0 for _, c in env.starts)
    env.cap_outcome = "fail"
    await env.wait_for(lambda: env.jobs, 2000, "job of a failed capture")
    assert env.jobs[0]["cap_fail"] == 1 and env.jobs[0]["chain"] == 0
    env.cap_outcome = "done"
    await env.wait_for(lambda: len(env.jobs) >= 2, 2000, "job of a passing capture")
    assert env.jobs[1]["cap_fail"] == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def gating(dut):
    """No capture while the lengths differ, with no slot, or for a frozen, holding, faulted or
    badly ordered chain; ADAPT_JOB overrides the hold and the timer."""
    env = Env(dut, capture_clocks=60, job_clocks=100)
    await env.start()
    assert await env.write("OBS_CAP_LEN", 1) == 0
    await env.setup_chain(0, 0)
    await env.commit()
    await env.cycles(300)
    assert not env.starts, "capture started with a new length waiting"
    env.eff_len = 1
    await env.wait_for(lambda: env.starts, 100, "capture at the new length")
    await env.wait_for(lambda: env.jobs and env.jobs[0]["cap_len"] == 1, 500, "job")

    # No free slot
    await env.wait_for(lambda: env.job is None and not env.cap_busy, 1000, "idle")
    env.slot_free = 0
    count = len(env.starts)
    await env.cycles(300)
    assert len(env.starts) == count, "capture started with no free slot"
    env.slot_free = 0xF

    # Frozen, holding, PA fault
    for name, value in (("frozen", 1), ("hold", 1), ("pa", 1)):
        await env.wait_for(lambda: env.job is None and not env.cap_busy, 1000, "idle")
        if name == "pa":
            env.pa_status = 1
        else:
            env.coef_status[0][name] = value
        await env.cycles(2)
        count = len(env.starts)
        await env.cycles(300)
        assert len(env.starts) == count, f"capture started for a {name} chain"
        if name == "hold":
            assert await env.write("ADAPT_JOB", 0) == 0
            await env.wait_for(lambda: len(env.starts) > count, 50, "software job on a holding chain")
            await env.wait_for(lambda: len(env.jobs) and env.jobs[-1]["cycle"] > env.starts[-1][0],
                               500, "software job")
            assert env.jobs[-1]["software"] == 1
        env.coef_status[0] = {}
        env.pa_status = 0

    # Orders summing to 25 or 0 are never captured
    for orders in ((7, 7, 7, 4, 0, 0, 0, 0), (0,) * 8):
        await env.wait_for(lambda: env.job is None and not env.cap_busy, 1000, "idle")
        await env.setup_chain(0, 0, orders)
        await env.commit()
        await env.wait_for(lambda: env.job is None and not env.cap_busy, 1000, "idle")
        count = len(env.starts)
        await env.cycles(300)
        assert len(env.starts) == count, f"capture started for orders {orders}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def software_capture(dut):
    """CAP_START of software passes through while the scheduler is quiet."""
    env = Env(dut, capture_clocks=50)
    await env.start()
    assert await env.write("CAP_START", 1 % env.chains) == 0
    await env.cycles(2)
    assert env.starts == [(env.starts[0][0], 1 % env.chains)], env.starts
    await env.cycles(100)
    assert not env.jobs, "a software capture became a job"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def adaptation_registers(dut):
    """Status, latched results, coefficient read, interrupts, unfreeze, write-back, banks."""
    env = Env(dut)
    await env.start()
    chain = env.chains - 1
    status = {"frozen": 0, "hold": 1, "baseline": 1, "trial": 0, "active_bank": 1, "good_bank": 0,
              "rejects": 2, "last_cause": 4, "last_end": 1, "jobs": 0x1234, "updates": 0x0567,
              "reject_total": 0x89AB, "aborts": 0x0CDE, "nmse": 0x3C23D70A,
              "baseline_nmse": 0x3B449BA6}
    env.coef_status[chain] = status
    await env.cycles(2)
    word = await env.read("CH_ADAPT_STATUS", chain)
    for field, key in (("FROZEN", "frozen"), ("HOLD", "hold"), ("BASELINE", "baseline"),
                       ("TRIAL", "trial"), ("ACTIVE_BANK", "active_bank"),
                       ("GOOD_BANK", "good_bank"), ("REJECTS", "rejects"), ("CAUSE", "last_cause"),
                       ("END", "last_end")):
        assert env.decode("CH_ADAPT_STATUS", word, field) == status[key], field
    assert await env.read("CH_ADAPT_COUNT", chain) == 0x05671234
    assert await env.read("CH_ADAPT_REJECTS", chain) == 0x0CDE89AB
    assert await env.read("CH_ADAPT_NMSE", chain) == 0x3C23D70A
    assert await env.read("CH_ADAPT_BASELINE", chain) == 0x3B449BA6
    assert await env.write("CH_ADAPT_NMSE", 0, chain) == 1, "write to a read-only register"

    # Alignment and gain latched from their pulses
    result = {"chain": chain, "slot": 2, "cause": 3, "lag": 517 % 1024, "lag_end": 300,
              "phase": (-5) & 0x7F, "conf": 2300, "conf_end": 1900, "count": 1000}
    env.pulse(align_result_valid=1, align_result=pack(ALIGN_FIELDS, result))
    env.pulse(nmse_done=1, nmse_result=pack(NMSE_FIELDS, {"gain_re": 0x3F800000,
                                                          "gain_im": 0xBF000000}))
    await env.cycles(2)
    word = await env.read("ALIGN_LAG")
    assert env.decode("ALIGN_LAG", word, "LAG") == result["lag"]
    assert env.decode("ALIGN_LAG", word, "LAG_END") == 300
    word = await env.read("ALIGN_PHASE")
    assert env.decode("ALIGN_PHASE", word, "PHASE") == result["phase"]
    assert env.decode("ALIGN_PHASE", word, "CAUSE") == 3
    assert env.decode("ALIGN_PHASE", word, "CHAIN") == chain
    assert await env.read("ALIGN_CONF") == (1900 << 16) | 2300
    assert await env.read("ALIGN_GAIN_RE") == 0x3F800000
    assert await env.read("ALIGN_GAIN_IM") == 0xBF000000
    env.pulse(nmse_done=1, nmse_result=pack(NMSE_FIELDS, {"aborted": 1, "gain_re": 5}))
    await env.cycles(2)
    assert await env.read("ALIGN_GAIN_RE") == 0x3F800000, "an aborted NMSE result was latched"

    # Coefficient read through the select
    sel = env.encode("ADAPT_COEF_SEL", index=17, set=1, chain=chain)
    assert await env.write("ADAPT_COEF_SEL", sel) == 0
    await env.cycles(1)
    assert int(dut.coef_rd_index.value) == 17 and int(dut.coef_rd_set.value) == 1
    assert int(dut.coef_rd_chain.value) == chain
    env.pulse(coef_rd_data=(0x40490FDB << 32) | 0xC0000000)
    await env.cycles(1)
    assert await env.read("ADAPT_COEF_SEL") == sel
    assert await env.read("ADAPT_COEF_RE") == 0xC0000000
    assert await env.read("ADAPT_COEF_IM") == 0x40490FDB

    # Freeze interrupt on the rising edge, unfreeze pulses
    status["frozen"] = 1
    await env.cycles(3)
    raw = await env.read("IRQ_RAW")
    assert env.decode("IRQ_RAW", raw, "FREEZE") == 1 << chain
    seen = []
    env.watch.append(lambda cycle: seen.append((cycle, int(dut.unfreeze.value))) if int(dut.unfreeze.value) else None)
    req = await env.transfer(1, env.addr("ADAPT_UNFREEZE"), (1 << env.chains) - 1)
    await env.cycles(3)
    assert seen == [(req["cycle"] + 1, (1 << env.chains) - 1)], f"unfreeze pulses {seen}"

    # Write-back of the manager's bank into the shadow and cfg, without a marker
    before = await env.read("CH_DPD_CTRL", chain)
    assert env.decode("CH_DPD_CTRL", before, "LUT_BANK") == 0
    env.pulse(lut_bank_own=0, lut_bank_sel=1 << chain, lut_bank_writeback=1 << chain)
    await env.cycles(2)
    after = await env.read("CH_DPD_CTRL", chain)
    assert env.decode("CH_DPD_CTRL", after, "LUT_BANK") == 1
    assert int(dut.marker.value) == 0

    # Update begin and end mark the bank invalid and valid
    env.pulse(lut_write_end=1 << (2 * chain))
    await env.cycles(2)
    valid = env.decode("BANK_VALID", await env.read("BANK_VALID"), "LUT")
    assert valid >> (2 * chain) & 3 == 1
    env.pulse(lut_write_begin=1 << (2 * chain))
    await env.cycles(2)
    valid = env.decode("BANK_VALID", await env.read("BANK_VALID"), "LUT")
    assert valid >> (2 * chain) & 3 == 0

    # Imports of LUT entries and coefficients are refused while the chain adapts
    await env.setup_chain(chain, 1000)
    assert await env.write("CH_CTRL", 0, chain) == 0
    await env.commit()
    for target in (1, 2):
        error = await env.write("IMP_START", env.encode("IMP_START", target=target, chain=chain, bank=0))
        assert error == 1, f"import target {target} accepted while the chain adapts"
        word = await env.read("IMP_STATUS")
        assert env.decode("IMP_STATUS", word, "REASON") == 2
    assert await env.write("IMP_START", env.encode("IMP_START", target=0, chain=chain, bank=1)) == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def tx_change_pulses(dut):
    """tx_change with the marker for carrier, CFR and output gain changes only."""
    env = Env(dut)
    await env.start()
    seen = []
    env.watch.append(lambda cycle: seen.append((cycle, int(dut.tx_change.value), int(dut.marker.value)))
                     if int(dut.tx_change.value) or int(dut.marker.value) else None)
    chain = env.chains - 1
    cases = [("CH_CAR1_NCO", 0x1000, True), ("CH_DPD_CTRL", 0x0301, False),
             ("CH_OUT_GAIN", 0x3000, True), ("CH_ADAPT_INTERVAL", 5, False),
             ("CH_CFR_CLIP", 0x7000, True), ("CH_OUT_RAMP", 9, False)]
    for name, value, change in cases:
        seen.clear()
        assert await env.write(name, value, chain) == 0
        assert await env.write("COMMIT", 1) == 0
        await env.wait_for(lambda: seen, 800, "marker")
        await env.cycles(2)
        want = (1 << chain) if change else 0
        assert seen[0][1] == want and seen[0][2] == 1, f"{name}: {seen}"
        assert len(seen) == 1
        await env.cycles(800)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_job(dut):
    """Reset with a capture running and a job queued, then a job request right after reset."""
    env = Env(dut, capture_clocks=100, job_clocks=400)
    await env.start()
    env.job_ready = False
    await env.setup_chain(0, 0)
    await env.commit()
    await env.wait_for(lambda: len(env.starts) == 1 and not env.cap_busy, 1000, "queued job")
    await env.cycles(2)
    assert int(dut.job_valid.value) == 1
    await env.reset(2)
    env.job_ready = True
    assert int(dut.job_valid.value) == 0 and int(dut.cmd.value) >> 96 == 0
    # The first access after reset completes and the configuration is the reset one
    word = await env.read("CH_ADAPT_CTRL")
    assert word == 0
    assert await env.read("ADAPT_STATUS") == 0
    count = len(env.starts)
    await env.cycles(300)
    assert len(env.starts) == count, "capture after reset with adaptation off"


# Abort flag of the captured job

class Causes:
    """Cycles in which tx_change, a latched PA fault or a low adaptation enable hit a chain."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        env.watch.append(self.record)

    def record(self, cycle):
        dut = self.env.dut
        tx = int(dut.tx_change.value)
        enable = int(dut.adapt_enable.value)
        for chain in range(self.env.chains):
            if tx >> chain & 1:
                self.seen.append((cycle, chain, "tx"))
            if self.env.pa_status >> (4 * chain) & 1:
                self.seen.append((cycle, chain, "pa"))
            if not enable >> chain & 1:
                self.seen.append((cycle, chain, "off"))

    def between(self, chain, first, last):
        return sorted({kind for cycle, c, kind in self.seen if c == chain and first <= cycle <= last})


async def apply_cause(env, chain, kind, gain):
    """One abort cause on a chain: a gain commit, a PA fault that software clears, or
    adaptation disabled and enabled again."""
    if kind == "tx":
        assert await env.write("CH_OUT_GAIN", gain, chain) == 0
        assert await env.write("COMMIT", 1) == 0
        await env.wait_for(lambda: int(env.dut.tx_change.value) >> chain & 1, 1500, "tx_change")
    elif kind == "pa":
        env.pa_status |= 1 << (4 * chain)
        await env.cycles(20)
        env.pa_status &= ~(1 << (4 * chain))
    else:
        for enable in (0, 1):
            assert await env.write("CH_ADAPT_CTRL", env.encode("CH_ADAPT_CTRL", enable=enable, mu=64),
                                   chain) == 0
            assert await env.write("COMMIT", 1) == 0
            await env.wait_for(lambda: (int(env.dut.adapt_enable.value) >> chain & 1) == enable, 1500,
                               f"adapt_enable {enable}")
    await env.cycles(2)


async def captured_job(env, chain, during_capture=(), while_queued=(), gain=0x3000):
    """Hold the manager off, let the scheduler capture the chain, apply causes during the
    capture and while its job waits, then hand the job over and return it with the cycles
    of its capture start, capture end and acceptance."""
    env.job_ready = False
    taken = [job["cycle"] for job in env.jobs]
    after = max(taken) if taken else -1
    await env.wait_for(lambda: env.starts and env.starts[-1][0] > after and env.starts[-1][1] == chain,
                       4000, f"capture of chain {chain}")
    start = env.starts[-1][0]
    for target, kind in during_capture:
        await apply_cause(env, target, kind, gain)
        gain += 0x10
    assert env.cap_busy, "the capture ended before its causes were applied"
    await env.wait_for(lambda: int(env.dut.job_valid.value) == 1, env.capture_clocks + 10, "queued job")
    end = env.cycle
    for target, kind in while_queued:
        await apply_cause(env, target, kind, gain)
        gain += 0x10
    jobs = len(env.jobs)
    env.job_ready = True
    await env.wait_for(lambda: len(env.jobs) > jobs, 10, "job taken")
    job = env.jobs[-1]
    assert job["chain"] == chain
    await env.wait_for(lambda: env.job is None, env.job_clocks + 10, "job end")
    return job, start, end, job["cycle"]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def abort_flag_causes(dut):
    """A transmit change, a PA fault or a cleared adaptation enable of the job's chain, met
    during its capture or while its job waits, is handed over with the job. A clean job and
    a cause on another chain give no flag."""
    env = Env(dut, capture_clocks=4000, job_clocks=100)
    await env.start()
    causes = Causes(env)
    chain = env.chains - 1
    other = 0 if env.chains > 1 else None
    await env.setup_chain(chain, 0)
    await env.commit()
    gain = 0x3000
    for phase in ("capture", "queued"):
        for kind in ("tx", "pa", "off"):
            gain += 0x100
            during = [(chain, kind)] if phase == "capture" else []
            waiting = [(chain, kind)] if phase == "queued" else []
            job, start, end, taken = await captured_job(env, chain, during, waiting, gain)
            window = (start, end - 1) if phase == "capture" else (end, taken - 1)
            assert kind in causes.between(chain, *window), \
                f"{kind} {phase}: cause not seen in cycles {window}: {causes.seen[-5:]}"
            assert job["abort"] == 1, f"{kind} {phase}: job taken in cycle {taken} without its abort flag"

            # The next capture start clears the flag
            job, start, end, taken = await captured_job(env, chain)
            assert not causes.between(chain, start, taken), causes.between(chain, start, taken)
            assert job["abort"] == 0, f"clean job after {kind} {phase} flagged"

    if other is not None:
        for kind in ("tx", "pa"):
            gain += 0x100
            job, start, end, taken = await captured_job(env, chain, [(other, kind)], [(other, kind)], gain)
            assert kind in causes.between(other, start, taken)
            assert job["abort"] == 0, f"{kind} on chain {other} flagged the job of chain {chain}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def abort_flag_discard_and_software(dut):
    """A discard restarts the capture, so only causes from it on count. A software capture
    start leaves the flag of a waiting job alone."""
    env = Env(dut, capture_clocks=2000, job_clocks=100)
    await env.start()
    await env.setup_chain(0, 0)
    await env.commit()

    # A PA fault before the discard, none after it
    env.job_ready = False
    await env.wait_for(lambda: env.starts, 2000, "first capture")
    await env.cycles(10)
    await apply_cause(env, 0, "pa", 0)
    await env.cycles(10)
    env.pulse(cap_discard=1)
    await env.cycles(2)
    await env.wait_for(lambda: int(dut.job_valid.value) == 1, 2100, "queued job")
    env.job_ready = True
    await env.wait_for(lambda: len(env.jobs) == 1, 10, "job taken")
    assert env.jobs[0]["abort"] == 0, "a cause before the discard flagged the retried capture"
    await env.wait_for(lambda: env.job is None, 200, "job end")

    # A PA fault after the discard
    env.job_ready = False
    count = len(env.starts)
    await env.wait_for(lambda: len(env.starts) > count, 2000, "second capture")
    await env.cycles(10)
    env.pulse(cap_discard=1)
    await env.cycles(10)
    await apply_cause(env, 0, "pa", 0)
    await env.wait_for(lambda: int(dut.job_valid.value) == 1, 2100, "queued job")
    env.job_ready = True
    await env.wait_for(lambda: len(env.jobs) == 2, 10, "job taken")
    assert env.jobs[1]["abort"] == 1, "a cause after the discard was lost"
    await env.wait_for(lambda: env.job is None, 200, "job end")

    # A flagged job waits through a software capture
    env.job_ready = False
    count = len(env.starts)
    await env.wait_for(lambda: len(env.starts) > count, 2000, "third capture")
    await env.wait_for(lambda: int(dut.job_valid.value) == 1, 2100, "queued job")
    await apply_cause(env, 0, "pa", 0)
    assert await env.write("CAP_START", 0) == 0
    await env.wait_for(lambda: env.cap_busy, 10, "software capture")
    await env.wait_for(lambda: not env.cap_busy, 2100, "software capture end")
    env.job_ready = True
    await env.wait_for(lambda: len(env.jobs) == 3, 10, "job taken")
    assert env.jobs[2]["abort"] == 1, "a software capture start cleared the flag of the waiting job"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cap_start_write_meets_schedule(dut):
    """A chain that becomes due in the setup cycle of a CAP_START write leaves the
    observation path to the software start."""
    env = Env(dut, capture_clocks=200, job_clocks=100)
    await env.start()
    env.eff_len = 1
    await env.setup_chain(0, 0)
    await env.commit()
    await env.cycles(100)
    assert not env.starts, "capture started with a new length waiting"

    # The length comes into force in the setup cycle, so the chain is due from then on
    chain = 1 % env.chains
    req = {"write": 1, "addr": env.addr("CAP_START"), "data": chain, "phase": "setup", "done": False}
    env.apb = req
    env.eff_len = 0
    while not req["done"]:
        await env.tick()
    assert req["error"] == 0
    access = req["cycle"]
    await env.cycles(4)
    assert env.starts[0] == (access + 1, chain), \
        f"CAP_START access in cycle {access}, capture starts {env.starts[:3]}"
    await env.wait_for(lambda: env.jobs, 1000, "scheduled job")
    assert env.starts[1][1] == 0 and env.starts[1][0] > access + 1 + env.capture_clocks
    assert len(env.jobs) == 1 and env.jobs[0]["cycle"] > env.starts[1][0]
