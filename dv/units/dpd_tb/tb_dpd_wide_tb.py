"""cocotb tests of a linked predistorter pair in wide mode against the stream model on the wide stream."""

import random
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mtp_model import transmit
from mtp_model.config import BRANCHES, LUT_ENTRIES, DpdConfig
from mtp_model.dpd_stream import predistort_constant, reset_config
from tb_dpd_tb import (
    CHAIN_CFG_WIDTH,
    CLOCK_PS,
    LAT_HB,
    LATENCY,
    RAIL_MASK,
    ErrorLog,
    Write,
    WriteQueue,
    chain_cfg_word,
    random_bank,
    runs_of,
    unpack_pair,
)

OWN_LAG = 2
INITIAL_RESET = 40
RESET_CLOCKS = 20

# The filters report no saturation until their delay lines hold samples taken after reset
QUIET_AFTER_RESET = 30


def bank_writes(rng, bank_index, contents):
    writes = [Write(bank_index, b, e, int(contents[b, e, 0]), int(contents[b, e, 1]))
              for b in range(BRANCHES) for e in range(LUT_ENTRIES)]
    return [writes[k] for k in rng.permutation(len(writes))]


def random_writes(rng, bank_index, count):
    return [Write(bank_index, int(rng.integers(0, BRANCHES)), int(rng.integers(0, LUT_ENTRIES)),
                  int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) for _ in range(count)]


def random_lanes(rng, count):
    lanes = np.clip(np.round(rng.normal(0, 8500, (count, 4))), -32768, 32767).astype(np.int64)
    loud = rng.random((count, 4)) < 0.04
    lanes[loud] = rng.choice([-32768, 32767], loud.sum())
    return lanes


class Plan:
    """Per-clock stimulus: both lanes, markers with their configuration, owned select and writes."""

    def __init__(self, length):
        self.length = length
        self.lanes = np.zeros((length, 4), dtype=np.int64)
        self.marker = np.zeros(length, dtype=bool)
        self.rst_n = np.ones(length, dtype=bool)
        self.cfg = {0: (reset_config(), False)}
        self.own = np.zeros(length, dtype=bool)
        self.sel = np.zeros(length, dtype=np.int64)
        self.writes = []

    def reset(self, start, clocks):
        self.rst_n[start:start + clocks] = False
        self.lanes[start:start + clocks] = 0

    def commit(self, clock, config, wide=True, lead=0):
        """Marker on the samples of clock, with chain_cfg showing the new slice from clock - lead on."""
        self.marker[clock] = True
        self.cfg[clock - lead] = (config, wide)

    def owned(self, clock, bank, until=None):
        self.own[clock:until] = True
        self.sel[clock:until] = bank

    def cfg_per_clock(self):
        current = self.cfg[0]
        out = []
        for clock in range(self.length):
            current = self.cfg.get(clock, current)
            out.append(current)
        return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)

    async def start(self):
        dut = self.dut
        if len(dut.chain_cfg.value) != CHAIN_CFG_WIDTH:
            raise AssertionError("chain_cfg width differs from the layout this bench packs")
        dut.rst_n.value = 0
        dut.out_of_reset.value = 0
        dut.lead_composite.value = 0
        dut.partner_composite.value = 0
        dut.lut_wr_valid.value = 0
        dut.lut_wr.value = 0
        dut.lut_bank_own.value = 0
        dut.lut_bank_sel.value = 0
        dut.chain_cfg.value = chain_cfg_word(reset_config(), self.rng, False)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    async def run(self, plan):
        dut = self.dut
        cfgs = plan.cfg_per_clock()
        n = plan.length
        self.lead = [None] * n
        self.partner = [None] * n
        self.lead_ref = [None] * n
        self.partner_ref = [None] * n
        self.hb = np.zeros((n, 2), dtype=np.int64)
        self.dpd = np.zeros((n, 2), dtype=np.int64)
        self.ready = np.zeros((n, 2), dtype=bool)
        self.accepted = []
        writes = WriteQueue(plan.writes)
        previous = None
        for clock in range(n):
            await FallingEdge(dut.clk)
            self.lead[clock] = unpack_pair(dut.lead_pair.value.to_unsigned())
            self.partner[clock] = unpack_pair(dut.partner_pair.value.to_unsigned())
            self.lead_ref[clock] = unpack_pair(dut.lead_ref.value.to_unsigned())
            self.partner_ref[clock] = unpack_pair(dut.partner_ref.value.to_unsigned())
            self.hb[clock] = (int(dut.lead_hb_sat.value), int(dut.partner_hb_sat.value))
            self.dpd[clock] = (dut.lead_dpd_sat.value.to_unsigned(), dut.partner_dpd_sat.value.to_unsigned())

            rst_n = bool(plan.rst_n[clock])
            dut.rst_n.value = int(rst_n)
            dut.out_of_reset.value = int(rst_n)
            if not rst_n:
                writes.queue.clear()
            i0, q0, i1, q1 = (int(v) & RAIL_MASK for v in plan.lanes[clock])
            marker = int(plan.marker[clock])
            dut.lead_composite.value = (marker << 32) | (q0 << 16) | i0
            dut.partner_composite.value = (marker << 32) | (q1 << 16) | i1
            if cfgs[clock] is not previous:
                dut.chain_cfg.value = chain_cfg_word(cfgs[clock][0], self.rng, cfgs[clock][1])
                previous = cfgs[clock]
            dut.lut_bank_own.value = int(plan.own[clock])
            dut.lut_bank_sel.value = int(plan.sel[clock])

            head = writes.head(clock)
            dut.lut_wr_valid.value = int(head is not None)
            if head is not None:
                dut.lut_wr.value = head.packed()

            await ReadOnly()
            self.ready[clock] = (bool(int(dut.lead_ready.value)), bool(int(dut.partner_ready.value)))
            if head is not None and rst_n and int(dut.lut_wr_ready.value):
                self.accepted.append((clock, head))
                writes.queue.popleft()
        self.left_in_queue = len(writes.queue)
        await FallingEdge(dut.clk)


class Checker(ErrorLog):
    def __init__(self, bench, plan, log):
        self.bench = bench
        self.plan = plan
        self.log = log
        self.errors = []
        self.cfgs = plan.cfg_per_clock()

    def lut_before(self, clock, start):
        lut = np.zeros((2, BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
        for accepted, write in self.bench.accepted:
            if start <= accepted < clock:
                lut[write.bank, write.branch, write.entry] = (write.i, write.q)
        return lut

    def banks(self, start, end):
        """Configuration and bank of each clock of a run, as the actuator takes them."""
        config, wide = reset_config(), False
        out = []
        for clock in range(start, end):
            if self.plan.marker[clock]:
                config, wide = self.cfgs[clock]
            bank = config.lut_bank
            entry = clock + LAT_HB - OWN_LAG
            if start <= entry < end and self.plan.own[entry]:
                bank = int(self.plan.sel[entry])
            out.append((replace(config, lut_bank=bank), wide))
        return out

    def check(self):
        compared = 0
        for start, end in ((run.start, run.end) for run in runs_of(self.plan)):
            per_clock = self.banks(start, end)
            first_wide = next(m for m, (_, wide) in enumerate(per_clock) if wide)
            if not all(wide for _, wide in per_clock[first_wide:]):
                raise AssertionError("a run leaves wide mode, which this bench does not model")
            lanes = self.plan.lanes[start:end]
            s_i = lanes[:, [0, 2]].reshape(-1)
            s_q = lanes[:, [1, 3]].reshape(-1)
            z_i, z_q, hb_sat = transmit.halfband(s_i, s_q)
            count = end - start
            y_i = np.zeros(4 * count, dtype=np.int64)
            y_q = np.zeros(4 * count, dtype=np.int64)
            sat = np.zeros(4 * count, dtype=bool)
            m = first_wide
            while m < count:
                config = per_clock[m][0]
                m1 = m
                while m1 < count and per_clock[m1][0] == config:
                    m1 += 1
                lut = None if config.bypass else self.lut_before(start + m + LAT_HB, start)
                seg_i, seg_q, seg_sat = predistort_constant(z_i, z_q, config, lut)
                y_i[4 * m:4 * m1] = seg_i[4 * m:4 * m1]
                y_q[4 * m:4 * m1] = seg_q[4 * m:4 * m1]
                sat[4 * m:4 * m1] = seg_sat[4 * m:4 * m1]
                m = m1

            # Before the first wide marker each half is an ordinary chain in bypass
            for half in (0, 1):
                own_i, own_q, _ = transmit.halfband(lanes[:, 2 * half], lanes[:, 2 * half + 1])
                for m in range(min(first_wide, count - LATENCY)):
                    observed = (self.bench.lead, self.bench.partner)[half][start + m + LATENCY][0]
                    want = (int(own_i[2 * m]), int(own_q[2 * m]), int(own_i[2 * m + 1]), int(own_q[2 * m + 1]))
                    if observed != want:
                        self.error(f"normal clock {m} of the run from {start}, half {half}: {observed}, "
                                   f"expected {want}")
                    compared += 1

            for m in range(first_wide, count - LATENCY):
                clock = start + m + LATENCY
                for half, observed in ((0, self.bench.lead[clock]), (1, self.bench.partner[clock])):
                    v = 4 * m + 2 * half
                    want = (int(y_i[v]), int(y_q[v]), int(y_i[v + 1]), int(y_q[v + 1]))
                    if observed[0] != want:
                        self.error(f"clock {m} of the run from {start}, half {half}: {observed[0]}, expected {want}")
                    if observed[1] != int(self.plan.marker[start + m]):
                        self.error(f"clock {m}, half {half}: marker {observed[1]}")
                    if self.bench.dpd[clock][half] != int(sat[v]) + int(sat[v + 1]):
                        self.error(f"clock {m}, half {half}: dpd_sat {self.bench.dpd[clock][half]}")
                    ref_clock = start + m + LAT_HB
                    ref = (self.bench.lead_ref, self.bench.partner_ref)[half][ref_clock][0]
                    want_ref = (int(z_i[v]), int(z_q[v]), int(z_i[v + 1]), int(z_q[v + 1]))
                    if ref != want_ref:
                        self.error(f"clock {m}, half {half}: ref_pair {ref}, expected {want_ref}")
                    if self.bench.hb[ref_clock][half] != int(hb_sat[2 * m + half]):
                        self.error(f"clock {m}, half {half}: hb_sat {self.bench.hb[ref_clock][half]}")
                    compared += 1

            # No write lands in a bank that a clock in the actuator uses
            for clock, write in self.bench.accepted:
                if not start <= clock < end:
                    continue
                for m in range(max(0, clock - start - LATENCY + 1), min(count, clock - start - LAT_HB + 1)):
                    if per_clock[m][0].lut_bank == write.bank:
                        self.error(f"write to bank {write.bank} at clock {clock} while clock {m} of the run uses it")
                        break
        for clock in range(self.plan.length):
            if self.bench.ready[clock][0] != self.bench.ready[clock][1]:
                self.error(f"clock {clock}: the halves' readies differ")
            if not self.plan.rst_n[clock] and self.bench.ready[clock].any():
                self.error(f"clock {clock}: ready in reset")
        if self.bench.left_in_queue:
            self.error(f"{self.bench.left_in_queue} writes were never taken")
        return compared


def random_config(rng, bank, cross=True):
    return DpdConfig(
        bypass=False,
        lut_bank=bank,
        branch_en=int(rng.integers(1, 256)) | 1,
        cross_d=tuple(int(v) for v in rng.integers(0, 4, 4)) if cross else (0, 0, 0, 0),
        cross_e=tuple(int(v) for v in rng.integers(0, 4, 4)) if cross else (0, 0, 0, 0),
    )


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_owned_swaps_under_writes(dut):
    """Configured and owned bank swaps in wide traffic while the inactive bank is rewritten in both halves."""
    rng = np.random.default_rng(61)
    bench = Bench(dut, 61)
    await bench.start()
    plan = Plan(INITIAL_RESET + 4200)
    plan.reset(0, INITIAL_RESET)
    plan.lanes[INITIAL_RESET + QUIET_AFTER_RESET:] = random_lanes(rng, plan.length - INITIAL_RESET - QUIET_AFTER_RESET)
    base = INITIAL_RESET
    plan.commit(base + 150, DpdConfig(bypass=True, lut_bank=0), lead=90)
    plan.writes.append((base + 151, bank_writes(rng, 1, random_bank(rng, 9000))))
    plan.commit(base + 700, random_config(rng, 1), lead=300)
    plan.writes.append((base + 700, bank_writes(rng, 0, random_bank(rng, 9000))))
    plan.commit(base + 1400, random_config(rng, 0), lead=500)
    plan.writes.append((base + 1400, random_writes(rng, 1, 200)))

    # The manager takes the select and swaps it every 300 clocks while writing the other bank
    swap = base + 2100
    bank = 0
    while swap + 300 < plan.length - 100:
        bank = 1 - bank
        plan.owned(swap, bank)
        plan.writes.append((swap, random_writes(rng, 1 - bank, 120)))
        swap += 300

    await bench.run(plan)
    checker = Checker(bench, plan, dut._log)
    compared = checker.check()
    dut._log.info(f"{compared} half-clocks compared, writes taken {len(bench.accepted)}, "
                  f"dpd_sat {int(bench.dpd.sum())}, hb_sat {int(bench.hb.sum())}")
    if not bench.dpd.sum() or not bench.hb.sum():
        checker.error("the stimulus saturated neither the filters nor the actuators")
    checker.finish("wide_owned_swaps_under_writes")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_reset_mid_traffic(dut):
    """Both halves reset together under wide traffic and restart bit-exact, with a write in the first clock."""
    rng = np.random.default_rng(62)
    bench = Bench(dut, 62)
    await bench.start()
    reset_at = INITIAL_RESET + 1500
    after = reset_at + RESET_CLOCKS
    plan = Plan(after + 1600)
    plan.lanes[:] = random_lanes(rng, plan.length)
    plan.reset(0, INITIAL_RESET)
    plan.reset(reset_at, RESET_CLOCKS)
    plan.lanes[INITIAL_RESET:INITIAL_RESET + QUIET_AFTER_RESET] = 0
    plan.lanes[after:after + QUIET_AFTER_RESET] = 0
    plan.commit(INITIAL_RESET, DpdConfig(bypass=True, lut_bank=0))
    plan.writes.append((INITIAL_RESET, bank_writes(rng, 1, random_bank(rng, 9000))))
    plan.commit(INITIAL_RESET + 800, random_config(rng, 1), lead=200)
    plan.writes.append((INITIAL_RESET + 900, random_writes(rng, 0, 400)))
    plan.commit(after, DpdConfig(bypass=True, lut_bank=0))
    plan.writes.append((after, bank_writes(rng, 1, random_bank(rng, 9000))))
    plan.commit(after + 800, random_config(rng, 1), lead=100)

    await bench.run(plan)
    checker = Checker(bench, plan, dut._log)
    compared = checker.check()
    first = [c for c, _ in bench.accepted if c >= after]
    if not first or first[0] != after:
        checker.error(f"the write offered in the first clock after reset was taken at {first[:1]}")
    dut._log.info(f"{compared} half-clocks compared, writes taken {len(bench.accepted)}")
    checker.finish("wide_reset_mid_traffic")
