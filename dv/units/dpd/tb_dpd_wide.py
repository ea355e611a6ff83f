"""cocotb tests of two linked predistorters against the wide-chain reference in ref_dpd."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly
from scipy import signal

import ref_dpd
from mtp_model import filters, tables
from tb_dpd import FIRST_CHECKED, IDENTITY, LAT_HB, LAT_TOTAL, Harness, random_lut, signed16

RESET_CFG = dict(wide=0, bypass=1, lut_bank=0, branch_en=0, cross_d=[0] * 4, cross_e=[0] * 4)
WIDE_RATE_MHZ = 2 * filters.DAC_RATE_MHZ
HALVES = ("lead", "partner")


def rail_pair(word):
    word = int(word)
    rails = [(word >> (16 * k)) & 0xFFFF for k in range(4)]
    rails = [r - 0x10000 if r & 0x8000 else r for r in rails]
    return (rails[0], rails[1]), (rails[2], rails[3])


class PairHarness(Harness):
    """Drives both composite lanes, commits and LUT writes, and records both halves."""

    INPUTS = ("in0_i", "in0_q", "in1_i", "in1_q", "in_marker")

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.cfg = dict(RESET_CFG)
        self.pending_apply = False
        self.marker_wait = 0

    def apply_cfg(self):
        self.dut.cfg_wide.value = self.cfg["wide"]
        super().apply_cfg()

    def commit(self, lead=0, **fields):
        """New configuration, shown from the next clock on, with the marker lead clocks later."""
        self.cfg = dict(self.cfg, **fields)
        self.pending_apply = True
        self.pending_marker = True
        self.marker_wait = lead

    def write_lut(self, bank, branch, entries, chain=0):
        for entry, value in enumerate(entries):
            self.write_queue.append((chain, bank, branch, entry, value))

    def record(self):
        dut = self.dut
        self.outputs[self.cycle] = dict(
            lead=((signed16(dut.lead0_i.value), signed16(dut.lead0_q.value)),
                  (signed16(dut.lead1_i.value), signed16(dut.lead1_q.value))),
            partner=((signed16(dut.partner0_i.value), signed16(dut.partner0_q.value)),
                     (signed16(dut.partner1_i.value), signed16(dut.partner1_q.value))),
            lead_marker=int(dut.lead_marker.value),
            partner_marker=int(dut.partner_marker.value),
            lead_ref=rail_pair(dut.lead_ref.value),
            partner_ref=rail_pair(dut.partner_ref.value),
            lead_ref_marker=int(dut.lead_ref_marker.value),
            partner_ref_marker=int(dut.partner_ref_marker.value),
            lead_hb_sat=int(dut.lead_hb_sat.value),
            partner_hb_sat=int(dut.partner_hb_sat.value),
            lead_dpd_sat=int(dut.lead_dpd_sat.value),
            partner_dpd_sat=int(dut.partner_dpd_sat.value),
        )

    async def run(self, cycles, source=None):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.record()

            lanes = source(self) if source else ((0, 0), (0, 0))
            if self.pending_apply:
                self.apply_cfg()
                self.pending_apply = False
            marker = self.pending_marker and self.marker_wait == 0
            if marker:
                self.commits.append((self.cycle, dict(self.cfg)))
                self.pending_marker = False
            elif self.pending_marker:
                self.marker_wait -= 1
            dut.in0_i.value = lanes[0][0] & 0xFFFF
            dut.in0_q.value = lanes[0][1] & 0xFFFF
            dut.in1_i.value = lanes[1][0] & 0xFFFF
            dut.in1_q.value = lanes[1][1] & 0xFFFF
            dut.in_marker.value = int(marker)
            self.inputs.append((lanes, marker))

            write = self.write_queue[0] if self.write_queue else None
            if write:
                chain = write[0]
                self.drive_write(*write)
            else:
                dut.lut_wr_valid.value = 0

            await ReadOnly()
            # Both halves run the same configuration, so their readies agree in every clock
            lead_ready = int(dut.lead_ready.value)
            partner_ready = int(dut.partner_ready.value)
            assert lead_ready == partner_ready, f"readies differ at cycle {self.cycle}"
            if write and int(dut.lut_wr_ready.value):
                targets = (0, 1) if self.cfg["wide"] else ((chain & 1),)
                self.writes_accepted.append((self.cycle, targets) + write[1:])
                self.write_queue.pop(0)
            self.cycle += 1

    def per_clock(self):
        cfgs = []
        current = dict(RESET_CFG)
        commits = dict(self.commits)
        for m in range(len(self.inputs)):
            current = commits.get(m, current)
            cfgs.append(current)
        return cfgs

    def expected(self):
        lane0 = [lanes[0] for lanes, _ in self.inputs]
        lane1 = [lanes[1] for lanes, _ in self.inputs]
        cfgs = self.per_clock()
        wide = [c["wide"] for c in cfgs]
        z_lead, z_partner, hb_lead, hb_partner = ref_dpd.halfband_by_mode(
            lane0, lane1, wide, ref_dpd.halfband_taps())

        # Clock m sees the writes taken before it entered the unit
        luts = [[[[None] * 64 for _ in range(8)] for _ in range(2)] for _ in HALVES]
        writes = list(self.writes_accepted)

        def luts_of_clock(m):
            while writes and writes[0][0] < m:
                _, targets, bank, branch, entry, value = writes.pop(0)
                for half in targets:
                    luts[half][bank][branch][entry] = value
            return luts[0], luts[1]

        y = ref_dpd.predistort_by_mode(z_lead, z_partner, wide, cfgs, luts_of_clock)
        return cfgs, (z_lead, z_partner), (hb_lead, hb_partner), y

    def check(self, log):
        """Compare every recorded output of both halves with the reference; return the error count."""
        cfgs, z, hb_sat, (y_lead, y_partner, sat_lead, sat_partner) = self.expected()
        y = (y_lead, y_partner)
        dpd_sat = (sat_lead, sat_partner)
        errors = 0

        def error(text):
            nonlocal errors
            errors += 1
            if errors < 12:
                log.error(text)

        # No write may reach a bank that a clock in flight in its half uses
        for cycle, targets, bank, *_ in self.writes_accepted:
            for m in range(max(0, cycle - LAT_TOTAL + 1), cycle + 1):
                if cfgs[m]["lut_bank"] == bank:
                    error(f"write to bank {bank} of halves {targets} at cycle {cycle} while clock {m} uses it")
                    break

        markers_in = {m for m, (_, marker) in enumerate(self.inputs) if marker}
        compared = 0
        for cycle, out in self.outputs.items():
            m = cycle - LAT_TOTAL
            h = cycle - LAT_HB
            for index, half in enumerate(HALVES):
                if out[f"{half}_marker"] != int(m in markers_in):
                    error(f"{half} marker at cycle {cycle} is {out[f'{half}_marker']}")
                if m >= FIRST_CHECKED:
                    compared += 1
                    if out[half] != y[index][m] or out[f"{half}_dpd_sat"] != dpd_sat[index][m]:
                        error(f"{half} clock {m} ({'wide' if cfgs[m]['wide'] else 'normal'}): got {out[half]} "
                              f"sat {out[f'{half}_dpd_sat']}, expected {y[index][m]} sat {dpd_sat[index][m]}")
                if out[f"{half}_ref_marker"] != int(h in markers_in):
                    error(f"{half} ref_pair marker at cycle {cycle} is {out[f'{half}_ref_marker']}")
                if h >= FIRST_CHECKED:
                    if out[f"{half}_hb_sat"] != int(hb_sat[index][h]):
                        error(f"{half} hb_sat of clock {h}: got {out[f'{half}_hb_sat']}")
                    if out[f"{half}_ref"] != z[index][h]:
                        error(f"{half} ref_pair of clock {h}: got {out[f'{half}_ref']}, expected {z[index][h]}")
        assert compared > 0
        log.info("%d half-clocks compared, %d errors", compared, errors)
        return errors


def two_lane_source(h):
    if h.cycle < 20:
        return (0, 0), (0, 0)
    return h.random_sample(), h.random_sample()


def small_lut(rng, span):
    return [(rng.randint(-span, span), rng.randint(-span, span)) for _ in range(64)]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_bypass_and_identity(dut):
    """Wide bypass passes the four interpolated samples, and the identity LUT gives y = z."""
    h = PairHarness(dut, 21)
    await h.reset()
    await h.run(60, two_lane_source)
    h.commit(wide=1)
    await h.run(200, two_lane_source)
    h.write_lut(1, 0, [IDENTITY] * 64)
    await h.drain(two_lane_source)
    await h.run(20, two_lane_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0x01)
    await h.run(200, two_lane_source)
    assert h.check(dut._log) == 0

    _, (z_lead, z_partner), _, _ = h.expected()
    marker = h.commits[-1][0]
    for cycle, out in h.outputs.items():
        m = cycle - LAT_TOTAL
        if m >= marker:
            assert out["lead"] == z_lead[m] and out["partner"] == z_partner[m], f"clock {m} is not the identity"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_cross_terms(dut):
    """All eight branches with random LUTs and cross terms whose delays cross the lane boundary."""
    h = PairHarness(dut, 22)
    await h.reset()
    h.commit(wide=1)
    await h.run(40, two_lane_source)
    h.write_lut(1, 0, random_lut(h.rng, 6000))
    for branch in range(1, 8):
        h.write_lut(1, branch, small_lut(h.rng, 5000))
    await h.drain(two_lane_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0xFF, cross_d=[3, 0, 2, 1], cross_e=[1, 3, 0, 2])
    await h.run(300, two_lane_source)
    h.commit(branch_en=0x01 | 0x10 | 0x80, cross_d=[3, 0, 0, 0], cross_e=[0, 0, 0, 3])
    await h.run(300, two_lane_source)
    h.commit(branch_en=0x01 | 0x08 | 0x40, cross_d=[0, 0, 2, 0], cross_e=[0, 0, 3, 0])
    await h.run(300, two_lane_source)
    assert any(o["lead_dpd_sat"] for o in h.outputs.values()), "the lead saturated nowhere"
    assert any(o["partner_dpd_sat"] for o in h.outputs.values()), "the partner saturated nowhere"
    assert any(o["lead_hb_sat"] for o in h.outputs.values()), "the lead's filter saturated nowhere"
    assert any(o["partner_hb_sat"] for o in h.outputs.values()), "the partner's filter saturated nowhere"
    assert h.check(dut._log) == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def wide_bank_swaps_under_writes(dut):
    """Bank swaps every 150 clocks of wide traffic while the inactive bank is rewritten in both halves."""
    h = PairHarness(dut, 23)
    await h.reset()
    h.commit(wide=1)
    await h.run(40, two_lane_source)
    h.write_lut(1, 0, random_lut(h.rng, 4000))
    h.write_lut(1, 6, small_lut(h.rng, 4000))
    await h.drain(two_lane_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0x41, cross_d=[0, 0, 3, 0], cross_e=[0, 0, 2, 0])
    h.write_lut(0, 0, random_lut(h.rng, 4000))
    h.write_lut(0, 6, small_lut(h.rng, 4000))
    await h.drain(two_lane_source)
    swaps = []
    for index in range(8):
        active = h.cfg["lut_bank"]
        # Writes to the selected bank are queued first, so they wait for the next swap to drain
        h.write_lut(active, 0, random_lut(h.rng, 4000)[:8])
        h.write_lut(active, 6, small_lut(h.rng, 4000)[:8])
        await h.run(150, two_lane_source)
        h.commit(lut_bank=1 - active)
        swaps.append(len(h.inputs))
    await h.drain(two_lane_source)
    await h.run(100, two_lane_source)

    for swap in swaps:
        old_bank = 1 - h.per_clock()[swap]["lut_bank"]
        taken = [c for c, _, bank, *_ in h.writes_accepted if bank == old_bank and c >= swap]
        assert taken and min(taken) >= swap + LAT_TOTAL - 1, f"old bank {old_bank} written too early after {swap}"
    assert h.check(dut._log) == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def mode_changes_in_traffic(dut):
    """Normal, wide and normal again, with traffic through every change and different LUTs per half."""
    h = PairHarness(dut, 24)
    await h.reset()
    h.write_lut(1, 0, random_lut(h.rng, 5000), chain=0)
    h.write_lut(1, 5, small_lut(h.rng, 5000), chain=0)
    h.write_lut(1, 0, random_lut(h.rng, 5000), chain=1)
    h.write_lut(1, 5, small_lut(h.rng, 5000), chain=1)
    await h.drain(two_lane_source)
    h.commit(bypass=0, lut_bank=1, branch_en=0x21, cross_d=[0, 3, 0, 0], cross_e=[0, 1, 0, 0])
    await h.run(150, two_lane_source)
    h.commit(wide=1, lead=40)
    await h.run(140, two_lane_source)
    h.write_lut(0, 0, random_lut(h.rng, 5000))
    h.write_lut(0, 5, small_lut(h.rng, 5000))
    await h.drain(two_lane_source)
    await h.run(20, two_lane_source)
    h.commit(lut_bank=0)
    await h.run(150, two_lane_source)
    h.commit(wide=0, lead=25)
    await h.run(175, two_lane_source)
    h.commit(wide=1, lut_bank=1, lead=12)
    await h.run(162, two_lane_source)
    assert h.check(dut._log) == 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_halfband_response(dut):
    """Impulses on both lanes give the half-band taps at the wide rate, checked against SciPy."""
    h = PairHarness(dut, 25)
    await h.reset()
    h.commit(wide=1)
    await h.run(30)
    amplitude = 32767
    starts = {}
    for lane in (0, 1):
        starts[lane] = len(h.inputs)
        await h.run(1, lambda _: ((amplitude, -amplitude), (0, 0)) if lane == 0
                    else ((0, 0), (amplitude, -amplitude)))
        await h.run(40)
    await h.run(LAT_TOTAL)
    assert h.check(dut._log) == 0

    taps = np.array(tables.load()["hb"], dtype=float)
    responses = []
    for lane in (0, 1):
        stream = []
        for m in range(starts[lane], starts[lane] + 8):
            out = h.outputs[m + LAT_TOTAL]
            stream.extend([out["lead"][0], out["lead"][1], out["partner"][0], out["partner"][1]])
        stream = np.array(stream, dtype=float)
        # Output sample 2w of the impulse at wide sample w = 2m + lane is the first tap
        first = 2 * lane
        responses.append(stream[first:first + 19])
        assert np.array_equal(stream[first:first + 19, 0], -stream[first:first + 19, 1])
        assert not stream[:first].any() and not stream[first + 19:].any()
    assert np.array_equal(responses[0], responses[1]), "the two lanes have different responses"

    measured = responses[0][:, 0] / amplitude
    freq = np.linspace(0, WIDE_RATE_MHZ / 2, 4097)
    _, want = signal.freqz(taps / 32768, worN=freq, fs=WIDE_RATE_MHZ)
    _, got = signal.freqz(measured, worN=freq, fs=WIDE_RATE_MHZ)
    # Each tap is rounded once, so the response can move by at most 19 half-LSBs
    bound = 19 * 0.5 / amplitude
    assert np.max(np.abs(got - want)) <= bound, np.max(np.abs(got - want))

    stated = tables.load()["hb_figures"]
    passband = 2 * stated["passband_mhz"]
    stopband = WIDE_RATE_MHZ / 2 - passband
    ripple, rejection = filters.response_figures(measured, WIDE_RATE_MHZ, passband, stopband, 2)
    dut._log.info(f"wide half-band: ripple {ripple:.4f} dB up to {passband} MHz, rejection {rejection:.1f} dB "
                  f"from {stopband:.2f} MHz")
    assert ripple <= 0.1 and rejection >= 60
