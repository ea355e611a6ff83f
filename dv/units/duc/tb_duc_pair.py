"""Cocotb tests of the DUCs of a wide pair against the reference model."""

import copy
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from scipy import signal

import duc_model as model
from duc_model import ChainCfg, Strobe
from tb_duc import (
    CHAIN_CFG_W,
    CLOCK_PS,
    ENABLE_BITS,
    LAT_DUC,
    FS_CARRIER,
    chain,
    check,
    check_class_figures,
    class_figures,
    identify_taps,
    pack_chain,
    passband_edges,
    random_word,
    worst_spur,
    write_figures,
)

FS_WIDE = 737.28e6
HALVES = ("lead", "partner")


def wide(enable, *carriers):
    cfg = chain(enable, *carriers)
    cfg.wide = 1
    return cfg


class PairBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        assert len(dut.lead_cfg) == CHAIN_CFG_W, "chain_cfg width differs from the test's layout"

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.out_of_reset.value = 0
        dut.strobe.value = 0
        dut.marker.value = 0
        dut.lead_cfg.value = 0
        dut.partner_cfg.value = 0
        for half in HALVES:
            getattr(dut, f"{half}_tvalid").value = 0
            getattr(dut, f"{half}_tdata").value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await self.hold_reset(4)

    async def hold_reset(self, cycles):
        """Reset with the strobe high and random markers, wide bits and carrier data."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            dut.out_of_reset.value = 0
            dut.strobe.value = 1
            dut.marker.value = self.rng.getrandbits(1)
            config = self.rng.getrandbits(CHAIN_CFG_W) | ENABLE_BITS
            dut.lead_cfg.value = config
            dut.partner_cfg.value = config
            for half in HALVES:
                getattr(dut, f"{half}_tvalid").value = 3
                getattr(dut, f"{half}_tdata").value = self.rng.getrandbits(64)
            await Timer(1, unit="ps")
            for half in HALVES:
                assert int(getattr(dut, f"{half}_tready").value) == 0, f"{half} tready high in reset"
                assert int(getattr(dut, f"{half}_composite").value) == 0, f"{half} output in reset"
                assert int(getattr(dut, f"{half}_underflow").value) == 0
                assert int(getattr(dut, f"{half}_sum_sat").value) == 0

    async def session(self, lead, partner):
        """Drive both chains' strobe lists as the top level does and record every clock.

        The configuration of each chain is held from one commit to the next, as the
        configuration unit holds it, because the partner's input select follows it."""
        dut = self.dut
        rng = self.rng
        traces = {half: {"tready": [], "underflow": [], "composite": [], "sum_sat": []} for half in HALVES}
        for half, strobes in zip(HALVES, (lead, partner)):
            getattr(dut, f"{half}_cfg").value = pack_chain(strobes[0].cfg, rng)
        for cycle in range(3 * len(lead)):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            dut.out_of_reset.value = 1
            k, phase = divmod(cycle, 3)
            dut.strobe.value = int(phase == 0)
            dut.marker.value = int(phase == 0 and lead[k].commit)
            for half, strobes in zip(HALVES, (lead, partner)):
                entry = strobes[k]
                if phase == 0 and entry.commit:
                    getattr(dut, f"{half}_cfg").value = pack_chain(entry.cfg, rng)
                if phase == 0:
                    getattr(dut, f"{half}_tvalid").value = int(entry.tvalid[0]) | (int(entry.tvalid[1]) << 1)
                    getattr(dut, f"{half}_tdata").value = entry.tdata[0] | (entry.tdata[1] << 32)
                else:
                    getattr(dut, f"{half}_tvalid").value = rng.getrandbits(2)
                    getattr(dut, f"{half}_tdata").value = rng.getrandbits(64)
            await Timer(1, unit="ps")
            for half in HALVES:
                trace = traces[half]
                trace["tready"].append(int(getattr(dut, f"{half}_tready").value))
                trace["underflow"].append(int(getattr(dut, f"{half}_underflow").value))
                trace["composite"].append(int(getattr(dut, f"{half}_composite").value))
                trace["sum_sat"].append(int(getattr(dut, f"{half}_sum_sat").value))
        return traces


def pair_strobes(count, commits, data, valid):
    """Strobe lists of both chains from {k: (lead cfg, partner cfg)} and per-chain stimulus.

    data(k, chain, c) and valid(k, chain, c) give each chain's own port values."""
    lists = ([], [])
    cfgs = (ChainCfg(), ChainCfg())
    for k in range(count):
        commit = k in commits
        if commit:
            cfgs = tuple(copy.deepcopy(cfg) for cfg in commits[k])
        for index in range(2):
            ports = ([data(k, index, c) for c in range(2)], [valid(k, index, c) for c in range(2)])
            lists[index].append(Strobe(cfgs[index], commit, *ports))
    idle = LAT_DUC // 3 + 1
    for index in range(2):
        last = lists[index][-1]
        lists[index].extend(Strobe(last.cfg, False, [0, 0], [False, False]) for _ in range(idle))
    return lists


def partner_view(lead, partner):
    """What the partner's DUC sees: the lead's carrier ports while the partner is wide."""
    view = []
    for own, first in zip(partner, lead):
        source = first if own.cfg.wide else own
        view.append(Strobe(own.cfg, own.commit, list(source.tdata), list(source.tvalid)))
    return view


def run_models(lead, partner):
    return model.run(lead, half=0), model.run(partner_view(lead, partner), half=1)


def check_pair(traces, results, label):
    return sum(check(traces[half], result, f"{label}, {half}") for half, result in zip(HALVES, results))


def wide_stream(traces, first, count):
    """Wide composite samples w = 2n + l for n = first .. first + count - 1, as complex values."""
    lanes = []
    for half in HALVES:
        words = traces[half]["composite"][first + LAT_DUC : first + count + LAT_DUC]
        lanes.append([model.signed16(w) + 1j * model.signed16(w >> 16) for w in words])
    stream = np.empty(2 * count, dtype=complex)
    stream[0::2] = lanes[0]
    stream[1::2] = lanes[1]
    return stream


FCW_PLUS_150 = 0x34155555
FCW_MINUS_150 = 0xCBEAAAAB


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def wide_pair_traffic(dut):
    """Normal and wide layouts, mode changes, gaps, and the partner's own ports busy throughout."""
    bench = PairBench(dut, 21)
    await bench.start()
    rng = random.Random(201)
    lead_a = chain(1, (1, 1, 0x0B3A1D27, 0x3000), (1, 3, 0xE7C15A93, 0x5000))
    partner_a = chain(1, (1, 2, 0x1F000001, 0x2400), (1, 0, 0x71234567, 0x4000))
    off = chain(0, (1, 1, 0x0B3A1D27, 0x3000), (1, 3, 0xE7C15A93, 0x5000))
    commits = {
        5: (lead_a, partner_a),
        240: (off, chain(0, (1, 2, 0x1F000001, 0x2400), (1, 0, 0x71234567, 0x4000))),
        480: (wide(0, (1, 3, FCW_PLUS_150, 0x3000), (1, 1, FCW_MINUS_150, 0x5000)),) * 2,
        720: (wide(1, (1, 3, FCW_PLUS_150, 0x3000), (1, 1, FCW_MINUS_150, 0x5000)),) * 2,
        960: (wide(1, (1, 2, FCW_PLUS_150, 0x6000), (1, 0, 0xE7C15A93, 0x3800)),) * 2,
        1200: (wide(1, (1, 2, FCW_PLUS_150, 0x6000), (0, 0, 0xE7C15A93, 0x3800)),) * 2,
        # Outside the configuration unit's rules: straight back to normal mode and into wide
        # mode again with active carriers, which the restart rule must still cover
        1440: (lead_a, partner_a),
        1680: (wide(1, (1, 0, 0x2C000003, 0x4000), (1, 3, 0xC4E3B1D7, 0x4000)),) * 2,
    }
    count = 1920
    data = [[[random_word(rng) for _ in range(count)] for _ in range(2)] for _ in range(2)]
    gaps = [
        [[rng.random() < 0.05 or 300 + 500 * index <= k < 320 + 500 * index or k in commits for k in range(count)]
         for _ in range(2)]
        for index in range(2)
    ]
    lead, partner = pair_strobes(
        count, commits, lambda k, i, c: data[i][c][k], lambda k, i, c: not gaps[i][c][k]
    )
    results = run_models(lead, partner)
    wide_strobes = [k for k in range(count) if lead[k].cfg.wide and lead[k].cfg.enable]
    assert len(wide_strobes) > 900, "too little wide traffic"
    assert sum(any(lead[k].tvalid) for k in wide_strobes) > 800
    assert sum(any(partner[k].tvalid) for k in wide_strobes) > 800, "partner ports idle in wide mode"
    assert any(any(results[0].underflow[k]) for k in wide_strobes), "no underflow in wide mode"
    assert results[1].stats["restart"] >= 6, "commits did not restart the partner's NCOs"
    traces = await bench.session(lead, partner)
    compared = check_pair(traces, results, "wide pair traffic")
    for k in wide_strobes:
        assert traces["partner"]["tready"][3 * k] == 0, f"partner tready high at wide strobe {k}"
    dut._log.info("wide pair traffic: %d samples bit-exact, stats %s", compared, [r.stats for r in results])


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_full_scale(dut):
    """Full-scale data and high gains saturate every stage on both lanes."""
    bench = PairBench(dut, 22)
    await bench.start()
    rng = random.Random(202)
    commits = {
        1: (wide(1, (1, 3, 0x15555555, 0xFFFF), (1, 3, 0x15555555, 0xC000)),) * 2,
        260: (wide(1, (1, 0, 0x00000000, 0x4000), (1, 1, 0x00000000, 0x4000)),) * 2,
    }

    def data(k, index, c):
        if k < 150 or 400 <= k < 470:
            full = 0x7FFF if (k // 9) % 2 else 0x8000
            return (full << 16) | full
        choice = [0x7FFF, 0x8000]
        return (rng.choice(choice) << 16) | rng.choice(choice)

    lead, partner = pair_strobes(600, commits, data, lambda k, i, c: True)
    results = run_models(lead, partner)
    for result in results:
        for stage in ("u_sat", "w_sat", "g_sat", "sum_sat"):
            assert result.stats[stage] > 0, f"stimulus does not reach {stage} on both lanes"
    traces = await bench.session(lead, partner)
    compared = check_pair(traces, results, "wide full scale")
    for half in HALVES:
        assert sum(traces[half]["sum_sat"]) > 0, f"no sum saturation on the {half}'s lane"
    dut._log.info("wide full scale: %d samples bit-exact", compared)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wide_reset_mid_traffic(dut):
    """Reset in mid-traffic in wide mode, then normal mode and a transfer in the first clock after it."""
    bench = PairBench(dut, 23)
    await bench.start()
    rng = random.Random(203)
    layout = wide(1, (1, 2, 0x12345678, 0x4000), (1, 1, 0x9ABCDEF1, 0x4000))
    commits = {3: (layout, layout)}
    lead, partner = pair_strobes(
        250, commits, lambda k, i, c: random_word(rng), lambda k, i, c: rng.random() < 0.9
    )
    results = run_models(lead, partner)
    traces = await bench.session(lead[:-(LAT_DUC // 3 + 1)], partner[:-(LAT_DUC // 3 + 1)])
    # Samples that reached the output before the reset
    stop = 3 * (250 - LAT_DUC // 3 - 1)
    for half, result in zip(HALVES, results):
        for cycle in range(LAT_DUC, stop):
            n = cycle - LAT_DUC
            i, q = result.composite[n]
            expected = (int(result.marker[n]) << 32) | ((q & 0xFFFF) << 16) | (i & 0xFFFF)
            assert traces[half]["composite"][cycle] == expected, f"{half} sample {n} before reset"

    await bench.hold_reset(1)

    commits = {0: (chain(1, (1, 0, 0x0F0F0F0F, 0x3000), (1, 3, 0xF0F0F0F1, 0x5000)),
                   chain(1, (1, 3, 0x01010101, 0x4000), (1, 1, 0x7F7F7F7F, 0x2000)))}
    lead, partner = pair_strobes(
        300, commits, lambda k, i, c: random_word(rng), lambda k, i, c: k == 0 or rng.random() < 0.9
    )
    results = run_models(lead, partner)
    traces = await bench.session(lead, partner)
    assert traces["lead"]["tready"][0] == 3 and traces["partner"]["tready"][0] == 3, (
        "no transfer in the first clock after reset"
    )
    compared = check_pair(traces, results, "after reset")
    dut._log.info("wide reset: %d samples bit-exact after reset", compared)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def wide_filter_response(dut):
    """Image rejection and passband ripple of every wide class, identified from both lanes."""
    bench = PairBench(dut, 24)
    await bench.start()
    rng = random.Random(204)
    amplitude = 8000
    segment = 900
    commits = {
        1: (wide(1, (1, 0, 0, 0x4000), (1, 1, 0, 0x4000)),) * 2,
        1 + segment: (wide(1, (1, 2, 0, 0x4000), (1, 3, 0, 0x4000)),) * 2,
    }
    count = 1 + 2 * segment
    data = [[random_word(rng, amplitude) for _ in range(count)] for _ in range(2)]
    lead, partner = pair_strobes(count, commits, lambda k, i, c: data[c][k], lambda k, i, c: True)
    results = run_models(lead, partner)
    for result in results:
        assert result.stats["u_sat"] == 0, "identification data saturates"
    traces = await bench.session(lead, partner)
    check_pair(traces, results, "wide filter response")

    edges = passband_edges(wide=True)
    assert len(edges) == 4, "passband edges not found in the constant tables"
    per_phase = model.TAPS_PER_PHASE
    rails = {}
    for half in HALVES:
        words = [traces[half]["composite"][n + LAT_DUC] for n in range(3 * count)]
        rails[half] = [
            np.array([model.signed16(int(v)) for v in words]),
            np.array([model.signed16(int(v) >> 16) for v in words]),
        ]
    inputs = np.array(
        [[[model.signed16(data[c][k] >> (16 * r)) for k in range(count)] for r in range(2)] for c in range(2)],
        dtype=np.float64,
    )
    figures = {}
    for seg in range(2):
        first = 1 + seg * segment + per_phase
        last = 1 + (seg + 1) * segment
        estimates = identify_taps(
            inputs,
            lambda p, r, k: rails[HALVES[p % 2]][r][3 * k + p // 2],
            first,
            last,
            model.WIDE_TAPS,
            model.WIDE_INTERP,
            per_phase,
        )
        for c in range(2):
            bw_class = 2 * seg + c
            edge = edges[bw_class]
            stop = FS_CARRIER - edge
            design = signal.remez(
                model.WIDE_TAPS, [0, edge, stop, FS_WIDE / 2], [1, 0], weight=[1, 10], fs=FS_WIDE, maxiter=100
            )
            figures[bw_class] = class_figures(estimates[c], design * model.WIDE_INTERP, edge, FS_WIDE)
            dut._log.info("wide class %d: %s", bw_class, figures[bw_class])
    write_figures("wide_filter_response", figures)
    check_class_figures(figures, "wide class")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def wide_nco_spurs(dut):
    """Tones at +150 MHz and -170.2 MHz on the wide stream; the largest spur relative to its carrier."""
    bench = PairBench(dut, 25)
    await bench.start()
    level = 12000
    fcws = [FCW_PLUS_150, 0xC4E3B1D7]
    commits = {
        1: (wide(1, (1, 0, fcws[0], 0x4000), (1, 0, fcws[1], 0x4000)),) * 2,
    }
    words = [level & 0xFFFF, (level & 0xFFFF) << 16]
    length = 8192
    per_lane = length // 2
    count = (per_lane + 3 * model.TAPS_PER_PHASE) // 3 + 3
    lead, partner = pair_strobes(count, commits, lambda k, i, c: words[c], lambda k, i, c: True)
    results = run_models(lead, partner)
    traces = await bench.session(lead, partner)
    check_pair(traces, results, "wide NCO spurs")

    end = 3 * count
    samples = wide_stream(traces, end - per_lane, per_lane)
    worst = worst_spur(samples, fcws)
    figures = {"worst_spur_dbc": worst, "fcw": [f"0x{f:08X}" for f in fcws]}
    dut._log.info("wide NCO spurs: %s", figures)
    write_figures("wide_nco_spurs", figures)
    assert worst <= -80.0, f"wide NCO spur at {worst:.1f} dBc"
