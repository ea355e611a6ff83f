"""Top-level CFR tests: bit-exact DAC output, the PAR and EVM targets, a layout change and latency."""

from dataclasses import replace

import cocotb
import numpy as np

from cases import cfr_two_carrier as case
from dfe_env import Dfe, DfeTestError, Stream, chain_inputs, compare_dac, expect, measure_latency, schedule_from
from mtp_model import LATENCY, cfr

IMPORT_PULSE = 0
PULSE_HOST_BASE = 0x2_0000_0000
RECORD_CLOCKS = 65536
MIN_PAR_SAMPLES = 100_000
# Odd DAC samples are z[2n + 1] = s[n - 4], the CFR output itself when the predistorter is in
# bypass and the output gain is unity.
HB_ODD_DELAY = 4


async def import_pulse(dfe, chain, bank, pulse, address=PULSE_HOST_BASE, max_cycles=20000):
    """Import one pulse bank over AXI and wait until BANK_VALID shows it."""
    dfe.harness.axi.write_bytes(address, cfr.pulse_table_bytes(pulse))
    await dfe.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
    await dfe.write("IMP_ADDR_HI", address >> 32)
    start = dfe.regs["IMP_START"].encode(target=IMPORT_PULSE, chain=chain, bank=bank)
    error = await dfe.apb.write(dfe.regs["IMP_START"].address(), start)
    status = await dfe.read("IMP_STATUS")
    if error:
        raise DfeTestError(f"pulse import start refused, IMP_STATUS {status:#x}")
    bit = 1 << (2 * chain + bank)
    waited = 0
    while not dfe.regs["BANK_VALID"].decode(await dfe.read("BANK_VALID"), "PULSE") & bit:
        if waited >= max_cycles:
            raise DfeTestError(
                f"pulse bank {bank} of chain {chain} not valid {max_cycles} clocks after the import start "
                f"(IMP_STATUS {await dfe.read('IMP_STATUS'):#x})"
            )
        await dfe.harness.wait_cycles(256)
        waited += 256


def model_chain_cfr(streams, schedule, total_strobes, pulses):
    """dfe_env.model_chain with the CFR model in place."""
    carriers, valid = chain_inputs(streams, schedule, total_strobes)
    return cfr.run_chain_cfr(carriers, schedule, pulses, valid=valid)


async def clear_counters(dfe, chains):
    while dfe.harness.cycle() < LATENCY + 64:
        await dfe.harness.wait_cycles(64)
    for chain in chains:
        for name in ("EVT_CFR_MISS0", "EVT_CFR_MISS1", "EVT_CFR_MISS2", "EVT_CLIP"):
            await dfe.write(name, 0, chain)


async def check_cfr_counters(dfe, chain, model, label):
    misses = [await dfe.read(f"EVT_CFR_MISS{stage}", chain) & 0xFFFF for stage in range(3)]
    clips = await dfe.read("EVT_CLIP", chain) & 0xFFFF
    expected_misses = [min(m, 0xFFFF) for m in model.cfr.miss_counts]
    expect(misses == expected_misses, f"{label}: miss counters {misses}, model {model.cfr.miss_counts}")
    expect(clips == min(model.cfr.clip_count, 0xFFFF), f"{label}: clip counter {clips}, model {model.cfr.clip_count}")
    return misses, clips


def nr_streams(chain, layout, seed, symbols):
    carriers = [case.nr_carrier(seed + index, c.bw_class, c.modulation, symbols) for index, c in enumerate(layout)]
    length = min(len(c.samples) for c in carriers)
    streams = [Stream(2 * chain + index, c.samples[:length], np.zeros(length, dtype=np.int64))
               for index, c in enumerate(carriers)]
    return streams, carriers


async def play(dfe, configs, streams, record_clocks):
    """Write the chains, start their streams and recorders, commit, and return (k0, strobe0)."""
    chains = sorted(configs)
    flat = [s for chain in chains for s in streams[chain]]
    await dfe.load_streams(flat)
    for chain in chains:
        await dfe.write_chain(chain, configs[chain])
    await clear_counters(dfe, chains)
    await dfe.start_streams(flat)
    await dfe.record(chains, record_clocks, on_valid=True)
    k0 = await dfe.commit()
    first = dfe.first_accept(flat[0].port)
    for stream in flat:
        expect(dfe.first_accept(stream.port) == first, f"port {stream.port} started at another strobe")
    return k0, first - 3 * k0


def cfr_output(recording, strobe0, count):
    """CFR output s[m] for m < count from the odd DAC samples, NaN where not recorded."""
    out = np.full(count, np.nan + 0j)
    n = recording.first_cycle + np.arange(len(recording.valid)) - strobe0 - LATENCY
    m = n - HB_ODD_DELAY
    keep = (m >= 0) & (m < count) & (recording.valid == 1)
    out[m[keep]] = recording.i1[keep] + 1j * recording.q1[keep]
    return out


# (a) two NR carriers per chain, bit-exact

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def two_carriers_bit_exact(dut):
    """Two NR carriers on every chain, three stages and the clipper, pulses imported over AXI."""
    dfe = Dfe(dut, seed=31)
    await dfe.start()
    chains = list(range(dfe.chains))
    pulse = case.pulse_for(case.LAYOUT_A)
    for chain in chains:
        await import_pulse(dfe, chain, 1, pulse)
    config = case.chain_config(case.LAYOUT_A, case.cfr_config(pulse_bank=1, stress=True))
    streams = {chain: nr_streams(chain, case.LAYOUT_A, 700 + 10 * chain, symbols=2)[0] for chain in chains}
    length = len(streams[0][0].samples)
    k0, strobe0 = await play(dfe, {chain: config for chain in chains}, streams, 3 * length - 3)
    recordings = await dfe.collect(chains)
    pulses = np.stack([np.zeros(255), pulse])
    for chain in chains:
        model = model_chain_cfr(streams[chain], schedule_from([(k0, config)]), k0 + length + 300, pulses)
        compared = compare_dac(recordings[chain], model.chain, strobe0, label=f"chain {chain}")
        misses, clips = await check_cfr_counters(dfe, chain, model, f"chain {chain}")
        peaks = [len(stage.peaks) for stage in model.cfr.stages]
        dut._log.info(f"chain {chain}: {compared} pairs bit-exact, peaks {peaks}, misses {misses}, clips {clips}")
        expect(min(peaks) > 0 and clips > 0, f"chain {chain}: the stress settings left a stage or the clipper idle")


# (b) PAR and EVM targets

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def par_and_evm_targets(dut):
    """PAR at 0.01 % CCDF and EVM per carrier of the CFR output, on every chain."""
    dfe = Dfe(dut, seed=32)
    await dfe.start()
    chains = list(range(dfe.chains))
    pulse = case.pulse_for(case.LAYOUT_A)
    for chain in chains:
        await import_pulse(dfe, chain, 1, pulse)
    config = case.chain_config(case.LAYOUT_A, case.cfr_config(pulse_bank=1))
    carriers, streams = {}, {}
    for chain in chains:
        streams[chain], carriers[chain] = nr_streams(chain, case.LAYOUT_A, 800 + 10 * chain, symbols=6)
    length = len(streams[0][0].samples)
    k0, strobe0 = await play(dfe, {chain: config for chain in chains}, streams, RECORD_CLOCKS)
    recordings = await dfe.collect(chains, max_cycles=600000)

    pulses = np.stack([np.zeros(255), pulse])
    models = {}
    for chain in chains:
        models[chain] = model_chain_cfr(streams[chain], schedule_from([(k0, config)]), k0 + length + 300, pulses)
        compare_dac(recordings[chain], models[chain].chain, strobe0, label=f"chain {chain}")
    par, count, measured, par_without, per_chain = figures(recordings, models, carriers, k0, strobe0)
    dut._log.info(f"PAR at 0.01 % CCDF of the CFR output: {par:.2f} dB over {count} composite samples "
                  f"(model without CFR over the same samples {par_without:.2f} dB)")
    failures = []
    for chain, chain_par, chain_count, above in per_chain:
        dut._log.info(f"chain {chain}: PAR at 0.01 % CCDF {chain_par:.2f} dB over {chain_count} samples, "
                      f"{above} of them above that point")
        if chain_par > case.PAR_LIMIT_DB:
            failures.append(f"chain {chain}: PAR {chain_par:.2f} dB")
    for chain, index, evm, floor, symbols in measured:
        dut._log.info(f"chain {chain} carrier {index}: EVM {evm:.2f} % over {symbols} symbols "
                      f"(path without CFR {floor:.2f} %)")
        if evm > case.EVM_LIMIT_PERCENT:
            failures.append(f"chain {chain} carrier {index}: EVM {evm:.2f} %")
    expect(count >= MIN_PAR_SAMPLES, f"only {count} samples for the CCDF")
    if par > case.PAR_LIMIT_DB:
        failures.append(f"PAR {par:.2f} dB")
    expect(not failures, "CFR targets missed: " + ", ".join(failures))


def figures(recordings, models, carriers, k0, strobe0):
    """PAR over all chains and per chain, and EVM per carrier, from the recorded CFR output of each chain."""
    par_samples, clean_samples, measured, per_chain = [], [], [], []
    first = 3 * k0
    for chain, recording in recordings.items():
        model = models[chain]
        output = cfr_output(recording, strobe0, len(model.chain.s_i))
        recorded = np.flatnonzero(~np.isnan(output.real))
        span = output[first : recorded.max() + 1]
        expect(not np.isnan(span.real).any(), f"chain {chain}: gaps in the recorded CFR output")
        par_samples.append(span)
        power = np.abs(span) ** 2
        point = np.quantile(power, 1 - case.CCDF_PROBABILITY)
        per_chain.append((chain, case.par_db(span), len(span), int((power > point).sum())))
        clean = model.chain.s_i + 1j * model.chain.s_q
        clean_samples.append(clean[first : first + len(span)])
        composite = np.concatenate([np.zeros(first, dtype=complex), span])
        # The receive filter needs about 50 carrier samples past the last symbol.
        usable = (len(span) - 1) // 3 - 60
        for index, (carrier, nr) in enumerate(zip(case.LAYOUT_A, carriers[chain])):
            symbols = int(np.searchsorted(np.cumsum(nr.cp_lengths + case.FFT_SIZE), usable, side="right"))
            trimmed = case.NrCarrier(nr.samples, nr.grid[:, :symbols], nr.cp_lengths[:symbols])
            evm, floor = case.carrier_evm(composite, clean[: len(composite)], carrier, trimmed, first, 0)
            measured.append((chain, index, evm, floor, symbols))
    samples = np.concatenate(par_samples)
    return case.par_db(samples), len(samples), measured, case.par_db(np.concatenate(clean_samples)), per_chain


# (c) carrier layout change with a new pulse in the other bank

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def layout_change_with_new_pulse(dut):
    """Layout A with its pulse in bank 1, then layout B with a pulse imported into bank 0 mid-stream."""
    dfe = Dfe(dut, seed=33)
    await dfe.start()
    chain = 1
    pulse_a = case.pulse_for(case.LAYOUT_A)
    pulse_b = case.pulse_for(case.LAYOUT_B)
    await import_pulse(dfe, chain, 1, pulse_a)
    first = case.chain_config(case.LAYOUT_A, case.cfr_config(pulse_bank=1, stress=True))
    second = case.chain_config(case.LAYOUT_B, case.cfr_config(pulse_bank=0, stress=True))
    streams, _ = nr_streams(chain, case.LAYOUT_A, 900, symbols=3)
    length = len(streams[0].samples)
    k0, strobe0 = await play(dfe, {chain: first}, {chain: streams}, 3 * length - 3)
    await dfe.harness.wait_cycles(3 * 1500)
    await import_pulse(dfe, chain, 0, pulse_b, address=PULSE_HOST_BASE + 0x1000)
    await dfe.write_chain(chain, second)
    k1 = await dfe.commit()
    expect(3 * (k1 - k0) < 3 * length - 3000, f"the layout change at strobe {k1} came too late in the stream")
    recordings = await dfe.collect([chain])
    schedule = schedule_from([(k0, first), (k1, second)])
    model = model_chain_cfr(streams, schedule, k0 + length + 300, np.stack([pulse_b, pulse_a]))
    compared = compare_dac(recordings[chain], model.chain, strobe0, label="layout change")
    misses, clips = await check_cfr_counters(dfe, chain, model, "layout change")
    after = [int((stage.peaks >= 3 * k1).sum()) for stage in model.cfr.stages]
    expect(min(after) > 0, f"no peaks after the layout change: {after}")
    dut._log.info(f"layout change at strobe {k1}: {compared} pairs bit-exact, peaks after it {after}, "
                  f"misses {misses}, clips {clips}")


# (d) latency with one, two and three stages

SEGMENT_STROBES = 900


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def latency_stage_counts(dut):
    """The latency is the specified 688 clocks with 0, 1, 2 and 3 stages and with the clipper."""
    dfe = Dfe(dut, seed=34)
    await dfe.start()
    chain = 0
    pulse = case.pulse_for(case.LAYOUT_A)
    await import_pulse(dfe, chain, 1, pulse)
    base = case.chain_config(case.LAYOUT_A, case.cfr_config(pulse_bank=1, stress=True))
    modes = [(1, False), (2, False), (3, False), (3, True), (0, True)]
    configs = [replace(base, cfr=replace(base.cfr, stages=stages, clip_enable=clip)) for stages, clip in modes]
    streams, _ = nr_streams(chain, case.LAYOUT_A, 950, symbols=2)
    length = len(streams[0].samples)
    await dfe.load_streams(streams)
    await dfe.write_chain(chain, configs[0])
    await dfe.start_streams(streams)
    await dfe.record([chain], 3 * length - 3, on_valid=True)
    entries = [(await dfe.commit(), configs[0])]
    strobe0 = dfe.first_accept(2 * chain) - 3 * entries[0][0]
    for config in configs[1:]:
        await dfe.harness.wait_cycles(3 * SEGMENT_STROBES)
        await dfe.write_chain(chain, config)
        entries.append((await dfe.commit(), config))
    recordings = await dfe.collect([chain])
    model = model_chain_cfr(streams, schedule_from(entries), entries[0][0] + length + 300, np.stack([pulse, pulse]))
    compare_dac(recordings[chain], model.chain, strobe0, label="stage counts")

    recording = recordings[chain]
    bounds = [k for k, _ in entries] + [entries[0][0] + length]
    report = []
    for segment, (stages, clip) in enumerate(modes):
        low, high = 3 * bounds[segment], 3 * bounds[segment + 1]
        cycles = recording.first_cycle + np.arange(len(recording.valid)) - strobe0 - LATENCY
        pick = (cycles >= low) & (cycles < high)
        part = type(recording)(
            first_cycle=int(recording.first_cycle + np.flatnonzero(pick)[0]), rst_n=recording.rst_n[pick],
            valid=recording.valid[pick], i0=recording.i0[pick], q0=recording.q0[pick], i1=recording.i1[pick],
            q1=recording.q1[pick],
        )
        measured = measure_latency(part, model.chain, strobe0)
        peaks = [int(((stage.peaks >= low) & (stage.peaks < high)).sum()) for stage in model.cfr.stages]
        report.append((stages, clip, measured, peaks))
        expect(measured == LATENCY, f"{stages} stages, clipper {clip}: latency {measured}, specified {LATENCY}")
        expect(all(peaks[s] > 0 for s in range(stages)), f"{stages} stages: an enabled stage found no peak {peaks}")
    dut._log.info(f"latency per (stages, clipper): {[(s, c, m) for s, c, m, _ in report]}, "
                  f"peaks per segment {[p for *_, p in report]}")
