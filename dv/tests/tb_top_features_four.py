"""Per-chain adaptation intervals on the four-chain build, against the scheduler model."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dfe_env import Dfe, DfeTestError, expect
from mtp_model import identity_lut
from mtp_model.sched import PRESCALE, SchedInputs, SchedModel

# Every capture fails screening (nothing is fed back, so every sample is dropped), which
# makes each job a quick capture reject. Three rejects freeze a chain, so each chain runs
# three jobs, and after an unfreeze of all four another three.
INTERVALS = (0, 80, 150, 300)
ORDER_ONE = 1
MU = 64
FREEZES = 2
MAX_CLOCKS = 200_000
POLL = 256

# mtp_cmd_t and mtp_cmd_status_t, most significant field first
CMD_FIELDS = (("cap_start", 1), ("cap_chain", 2), ("slot_release", 1), ("slot_release_idx", 2), ("exp_start", 1),
              ("exp_slot", 2), ("exp_ref", 1), ("exp_fb", 1), ("exp_addr", 40), ("imp_start", 1),
              ("imp_target", 2), ("imp_chain", 2), ("imp_bank", 1), ("imp_addr", 40))
STATUS_FIELDS = (("cap_busy", 1), ("cap_done", 1), ("cap_fail", 1), ("cap_discard", 1), ("cap_slot", 2),
                 ("cap_sat_count", 16), ("cap_drop_count", 16), ("cap_ref_power", 48), ("cap_fb_power", 48),
                 ("cap_flat", 1), ("slot_free", 4), ("exp_busy", 1), ("exp_done", 1), ("exp_error", 1),
                 ("exp_refused", 1), ("imp_busy", 1), ("imp_done", 1), ("imp_error", 1))
# mtp_coef_status_t of one chain: frozen and hold are its two top bits
COEF_STATUS_BITS = 6 + 2 + 3 + 3 + 4 * 16 + 2 * 32


def layout(fields):
    """{name: (shift, width)} of a packed struct given most significant field first."""
    total = sum(width for _, width in fields)
    out, top = {}, total
    for name, width in fields:
        top -= width
        out[name] = (top, width)
    return out, total


def take(word, place):
    shift, width = place
    return (word >> shift) & ((1 << width) - 1)


class SchedProbe:
    """Inputs and capture starts of the scheduler, read at the register file's ports every clock."""

    def __init__(self, dut, chains):
        self.dut = dut
        self.chains = chains
        self.cfg = dut.g_design.u_dut.u_cfg
        self.cmd, width = layout(CMD_FIELDS)
        expect(len(self.cfg.cmd) == width, f"cmd is {len(self.cfg.cmd)} bits, mtp_cmd_t {width}")
        self.status, width = layout(STATUS_FIELDS)
        expect(len(self.cfg.cmd_status) == width, f"cmd_status is {len(self.cfg.cmd_status)} bits, "
               f"mtp_cmd_status_t {width}")
        self.rows = []
        self.first = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        cfg = self.cfg
        while True:
            await FallingEdge(self.dut.clk)
            if self.first is None:
                self.first = int(self.dut.tb_cycle.value)
            self.rows.append((int(cfg.adapt_enable.value), int(cfg.coef_status.value), int(cfg.pa_status.value),
                              int(cfg.cmd_status.value), int(cfg.job_valid.value), int(cfg.job_ready.value),
                              int(cfg.job_end_valid.value), int(cfg.job_end_chain.value), int(cfg.eff_len.value),
                              int(cfg.cmd.value), self.apb_write()))

    def apb_write(self):
        """Address of an APB write in its access cycle, or -1."""
        dut = self.dut
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value):
            return int(dut.paddr.value)
        return -1

    def stop(self):
        self.task.cancel()

    def inputs(self, cap_start_address):
        """SchedInputs and the observed starts (clock index, chain)."""
        chains = self.chains
        rows = self.rows
        count = len(rows)
        enable = np.zeros((count, chains), dtype=bool)
        frozen = np.zeros((count, chains), dtype=bool)
        hold = np.zeros((count, chains), dtype=bool)
        fault = np.zeros((count, chains), dtype=bool)
        fields = {name: np.zeros(count, dtype=np.int64) for name in ("cap_busy", "cap_done", "cap_fail", "slot_free")}
        job_taken = np.zeros(count, dtype=bool)
        job_end = np.full(count, -1, dtype=np.int64)
        length_ok = np.zeros(count, dtype=bool)
        software = np.zeros(count, dtype=bool)
        starts = []
        for t, (adapt, coef_status, pa, status, job_valid, job_ready, end_valid, end_chain, eff_len, cmd,
                write_address) in enumerate(rows):
            for c in range(chains):
                enable[t, c] = adapt >> c & 1
                word = coef_status >> (COEF_STATUS_BITS * c)
                frozen[t, c] = word >> (COEF_STATUS_BITS - 1) & 1
                hold[t, c] = word >> (COEF_STATUS_BITS - 2) & 1
                fault[t, c] = pa >> (4 * c) & 1
            for name in fields:
                fields[name][t] = take(status, self.status[name])
            job_taken[t] = job_valid and job_ready
            if end_valid:
                job_end[t] = end_chain
            length_ok[t] = eff_len == 0
            software[t] = write_address == cap_start_address
            if take(cmd, self.cmd["cap_start"]):
                starts.append((t, take(cmd, self.cmd["cap_chain"])))
        inputs = SchedInputs(adapt_enable=enable, frozen=frozen, hold=hold, pa_fault=fault,
                             cap_busy=fields["cap_busy"], cap_done=fields["cap_done"], cap_fail=fields["cap_fail"],
                             slot_free=fields["slot_free"], length_ok=length_ok, software_start=software,
                             job_taken=job_taken, job_end=job_end)
        return inputs, starts


def matching_phases(inputs, observed, **model):
    return [phase for phase in range(PRESCALE)
            if SchedModel(phase=phase, **model).run(inputs) == observed]


def first_difference(expected, observed):
    for index, (want, got) in enumerate(zip(expected, observed)):
        if want != got:
            return index, want, got
    index = min(len(expected), len(observed))
    return index, expected[index] if index < len(expected) else None, observed[index] if index < len(observed) else None


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def per_chain_intervals_round_robin(dut):
    """Capture starts of four chains with different intervals, clock for clock against the scheduler model."""
    dfe = Dfe(dut, seed=75)
    await dfe.start()
    chains = dfe.chains
    expect(chains == len(INTERVALS), f"the harness has {chains} chains, the case is for {len(INTERVALS)}")
    regs = dfe.regs
    log = dut._log.info
    probe = SchedProbe(dut, chains)

    # Adaptation starts only on a valid LUT bank, so each chain names an imported bank 1 in bypass
    for chain in range(chains):
        await dfe.import_lut(chain, 1, identity_lut()[1])
        await dfe.write("CH_DPD_CTRL", regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), chain)
    for chain, interval in enumerate(INTERVALS):
        await dfe.write("CH_ADAPT_ORDER", ORDER_ONE, chain)
        await dfe.write("CH_ADAPT_INTERVAL", interval, chain)
        await dfe.write("CH_ADAPT_CTRL", regs["CH_ADAPT_CTRL"].encode(enable=1, mu=MU), chain)
        await dfe.write("CH_CTRL", regs["CH_CTRL"].encode(enable=1), chain)
    await dfe.commit()

    async def all_frozen():
        for chain in range(chains):
            if not regs["CH_ADAPT_STATUS"].decode(await dfe.read("CH_ADAPT_STATUS", chain), "FROZEN"):
                return False
        return not regs["ADAPT_STATUS"].decode(await dfe.read("ADAPT_STATUS"), "BUSY")

    for round_number in range(FREEZES):
        waited = 0
        while not await all_frozen():
            if waited >= MAX_CLOCKS:
                raise DfeTestError(f"round {round_number}: not every chain froze within {MAX_CLOCKS} clocks")
            await dfe.harness.wait_cycles(POLL)
            waited += POLL
        if round_number + 1 < FREEZES:
            await dfe.write("ADAPT_UNFREEZE", (1 << chains) - 1)
    await dfe.harness.wait_cycles(2 * PRESCALE * max(INTERVALS) + 64)
    probe.stop()

    inputs, observed = probe.inputs(regs["CAP_START"].address())
    expect(not inputs.software_start.any(), "a CAP_START write during the run")
    first = probe.first
    log(f"{len(observed)} capture starts (tb_cycle, chain): {[(first + t, c) for t, c in observed]}")
    wanted = FREEZES * 3 * chains
    expect(len(observed) == wanted, f"{len(observed)} capture starts, expected {wanted} (three rejects per chain "
           f"and freeze, {FREEZES} times)")
    for chain in range(chains):
        mine = [t for t, c in observed if c == chain]
        gaps = np.diff(mine).tolist()
        log(f"chain {chain} (interval {INTERVALS[chain]}): starts at {[first + t for t in mine]}, spacing {gaps}")

    orders_ok = (True,) * chains
    phases = matching_phases(inputs, observed, intervals=INTERVALS, orders_ok=orders_ok)
    if not phases:
        best = SchedModel(intervals=INTERVALS, orders_ok=orders_ok, phase=0)
        index, want, got = first_difference(best.run(inputs), observed)
        raise DfeTestError(f"no prescaler phase makes the model agree; with phase 0 start {index} is "
                           f"{got} (clock, chain) in the design and {want} in the model")
    log(f"the model agrees clock for clock with prescaler phase {phases} (clock index mod 16)")

    # The recording must tell the specified rules from near misses
    variants = {
        "fixed priority instead of round robin": dict(intervals=INTERVALS, round_robin=False),
        "every interval one longer": dict(intervals=tuple(i + 1 for i in INTERVALS)),
        "intervals of chains 1 and 2 swapped": dict(intervals=(INTERVALS[0], INTERVALS[2], INTERVALS[1],
                                                               INTERVALS[3])),
    }
    for name, settings in variants.items():
        matches = matching_phases(inputs, observed, orders_ok=orders_ok, **settings)
        expect(not matches, f"the model with {name} also matches the design (phases {matches}), so the case "
               "cannot see that rule")
