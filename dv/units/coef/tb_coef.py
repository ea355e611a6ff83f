"""cocotb tests of mtp_coef with Python responders for alignment, the engine and the LUT port."""

import copy
import json
import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import coef_ref as ref
from coef_ref import F32, bits, from_bits

CHAINS = 4
STEP_IDLE, STEP_ALIGN, STEP_NMSE, STEP_JUDGE, STEP_SOLVE, STEP_UPDATE = range(6)
IDENTITY_ORDERS = [1, 0, 0, 0, 0, 0, 0, 0]


# Packed struct layouts of mtp_pkg, most significant field first
def pack(fields):
    word = 0
    for width, value in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(word, layout):
    out = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        out[name] = (word >> shift) & ((1 << width) - 1)
    return out


def cfp(re, im):
    return pack([(32, bits(im)), (32, bits(re))])


def basis_word(orders, cross_d=(0, 0, 0, 0), cross_e=(0, 0, 0, 0)):
    fields = [(3, orders[b]) for b in reversed(range(8))]
    fields += [(2, cross_d[b]) for b in reversed(range(4))]
    fields += [(2, cross_e[b]) for b in reversed(range(4))]
    return pack(fields)


BASIS_W = 40
STATUS_LAYOUT = [
    ("frozen", 1),
    ("hold", 1),
    ("baseline", 1),
    ("trial", 1),
    ("active_bank", 1),
    ("good_bank", 1),
    ("rejects", 2),
    ("last_cause", 3),
    ("last_end", 3),
    ("jobs", 16),
    ("updates", 16),
    ("reject_total", 16),
    ("aborts", 16),
    ("nmse", 32),
    ("baseline_nmse", 32),
]
STATUS_W = sum(width for _, width in STATUS_LAYOUT)
LUT_WR_LAYOUT = [("chain", 2), ("bank", 1), ("branch", 3), ("entry", 6), ("q", 16), ("i", 16)]
ALIGN_JOB_LAYOUT = [("chain", 2), ("slot", 2), ("cap_len", 2), ("software", 1), ("cap_fail", 1)]
SOLVE_REQ_LAYOUT = [("chain", 2), ("basis", BASIS_W), ("gain_im", 32), ("gain_re", 32)]


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


class Job:
    """One job as the test scripts it: what the responders answer, and where to abort."""

    def __init__(self, chain, slot=0, cap_fail=False, align_cause=0, x=0.01, sigma=0.0005,
                 solve_cause=0, delta=None, abort=None, cap_len=1, capture=0):
        self.chain = chain
        self.slot = slot
        self.cap_len = cap_len
        self.cap_fail = cap_fail
        self.align_cause = align_cause
        self.x = F32(x)
        self.sigma = F32(sigma)
        self.gain = (F32(0.8), F32(-0.1))
        self.solve_cause = solve_cause
        self.delta = delta
        self.abort = abort  # (step, kind) with kind "pa", "tx" or "off"
        # Clocks of capture before the job is offered, and the scheduler's abort flag
        self.capture = capture
        self.offer_at = None
        self.flagged = False


class CoefTb:
    def __init__(self, dut, seed, backpressure=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.backpressure = backpressure
        self.cycle = 0
        self.adapt_enable = [0] * CHAINS
        self.mu = [64] * CHAINS
        self.orders = [list(IDENTITY_ORDERS) for _ in range(CHAINS)]
        self.lut_bank_cfg = [0] * CHAINS
        self.pa_fault = [0] * CHAINS
        self.tx_pulse = [0] * CHAINS
        self.unfreeze_pulse = [0] * CHAINS
        self.clear_pulse = [0] * CHAINS
        self.job_queue = []
        self.imports = []
        self.read_addr = (0, 0, 0)
        self.read_log = []
        self.clear_records()
        self.align = None
        self.align_holding = False
        self.nmse = None
        self.solve = None
        self.current = None
        self.jobs_sent = []
        self.protocol_errors = []
        self.model = [ref.Chain() for _ in range(CHAINS)]
        # ADAPT_JUDGE_SCATTER, at its reset value unless a test changes it
        self.scatter = ref.SCATTER
        self.has_scatter = hasattr(dut, "judge_scatter")
        self.has_job_abort = hasattr(dut, "job_abort")
        self.bursty = False
        self.lut_stall = 0
        self.imports_at_solve = []
        # Alignment stays busy this long after an abort or release, and fast mode makes
        # alignment and NMSE answer in the next clock
        self.align_drain = 0
        self.align_idle_at = 0
        self.align_jobs = 0
        self.fast = False

    def clear_records(self):
        self.ends = []
        self.releases = []
        self.lut_writes = []
        self.begins = []
        self.write_ends = []
        self.writebacks = []
        self.steps_seen = []

    # Drive and sample
    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.adapt_enable.value = sum(v << c for c, v in enumerate(self.adapt_enable))
        dut.mu.value = sum((v & 0xFF) << (8 * c) for c, v in enumerate(self.mu))
        dut.basis.value = sum(basis_word(self.orders[c]) << (BASIS_W * c) for c in range(CHAINS))
        dut.lut_bank_cfg.value = sum(v << c for c, v in enumerate(self.lut_bank_cfg))
        dut.pa_fault.value = sum(v << c for c, v in enumerate(self.pa_fault))
        dut.tx_change.value = sum(v << c for c, v in enumerate(self.tx_pulse))
        dut.unfreeze.value = sum(v << c for c, v in enumerate(self.unfreeze_pulse))
        if hasattr(dut, "clear"):
            dut.clear.value = sum(v << c for c, v in enumerate(self.clear_pulse))

        # The scheduler stand-in offers a job after its capture, with the flag of every abort
        # cause its chain met from the capture start up to the clock before
        job = self.job_queue[0] if self.job_queue else None
        if job is not None and job.offer_at is None:
            job.offer_at = self.cycle + job.capture
        offered = job is not None and self.cycle >= job.offer_at
        dut.job_valid.value = int(offered)
        dut.job.value = (
            pack([(2, job.chain), (2, job.slot), (2, job.cap_len), (1, 0), (1, job.cap_fail)]) if offered else 0
        )
        if self.has_job_abort:
            dut.job_abort.value = int(offered and job.flagged)
        for waiting in self.job_queue:
            chain = waiting.chain
            if self.tx_pulse[chain] or self.pa_fault[chain] or not self.adapt_enable[chain]:
                waiting.flagged = True
        self.tx_pulse = [0] * CHAINS
        self.unfreeze_pulse = [0] * CHAINS
        self.clear_pulse = [0] * CHAINS
        if self.has_scatter:
            dut.judge_scatter.value = bits(self.scatter)

        def ready():
            return int(rng.random() < 0.6) if self.backpressure else 1

        idle = self.align is None and self.cycle >= self.align_idle_at
        dut.align_job_ready.value = ready() if idle else 0
        self.drive_align()
        dut.nmse_ready.value = ready() if self.nmse is None else 0
        self.drive_nmse()
        dut.solve_ready.value = ready() if self.solve is None else 0
        self.drive_solve()
        dut.lut_wr_ready.value = self.lut_ready()

        imp = self.imports[0] if self.imports else None
        dut.coef_wr_valid.value = int(imp is not None)
        dut.coef_wr.value = pack([(2, imp[0]), (5, imp[1]), (64, cfp(*imp[2]))]) if imp else 0
        chain, coef_set, index = self.read_addr
        dut.coef_rd_chain.value = chain
        dut.coef_rd_set.value = coef_set
        dut.coef_rd_index.value = index

    def lut_ready(self):
        """Random ready, with long stalls in bursty mode like a bank still in use."""
        if self.lut_stall > 0:
            self.lut_stall -= 1
            return 0
        if self.bursty and self.rng.random() < 0.01:
            self.lut_stall = self.rng.randint(50, 300)
            return 0
        return int(self.rng.random() < 0.6) if self.backpressure else 1

    def drive_align(self):
        dut = self.dut
        dut.align_result_valid.value = 0
        dut.align_result.value = 0
        if self.align is None:
            return
        state = self.align
        state["wait"] -= 1
        if state["wait"] > 0:
            return
        job = state["job"]
        cause = job.align_cause
        aborted = state["aborted"]
        fields = [
            (2, job.chain), (2, job.slot), (1, aborted), (3, 0 if aborted else cause), (10, 3),
            (10, 3), (7, 0), (16, 2000), (16, 2000), (48, 5), (48, 6), (48, 7), (48, 8), (14, 2000),
        ]
        dut.align_result_valid.value = 1
        dut.align_result.value = pack(fields)
        self.align_holding = not aborted and cause == 0
        self.align = None

    def drive_nmse(self):
        dut = self.dut
        dut.nmse_done.value = 0
        dut.nmse_result.value = 0
        if self.nmse is None:
            return
        state = self.nmse
        state["wait"] -= 1
        if state["wait"] > 0:
            return
        job = state["job"]
        dut.nmse_done.value = 1
        dut.nmse_result.value = pack(
            [(1, state["aborted"]), (32, bits(job.x)), (32, bits(job.sigma)),
             (64, cfp(*job.gain))]
        )
        self.nmse = None

    def drive_solve(self):
        dut = self.dut
        dut.solve_done.value = 0
        dut.solve_result.value = 0
        dut.delta_valid.value = 0
        dut.delta.value = 0
        if self.solve is None:
            return
        state = self.solve
        job = state["job"]
        if state["wait"] > 0:
            state["wait"] -= 1
            return
        beats = job.delta if (job.solve_cause == 0 and not state["aborted"]) else []
        if state["next"] < len(beats):
            # An offered beat stays until it is taken
            if state["offered"] or self.rng.random() < (0.7 if self.backpressure else 1.0):
                index = state["next"]
                re, im = beats[index]
                dut.delta_valid.value = 1
                dut.delta.value = pack(
                    [(1, index == len(beats) - 1), (5, index), (64, cfp(re, im))]
                )
                state["offered"] = True
            return
        dut.solve_done.value = 1
        dut.solve_result.value = pack(
            [(1, state["aborted"]), (3, 0 if state["aborted"] else job.solve_cause)]
        )
        self.solve = None
        self.align_holding = False

    def sample(self):
        """Handshakes and pulses of the clock edge that follows."""
        dut = self.dut
        rng = self.rng
        if self.job_queue and int(dut.job_valid.value) and int(dut.job_ready.value):
            self.current = self.job_queue.pop(0)
            self.jobs_sent.append(self.current)
        if int(dut.align_job_valid.value) and int(dut.align_job_ready.value):
            word = unpack(int(dut.align_job.value), ALIGN_JOB_LAYOUT)
            if self.align_holding:
                self.protocol_errors.append(f"cycle {self.cycle}: align job while the last is held")
            self.align = dict(job=self.current, wait=self.answer_wait(), aborted=0, word=word)
            self.align_jobs += 1
        if int(dut.align_abort.value):
            self.align_holding = False
            self.align_idle_at = self.cycle + self.align_drain
            if self.align is not None:
                self.align["aborted"] = 1
                self.align["wait"] = min(self.align["wait"], 3)
        if int(dut.nmse_valid.value) and int(dut.nmse_ready.value):
            self.nmse = dict(job=self.current, wait=self.answer_wait(), aborted=0)
        if int(dut.solve_valid.value) and int(dut.solve_ready.value):
            word = unpack(int(dut.solve_req.value), SOLVE_REQ_LAYOUT)
            self.solve = dict(job=self.current, wait=rng.randint(20, 60), aborted=0, next=0,
                              word=word, offered=False)
        if int(dut.adapt_abort.value):
            for state in (self.nmse, self.solve):
                if state is not None:
                    state["aborted"] = 1
                    state["wait"] = min(state["wait"], 3)
        if self.solve is not None and self.solve["offered"]:
            if int(dut.delta_valid.value) and int(dut.delta_ready.value):
                self.solve["next"] += 1
                self.solve["offered"] = False
        if int(dut.lut_wr_valid.value) and int(dut.lut_wr_ready.value):
            self.lut_writes.append(unpack(int(dut.lut_wr.value), LUT_WR_LAYOUT))
        if self.imports and int(dut.coef_wr_valid.value) and int(dut.coef_wr_ready.value):
            self.imports.pop(0)
        begin = int(dut.lut_write_begin.value)
        end = int(dut.lut_write_end.value)
        if begin:
            self.begins.append(begin)
        if end:
            self.write_ends.append(end)
        if int(dut.lut_bank_writeback.value):
            self.writebacks.append((self.cycle, int(dut.lut_bank_writeback.value)))
        if int(dut.job_end_valid.value):
            self.ends.append(
                (int(dut.job_end_chain.value), int(dut.job_end.value), int(dut.job_end_cause.value))
            )
        if int(dut.slot_release_valid.value):
            self.releases.append(int(dut.slot_release_slot.value))
        self.read_log.append(int(dut.coef_rd_data.value) if dut.coef_rd_data.value.is_resolvable
                             else None)
        step = int(dut.job_step.value)
        if int(dut.job_busy.value):
            self.steps_seen.append(step)
        self.step_now = step
        if step == STEP_SOLVE and self.imports_at_solve:
            self.imports += self.imports_at_solve
            self.imports_at_solve = []

    async def clocks(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.inject_abort()
            self.cycle += 1

    def answer_wait(self):
        return 1 if self.fast else self.rng.randint(4, 30)

    def inject_abort(self):
        job = self.current
        if job is None or job.abort is None or self.step_now != job.abort[0]:
            return
        # An optional third field waits that many clocks into the step
        if len(job.abort) > 2 and job.abort[2] > 0:
            job.abort = (job.abort[0], job.abort[1], job.abort[2] - 1)
            return
        if job.abort[0] == STEP_UPDATE and not self.lut_writes:
            return
        kind = job.abort[1]
        if kind == "pa":
            self.pa_fault[job.chain] = 1
        elif kind == "tx":
            self.tx_pulse[job.chain] = 1
        else:
            self.adapt_enable[job.chain] = 0
        self.abort_kind = kind
        self.abort_cycle = self.cycle
        job.abort = None

    async def start(self):
        dut = self.dut
        # Reset goes low before the first clock edge, so no flop runs from its random state
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        await self.reset()

    async def reset(self, cycles=5):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        # Every input at a random value while in reset
        for name in ("adapt_enable", "mu", "basis", "lut_bank_cfg", "tx_change", "pa_fault",
                     "unfreeze", "job_valid", "job", "job_abort", "align_job_ready", "align_result_valid",
                     "align_result", "nmse_ready", "nmse_done", "nmse_result", "solve_ready",
                     "solve_done", "solve_result", "delta_valid", "delta", "lut_wr_ready",
                     "coef_wr_valid", "coef_wr", "coef_rd_chain", "coef_rd_set", "coef_rd_index"):
            if name == "job_abort" and not self.has_job_abort:
                continue
            handle = getattr(dut, name)
            handle.value = self.rng.getrandbits(len(handle))
        # The clear input is held high through reset without drawing from the generator,
        # so the stimulus of every other input is unchanged
        if hasattr(dut, "clear"):
            dut.clear.value = (1 << len(dut.clear)) - 1
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.job_queue = []
        self.imports = []
        self.align = None
        self.align_holding = False
        self.align_idle_at = 0
        self.nmse = None
        self.solve = None
        self.current = None
        self.pa_fault = [0] * CHAINS
        self.adapt_enable = [0] * CHAINS
        self.model = [ref.Chain() for _ in range(CHAINS)]
        self.clear_records()
        self.drive()
        dut.rst_n.value = 1
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def wait_ready(self, limit=400):
        for _ in range(limit):
            await self.clocks()
            if int(self.dut.job_ready.value):
                return
        raise AssertionError("job_ready never rose after reset")

    # Configuration
    async def enable(self, chain, bank=0, orders=None, mu=None):
        # A fresh start needs a rising edge of the enable
        if self.adapt_enable[chain]:
            await self.disable(chain)
        if orders is not None:
            self.orders[chain] = list(orders)
        if mu is not None:
            self.mu[chain] = mu
        self.lut_bank_cfg[chain] = bank
        self.adapt_enable[chain] = 1
        self.model[chain].enable(bank)
        await self.clocks(2)

    async def disable(self, chain):
        self.adapt_enable[chain] = 0
        self.model[chain].rollback()
        await self.clocks(4)

    async def tx_change(self, chain):
        self.tx_pulse[chain] = 1
        self.model[chain].tx_change()
        await self.clocks(2)

    async def unfreeze(self, chain):
        self.unfreeze_pulse[chain] = 1
        self.model[chain].unfreeze()
        await self.clocks(2)

    async def clear(self, chain):
        self.clear_pulse[chain] = 1
        self.model[chain].clear()
        await self.clocks(1)

    # Jobs
    def random_delta(self, count):
        rng = self.rng
        out = []
        for index in range(count):
            scale = 0.2 / (1 + index)
            out.append((F32(rng.gauss(0, scale)), F32(rng.gauss(0, scale))))
        return out

    async def run_job(self, job, limit=40000):
        """Run one job to its end, check it against the model and return the end."""
        chain = self.model[job.chain]
        count = sum(self.orders[job.chain])
        if job.delta is None:
            job.delta = self.random_delta(count)
        self.clear_records()
        self.job_queue.append(job)
        self.abort_kind = None
        self.abort_cycle = None
        for _ in range(limit):
            await self.clocks()
            if self.ends:
                if self.abort_cycle is not None:
                    self.abort_latency = self.cycle - self.abort_cycle
                break
        else:
            raise AssertionError(f"job on chain {job.chain} did not end in {limit} clocks")
        await self.clocks(2)
        assert len(self.ends) == 1, f"{len(self.ends)} ends for one job"
        assert self.releases == [job.slot], f"slot releases {self.releases}, expected [{job.slot}]"
        expected = self.predict(job, chain, count)
        seen = self.ends[0]
        assert seen == (job.chain,) + expected[:2], f"job end {seen}, expected {expected[:2]}"
        assert not self.protocol_errors, self.protocol_errors
        if expected[0] == ref.END_UPDATE:
            self.check_lut(job, chain)
        else:
            assert not self.write_ends, "LUT write end without an update"
        self.current = None
        return expected[0]

    def predict(self, job, chain, count):
        """Model of one job, applied to the chain's model state."""
        kind = getattr(self, "abort_kind", None)
        chain.hold = False
        if chain.frozen or count == 0 or count > ref.MAX_COEFS:
            result = (ref.END_REFUSED, ref.CAUSE_NONE, True)
        elif job.cap_fail:
            result = (ref.END_REJECT, ref.CAUSE_CAPTURE, True)
        elif job.align_cause and kind is None:
            result = (ref.END_REJECT, job.align_cause, True)
        elif kind is not None:
            result = self.predict_abort(job, chain, kind)
        else:
            chain.nmse = job.x
            verdict = chain.judge(job.x, job.sigma, job.cap_len, self.scatter)
            if verdict is not None:
                result = verdict
            elif job.solve_cause:
                result = (ref.END_REJECT, job.solve_cause, False)
            else:
                coefs = chain.update(self.mu[job.chain], job.delta)
                self.expected_coefs = coefs
                result = (ref.END_UPDATE, ref.CAUSE_NONE, False)
        if result[0] == ref.END_UPDATE:
            chain.swap(self.expected_coefs)
        chain.end(*result)
        if kind == "pa":
            chain.pa_fault()
        elif kind == "tx":
            chain.tx_change()
        elif kind == "off":
            chain.rollback()
        return result

    def predict_abort(self, job, chain, kind):
        """An abort ends the job as EndAbort, after any judging that finished before it."""
        step = self.abort_step
        if step in (STEP_JUDGE, STEP_SOLVE, STEP_UPDATE):
            chain.nmse = job.x
        if step in (STEP_SOLVE, STEP_UPDATE):
            chain.judge(job.x, job.sigma, job.cap_len, self.scatter)
        return (ref.END_ABORT, ref.CAUSE_NONE, step in (STEP_ALIGN, STEP_NMSE))

    def check_lut(self, job, chain):
        target = chain.active_bank
        entries = ref.lut_entries(self.expected_coefs, self.orders[job.chain])
        assert len(self.lut_writes) == 512, f"{len(self.lut_writes)} LUT writes, expected 512"
        seen = {}
        for write in self.lut_writes:
            assert write["chain"] == job.chain and write["bank"] == target, write
            key = (write["branch"], write["entry"])
            assert key not in seen, f"entry {key} written twice"
            seen[key] = (signed16(write["i"]), signed16(write["q"]))
        mismatches = [(k, seen[k], entries[k]) for k in entries if seen[k] != entries[k]]
        assert not mismatches, f"{len(mismatches)} LUT entries differ, first {mismatches[:4]}"
        assert self.begins and self.write_ends, "missing LUT write begin or end pulse"
        expected_pulse = 1 << (2 * job.chain + target)
        assert self.begins == [expected_pulse] and self.write_ends == [expected_pulse]

    async def check_status(self, chains=range(CHAINS)):
        word = int(self.dut.status.value)
        for c in chains:
            st = unpack(word >> (STATUS_W * c), STATUS_LAYOUT)
            m = self.model[c]
            expected = dict(
                frozen=int(m.frozen), hold=int(m.hold), baseline=int(m.base is not None),
                trial=int(m.trial is not None), active_bank=m.active_bank,
                good_bank=m.good_bank, rejects=m.rejects, last_end=m.last_end,
                jobs=m.jobs, updates=m.updates, reject_total=m.reject_total, aborts=m.aborts,
            )
            if m.reject_total:
                expected["last_cause"] = m.last_cause
            for name, value in expected.items():
                assert st[name] == value, f"chain {c} status {name} {st[name]}, expected {value}"
            assert st["nmse"] == bits(m.nmse), f"chain {c} nmse {st['nmse']:#x}"
            if m.base is not None:
                assert st["baseline_nmse"] == bits(m.base_mean), (
                    f"chain {c} baseline {st['baseline_nmse']:#x}, expected {bits(m.base_mean):#x}"
                )
            sel = int(self.dut.lut_bank_sel.value) >> c & 1
            own = int(self.dut.lut_bank_own.value) >> c & 1
            assert own == self.adapt_enable[c], f"chain {c} own {own}"
            if own:
                assert sel == m.active_bank, f"chain {c} bank select {sel}"

    async def read_coef(self, chain, coef_set, index):
        self.read_addr = (chain, coef_set, index)
        await self.clocks(2)
        word = self.read_log[-1]
        assert word is not None, "coefficient read gave X"
        return from_bits(word & 0xFFFFFFFF), from_bits(word >> 32)

    async def check_store(self, chains=range(CHAINS)):
        for c in chains:
            m = self.model[c]
            sets = [(0, m.good)]
            if m.trial is not None:
                sets.append((1, m.trial_coefs))
            for coef_set, coefs in sets:
                for index in range(ref.MAX_COEFS):
                    re, im = await self.read_coef(c, coef_set, index)
                    exp = coefs[index]
                    assert (bits(re), bits(im)) == (bits(exp[0]), bits(exp[1])), (
                        f"chain {c} set {coef_set} index {index}: {re} {im}, expected {exp}"
                    )


async def make_tb(dut, seed, backpressure=True):
    tb = CoefTb(dut, seed, backpressure)
    await tb.start()
    await tb.wait_ready()
    return tb


async def baseline(tb, chain, x=0.01, sigma=0.0002):
    """Two matching measurements: the first ends as a measure, the second forms the baseline."""
    assert await tb.run_job(Job(chain, x=x, sigma=sigma)) == ref.END_MEASURE
    return await tb.run_job(Job(chain, x=x * 1.05, sigma=sigma))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def first_access_after_reset(dut):
    """Identity store, ready low through the sweep, a job and an import waiting from cycle one."""
    tb = CoefTb(dut, 11)
    await tb.start()
    tb.read_addr = (2, 0, 0)
    tb.job_queue.append(Job(0, slot=3, cap_fail=True))
    tb.imports.append((1, 5, (F32(0.5), F32(-0.25))))
    await tb.clocks(1)
    word = tb.read_log[-1]
    assert word is not None and from_bits(word & 0xFFFFFFFF) == 1.0 and word >> 32 == 0
    ready_cycles = 0
    for _ in range(300):
        if int(dut.job_ready.value):
            break
        assert tb.jobs_sent == [] and tb.imports, "job or import taken during the sweep"
        await tb.clocks()
        ready_cycles += 1
    assert 0 < ready_cycles < 300
    dut._log.info("job_ready rose %d clocks after reset", ready_cycles)
    await tb.clocks(20)
    assert not tb.imports, "import not taken"
    tb.model[1].good[5] = (F32(0.5), F32(-0.25))
    assert tb.ends == [(0, ref.END_ABORT, 0)], tb.ends
    tb.model[0].end(ref.END_ABORT, ref.CAUSE_NONE, True)
    assert tb.releases == [3]
    await tb.check_store()
    await tb.check_status()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def judge_cases(dut):
    """Measure, baseline, accept, reject with rollback, and eight undecided captures to a rollback."""
    tb = await make_tb(dut, 21)
    orders = [3, 2, 0, 0, 2, 0, 0, 0]
    await tb.enable(0, bank=1, orders=orders, mu=96)

    # Measurements that disagree by more than 1 dB stay measurements
    assert await tb.run_job(Job(0, x=0.02)) == ref.END_MEASURE
    assert await tb.run_job(Job(0, x=0.01)) == ref.END_MEASURE
    assert await tb.run_job(Job(0, x=0.011)) == ref.END_UPDATE
    await tb.check_status()
    await tb.check_store([0])

    # Clearly better: accepted, and the next update goes on trial
    assert await tb.run_job(Job(0, x=0.005, sigma=0.0001)) == ref.END_UPDATE
    await tb.check_status()
    await tb.check_store([0])

    # Clearly worse: rolled back as a reject
    assert await tb.run_job(Job(0, x=0.02, sigma=0.0001)) == ref.END_REJECT
    await tb.check_status()
    assert tb.model[0].rejects == 1

    # Baseline with no trial goes straight to an update, which clears the count
    assert await tb.run_job(Job(0, x=0.006, sigma=0.0001)) == ref.END_UPDATE
    await tb.check_status()
    assert tb.model[0].rejects == 0

    # Undecided: noisy captures on both sides of the limit until the eighth rolls back. The
    # baseline has two captures, so the chain goes on adapting rather than holding.
    for n, x in enumerate([0.0066, 0.0064, 0.0058, 0.0060, 0.0067, 0.0059, 0.0065, 0.0061]):
        end = await tb.run_job(Job(0, x=x, sigma=0.004))
        assert end == ref.END_HOLD, f"capture {n} ended {end}"
        await tb.check_status()
    assert not tb.model[0].hold and tb.model[0].trial is None
    await tb.check_store([0])

    # The next job adds a capture to the baseline and solves
    assert await tb.run_job(Job(0, x=0.0056, sigma=0.0001)) == ref.END_UPDATE
    assert tb.model[0].base[2] == 3
    await tb.check_status()


def next_up(value):
    return np.nextafter(F32(value), F32(np.inf), dtype=np.float32)


def next_down(value):
    return np.nextafter(F32(value), F32(-np.inf), dtype=np.float32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def formation_boundary(dut):
    """Baseline formation exactly at and one ulp past each 1 dB limit."""
    tb = await make_tb(dut, 111)
    await tb.enable(1, orders=[2, 0, 0, 0, 0, 0, 0, 0])
    # A first measurement with a long mantissa, so one ulp of 10^0.1 moves the product
    x1 = F32(np.ldexp(F32(2.0) - F32(2.0**-22), -6))
    upper = ref.fmul(ref.ONE_DB, x1)
    # The smallest x whose limit still reaches x1
    lower = F32(x1 / ref.ONE_DB)
    while ref.fmul(ref.ONE_DB, lower) >= x1:
        lower = next_down(lower)
    while ref.fmul(ref.ONE_DB, lower) < x1:
        lower = next_up(lower)
    cases = [(upper, ref.END_UPDATE), (next_up(upper), ref.END_MEASURE),
             (lower, ref.END_UPDATE), (next_down(lower), ref.END_MEASURE)]
    for x, expected in cases:
        await tb.tx_change(1)
        assert await tb.run_job(Job(1, x=x1, sigma=0.0001)) == ref.END_MEASURE
        end = await tb.run_job(Job(1, x=x, sigma=0.0001))
        assert end == expected, f"x {x!r} after x1 {x1!r}: end {end}, expected {expected}"
        await tb.check_status([1])


def judge_edge(chain, sigma, miss, hit, outcome, x=None, cap_len=1, scatter=ref.SCATTER):
    """Adjacent x values either side of the edge where the model's judge turns to outcome.

    Positive singles order like their bit patterns, so the edge is found by bisection on
    the bits between miss (another end) and hit (the outcome)."""

    def hits(word):
        trial = copy.deepcopy(chain)
        if x is None:
            result = trial.judge(from_bits(word), F32(sigma), cap_len, scatter)
        else:
            result = trial.judge(F32(x), from_bits(word), cap_len, scatter)
        return (result[0] if result else ref.END_UPDATE) == outcome

    miss, hit = bits(F32(miss)), bits(F32(hit))
    assert not hits(miss) and hits(hit)
    while abs(hit - miss) > 1:
        middle = (miss + hit) // 2
        if hits(middle):
            hit = middle
        else:
            miss = middle
    return from_bits(miss), from_bits(hit)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def judge_boundary(dut):
    """Trial captures one ulp either side of the reject and the accept edges."""
    tb = await make_tb(dut, 141)
    await tb.enable(0, orders=[2, 0, 0, 0, 0, 0, 0, 0])
    sigma = 0.0002
    for outcome, other, miss, hit in (
        (ref.END_REJECT, ref.END_HOLD, 0.0125, 0.03),
        (ref.END_UPDATE, ref.END_HOLD, 0.0125, 0.005),
    ):
        for pick in (0, 1):
            await tb.tx_change(0)
            assert await tb.run_job(Job(0, x=0.01, sigma=0.0001)) == ref.END_MEASURE
            assert await tb.run_job(Job(0, x=0.0101, sigma=0.0001)) == ref.END_UPDATE
            before, after = judge_edge(tb.model[0], sigma, miss, hit, outcome)
            x = after if pick else before
            expected = outcome if pick else other
            end = await tb.run_job(Job(0, x=x, sigma=sigma))
            assert end == expected, f"x {x!r}: end {end}, expected {expected}"
            await tb.check_status([0])

    # The same edge found by sigma, where trial and baseline variances weigh alike
    x = F32(0.03)
    for pick in (0, 1):
        await tb.tx_change(0)
        assert await tb.run_job(Job(0, x=0.01, sigma=0.0003)) == ref.END_MEASURE
        assert await tb.run_job(Job(0, x=0.0101, sigma=0.0003)) == ref.END_UPDATE
        before, after = judge_edge(tb.model[0], None, 0.005, 0.0001, ref.END_REJECT, x=x)
        sigma = after if pick else before
        expected = ref.END_REJECT if pick else ref.END_HOLD
        end = await tb.run_job(Job(0, x=x, sigma=sigma))
        assert end == expected, f"sigma {sigma!r}: end {end}, expected {expected}"
        await tb.check_status([0])


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def damping_and_lut_exact(dut):
    """Random layouts, imported coefficients, steps and mu, LUT entries bit-exact."""
    tb = await make_tb(dut, 31)
    tb.bursty = True
    rng = tb.rng
    layouts = [
        [1, 0, 0, 0, 0, 0, 0, 0],
        [7, 5, 4, 3, 2, 2, 1, 0],
        [3, 3, 3, 3, 3, 3, 3, 3],
        [0, 0, 0, 0, 7, 7, 6, 4],
        [5, 0, 2, 0, 0, 1, 0, 3],
        # chain 1 again, so the trial set written with 24 coefficients must clear its tail
        [2, 2, 2, 2, 1, 1, 1, 0],
    ]
    for n, orders in enumerate(layouts):
        chain = n % CHAINS
        count = sum(orders)
        # Imports land while the chain is disabled, then enabling keeps them as last good
        tb.adapt_enable[chain] = 0
        await tb.clocks(3)
        coefs = [(F32(rng.gauss(0, 0.3)), F32(rng.gauss(0, 0.3))) for _ in range(count)]
        coefs[0] = (F32(1.0 + rng.gauss(0, 0.05)), coefs[0][1])
        for index, value in enumerate(coefs):
            tb.imports.append((chain, index, value))
            tb.model[chain].good[index] = value
        await tb.clocks(count + 4)
        assert not tb.imports
        await tb.enable(chain, bank=rng.randrange(2), orders=orders, mu=rng.randrange(1, 256))
        await baseline(tb, chain)
        dut._log.info(
            "orders %s: %d clocks in the update step with bursty LUT ready",
            orders, tb.steps_seen.count(STEP_UPDATE),
        )
        await tb.check_status([chain])
        await tb.check_store([chain])
    dut._log.info("%d layouts converted bit-exact", len(layouts))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rejects_freeze_unfreeze(dut):
    """Three consecutive rejects freeze the chain on its last good bank until unfreeze."""
    tb = await make_tb(dut, 41)
    await tb.enable(1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 1)
    assert tb.model[1].trial is not None
    assert await tb.run_job(Job(1, cap_fail=True, slot=2)) == ref.END_REJECT
    await tb.check_status([1])
    assert tb.model[1].trial is None
    assert await tb.run_job(Job(1, align_cause=ref.CAUSE_CONFIDENCE)) == ref.END_REJECT
    assert await tb.run_job(Job(1, x=0.01, solve_cause=ref.CAUSE_PIVOT)) == ref.END_REJECT
    await tb.check_status([1])
    assert tb.model[1].frozen
    assert await tb.run_job(Job(1, slot=1)) == ref.END_REFUSED
    await tb.check_status([1])
    await tb.unfreeze(1)
    await tb.check_status([1])
    assert await tb.run_job(Job(1, x=0.0101)) == ref.END_UPDATE
    await tb.check_status([1])
    await tb.check_store([1])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def mode_change_clear(dut):
    """A clear from a change of the pair's mode returns the chain to its reset banks,
    baseline and identity coefficients, and coefficient imports wait for the rewrite."""
    tb = await make_tb(dut, 43)
    await tb.enable(2, bank=1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 2)
    assert tb.model[2].trial is not None
    await tb.enable(3, bank=1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)
    await tb.disable(2)
    await tb.check_status()
    await tb.clear(2)
    # One clock to start the chain and one per word of its 32
    low = 0
    await tb.clocks(1)
    while not int(dut.coef_wr_ready.value):
        low += 1
        assert low <= 40, "coefficient imports still held off"
        await tb.clocks(1)
    assert low == 33, f"imports held off for {low} clocks"
    await tb.check_status()
    await tb.check_store()
    assert tb.model[2].good_bank == 0 and tb.model[3].good_bank == 1


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def aborts_in_every_step(dut):
    """PA fault, transmit change and disable in each step: EndAbort, no swap, no end pulse."""
    tb = await make_tb(dut, 51)
    worst = 0
    kinds = ["pa", "tx", "off"]
    steps = [STEP_ALIGN, STEP_NMSE, STEP_JUDGE, STEP_SOLVE, STEP_UPDATE]
    n = 0
    for step in steps:
        for kind in kinds:
            chain = n % CHAINS
            n += 1
            tb.pa_fault[chain] = 0
            await tb.enable(chain, orders=[4, 2, 0, 0, 1, 0, 0, 0])
            await baseline(tb, chain)
            sel_before = tb.model[chain].active_bank
            tb.abort_step = step
            job = Job(chain, x=0.005, sigma=0.0001, abort=(step, kind))
            end = await tb.run_job(job)
            assert end == ref.END_ABORT, f"step {step} {kind}: end {end}"
            assert tb.abort_latency < 1200, f"abort took {tb.abort_latency} clocks"
            worst = max(worst, tb.abort_latency)
            if step == STEP_UPDATE:
                assert tb.begins and not tb.write_ends
                assert len(tb.lut_writes) < 512
            else:
                assert not tb.lut_writes
            await tb.clocks(5)
            await tb.check_status([chain])
            if kind == "off":
                assert tb.writebacks, "no bank writeback after disable"
                sel = int(dut.lut_bank_sel.value) >> chain & 1
                assert sel == tb.model[chain].good_bank
            else:
                assert int(dut.lut_bank_sel.value) >> chain & 1 == tb.model[chain].active_bank
            dut._log.info("abort in step %d by %s: bank %d before", step, kind, sel_before)
            tb.pa_fault[chain] = 0
            tb.abort_step = None
    dut._log.info("longest abort to job end: %d clocks (responders answer within 30)", worst)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def abort_while_alignment_drains(dut):
    """A job aborted while alignment is still busy with the last one ends at once."""
    tb = await make_tb(dut, 61)
    # Longer than alignment can take to go idle when its last read waits a whole arbiter
    # window for a grant (4,096 + 50 + 1,100 clocks)
    tb.align_drain = 6000
    for kind in ("pa", "tx", "off"):
        await tb.enable(0, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        await tb.enable(1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        tb.abort_step = STEP_NMSE
        assert await tb.run_job(Job(0, slot=2, abort=(STEP_NMSE, "tx"))) == ref.END_ABORT
        assert tb.cycle < tb.align_idle_at, "alignment was not left draining"
        jobs_before = tb.align_jobs
        tb.abort_step = STEP_ALIGN
        end = await tb.run_job(Job(1, slot=3, abort=(STEP_ALIGN, kind, 100)))
        assert end == ref.END_ABORT, f"{kind}: end {end}"
        assert tb.abort_latency < 1200, f"{kind}: abort took {tb.abort_latency} clocks"
        assert tb.align_jobs == jobs_before, "the aborted job was still sent to alignment"
        dut._log.info("abort by %s while alignment drains: job end after %d clocks", kind, tb.abort_latency)
        tb.abort_step = None
        tb.pa_fault[1] = 0

        # Once alignment is idle, the next job of the chain runs as usual
        await tb.enable(1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        assert await tb.run_job(Job(1, slot=1), limit=20000) == ref.END_MEASURE
        await tb.check_status([0, 1])


# The judge's schedule issues 31 operations and raises done 73 clocks after its start, so
# aborts are placed over its whole run.
JUDGE_RESULTS = 31
ABORT_OFFSETS = 72


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def judge_abort_then_fast_job(dut):
    """A job whose judge starts right after an aborted judge takes only its own results."""
    tb = await make_tb(dut, 71, backpressure=False)
    tb.fast = True
    stale_runs = 0
    for after in range(0, ABORT_OFFSETS):
        await tb.enable(0, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        if not tb.adapt_enable[1]:
            await tb.enable(1, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        first = Job(0, slot=0, x=0.01, abort=(STEP_JUDGE, "tx", after))
        second = Job(1, slot=1, x=0.0101, sigma=0.0002)
        first.delta = tb.random_delta(3)
        second.delta = tb.random_delta(3)
        tb.clear_records()
        tb.abort_kind = None
        tb.abort_cycle = None
        tb.job_queue += [first, second]
        offered = taken = 0
        for _ in range(4000):
            await tb.clocks()
            if tb.current is second and tb.step_now == STEP_JUDGE:
                offered += int(dut.u_judge.res_valid.value)
                taken += int(dut.u_judge.take_result.value)
            if len(tb.ends) == 2:
                break
        else:
            raise AssertionError(f"after {after}: {len(tb.ends)} of 2 jobs ended")
        await tb.clocks(2)
        assert tb.abort_cycle is not None, f"after {after}: the first judge ended before its abort"
        tb.abort_step = STEP_JUDGE
        want_first = tb.predict(first, tb.model[0], 3)
        tb.abort_kind = None
        want_second = tb.predict(second, tb.model[1], 3)
        assert tb.ends == [(0,) + want_first[:2], (1,) + want_second[:2]], f"after {after}: ends {tb.ends}"
        assert taken == JUDGE_RESULTS, f"after {after}: the second judge took {taken} results, {offered} offered"
        stale_runs += int(offered > taken)
        tb.current = None
        await tb.check_status([0, 1])
    dut._log.info("stale results reached the next judge in %d of %d runs", stale_runs, ABORT_OFFSETS)
    assert stale_runs > 0, "no run left results in the chain for the next judge"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def pa_fault_clears_hold(dut):
    """A PA fault on a holding chain clears the hold with the baseline, so jobs start again."""
    tb = await make_tb(dut, 5)
    await tb.enable(0, bank=0, orders=[2, 0, 0, 0, 0, 0, 0, 0])
    assert await tb.run_job(Job(0, x=0.01, sigma=0.0002)) == ref.END_MEASURE
    assert await tb.run_job(Job(0, x=0.0105, sigma=0.0002)) == ref.END_UPDATE
    for _ in range(7):
        assert await tb.run_job(Job(0, x=0.0055, sigma=0.006)) == ref.END_HOLD

    # The eighth capture accepts, so the baseline takes all eight, and the next trial holds
    assert await tb.run_job(Job(0, x=0.0055, sigma=0.0)) == ref.END_UPDATE
    for _ in range(8):
        assert await tb.run_job(Job(0, x=0.0055, sigma=0.02)) == ref.END_HOLD
    await tb.check_status()
    assert tb.model[0].hold and tb.model[0].base is not None

    # Fault latched for 50 clocks, then cleared
    tb.pa_fault[0] = 1
    tb.model[0].pa_fault()
    await tb.clocks(50)
    tb.pa_fault[0] = 0
    await tb.clocks(50)
    await tb.check_status()
    assert not tb.model[0].hold and tb.model[0].base is None

    # The chain measures afresh
    assert await tb.run_job(Job(0, x=0.01, sigma=0.0002)) == ref.END_MEASURE
    await tb.check_status()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def tx_change_at_accept(dut):
    """A transmit change in the clock that takes the job, or the next, aborts it."""
    tb = await make_tb(dut, 121)
    for delay in (0, 1, 2):
        await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        await baseline(tb, 3)
        assert int(dut.job_ready.value)
        tb.clear_records()
        job = Job(3, slot=1, x=0.004, sigma=0.0001)
        job.delta = tb.random_delta(3)
        tb.job_queue.append(job)
        if delay == 0:
            tb.tx_pulse[3] = 1
        else:
            await tb.clocks(delay)
            tb.tx_pulse[3] = 1
        for _ in range(20000):
            await tb.clocks()
            if tb.ends:
                break
        await tb.clocks(2)
        assert tb.ends == [(3, ref.END_ABORT, 0)], f"delay {delay}: ends {tb.ends}"
        assert tb.releases == [1]
        assert not tb.lut_writes
        chain = tb.model[3]
        chain.hold = False
        chain.end(ref.END_ABORT, ref.CAUSE_NONE, True)
        chain.tx_change()
        tb.current = None
        await tb.check_status([3])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def identity_update(dut):
    """The identity set with mu = 0 gives 16384 in every entry of branch 0 and zeros elsewhere."""
    tb = await make_tb(dut, 101)
    await tb.enable(0, bank=0, orders=[1, 0, 0, 0, 0, 0, 0, 0], mu=0)
    assert await baseline(tb, 0) == ref.END_UPDATE
    dut._log.info("identity update: %d clocks in the update step", tb.steps_seen.count(STEP_UPDATE))
    assert len(tb.lut_writes) == 512
    for write in tb.lut_writes:
        expected = (16384, 0) if write["branch"] == 0 else (0, 0)
        assert (signed16(write["i"]), signed16(write["q"])) == expected, write
        assert write["bank"] == 1
    await tb.check_status([0])
    assert int(dut.lut_bank_sel.value) & 1 == 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def commit_change_rolls_back(dut):
    """A transmit change with a trial on air rolls it back and clears the baseline."""
    tb = await make_tb(dut, 61)
    await tb.enable(2, bank=1, orders=[2, 0, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 2)
    assert tb.model[2].trial is not None
    await tb.check_status([2])
    await tb.tx_change(2)
    await tb.check_status([2])
    assert int(dut.lut_bank_sel.value) >> 2 & 1 == 1
    assert await tb.run_job(Job(2, x=0.01)) == ref.END_MEASURE
    assert await tb.run_job(Job(2, x=0.0102)) == ref.END_UPDATE
    # A PA fault alone also rolls a trial back
    assert tb.model[2].trial is not None
    tb.pa_fault[2] = 1
    tb.model[2].pa_fault()
    await tb.clocks(3)
    await tb.check_status([2])
    tb.pa_fault[2] = 0
    # Disable writes the last good bank back
    await tb.disable(2)
    assert tb.writebacks, "no writeback pulse"
    await tb.check_status([2])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def import_and_readback(dut):
    """Imports into every chain's last good set, read back through the register port."""
    tb = await make_tb(dut, 71)
    rng = tb.rng
    for _ in range(60):
        chain = rng.randrange(CHAINS)
        index = rng.randrange(ref.MAX_COEFS)
        value = (F32(rng.uniform(-2, 2)), F32(rng.uniform(-2, 2)))
        tb.imports.append((chain, index, value))
        tb.model[chain].good[index] = value
    for _ in range(400):
        await tb.clocks()
        if not tb.imports:
            break
    assert not tb.imports
    await tb.check_store()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def import_during_job(dut):
    """Imports into another chain go ahead while a job reads its own last good set."""
    tb = await make_tb(dut, 131)
    rng = tb.rng
    await tb.enable(0, orders=[3, 2, 0, 0, 1, 0, 0, 0])
    assert await tb.run_job(Job(0, x=0.01)) == ref.END_MEASURE
    values = [(F32(rng.uniform(-1, 1)), F32(rng.uniform(-1, 1))) for _ in range(ref.MAX_COEFS)]
    tb.imports_at_solve = [(2, index, value) for index, value in enumerate(values)]
    assert await tb.run_job(Job(0, x=0.0101)) == ref.END_UPDATE
    assert not tb.imports and not tb.imports_at_solve, "imports still waiting after the job"
    tb.model[2].good = list(values)
    await tb.check_store([0, 2])
    await tb.check_status([0, 2])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_in_mid_job(dut):
    """Reset during the LUT update, then the identity store and a clean job."""
    tb = await make_tb(dut, 81)
    await tb.enable(3, orders=[3, 0, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)
    tb.job_queue.append(Job(3, x=0.004, sigma=0.0001, delta=tb.random_delta(3)))
    for _ in range(40000):
        await tb.clocks()
        if tb.lut_writes:
            break
    assert tb.lut_writes
    await tb.clocks(30)
    await tb.reset()
    # First cycle after reset: nothing is ready, reads give the identity
    assert not int(dut.job_ready.value) and not int(dut.coef_wr_ready.value)
    assert not int(dut.job_end_valid.value) and not int(dut.lut_wr_valid.value)
    await tb.wait_ready()
    await tb.check_store()
    await tb.check_status()
    await tb.enable(3, orders=[3, 0, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)
    await tb.check_store([3])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def random_jobs(dut):
    """Random jobs over all chains with random outcomes, checked against the model."""
    # COEF_SEED and COEF_JOBS widen a local soak; CI runs the defaults
    tb = await make_tb(dut, int(os.environ.get("COEF_SEED", "91")))
    rng = tb.rng
    for chain in range(CHAINS):
        orders = [rng.randrange(4) for _ in range(8)]
        orders[0] = max(orders[0], 1)
        await tb.enable(chain, bank=rng.randrange(2), orders=orders, mu=rng.randrange(1, 200))
    level = [F32(0.01)] * CHAINS
    tally = [0] * 6
    for n in range(int(os.environ.get("COEF_JOBS", "60"))):
        chain = rng.randrange(CHAINS)
        roll = rng.random()
        job = Job(chain, slot=rng.randrange(4))
        job.x = F32(level[chain] * rng.uniform(0.7, 1.3))
        job.sigma = F32(job.x * rng.uniform(0.01, 0.2))
        if roll < 0.08:
            job.cap_fail = True
        elif roll < 0.16:
            job.align_cause = rng.choice([ref.CAUSE_CONFIDENCE, ref.CAUSE_DELAY_STEP])
        elif roll < 0.22:
            job.solve_cause = ref.CAUSE_PIVOT
        elif roll < 0.25:
            job.x = F32(np.inf)
        elif roll < 0.45:
            step = rng.choice([STEP_ALIGN, STEP_NMSE, STEP_JUDGE, STEP_SOLVE, STEP_UPDATE])
            job.abort = (step, rng.choice(["pa", "tx", "off"]))
            tb.abort_step = step
        tally[await tb.run_job(job)] += 1
        kind = tb.abort_kind
        tb.abort_step = None
        if kind == "pa":
            tb.pa_fault[chain] = 0
        elif kind == "off":
            await tb.enable(chain, bank=rng.randrange(2))
        level[chain] = F32(level[chain] * 0.97)
        if tb.model[chain].frozen and rng.random() < 0.5:
            await tb.unfreeze(chain)
        await tb.check_status([chain])
    await tb.check_store()
    dut._log.info("ends (update, reject, measure, hold, abort, refused): %s", tally)
    assert all(tally[end] for end in (ref.END_UPDATE, ref.END_REJECT, ref.END_MEASURE,
                                      ref.END_ABORT)), tally


# Chains of the judge sweep

SWEEP_CHAINS = Path(__file__).resolve().parents[2] / "tests" / "cases" / "judge_sweep_chains.json"
SWEEP_MAX_JOBS = 48


def sweep_violations(data, case, outcome):
    found = []
    if outcome not in ("accept", "rollback", "hold"):
        found.append(outcome)
    if case in data["no_accept"] and outcome == "accept":
        found.append("accepted")
    if case in data["no_rollback"] and outcome == "rollback":
        found.append("rolled back")
    return found


def chain_status(tb, chain=0):
    return unpack(int(tb.dut.status.value) >> (STATUS_W * chain), STATUS_LAYOUT)


async def sweep_chain(tb, entry):
    """One chain: the baseline forms and grows to its size, then one trial runs until it is decided.

    The phase of each job and the outcome come from the unit's own status and ends, so the chain
    follows the unit even after it parts from the reference. Returns the outcome, the ends seen
    and the first difference from the reference, if any."""
    await tb.enable(0, orders=IDENTITY_ORDERS)
    used = {"baseline": 0, "trial": 0}
    size = 0
    ends = []
    differs = None
    for number in range(1, SWEEP_MAX_JOBS + 1):
        phase = "trial" if chain_status(tb)["trial"] else "baseline"
        if used[phase] == len(entry["captures"][phase]):
            return f"out of {phase} captures", ends, differs
        capture = entry["captures"][phase][used[phase]]
        used[phase] += 1
        job = Job(0, x=capture["x"], sigma=capture["sigma"], cap_len=entry["cap_len"], align_cause=capture["cause"])
        judged = phase == "baseline" and not capture["cause"]
        if judged and (size + 1 if size else 2) < entry["baseline_captures"]:
            # Until the baseline has its size, the solve fails, so no trial goes on air and the
            # next job adds a capture to the baseline. An unfreeze then clears the reject count.
            job.solve_cause = ref.CAUSE_PIVOT
        try:
            await tb.run_job(job)
        except AssertionError as error:
            if differs is None:
                differs = f"job {number} ({phase} capture {used[phase]}): {str(error).splitlines()[0]}"
            tb.current = None
            tb.job_queue = []
            if not tb.ends:
                return "stuck", ends, differs
        seen = list(tb.ends[0][1:])
        ends.append(seen)
        if seen == [ref.END_REJECT, ref.CAUSE_PIVOT]:
            await tb.unfreeze(0)
        status = chain_status(tb)
        if judged:
            size = min(size + 1 if size else 2, ref.BASELINE_LIMIT) if seen[0] != ref.END_MEASURE else 0
        if not status["baseline"]:
            size = 0
        if phase == "trial":
            if seen == [ref.END_REJECT, ref.CAUSE_ROLLBACK]:
                return "rollback", ends, differs
            if seen == [ref.END_UPDATE, ref.CAUSE_NONE]:
                return "accept", ends, differs
            if seen[0] == ref.END_HOLD and not status["trial"]:
                return "hold", ends, differs
        if status["frozen"]:
            return "frozen", ends, differs
    return "undecided", ends, differs


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def judge_sweep_chains(dut):
    """Chains of the judge sweep: every end as the reference and the sweep's judge give it, and no chain
    accepts a bank 2 dB worse, rolls back an unchanged or better one, or freezes."""
    data = json.loads(SWEEP_CHAINS.read_text())
    tb = await make_tb(dut, 81, backpressure=False)
    tb.fast = True
    assert tb.has_scatter, "the unit has no judge_scatter input"
    tb.scatter = F32(data["scatter"])
    differences = []
    broken = []
    for entry in data["chains"]:
        label = (f"{entry['level']} bank, {entry['baseline_captures']} baseline captures, {entry['case']}, "
                 f"N = {entry['length']}, {'mixed' if entry['mixed'] else 'clean'}, seed {entry['seed']}")
        outcome, ends, differs = await sweep_chain(tb, entry)
        if differs is None and ends != entry["ends"]:
            differs = f"ends {ends}, the sweep's judge {entry['ends']}"
        if differs is None and outcome != entry["outcome"]:
            differs = f"outcome {outcome}, the sweep's {entry['outcome']}"
        for found in sweep_violations(data, entry["case"], outcome):
            broken.append(f"{label}: {found}")
            dut._log.error(f"outcome rule: {label}: {found}")
        if differs:
            differences.append(f"{label}: {differs}")
            dut._log.error(f"differs: {label}: {differs}")
            # Start the next chain in step with the reference again
            await tb.reset()
            await tb.wait_ready()
            continue
        await tb.check_status([0])
        if tb.model[0].hold:
            # A software job of a holding chain clears the hold
            capture = next(c for c in entry["captures"]["baseline"][::-1] if not c["cause"])
            await tb.run_job(Job(0, x=capture["x"], sigma=capture["sigma"], cap_len=entry["cap_len"]))
            assert not tb.model[0].hold
            await tb.check_status([0])
        dut._log.info(f"{label}: {outcome}")
    chains = len(data["chains"])
    dut._log.info(f"{chains} chains, {len(broken)} break the outcome rule, {len(differences)} differ")
    assert not broken and not differences, (
        f"{len(broken)} of {chains} chains break the outcome rule, {len(differences)} differ from the reference "
        f"or the sweep; first: {(broken + differences)[0]}")


# Causes that come before the manager takes the job

async def wait_ends(tb, count, limit=40000):
    for _ in range(limit):
        await tb.clocks()
        if len(tb.ends) >= count:
            break
    await tb.clocks(2)
    assert len(tb.ends) == count, f"{len(tb.ends)} of {count} jobs ended: {tb.ends}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def tx_change_before_accept(dut):
    """A transmit change late in a job's capture, before the manager takes the job, aborts it (DR-4)."""
    tb = await make_tb(dut, 121)
    for before in (1, 2, 30):
        await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
        await baseline(tb, 3)
        assert int(dut.job_ready.value)
        tb.clear_records()
        job = Job(3, slot=1, x=0.004, sigma=0.0001, capture=40)
        job.delta = tb.random_delta(3)
        tb.job_queue.append(job)
        await tb.clocks(40 - before)
        assert tb.job_queue and not int(dut.job_busy.value)
        tb.tx_pulse[3] = 1
        chain = tb.model[3]
        chain.tx_change()
        await wait_ends(tb, 1)
        assert tb.ends == [(3, ref.END_ABORT, 0)], f"tx_change {before} clocks before the offer: ends {tb.ends}"
        assert tb.releases == [1]
        assert not tb.lut_writes
        chain.hold = False
        chain.end(ref.END_ABORT, ref.CAUSE_NONE, True)
        tb.current = None
        await tb.check_status([3])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def tx_change_while_queued(dut):
    """Chain 3's job waits behind a job of chain 0 and gets a transmit change meanwhile (DR-4)."""
    tb = await make_tb(dut, 122)
    await tb.enable(0, orders=[1, 0, 0, 0, 0, 0, 0, 0])
    await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)
    tb.clear_records()
    first = Job(0, slot=0, x=0.01, sigma=0.0002)
    second = Job(3, slot=1, x=0.004, sigma=0.0001)
    first.delta = tb.random_delta(1)
    second.delta = tb.random_delta(3)
    tb.job_queue += [first, second]
    for _ in range(2000):
        await tb.clocks()
        if tb.current is first:
            break
    await tb.clocks(3)
    assert tb.current is first and tb.job_queue == [second], "chain 3's job is not waiting"
    tb.tx_pulse[3] = 1
    tb.model[3].tx_change()
    await wait_ends(tb, 2)
    tb.abort_kind = None
    want_first = tb.predict(first, tb.model[0], 1)
    chain = tb.model[3]
    chain.hold = False
    chain.end(ref.END_ABORT, ref.CAUSE_NONE, True)
    assert tb.ends == [(0,) + want_first[:2], (3, ref.END_ABORT, 0)], f"ends {tb.ends}"
    assert tb.releases == [0, 1]
    assert not tb.lut_writes
    tb.current = None
    await tb.check_status([0, 3])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pa_fault_cleared_before_accept(dut):
    """A PA fault that software clears while the job waits aborts the job with no reject."""
    tb = await make_tb(dut, 123)
    await tb.enable(0, orders=[1, 0, 0, 0, 0, 0, 0, 0])
    await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)

    # The output was ramped down during the capture, so it failed screening
    tb.clear_records()
    first = Job(0, slot=0, x=0.01, sigma=0.0002)
    second = Job(3, slot=1, cap_fail=True)
    first.delta = tb.random_delta(1)
    tb.job_queue += [first, second]
    for _ in range(2000):
        await tb.clocks()
        if tb.current is first:
            break
    tb.pa_fault[3] = 1
    tb.model[3].pa_fault()
    await tb.clocks(3)
    tb.pa_fault[3] = 0
    await tb.clocks(1)
    assert tb.current is first and tb.job_queue == [second], "chain 3's job is not waiting"
    await wait_ends(tb, 2)
    tb.abort_kind = None
    want_first = tb.predict(first, tb.model[0], 1)
    chain = tb.model[3]
    chain.hold = False
    chain.end(ref.END_ABORT, ref.CAUSE_NONE, True)
    assert tb.ends == [(0,) + want_first[:2], (3, ref.END_ABORT, 0)], f"ends {tb.ends}"
    tb.current = None
    await tb.check_status([0, 3])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def enable_toggled_before_accept(dut):
    """Adaptation disabled and enabled again during a job's capture aborts the job."""
    tb = await make_tb(dut, 124)
    await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    await baseline(tb, 3)
    tb.clear_records()
    job = Job(3, slot=2, x=0.004, sigma=0.0001, capture=60)
    job.delta = tb.random_delta(3)
    tb.job_queue.append(job)
    await tb.clocks(5)
    await tb.disable(3)
    await tb.enable(3, orders=[2, 1, 0, 0, 0, 0, 0, 0])
    assert tb.job_queue and not int(dut.job_busy.value)
    await wait_ends(tb, 1)
    chain = tb.model[3]
    chain.hold = False
    chain.end(ref.END_ABORT, ref.CAUSE_NONE, True)
    assert tb.ends == [(3, ref.END_ABORT, 0)], f"ends {tb.ends}"
    assert not tb.lut_writes
    tb.current = None
    await tb.check_status([3])
