"""Top-level transmit tests: DAC output against the model, commits, underflow and latency."""

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dfe_env import Dfe, DfeTestError, Stream, compare_dac, expect, measure_latency, model_chain, schedule_from
from tb_top_cfr import import_pulse
from mtp_model import (
    LATENCY,
    UNITY_GAIN,
    CarrierConfig,
    CfrConfig,
    ChainConfig,
    DpdConfig,
    identity_lut,
    random_lut,
    stimulus,
)
from mtp_model.transmit import apply_gain

BACKOFF_DB = 15.0
CARRIER_BW_MHZ = {0: 20, 1: 40, 2: 60, 3: 100}


def nr_stream(port, seed, bw_class=3, modulation="qpsk", symbols=1, gaps=None):
    samples = stimulus.nr_carrier(seed, symbols=symbols, bw_class=bw_class, modulation=modulation, backoff_db=BACKOFF_DB)
    gaps = np.zeros(len(samples), dtype=np.int64) if gaps is None else gaps
    return Stream(port, samples, gaps)


def one_carrier_config(bw_class=3, offset_hz=10e6, gain=15000, dpd=None):
    return ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, bw_class, stimulus.fcw_for(offset_hz), gain), CarrierConfig()),
        dpd=dpd or DpdConfig(),
    )


async def play_and_check(dfe, configs, streams, lut=None, label=""):
    """Enable the chains in configs with one commit while their streams play, then compare.

    configs maps chain to ChainConfig and streams maps chain to two Streams (or None).
    The players start before the commit, so the first transfer is at strobe k0.
    """
    chains = sorted(configs)
    all_streams = [s for chain in chains for s in streams[chain] if s is not None]
    await dfe.load_streams(all_streams)
    for chain in chains:
        await dfe.write_chain(chain, configs[chain])
    # The counters measure this run only. We clear them once the pipeline has run a full
    # latency since reset, and the reset tests check what they show before that.
    while dfe.harness.cycle() < LATENCY + 64:
        await dfe.harness.wait_cycles(64)
    for chain in chains:
        for name in ("EVT_SUM_SAT", "EVT_HB_SAT", "EVT_DPD_SAT", "EVT_OUT_SAT"):
            await dfe.write(name, 0, chain)
    length = max(s.strobes for s in all_streams)
    clocks = 3 * length - 3
    await dfe.start_streams(all_streams)
    await dfe.record(chains, clocks, on_valid=True)
    k0 = await dfe.commit()
    first = dfe.first_accept(all_streams[0].port)
    strobe0 = first - 3 * k0
    for stream in all_streams:
        expect(dfe.first_accept(stream.port) == first, f"{label}: port {stream.port} started at another strobe")
    recordings = await dfe.collect(chains)
    results = {}
    for chain in chains:
        schedule = schedule_from([(k0, configs[chain])])
        model = model_chain(streams[chain], schedule, k0 + length + 40, lut=lut)
        compared = compare_dac(recordings[chain], model, strobe0, label=f"{label} chain {chain}")
        expect(recordings[chain].first_cycle == strobe0 + LATENCY + 3 * k0,
               f"{label} chain {chain}: first valid pair at cycle {recordings[chain].first_cycle}, "
               f"expected {strobe0 + LATENCY + 3 * k0}")
        latency = measure_latency(recordings[chain], model, strobe0)
        expect(latency == LATENCY, f"{label} chain {chain}: measured latency {latency}, specified {LATENCY}")
        dfe.dut._log.info(f"{label} chain {chain}: {compared} pairs bit-exact, latency {latency} clocks")
        results[chain] = (model, recordings[chain], k0, strobe0)
    return results


async def check_event_counters(dfe, chain, model, label):
    expected = model.events()
    seen = {
        "sum_sat": await dfe.read("EVT_SUM_SAT", chain) & 0xFFFF,
        "hb_sat": await dfe.read("EVT_HB_SAT", chain) & 0xFFFF,
        "dpd_sat": await dfe.read("EVT_DPD_SAT", chain) & 0xFFFF,
        "out_sat": await dfe.read("EVT_OUT_SAT", chain) & 0xFFFF,
    }
    for name, value in seen.items():
        expect(value == min(expected[name], 0xFFFF), f"{label}: {name} counter {value}, model {expected[name]}")


# (a) one carrier, bypass and identity LUT

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def one_carrier_bypass(dut):
    """One 100 MHz NR carrier on chain 0 with the predistorter in bypass, bit-exact at the DAC."""
    dfe = Dfe(dut, seed=11)
    await dfe.start()
    config = one_carrier_config()
    streams = {0: [nr_stream(0, seed=101), None]}
    results = await play_and_check(dfe, {0: config}, streams, label="bypass")
    await check_event_counters(dfe, 0, results[0][0], "bypass")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def one_carrier_identity_lut(dut):
    """The same carrier through an identity LUT imported into bank 1 gives the bypass output."""
    dfe = Dfe(dut, seed=12)
    await dfe.start()
    await dfe.import_lut(0, 1, identity_lut()[1])
    config = one_carrier_config(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1))
    streams = {0: [nr_stream(0, seed=101), None]}
    results = await play_and_check(dfe, {0: config}, streams, lut=identity_lut(), label="identity LUT")
    model = results[0][0]
    expect(np.array_equal(model.y_i, model.z_i), "identity LUT model is not the identity")
    await check_event_counters(dfe, 0, model, "identity LUT")


# (b) two carriers per chain on all chains

def random_chain_config(rng, lut_mode=False):
    classes = rng.integers(0, 4, size=2)
    # Keep both carriers inside the 200 MHz span and apart from each other
    half = [CARRIER_BW_MHZ[int(c)] / 2 for c in classes]
    low = -100 + half[0] + rng.uniform(0, 10)
    high = 100 - half[1] - rng.uniform(0, 10)
    offsets = (low * 1e6, high * 1e6)
    carriers = tuple(
        CarrierConfig(True, int(classes[i]), stimulus.fcw_for(offsets[i]), int(rng.integers(6000, 14000)))
        for i in range(2)
    )
    dpd = DpdConfig()
    if lut_mode:
        dpd = DpdConfig(
            bypass=False,
            lut_bank=int(rng.integers(0, 2)),
            branch_en=int(rng.integers(1, 256)),
            cross_d=tuple(int(v) for v in rng.integers(0, 4, 4)),
            cross_e=tuple(int(v) for v in rng.integers(0, 4, 4)),
        )
    return ChainConfig(enable=True, carriers=carriers, dpd=dpd, out_gain=int(rng.integers(12000, 20000))), classes


async def four_chains(dut, seed, lut_mode):
    dfe = Dfe(dut, seed=seed)
    await dfe.start()
    rng = np.random.default_rng(seed)
    configs, streams = {}, {}
    lut = None
    if lut_mode:
        lut = random_lut(rng, spread=1500)
        await dfe.import_both_banks(range(dfe.chains), lut)
    for chain in range(dfe.chains):
        config, classes = random_chain_config(rng, lut_mode)
        configs[chain] = config
        modulation = ["qpsk", "16qam", "64qam", "256qam"]
        streams[chain] = [
            nr_stream(2 * chain + i, seed=seed * 100 + 2 * chain + i, bw_class=int(classes[i]),
                      modulation=modulation[int(rng.integers(0, 4))])
            for i in range(2)
        ]
        dfe.dut._log.info(f"chain {chain}: {config}")
    results = await play_and_check(dfe, configs, streams, lut=lut, label=f"seed {seed}")
    for chain, (model, *_rest) in results.items():
        await check_event_counters(dfe, chain, model, f"seed {seed} chain {chain}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def four_chains_random_seed1(dut):
    """Two carriers per chain on every chain, random classes, offsets and gains, bypass."""
    await four_chains(dut, 1, lut_mode=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def four_chains_random_seed2(dut):
    await four_chains(dut, 2, lut_mode=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def four_chains_random_lut(dut):
    """As above with random LUT banks, branches and cross-term delays on every chain."""
    await four_chains(dut, 3, lut_mode=True)


# (c) underflow

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def carrier_underflow(dut):
    """Gaps and the end of a stream insert zeros, count underflows and raise the interrupt."""
    dfe = Dfe(dut, seed=13)
    await dfe.start()
    regs = dfe.regs
    chain = 1
    samples = stimulus.nr_carrier(102, bw_class=2, backoff_db=BACKOFF_DB)[:2000]
    gaps = np.zeros(len(samples), dtype=np.int64)
    gaps[[10, 11, 500, 1999]] = 1
    streams = [Stream(2 * chain, samples, gaps), Stream(2 * chain + 1, samples[::-1].copy(), np.zeros(len(samples), dtype=np.int64))]
    config = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 2, stimulus.fcw_for(-30e6), 12000), CarrierConfig(True, 2, stimulus.fcw_for(30e6), 12000)),
    )
    await dfe.write("IRQ_ENABLE", regs["IRQ_ENABLE"].encode(underflow=1 << (2 * chain)))
    await dfe.load_streams(streams)
    await dfe.write_chain(chain, config)
    await dfe.start_streams(streams)
    await dfe.record([chain], 3 * (len(samples) + 300), on_valid=True)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(2 * chain) - 3 * k0

    # Let both streams run dry for a while, then switch the carriers off
    await dfe.harness.wait_players([s.port for s in streams], 20000, step=256)
    await dfe.harness.wait_cycles(600)
    await dfe.write_chain(chain, ChainConfig(enable=True))
    k1 = await dfe.commit()
    recordings = await dfe.collect([chain])

    schedule = schedule_from([(k0, config), (k1, ChainConfig(enable=True))])
    model = model_chain(streams, schedule, k1 + 400)
    compare_dac(recordings[chain], model, strobe0, label="underflow")
    expected = [int(model.underflow[i].sum()) for i in range(2)]
    seen = [await dfe.read(f"EVT_UNDERFLOW{i}", chain) & 0xFFFF for i in range(2)]
    expect(seen == expected, f"underflow counters {seen}, model {expected} (k0 {k0}, k1 {k1})")
    raw = regs["IRQ_RAW"].decode(await dfe.read("IRQ_RAW"), "UNDERFLOW")
    expect(raw == 3 << (2 * chain), f"IRQ_RAW underflow bits {raw:#x}")
    status = regs["IRQ_STATUS"].decode(await dfe.read("IRQ_STATUS"), "UNDERFLOW")
    expect(status == 1 << (2 * chain), f"IRQ_STATUS underflow bits {status:#x} with one bit enabled")
    await FallingEdge(dut.clk)
    expect(int(dut.irq.value) == 1, "irq low with an enabled underflow status")

    # Clearing, which needs pstrb[0]
    await dfe.write("EVT_UNDERFLOW0", 0, chain, strb=0b1110)
    expect(await dfe.read("EVT_UNDERFLOW0", chain) == expected[0], "EVT_UNDERFLOW0 cleared without pstrb[0]")
    await dfe.write("EVT_UNDERFLOW0", 0, chain)
    expect(await dfe.read("EVT_UNDERFLOW0", chain) == 0, "EVT_UNDERFLOW0 not cleared by a write")
    await dfe.write("IRQ_STATUS", 3 << (2 * chain))
    expect(await dfe.read("IRQ_RAW") == 0, "IRQ_RAW not cleared by W1C, including the bit not enabled")
    await FallingEdge(dut.clk)
    expect(int(dut.irq.value) == 0, "irq still high after clearing")


# (e) latency in every mode

LATENCY_SEGMENT = 900


async def run_segments(dfe, chain_configs, lut=None, label=""):
    """Play random streams on all chains and commit one configuration per chain per segment.

    chain_configs[segment][chain] is the configuration of each segment. Every segment
    is compared with the model at the specified latency, and the latency is measured
    on each segment's own window.
    """
    rng = np.random.default_rng(7)
    segments = len(chain_configs)
    length = (segments + 1) * LATENCY_SEGMENT + 400
    streams = {}
    for chain in range(dfe.chains):
        streams[chain] = [
            Stream(2 * chain + i, stimulus.random_samples(int(rng.integers(1 << 30)), length, amplitude=6000),
                   np.zeros(length, dtype=np.int64))
            for i in range(2)
        ]
    flat = [s for pair in streams.values() for s in pair]
    await dfe.load_streams(flat)
    await dfe.start_streams(flat)
    chains = list(range(dfe.chains))
    await dfe.record(chains, min(65536, 3 * length), on_valid=False)
    entries = {chain: [] for chain in chains}
    first_k = None
    for segment, configs in enumerate(chain_configs):
        for chain in chains:
            await dfe.write_chain(chain, configs[chain])
        try:
            k = await dfe.commit()
        except DfeTestError as error:
            raise DfeTestError(f"{label} segment {segment}: {error}") from None
        for chain in chains:
            entries[chain].append((k, configs[chain]))
        if first_k is None:
            first_k = k
        await dfe.harness.wait_cycles(3 * LATENCY_SEGMENT)
    recordings = await dfe.collect(chains)

    # The first segment enables every carrier, so the first transfer is at its k0.
    strobe0 = dfe.first_accept(0) - 3 * first_k
    report = []
    for chain in chains:
        schedule = schedule_from(entries[chain])
        model = model_chain(streams[chain], schedule, first_k + length, lut=lut)
        compare_dac(recordings[chain], model, strobe0, label=f"{label} chain {chain}")
        bounds = [k for k, _ in entries[chain]] + [first_k + length]
        for segment in range(segments):
            if not chain_configs[segment][chain].enable or not any(
                c.enable for c in chain_configs[segment][chain].carriers
            ):
                continue
            low, high = 3 * bounds[segment], 3 * bounds[segment + 1]
            window = recordings[chain]
            cycles = window.first_cycle + np.arange(len(window.valid)) - strobe0 - LATENCY
            pick = (cycles >= low) & (cycles < high)
            part = type(window)(
                first_cycle=int(window.first_cycle + np.flatnonzero(pick)[0]),
                rst_n=window.rst_n[pick], valid=window.valid[pick], i0=window.i0[pick],
                q0=window.q0[pick], i1=window.i1[pick], q1=window.q1[pick],
            )
            measured = measure_latency(part, model, strobe0)
            expect(measured == LATENCY, f"{label} chain {chain} segment {segment}: latency {measured}")
            report.append((chain, segment, measured))
    dfe.dut._log.info(f"{label}: latency per (chain, segment): {report}")


def bypass_modes(chains):
    """Carrier counts 0, 1 and 2, each carrier alone, on every chain."""
    modes = []
    car = lambda on, cls, mhz: CarrierConfig(on, cls, stimulus.fcw_for(mhz * 1e6), 12000)
    layouts = [
        (car(True, 3, -40), car(True, 1, 60)),
        (car(True, 0, 20), car(False, 0, 0)),
        (car(False, 0, 0), car(True, 2, -25)),
        (car(False, 0, 0), car(False, 0, 0)),
        (car(True, 1, 5), car(True, 3, -45)),
    ]
    for layout in layouts:
        modes.append({chain: ChainConfig(enable=True, carriers=layout) for chain in range(chains)})
    return modes


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def latency_carriers_and_chains(dut):
    """Latency of 688 clocks on every chain with two, one and no carriers, DPD bypassed."""
    dfe = Dfe(dut, seed=14)
    await dfe.start()
    await run_segments(dfe, bypass_modes(dfe.chains), label="carriers")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def latency_cfr_stage_counts(dut):
    """Latency with one, two and three CFR stages and with the clipper enabled."""
    dfe = Dfe(dut, seed=15)
    await dfe.start()
    # A commit with stages on needs a valid pulse bank. No sample reaches the thresholds, so
    # the pulse contents never show, and bank 1 is free for the import after reset.
    for chain in range(dfe.chains):
        await import_pulse(dfe, chain, 1, np.zeros((255, 2), dtype=np.int64))
    base = bypass_modes(dfe.chains)[0][0]
    modes = []
    for stages, clip in ((0, True), (1, False), (2, False), (3, False), (3, True)):
        cfr = CfrConfig(stages=stages, thresholds=(0xFFFF,) * 3, win_half=(2, 2, 2), clip_enable=clip,
                        clip_threshold=0xFFFF, pulse_bank=1)
        modes.append({chain: ChainConfig(enable=True, carriers=base.carriers, cfr=cfr) for chain in range(dfe.chains)})
    await run_segments(dfe, modes, label="CFR stages")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def latency_lut_modes(dut):
    """Latency through the LUT actuator, with every branch and both banks."""
    dfe = Dfe(dut, seed=16)
    await dfe.start()
    lut = identity_lut()
    await dfe.import_both_banks(range(dfe.chains), lut)
    base = bypass_modes(dfe.chains)[0][0]
    modes = []
    for bank, branches in ((0, 0x01), (1, 0x01), (0, 0xFF)):
        dpd = DpdConfig(bypass=False, lut_bank=bank, branch_en=branches, cross_d=(1, 2, 3, 0), cross_e=(0, 3, 2, 1))
        modes.append({chain: ChainConfig(enable=True, carriers=base.carriers, dpd=dpd) for chain in range(dfe.chains)})
    await run_segments(dfe, modes, lut=lut, label="LUT")


# (f) carrier layout change mid-stream

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def layout_change(dut):
    """Two 40 MHz carriers become one 100 MHz and one 20 MHz carrier in one commit."""
    dfe = Dfe(dut, seed=17)
    await dfe.start()
    chain = 2
    first = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 1, stimulus.fcw_for(-50e6), 14000), CarrierConfig(True, 1, stimulus.fcw_for(50e6), 14000)),
    )
    second = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 3, stimulus.fcw_for(-40e6), 12000), CarrierConfig(True, 0, stimulus.fcw_for(70e6), 9000)),
        out_gain=UNITY_GAIN + 2000,
    )
    # A gain-only change keeps the NCO phase of carrier 0
    third = second.with_carrier(1, gain=11000)
    streams = [nr_stream(2 * chain, 201, bw_class=1, symbols=2), nr_stream(2 * chain + 1, 202, bw_class=1, symbols=2)]
    await dfe.load_streams(streams)
    await dfe.write_chain(chain, first)
    await dfe.start_streams(streams)
    await dfe.record([chain], 3 * streams[0].strobes - 3, on_valid=True)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(2 * chain) - 3 * k0
    await dfe.harness.wait_cycles(3 * 2500)
    await dfe.write_chain(chain, second)
    k1 = await dfe.commit()
    await dfe.harness.wait_cycles(3 * 1500)
    await dfe.write_chain(chain, third)
    k2 = await dfe.commit()
    recordings = await dfe.collect([chain])
    schedule = schedule_from([(k0, first), (k1, second), (k2, third)])
    model = model_chain(streams, schedule, k0 + streams[0].strobes + 2)
    compared = compare_dac(recordings[chain], model, strobe0, label="layout change")
    dut._log.info(f"layout change at strobes {k1} and {k2}: {compared} pairs bit-exact")


# (g) two quick commits with shadow writes between them

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def quick_commits_dr3(dut):
    """Commit B is held behind A, and a later shadow write must not reach B."""
    dfe = Dfe(dut, seed=18)
    await dfe.start()
    regs = dfe.regs
    chain = 0
    config_a = one_carrier_config(offset_hz=10e6)
    config_b = one_carrier_config(offset_hz=-20e6, gain=9000)
    config_c = one_carrier_config(offset_hz=35e6, gain=9000)
    streams = [nr_stream(0, 301, symbols=2), None]
    await dfe.load_streams([streams[0]])
    await dfe.write_chain(chain, config_a)
    await dfe.start_streams([streams[0]])
    await dfe.record([chain], 3 * streams[0].strobes - 3, on_valid=True)
    k_a = await dfe.commit()
    strobe0 = dfe.first_accept(0) - 3 * k_a
    await dfe.harness.wait_cycles(3 * 1200)

    # A2 takes effect at once, then B is written and committed while A2 travels
    await dfe.write("CH_CAR0_GAIN", 13000, chain)
    config_a2 = config_a.with_carrier(0, gain=13000)
    k_a2 = await dfe.commit()
    await dfe.write("CH_CAR0_NCO", config_b.carriers[0].nco_fcw, chain)
    await dfe.write("CH_CAR0_GAIN", config_b.carriers[0].gain, chain)
    error, _ = await dfe.commit_write()
    expect(not error, "commit B refused")
    status = await dfe.read("COMMIT_STATUS")
    expect(regs["COMMIT_STATUS"].decode(status, "PENDING") == 1, f"commit B not held while A2 travels ({status:#x})")

    # Shadow write for C while B is pending, and a third commit that must be refused
    await dfe.write("CH_CAR0_NCO", config_c.carriers[0].nco_fcw, chain)
    error, _ = await dfe.commit_write()
    status = await dfe.read("COMMIT_STATUS")
    expect(error, "a commit while the pending struct is occupied was accepted")
    expect(regs["COMMIT_STATUS"].decode(status, "REASON") == 1, f"refused commit reason {status:#x}")

    for _ in range(400):
        if not regs["COMMIT_STATUS"].decode(await dfe.read("COMMIT_STATUS"), "PENDING"):
            break
    else:
        raise DfeTestError("commit B never left the pending struct")
    k_b = await dfe.read("COMMIT_STAMP")
    expect(k_b == k_a2 + 233, f"B took effect at strobe {k_b}, expected {k_a2 + 233} (233 strobes after A2)")
    dfe.last_stamp = k_b

    # C is committed normally afterwards
    await dfe.harness.wait_cycles(3 * 600)
    k_c = await dfe.commit()
    recordings = await dfe.collect([chain])
    schedule = schedule_from([(k_a, config_a), (k_a2, config_a2), (k_b, config_b), (k_c, config_c)])
    model = model_chain(streams, schedule, k_a + streams[0].strobes + 2)
    compared = compare_dac(recordings[chain], model, strobe0, label="DR-3 commits")
    dut._log.info(f"commits at strobes {k_a}, {k_a2}, {k_b}, {k_c}: {compared} pairs bit-exact")


# (h) image rejection and NCO spurs at the DAC

# 24,576 DAC samples give 30 kHz bins, so 122.88 and 368.64 MHz are whole numbers of bins,
# and the tone, its images and the NCO offset (a multiple of 90 kHz, exact in the 32-bit
# word) all sit on bin centres with no scalloping loss.
SPECTRUM_PAIRS = 12288
SETTLE_PAIRS = 2000
ROUNDING_DB = 0.05


def tone_figures(samples, tone_mhz, images_mhz, hb_images_mhz, exclude_mhz):
    """Tone power and the worst DUC image, half-band image and other spur, in dB."""
    from mtp_model import filters

    freq, power = filters.spectrum(samples, filters.DAC_RATE_MHZ)
    bin_mhz = filters.DAC_RATE_MHZ / len(samples)
    width = 6 * bin_mhz

    def near(mhz):
        wrapped = (mhz + filters.DAC_RATE_MHZ / 2) % filters.DAC_RATE_MHZ - filters.DAC_RATE_MHZ / 2
        return filters.peak_in(freq, power, wrapped - width, wrapped + width)

    tone = near(tone_mhz)
    duc_image = max(near(f) for f in images_mhz)
    hb_image = max(near(f) for f in hb_images_mhz)
    mask = np.ones(len(freq), dtype=bool)
    for mhz in [tone_mhz] + list(images_mhz) + list(hb_images_mhz) + list(exclude_mhz):
        wrapped = (mhz + filters.DAC_RATE_MHZ / 2) % filters.DAC_RATE_MHZ - filters.DAC_RATE_MHZ / 2
        mask &= np.abs(freq - wrapped) > width
    spur = power[mask].max()
    return tone, duc_image, hb_image, spur


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def image_rejection_and_nco_spurs(dut):
    """A tone through class 3 and the NCO, measured on the recorded DAC samples."""
    from mtp_model import tables

    dfe = Dfe(dut, seed=19)
    await dfe.start()
    chain = 3
    baseband_mhz, offset_mhz = 9.6, 19.98
    strobes = (SPECTRUM_PAIRS + SETTLE_PAIRS) // 3 + 400
    samples = stimulus.tone(strobes, baseband_mhz / 122.88, amplitude=8000)
    stream = Stream(2 * chain, samples, np.zeros(strobes, dtype=np.int64))
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, 222 << 20, UNITY_GAIN), CarrierConfig()))
    expect(abs((222 << 20) * 368.64 / 2**32 - offset_mhz) < 1e-9, "NCO word is not the offset")
    results = await play_and_check(dfe, {chain: config}, {chain: [stream, None]}, label="tone")
    model, recording, _, _ = results[chain]

    valid = recording.samples(valid_only=True)
    dac = valid[2 * SETTLE_PAIRS : 2 * (SETTLE_PAIRS + SPECTRUM_PAIRS)]
    expect(len(dac) == 2 * SPECTRUM_PAIRS, f"only {len(dac)} DAC samples recorded")
    tone_mhz = baseband_mhz + offset_mhz
    images = [tone_mhz + k * 122.88 for k in (-2, -1, 1, 2)]
    hb_images = [tone_mhz - 368.64]
    others = [f - 368.64 for f in images]
    tone, duc_image, hb_image, spur = tone_figures(dac, tone_mhz, images, hb_images, others)

    stated = tables.load()
    duc_rejection = tone - duc_image
    hb_rejection = tone - hb_image
    sfdr = tone - spur
    dut._log.info(
        f"DAC tone at {tone_mhz} MHz: DUC image rejection {duc_rejection:.1f} dB, "
        f"half-band image rejection {hb_rejection:.1f} dB, other spurs {sfdr:.1f} dB below the tone"
    )
    # The stated figures are rounded to 0.1 dB.
    expect(duc_rejection >= stated["duc_figures"][3]["rejection_db"] - ROUNDING_DB,
           f"DUC image rejection {duc_rejection:.1f} dB below the class 3 figure")
    expect(hb_rejection >= stated["hb_figures"]["rejection_db"] - ROUNDING_DB,
           f"half-band image rejection {hb_rejection:.1f} dB below the stated figure")

    # The NCO spur limit of -80 dBc is checked at the DUC (nco_spurs), so the spur-free range
    # at the DAC port is held to the one computed from the model output.
    reference = np.stack([model.dac_i[0::2] + 1j * model.dac_q[0::2], model.dac_i[1::2] + 1j * model.dac_q[1::2]], axis=1)
    reference = reference[model.dac_valid].reshape(-1)[2 * SETTLE_PAIRS : 2 * (SETTLE_PAIRS + SPECTRUM_PAIRS)]
    _, _, _, model_spur = tone_figures(reference, tone_mhz, images, hb_images, others)
    expect(abs((tone - model_spur) - sfdr) < 0.01, f"spur-free range {sfdr:.2f} dB, model {tone - model_spur:.2f} dB")


# (i) output saturation counter

SAT_AMPLITUDE = 20000
SAT_OUT_GAIN = 0x8000
SAT_CLOCKS = 2000
SAT_SETTLE_CLOCKS = 100
SAT_SAMPLES = 1200
SAT_RECORD_CLOCKS = 3000
HALF_RATE_FCW = 0x80000000


def out_sat_config(nco_fcw):
    return ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 0, nco_fcw, UNITY_GAIN), CarrierConfig()),
        out_gain=SAT_OUT_GAIN,
    )


def out_sat_stop(config, disable_chain):
    """The second commit: carrier 0 off, or the whole chain off with the gain kept."""
    if disable_chain:
        return replace(config, enable=False)
    return config.with_carrier(0, enable=False)


def out_sat_model(stream, nco_fcw, k0, k1, strobes, disable_chain=False):
    config = out_sat_config(nco_fcw)
    schedule = schedule_from([(k0, config), (k1, out_sat_stop(config, disable_chain))])
    return model_chain([stream, None], schedule, strobes)


def flags_as_number(model):
    """What a counter that adds a pair's two sample flags as a binary number would show."""
    flags = model.out_sat.astype(np.int64)
    return int((flags[0::2] + 2 * flags[1::2]).sum())


def unmasked_out_sat(model):
    """Saturation flags of y1 on every sample, whether the chain is enabled or not.

    Both commits keep SAT_OUT_GAIN, and y is zero before the first one.
    """
    _, _, flags = apply_gain(model.y_i, model.y_q, SAT_OUT_GAIN)
    return flags


async def out_sat_run(dut, nco_fcw, seed, label, disable_chain=False):
    """Play the saturating stream, stop it with a second commit and wait until the counter has settled.

    Returns the environment, the stream, both commit strobes, the cycle of strobe 0 and
    the cycle before the counters are read.
    """
    dfe = Dfe(dut, seed=seed)
    await dfe.start()
    regs = dfe.regs
    chain = 0
    samples = np.full(SAT_SAMPLES, SAT_AMPLITUDE + 0j)
    stream = Stream(0, samples, np.zeros(SAT_SAMPLES, dtype=np.int64))

    # The counters are not cleared, so they must hold exactly the events since reset
    await dfe.load_streams([stream])
    await dfe.write_chain(chain, out_sat_config(nco_fcw))
    await dfe.start_streams([stream])
    await dfe.record([chain], SAT_RECORD_CLOCKS, on_valid=True)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(0) - 3 * k0

    # Second commit, other shadow registers unchanged
    await dfe.harness.wait_cycles(SAT_CLOCKS)
    if disable_chain:
        await dfe.write("CH_CTRL", regs["CH_CTRL"].encode(enable=0), chain)
    else:
        await dfe.write("CH_CAR0_CTRL", regs["CH_CAR0_CTRL"].encode(enable=0, bw_class=0), chain)
    k1 = await dfe.commit()
    for _ in range(400):
        if not regs["COMMIT_STATUS"].decode(await dfe.read("COMMIT_STATUS"), "BUSY"):
            break
        await dfe.harness.wait_cycles(8)
    else:
        raise DfeTestError(f"{label}: COMMIT_STATUS.BUSY still set long after the commit at strobe {k1}")
    await dfe.harness.wait_cycles(SAT_SETTLE_CLOCKS)
    return dfe, stream, k0, k1, strobe0, dfe.harness.cycle()


def out_sat_strobes(k0, k1):
    """Strobes to model, past the recording and the filter tail of the second commit."""
    return max(k0 + SAT_RECORD_CLOCKS // 3, k1) + 40


async def out_sat_check(dfe, model, strobe0, read_cycle, label):
    """Counters and DAC output against the model, once every sample that saturates y1 has passed the port."""
    chain = 0
    expect(not model.underflow.any(), f"{label}: the stream ran dry before the second commit")
    last_pair = int(np.flatnonzero(unmasked_out_sat(model)).max()) // 2
    expect(strobe0 + LATENCY + last_pair + SAT_SETTLE_CLOCKS <= read_cycle,
           f"{label}: pair {last_pair} saturates y1 but reaches the DAC port after the counter read")

    await check_event_counters(dfe, chain, model, label)

    recordings = await dfe.collect([chain])
    recording = recordings[chain]
    expect(recording.first_cycle + len(recording.valid) > strobe0 + LATENCY + last_pair,
           f"{label}: the recording ends before the last saturated pair")
    return compare_dac(recording, model, strobe0, label=label)


async def out_sat_counts(dut, nco_fcw, other_fcw, seed, label):
    dfe, stream, k0, k1, strobe0, read_cycle = await out_sat_run(dut, nco_fcw, seed, label)
    strobes = out_sat_strobes(k0, k1)
    model = out_sat_model(stream, nco_fcw, k0, k1, strobes)
    expected = model.events()["out_sat"]
    expect(expected > 0, f"{label}: the model shows no output saturation")
    weighted = flags_as_number(model)
    expect(weighted != expected, f"{label}: a pair-weighted count would also give {expected}")
    other = out_sat_model(stream, other_fcw, k0, k1, strobes).events()["out_sat"]
    expect(other != expected, f"{label}: the other variant has the same count {expected}")

    compared = await out_sat_check(dfe, model, strobe0, read_cycle, label)
    dut._log.info(
        f"{label}: commits at strobes {k0} and {k1}, out_sat {expected} samples "
        f"(flags as a number {weighted}, other variant {other}), {compared} pairs bit-exact"
    )


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def out_sat_counts_samples(dut):
    """A tone at half the composite rate saturates only sample 1 of each pair while it plays."""
    await out_sat_counts(dut, HALF_RATE_FCW, 0, seed=20, label="half-rate tone")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def out_sat_counts_both_samples(dut):
    """A DC carrier saturates both samples of every pair."""
    await out_sat_counts(dut, 0, HALF_RATE_FCW, seed=21, label="DC carrier")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def out_sat_after_chain_disable(dut):
    """The filter tail after a commit that disables the chain still saturates y, but counts no out_sat."""
    label = "chain disable"
    dfe, stream, k0, k1, strobe0, read_cycle = await out_sat_run(dut, 0, seed=22, label=label, disable_chain=True)
    model = out_sat_model(stream, 0, k0, k1, out_sat_strobes(k0, k1), disable_chain=True)

    # A counter that ignored the enable would count the tail pairs from 3 * k1 on
    expected = model.events()["out_sat"]
    unmasked = int(unmasked_out_sat(model).sum())
    expect(expected > 0, f"{label}: the model shows no output saturation")
    expect(unmasked != expected, f"{label}: the disabled pairs saturate no sample, so the case shows nothing")
    expect(not model.dac_valid[3 * k1 :].any(), f"{label}: the model keeps dac_valid high after the disable")

    compared = await out_sat_check(dfe, model, strobe0, read_cycle, label)
    dut._log.info(
        f"{label}: commits at strobes {k0} and {k1}, out_sat {expected} samples "
        f"({unmasked - expected} more in the disabled pairs if unmasked), {compared} pairs bit-exact"
    )
