"""Cocotb tests of mtp_duc against the reference model."""

import copy
import json
import os
import random
import re
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from scipy import signal

import duc_model as model
from duc_model import CarrierCfg, ChainCfg, Strobe

CLOCK_PS = 2712
LAT_DUC = 16
FS_COMPOSITE = 368.64e6
FS_CARRIER = 122.88e6

# mtp_chain_cfg_t layout: enable, wide, carrier[1], carrier[0], then the slices of other units
CARRIER_W = 51
OTHER_W = 275
CHAIN_CFG_W = 2 + 2 * CARRIER_W + OTHER_W
WIDE_BIT = CHAIN_CFG_W - 2
ENABLE_BITS = (1 << (CHAIN_CFG_W - 1)) | sum(1 << (OTHER_W + c * CARRIER_W + 50) for c in range(2))


def pack_carrier(car):
    return (car.enable << 50) | (car.bw_class << 48) | (car.nco_fcw << 16) | car.gain


def pack_chain(cfg, rng, other=None):
    other = rng.getrandbits(OTHER_W) if other is None else other
    word = (cfg.enable << (CHAIN_CFG_W - 1)) | (cfg.wide << WIDE_BIT) | other
    for c in range(model.CARRIERS):
        word |= pack_carrier(cfg.carrier[c]) << (OTHER_W + c * CARRIER_W)
    return word


def passband_edges(wide=False):
    """Passband edge of each class, from the normal or the wide table of the constant tables document."""
    normal, _, wide_part = model.COEFFICIENTS.read_text().partition("DUC interpolation filters of the 400 MHz mode")
    text = wide_part.partition("Half-band filter")[0] if wide else normal
    return [float(v) * 1e6 for v in re.findall(r"^\s+- ([\d.]+) MHz$", text, re.M)][1::2]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        assert len(dut.chain_cfg) == CHAIN_CFG_W, "chain_cfg width differs from the test's layout"

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.out_of_reset.value = 0
        dut.strobe.value = 0
        dut.marker.value = 0
        dut.chain_cfg.value = 0
        dut.car_tvalid.value = 0
        dut.car_tdata.value = 0
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        await self.hold_reset(4)

    async def hold_reset(self, cycles):
        """Reset with the strobe held high and random markers and configurations."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            dut.out_of_reset.value = 0
            dut.strobe.value = 1
            dut.marker.value = self.rng.getrandbits(1)
            dut.chain_cfg.value = self.rng.getrandbits(CHAIN_CFG_W) | ENABLE_BITS
            dut.car_tvalid.value = 3
            dut.car_tdata.value = self.rng.getrandbits(64)
            await Timer(1, unit="ps")
            assert int(dut.car_tready.value) == 0, "tready high in reset"
            assert int(dut.composite.value) == 0, "composite not zero in reset"
            assert int(dut.underflow_event.value) == 0
            assert int(dut.sum_sat_event.value) == 0

    async def session(self, strobes, stop_cycle=None):
        """Drive strobes from the first clock after reset and record every clock."""
        dut = self.dut
        rng = self.rng
        cycles = 3 * len(strobes) if stop_cycle is None else stop_cycle
        trace = {"tready": [], "underflow": [], "composite": [], "sum_sat": []}
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            dut.out_of_reset.value = 1
            k, phase = divmod(cycle, 3)
            if phase == 0:
                entry = strobes[k]
                dut.strobe.value = 1
                dut.marker.value = int(entry.commit)
                if entry.commit:
                    dut.chain_cfg.value = pack_chain(entry.cfg, rng)
                else:
                    dut.chain_cfg.value = rng.getrandbits(CHAIN_CFG_W)
                dut.car_tvalid.value = int(entry.tvalid[0]) | (int(entry.tvalid[1]) << 1)
                dut.car_tdata.value = entry.tdata[0] | (entry.tdata[1] << 32)
            else:
                dut.strobe.value = 0
                dut.marker.value = 0
                dut.chain_cfg.value = rng.getrandbits(CHAIN_CFG_W)
                dut.car_tvalid.value = rng.getrandbits(2)
                dut.car_tdata.value = rng.getrandbits(64)
            await Timer(1, unit="ps")
            trace["tready"].append(int(dut.car_tready.value))
            trace["underflow"].append(int(dut.underflow_event.value))
            trace["composite"].append(int(dut.composite.value))
            trace["sum_sat"].append(int(dut.sum_sat_event.value))
        return trace


def check(trace, result, label):
    """Compare every recorded clock with the model; return the number of samples compared."""
    errors = []
    compared = 0
    for cycle, tready in enumerate(trace["tready"]):
        k, phase = divmod(cycle, 3)
        expected = 0
        if phase == 0:
            expected = sum(int(v) << c for c, v in enumerate(result.tready[k]))
        if tready != expected:
            errors.append(f"clock {cycle}: tready {tready:02b}, expected {expected:02b}")

        expected = 0
        if phase == 1:
            expected = sum(int(v) << c for c, v in enumerate(result.underflow[k]))
        if trace["underflow"][cycle] != expected:
            errors.append(f"clock {cycle}: underflow {trace['underflow'][cycle]:02b}, expected {expected:02b}")

        n = cycle - LAT_DUC
        word = trace["composite"][cycle]
        if n < 0:
            if word != 0 or trace["sum_sat"][cycle]:
                errors.append(f"clock {cycle}: output before sample 0")
            continue
        i, q = result.composite[n]
        expected = (int(result.marker[n]) << 32) | ((q & 0xFFFF) << 16) | (i & 0xFFFF)
        if word != expected:
            got = (model.signed16(word), model.signed16(word >> 16), word >> 32)
            errors.append(f"sample {n}: got (i, q, marker) {got}, expected {(i, q, int(result.marker[n]))}")
        if trace["sum_sat"][cycle] != int(result.sum_sat[n]):
            errors.append(f"sample {n}: sum_sat {trace['sum_sat'][cycle]}, expected {int(result.sum_sat[n])}")
        compared += 1
    assert not errors, f"{label}: {len(errors)} mismatches, first: " + "; ".join(errors[:8])
    assert compared > 0, f"{label}: no sample compared"
    return compared


def random_word(rng, amplitude=32768):
    i = rng.randrange(-amplitude, amplitude)
    q = rng.randrange(-amplitude, amplitude)
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def build_strobes(count, commits, data, valid):
    """Strobe list from {k: ChainCfg} commits and per-strobe data and valid callables."""
    strobes = []
    cfg = ChainCfg()
    for k in range(count):
        commit = k in commits
        if commit:
            cfg = copy.deepcopy(commits[k])
        strobes.append(Strobe(cfg, commit, [data(k, c) for c in range(2)], [valid(k, c) for c in range(2)]))
    return strobes


def tail(strobes, extra=LAT_DUC // 3 + 1):
    """Idle strobes after the last one, so that every sample reaches the output."""
    last = strobes[-1]
    return strobes + [Strobe(last.cfg, False, [0, 0], [False, False]) for _ in range(extra)]


def chain(enable, *carriers):
    return ChainCfg(enable, [CarrierCfg(*c) for c in carriers])


def write_figures(name, figures):
    folder = Path(os.environ.get("DUC_FIGURES", "."))
    (folder / f"duc_{name}.json").write_text(json.dumps(figures, indent=2))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def mixed_traffic(dut):
    """Two carriers with own classes, NCO words and gains, gaps and commits."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = random.Random(101)
    commits = {
        5: chain(1, (1, 1, 0x0B3A1D27, 0x3000), (1, 3, 0xE7C15A93, 0x5000)),
        240: chain(1, (1, 2, 0x1F000001, 0x2400), (1, 0, 0xE7C15A93, 0x4000)),
        480: chain(1, (1, 2, 0x1F000001, 0x2400), (0, 0, 0xE7C15A93, 0x4000)),
        720: chain(1, (1, 0, 0x1F000001, 0x6000), (1, 1, 0xE7C15A93, 0x3800)),
        960: chain(0, (1, 0, 0x1F000001, 0x6000), (1, 1, 0xE7C15A93, 0x3800)),
        1200: chain(1, (0, 3, 0x00000000, 0x4000), (1, 2, 0xE7C15A93, 0x4000)),
        1440: chain(1, (1, 3, 0x80000000, 0x4000), (1, 2, 0x7FFFFFFF, 0x1000)),
    }
    data = [[random_word(rng) for _ in range(1700)] for _ in range(2)]
    # Gaps at random, in one long run, and at every commit strobe
    gaps = [[rng.random() < 0.05 or 300 <= k < 320 or k in commits for k in range(1700)] for _ in range(2)]
    strobes = tail(build_strobes(1700, commits, lambda k, c: data[c][k], lambda k, c: not gaps[c][k]))
    result = model.run(strobes)
    assert result.stats["restart"] >= 5, "commits did not restart the NCOs as planned"
    assert sum(sum(u) for u in result.underflow) > 20, "no underflow exercised"
    trace = await bench.session(strobes)
    compared = check(trace, result, "mixed traffic")
    dut._log.info("mixed traffic: %d samples bit-exact, stats %s", compared, result.stats)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def full_scale(dut):
    """Full-scale data and high gains saturate every stage."""
    bench = Bench(dut, 12)
    await bench.start()
    rng = random.Random(102)
    commits = {
        1: chain(1, (1, 3, 0x15555555, 0xFFFF), (1, 3, 0x15555555, 0xC000)),
        260: chain(1, (1, 0, 0x00000000, 0x4000), (1, 1, 0x00000000, 0x4000)),
    }

    def data(k, c):
        if k < 150 or 400 <= k < 470:
            full = 0x7FFF if (k // 9) % 2 else 0x8000
            return (full << 16) | full
        choice = [0x7FFF, 0x8000]
        return (rng.choice(choice) << 16) | rng.choice(choice)

    strobes = tail(build_strobes(600, commits, data, lambda k, c: True))
    result = model.run(strobes)
    for stage in ("u_sat", "w_sat", "g_sat", "sum_sat"):
        assert result.stats[stage] > 0, f"stimulus does not reach {stage}"
    trace = await bench.session(strobes)
    compared = check(trace, result, "full scale")
    assert sum(trace["sum_sat"]) > 0, "no sum saturation reached the output"
    dut._log.info("full scale: %d samples bit-exact, stats %s", compared, result.stats)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset in mid-traffic, then a commit and a transfer in the first clock after reset."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = random.Random(103)
    commits = {3: chain(1, (1, 2, 0x12345678, 0x4000), (1, 1, 0x9ABCDEF1, 0x4000))}
    strobes = build_strobes(300, commits, lambda k, c: random_word(rng), lambda k, c: rng.random() < 0.9)
    result = model.run(strobes)
    stop = 3 * 250 + 1
    trace = await bench.session(strobes, stop_cycle=stop)
    first = check(trace, result, "before reset")

    # One clock of reset, so that no pipeline register is flushed by the reset itself
    await bench.hold_reset(1)

    commits = {0: chain(1, (1, 0, 0x0F0F0F0F, 0x3000), (1, 3, 0xF0F0F0F1, 0x5000))}
    strobes = tail(build_strobes(400, commits, lambda k, c: random_word(rng), lambda k, c: rng.random() < 0.9))
    strobes[0].tvalid = [True, True]
    result = model.run(strobes)
    trace = await bench.session(strobes)
    assert trace["tready"][0] == 3, "no transfer in the first clock after reset"
    second = check(trace, result, "after reset")
    dut._log.info("reset: %d samples before and %d after, bit-exact", first, second)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def filter_response(dut):
    """Image rejection and passband ripple of every class, measured on the output."""
    bench = Bench(dut, 14)
    await bench.start()
    rng = random.Random(104)
    amplitude = 8000
    segment = 900
    commits = {
        1: chain(1, (1, 0, 0, 0x4000), (1, 1, 0, 0x4000)),
        1 + segment: chain(1, (1, 2, 0, 0x4000), (1, 3, 0, 0x4000)),
    }
    count = 1 + 2 * segment
    data = [[random_word(rng, amplitude) for _ in range(count)] for _ in range(2)]
    strobes = tail(build_strobes(count, commits, lambda k, c: data[c][k], lambda k, c: True))
    result = model.run(strobes)
    trace = await bench.session(strobes)
    check(trace, result, "filter response")
    assert result.stats["u_sat"] == 0, "identification data saturates"

    edges = passband_edges()
    assert len(edges) == 4, "passband edges not found in the constant tables"
    taps_per_phase = model.TAPS // model.INTERP
    outputs = np.array([trace["composite"][n + LAT_DUC] for n in range(3 * count)], dtype=np.int64)
    rails = [
        np.array([model.signed16(int(v)) for v in outputs]),
        np.array([model.signed16(int(v) >> 16) for v in outputs]),
    ]
    inputs = np.array(
        [[[model.signed16(data[c][k] >> (16 * r)) for k in range(count)] for r in range(2)] for c in range(2)],
        dtype=np.float64,
    )
    figures = {}
    for seg in range(2):
        first = 1 + seg * segment + taps_per_phase
        last = 1 + (seg + 1) * segment
        estimates = identify_taps(
            inputs, lambda p, r, k: rails[r][3 * k + p], first, last, model.TAPS, model.INTERP, taps_per_phase
        )
        for c in range(2):
            bw_class = 2 * seg + c
            edge = edges[bw_class]
            stop = FS_CARRIER - edge
            design = signal.remez(
                model.TAPS, [0, edge, stop, FS_COMPOSITE / 2], [1, 0], fs=FS_COMPOSITE
            )
            figures[bw_class] = class_figures(estimates[c], design * model.INTERP, edge, FS_COMPOSITE)
            dut._log.info("class %d: %s", bw_class, figures[bw_class])
    write_figures("filter_response", figures)
    check_class_figures(figures, "class")


def identify_taps(inputs, output, first, last, taps, interp, per_phase):
    """Least-squares estimate of both carriers' interpolation filters.

    output(p, r, k) is rail r of output phase p for input strobe k."""
    estimates = [np.zeros(taps) for _ in range(2)]
    for p in range(interp):
        rows, target = [], []
        for r in range(2):
            for k in range(first, last):
                rows.append([inputs[c, r, k - j] for c in range(2) for j in range(per_phase)])
                target.append(output(p, r, k))
        solution, *_ = np.linalg.lstsq(np.array(rows), np.array(target, dtype=np.float64), rcond=None)
        for c in range(2):
            estimates[c][p::interp] = solution[c * per_phase : (c + 1) * per_phase]
    return estimates


def class_figures(estimate, design, edge, fs):
    """Ripple and image rejection of an identified filter and of its SciPy design."""
    stop = FS_CARRIER - edge
    measured = response_figures(estimate, edge, stop, fs)
    reference = response_figures(design, edge, stop, fs)
    freq, rtl_resp = signal.freqz(estimate, worN=4096, fs=fs)
    _, ref_resp = signal.freqz(design, worN=4096, fs=fs)
    band = freq <= edge
    deviation = float(np.max(np.abs(20 * np.log10(np.abs(rtl_resp[band]) / np.abs(ref_resp[band])))))
    return {
        "passband_edge_mhz": edge / 1e6,
        "ripple_db": measured[0],
        "image_rejection_db": measured[1],
        "scipy_ripple_db": reference[0],
        "scipy_image_rejection_db": reference[1],
        "passband_deviation_from_scipy_db": deviation,
    }


def check_class_figures(figures, label):
    for bw_class, fig in figures.items():
        assert fig["image_rejection_db"] >= 60.0, f"{label} {bw_class} image rejection {fig['image_rejection_db']:.1f} dB"
        assert fig["ripple_db"] <= 0.1, f"{label} {bw_class} passband ripple {fig['ripple_db']:.3f} dB"
        assert fig["passband_deviation_from_scipy_db"] <= 0.1, f"{label} {bw_class} departs from the SciPy design"


def response_figures(taps, edge, stop, fs):
    freq, resp = signal.freqz(taps, worN=1 << 15, fs=fs)
    mag = np.abs(resp)
    band = mag[freq <= edge]
    ripple = 20 * np.log10(band.max() / band.min())
    rejection = 20 * np.log10(band.mean() / mag[freq >= stop].max())
    return float(ripple), float(rejection)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def nco_spurs(dut):
    """Tones through both NCOs; the largest spur relative to its carrier."""
    bench = Bench(dut, 15)
    await bench.start()
    level = 12000
    fcws = [0x0B3A1D27, 0xE7C15A93]
    commits = {1: chain(1, (1, 0, fcws[0], 0x4000), (1, 0, fcws[1], 0x4000))}
    words = [level & 0xFFFF, (level & 0xFFFF) << 16]
    length = 8192
    count = (length + 3 * model.TAPS) // 3 + 2
    strobes = tail(build_strobes(count, commits, lambda k, c: words[c], lambda k, c: True))
    result = model.run(strobes)
    trace = await bench.session(strobes)
    check(trace, result, "NCO spurs")

    end = 3 * count + LAT_DUC
    words_out = trace["composite"][end - length : end]
    samples = np.array([model.signed16(w) + 1j * model.signed16(w >> 16) for w in words_out])
    worst = worst_spur(samples, fcws)
    figures = {"worst_spur_dbc": worst, "fcw": [f"0x{f:08X}" for f in fcws]}
    dut._log.info("NCO spurs: %s", figures)
    write_figures("nco_spurs", figures)
    assert worst <= -80.0, f"NCO spur at {worst:.1f} dBc"


def worst_spur(samples, fcws):
    """Largest spur outside the carriers' main lobes, in dB below the weaker carrier."""
    length = len(samples)
    window = signal.windows.blackmanharris(length)
    spectrum = np.abs(np.fft.fft(samples * window)) ** 2
    mask = np.ones(length, dtype=bool)
    carriers = []
    for fcw in fcws:
        signed = fcw - (1 << 32) if fcw & (1 << 31) else fcw
        centre = int(round(signed / (1 << 32) * length)) % length
        lobe = [(centre + d) % length for d in range(-8, 9)]
        carriers.append(spectrum[lobe].max())
        mask[lobe] = False
    return float(10 * np.log10(spectrum[mask].max() / min(carriers)))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_configurations(dut):
    """Random layouts committed at the closest spacing the register file allows."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = random.Random(106)
    count = 1500
    spacing = 233
    commits = {}
    previous = ChainCfg()
    for k in range(rng.randrange(1, 8), count, spacing):
        carriers = []
        for c in range(2):
            old = previous.carrier[c]
            fcw = old.nco_fcw if rng.random() < 0.4 else rng.getrandbits(32)
            enable = old.enable if rng.random() < 0.3 else int(rng.random() < 0.8)
            carriers.append((enable, rng.randrange(4), fcw, rng.getrandbits(16)))
        previous = chain(int(rng.random() < 0.9), *carriers)
        commits[k] = previous
    amplitude = rng.choice([4000, 16000, 32768])
    strobes = tail(
        build_strobes(count, commits, lambda k, c: random_word(rng, amplitude), lambda k, c: rng.random() < 0.95)
    )
    result = model.run(strobes)
    trace = await bench.session(strobes)
    compared = check(trace, result, "random configurations")
    dut._log.info("random configurations: %d samples bit-exact, stats %s", compared, result.stats)
