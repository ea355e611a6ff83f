"""A wide pair on the two-chain build, both DAC ports against the transmit model of the 400 MHz mode."""

from types import SimpleNamespace

import cocotb
import numpy as np

from dfe_env import Dfe, Stream, chain_inputs, compare_dac, expect, measure_latency, schedule_from
from tb_top_cfr import import_pulse
from mtp_model import LATENCY, CarrierConfig, CfrConfig, ChainConfig, DpdConfig, cfr_wide, random_lut, stimulus, wide

WIDE_RATE = 737.28e6
BACKOFF_DB = 15.0


def fcw_wide(offset_hz):
    return stimulus.fcw_for(offset_hz, rate_hz=WIDE_RATE)


def nr_stream(port, seed, symbols=1):
    samples = stimulus.nr_carrier(seed, symbols=symbols, bw_class=3, modulation="64qam", backoff_db=BACKOFF_DB)
    return Stream(port, samples, np.zeros(len(samples), dtype=np.int64))


def wide_config(cfr=None, dpd=None, gain=11000):
    carriers = (CarrierConfig(True, 3, fcw_wide(-150e6), gain), CarrierConfig(True, 3, fcw_wide(150e6), gain))
    return ChainConfig(enable=True, wide=True, carriers=carriers, cfr=cfr or CfrConfig(), dpd=dpd or DpdConfig())


async def set_wide(dfe, wide_bit):
    await dfe.write("PAIR_CTRL", dfe.regs["PAIR_CTRL"].encode(WIDE=int(wide_bit)))
    await dfe.commit()


async def write_pulse_half(dfe, chain, halves):
    await dfe.write("CH_CFR_PULSE", dfe.regs["CH_CFR_PULSE"].encode(HALF0=halves[0], HALF1=halves[1]), chain)


async def run_wide_pair(dut, config, lut=None, wide_pulses=None, label=""):
    dfe = Dfe(dut, seed=3)
    await dfe.start()
    await set_wide(dfe, True)

    if wide_pulses is not None:
        lead_banks, partner_banks = wide_pulses
        for bank in (1, 0):
            if bank == 0:
                for chain in (0, 1):
                    await dfe.write("CH_CFR_CTRL", dfe.regs["CH_CFR_CTRL"].encode(pulse_bank=1), chain)
                await dfe.commit()
            await import_pulse(dfe, 0, bank, lead_banks[bank])
            await import_pulse(dfe, 1, bank, partner_banks[bank])
    if lut is not None:
        await dfe.import_both_banks([0], lut)

    streams = [nr_stream(0, 41), nr_stream(1, 42)]
    ignored = [nr_stream(2, 43), nr_stream(3, 44)]
    await dfe.load_streams(streams + ignored)
    await dfe.write_chain(0, config)
    if config.cfr.pulse_half != (127, 127):
        await write_pulse_half(dfe, 0, config.cfr.pulse_half)
    while dfe.harness.cycle() < LATENCY + 64:
        await dfe.harness.wait_cycles(64)
    length = max(s.strobes for s in streams)
    await dfe.start_streams(streams + ignored)
    await dfe.record([0, 1], 3 * length - 3, on_valid=True)
    k0 = await dfe.commit()
    first = dfe.first_accept(0)
    strobe0 = first - 3 * k0
    expect(dfe.first_accept(1) == first, f"{label}: carrier 1 started at another strobe")
    for port in (2, 3):
        _, accepted, _ = dfe.harness.player_status(port)
        expect(accepted == 0, f"{label}: the partner's carrier port {port} accepted {accepted} samples")
    recordings = await dfe.collect([0, 1])

    schedule = schedule_from([(k0, config)])
    carriers, valid = chain_inputs(streams, schedule, k0 + length + 40)
    model = wide.run_wide_chain(carriers, schedule, lut=lut, valid=valid, pulses=wide_pulses)
    for chain, pairs in ((0, model.lead_pairs), (1, model.partner_pairs)):
        port = SimpleNamespace(pairs=pairs, dac_valid=model.dac_valid)
        compared = compare_dac(recordings[chain], port, strobe0, label=f"{label} chain {chain}")
        latency = measure_latency(recordings[chain], port, strobe0)
        expect(latency == LATENCY, f"{label} chain {chain}: latency {latency}, specified {LATENCY}")
        dut._log.info(f"{label} chain {chain}: {compared} pairs bit-exact, latency {latency}")
    return model


@cocotb.test()
async def wide_pair_bypass(dut):
    """Two 100 MHz carriers at -150 and +150 MHz, CFR off, predistorter bypassed."""
    await run_wide_pair(dut, wide_config(), label="bypass")


@cocotb.test()
async def wide_pair_cfr_and_lut(dut):
    """Two CFR stages on a bank of short wide pulses, the clipper, and a random LUT on all branches."""
    rng = np.random.default_rng(5)
    lut = random_lut(rng, spread=1500)
    carriers = [(-150e6, 98.28e6, 1.0), (150e6, 98.28e6, 1.0)]
    banks = []
    for half in (40, 127):
        pulse = cfr_wide.design_wide_pulse(carriers, half=half)
        banks.append(cfr_wide.split_wide_pulse(pulse))
    lead = np.stack([np.stack([b[0].real, b[0].imag], -1) for b in banks]).astype(np.int64)
    partner = np.stack([np.stack([b[1].real, b[1].imag], -1) for b in banks]).astype(np.int64)
    cfr = CfrConfig(stages=2, thresholds=(9000, 9000, 0), win_half=(2, 3, 0), clip_enable=True,
                    clip_threshold=10500, pulse_bank=0, pulse_half=(40, 127))
    dpd = DpdConfig(bypass=False, lut_bank=0, branch_en=0xFF, cross_d=(1, 2, 3, 0), cross_e=(3, 0, 1, 2))
    model = await run_wide_pair(dut, wide_config(cfr=cfr, dpd=dpd), lut=lut, wide_pulses=(lead, partner),
                                label="cfr and LUT")
    peaks = [len(stage.peaks) for stage in model.cfr.stages]
    lanes = np.bincount(model.cfr.stages[0].lanes, minlength=2).tolist()
    dut._log.info(f"cfr and LUT: peaks per stage {peaks}, stage 0 lanes {lanes}, misses {model.cfr.miss_counts}, "
                  f"clips {model.cfr.clip_count}")
    expect(peaks[0] > 20 and min(lanes) > 5, "cfr and LUT: the case has too few peaks on a lane")
