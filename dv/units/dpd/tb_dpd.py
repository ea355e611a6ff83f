"""Basic cocotb tests of mtp_dpd against the reference in ref_dpd."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import ref_dpd

LAT_HB = 16
LAT_TOTAL = 48
FIRST_CHECKED = 12
DRAIN_STALL_LIMIT = 1024
RESET_CFG = dict(bypass=1, lut_bank=0, branch_en=0, cross_d=[0] * 4, cross_e=[0] * 4)
IDENTITY = (16384, 0)
LUT_WRITE_PORTS = (
    "lut_wr_valid",
    "lut_wr_chain",
    "lut_wr_bank",
    "lut_wr_branch",
    "lut_wr_entry",
    "lut_wr_i",
    "lut_wr_q",
)


def signed16(value):
    return value.to_signed()


def pack2(values):
    return sum((v & 3) << (2 * k) for k, v in enumerate(values))


class Harness:
    """Drives one composite sample per clock, commits and LUT writes, and records the outputs."""

    INPUTS = ("in_i", "in_q", "in_marker")

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.inputs = []
        self.commits = []
        self.writes_accepted = []
        self.write_queue = []
        self.outputs = {}
        self.ready_log = []
        self.cfg = dict(RESET_CFG)
        self.pending_marker = False

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        dut.rst_n.value = 0
        for name in self.INPUTS + LUT_WRITE_PORTS:
            getattr(dut, name).value = 0
        self.apply_cfg()
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def apply_cfg(self):
        dut = self.dut
        dut.cfg_bypass.value = self.cfg["bypass"]
        dut.cfg_lut_bank.value = self.cfg["lut_bank"]
        dut.cfg_branch_en.value = self.cfg["branch_en"]
        dut.cfg_cross_d.value = pack2(self.cfg["cross_d"])
        dut.cfg_cross_e.value = pack2(self.cfg["cross_e"])

    def commit(self, **fields):
        """New configuration with the marker on the next composite sample."""
        self.cfg = dict(self.cfg, **fields)
        self.pending_marker = True

    def write_lut(self, bank, branch, entries):
        for entry, value in enumerate(entries):
            self.write_queue.append((bank, branch, entry, value))

    def random_sample(self):
        roll = self.rng.random()
        if roll < 0.05:
            return (self.rng.choice([-32768, 32767]), self.rng.choice([-32768, 32767]))
        scale = 32767 if roll < 0.3 else 16000
        return (self.rng.randint(-scale, scale), self.rng.randint(-scale, scale))

    async def run(self, cycles, source=None):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.outputs[self.cycle] = dict(
                pair=(
                    (signed16(dut.out0_i.value), signed16(dut.out0_q.value)),
                    (signed16(dut.out1_i.value), signed16(dut.out1_q.value)),
                ),
                marker=int(dut.out_marker.value),
                hb_sat=int(dut.hb_sat_event.value),
                dpd_sat=int(dut.dpd_sat_event.value),
            )

            sample = source(self) if source else (0, 0)
            marker = self.pending_marker
            if marker:
                self.apply_cfg()
                self.commits.append((self.cycle, dict(self.cfg)))
                self.pending_marker = False
            dut.in_i.value = sample[0] & 0xFFFF
            dut.in_q.value = sample[1] & 0xFFFF
            dut.in_marker.value = int(marker)
            self.inputs.append((sample, marker))

            write = self.write_queue[0] if self.write_queue else None
            if write:
                self.drive_write(self.rng.randrange(4), *write)
            else:
                dut.lut_wr_valid.value = 0

            await ReadOnly()
            ready = int(dut.lut_wr_ready.value)
            if write:
                self.ready_log.append((self.cycle, write[0], ready))
                if ready:
                    self.writes_accepted.append((self.cycle,) + write)
                    self.write_queue.pop(0)
            self.cycle += 1

    def drive_write(self, chain, bank, branch, entry, value):
        dut = self.dut
        dut.lut_wr_valid.value = 1
        dut.lut_wr_chain.value = chain
        dut.lut_wr_bank.value = bank
        dut.lut_wr_branch.value = branch
        dut.lut_wr_entry.value = entry
        dut.lut_wr_i.value = value[0] & 0xFFFF
        dut.lut_wr_q.value = value[1] & 0xFFFF

    async def drain(self, source):
        """Run until every queued write is accepted, failing if none is taken for too long."""
        stalled = 0
        while self.write_queue:
            taken = len(self.writes_accepted)
            await self.run(16, source)
            stalled = 0 if len(self.writes_accepted) > taken else stalled + 16
            # A bank is busy for at most the pairs in flight, so a longer stall is a hang
            assert stalled < DRAIN_STALL_LIMIT, (
                f"no LUT write taken for {stalled} cycles, {len(self.write_queue)} still queued"
            )

    def cfg_of_pairs(self):
        cfgs = []
        current = dict(RESET_CFG)
        commits = dict(self.commits)
        for n in range(len(self.inputs)):
            if n in commits:
                current = commits[n]
            cfgs.append(current)
        return cfgs

    def check(self, log):
        """Compare every recorded output with the reference and return the mismatch count."""
        samples = [s for s, _ in self.inputs]
        taps = ref_dpd.halfband_taps()
        z, hb_sat = ref_dpd.halfband(samples, taps)
        cfgs = self.cfg_of_pairs()

        # Pair n sees the writes accepted before it entered the unit
        luts = [[[None] * 64 for _ in range(8)] for _ in range(2)]
        writes = list(self.writes_accepted)

        def luts_of_pair(n):
            while writes and writes[0][0] < n:
                _, bank, branch, entry, value = writes.pop(0)
                luts[bank][branch][entry] = value
            return luts

        expected, sat_counts = predict(z, cfgs, luts_of_pair)

        # No accepted write may reach a bank used by a pair in the unit
        errors = 0
        for cycle, bank, *_ in self.writes_accepted:
            for n in range(max(0, cycle - LAT_TOTAL + 1), cycle + 1):
                if cfgs[n]["lut_bank"] == bank:
                    errors += 1
                    log.error("write to bank %d at cycle %d while pair %d uses it", bank, cycle, n)
                    break

        markers_in = {n for n, (_, m) in enumerate(self.inputs) if m}
        compared = 0
        for cycle, out in self.outputs.items():
            n = cycle - LAT_TOTAL
            if out["marker"] != int(n in markers_in):
                errors += 1
                log.error("marker at cycle %d is %d, input marker of pair %d is %d",
                          cycle, out["marker"], n, int(n in markers_in))
            if n >= FIRST_CHECKED:
                compared += 1
                if out["pair"] != expected[n] or out["dpd_sat"] != sat_counts[n]:
                    errors += 1
                    if errors < 10:
                        log.error("pair %d: got %s sat %d, expected %s sat %d", n, out["pair"],
                                  out["dpd_sat"], expected[n], sat_counts[n])
            h = cycle - LAT_HB
            if h >= FIRST_CHECKED and out["hb_sat"] != int(hb_sat[h]):
                errors += 1
                log.error("hb_sat of sample %d: got %d", h, out["hb_sat"])
        assert compared > 0
        log.info("%d pairs compared, %d errors", compared, errors)
        return errors


def predict(z, cfgs, luts_of_pair):
    """Output pairs and dpd_sat counts for every pair index."""
    pairs, counts = [], []
    for n in range(len(cfgs)):
        luts = luts_of_pair(n)
        y0, f0 = ref_dpd.predistort_sample(z, 2 * n, cfgs[n], luts)
        y1, f1 = ref_dpd.predistort_sample(z, 2 * n + 1, cfgs[n], luts)
        pairs.append((y0, y1))
        counts.append(int(f0) + int(f1))
    return pairs, counts


def random_source(h):
    return h.random_sample() if h.cycle >= 20 else (0, 0)


def random_lut(rng, span):
    return [(16384 + rng.randint(-span, span), rng.randint(-span, span)) for _ in range(64)]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def bypass_latency(dut):
    """Reset configuration is bypass: y = z, 48 clocks after the composite sample."""
    h = Harness(dut, 11)
    await h.reset()
    await h.run(300, random_source)
    h.commit(bypass=1)
    await h.run(200, random_source)
    assert sum(1 for _, m in h.inputs if m) == 1
    assert h.check(dut._log) == 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def identity_lut(dut):
    """Branch 0 alone with every entry 16384 gives y = z."""
    h = Harness(dut, 12)
    await h.reset()
    h.write_lut(1, 0, [IDENTITY] * 64)
    await h.drain(random_source)
    await h.run(60, random_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0x01)
    await h.run(400, random_source)
    assert h.check(dut._log) == 0

    # Output equals the interpolated input after the marker
    z, _ = ref_dpd.halfband([s for s, _ in h.inputs], ref_dpd.halfband_taps())
    marker_cycle = h.commits[-1][0]
    for cycle, out in h.outputs.items():
        n = cycle - LAT_TOTAL
        if n >= marker_cycle:
            assert out["pair"] == (z[2 * n], z[2 * n + 1]), f"pair {n} is not the identity"
            assert out["dpd_sat"] == 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_luts(dut):
    """Random LUTs on branch 0 and on the cross term branch 5, and on memory tap 2."""
    h = Harness(dut, 13)
    await h.reset()
    h.write_lut(1, 0, random_lut(h.rng, 6000))
    h.write_lut(1, 5, random_lut(h.rng, 8000))
    h.write_lut(1, 2, [(h.rng.randint(-3000, 3000), h.rng.randint(-3000, 3000)) for _ in range(64)])
    await h.drain(random_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0x01 | 0x20, cross_d=[0, 2, 0, 0],
             cross_e=[0, 1, 0, 0])
    await h.run(400, random_source)
    h.commit(branch_en=0x01 | 0x04 | 0x20, cross_d=[0, 3, 0, 0], cross_e=[0, 0, 0, 0])
    await h.run(400, random_source)
    assert any(h.outputs[c]["dpd_sat"] for c in h.outputs), "no saturation was exercised"
    assert h.check(dut._log) == 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def bank_swap(dut):
    """A commit swaps banks at one pair, and the selected bank refuses writes."""
    h = Harness(dut, 14)
    await h.reset()
    h.write_lut(1, 0, random_lut(h.rng, 4000))
    await h.drain(random_source)
    # From the clock its marker arrives, bank 1 is selected and refuses writes
    h.commit(bypass=0, lut_bank=1, branch_en=0x01)
    h.write_lut(1, 0, [IDENTITY])
    await h.run(100, random_source)
    held = [r for c, bank, r in h.ready_log if bank == 1 and c >= h.commits[-1][0]]
    assert held and not any(held), "write to the selected bank was accepted"
    h.write_queue.clear()

    h.write_lut(0, 0, random_lut(h.rng, 4000))
    await h.drain(random_source)
    await h.run(30, random_source)
    h.commit(lut_bank=0)

    # The old bank takes writes again once its last pair has left
    h.write_lut(1, 0, [(12000, -3000)] * 4)
    await h.run(300, random_source)
    swap = h.commits[-1][0]
    late = [c for c, bank, *_ in h.writes_accepted if bank == 1 and c > swap]
    assert len(late) == 4, "writes to the released bank were not accepted"
    assert min(late) >= swap + LAT_TOTAL - 1, f"old bank written at cycle {min(late)}"
    assert h.check(dut._log) == 0
