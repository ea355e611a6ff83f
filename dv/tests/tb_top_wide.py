"""Top-level tests of wide pairs: DAC samples against the model, targets, mode changes, banks, PA and reset."""

from dataclasses import dataclass, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import wide_env as wide
from cases import cfr_two_carrier as nr_case
from dfe_env import (
    CYCLE0,
    Dfe,
    DfeTestError,
    Stream,
    compare_dac,
    expect,
    measure_latency,
    model_chain,
    schedule_from,
)
from jesd_transport import frame_wide_recording, join_wide, wide_link
from mtp_model import LATENCY, UNITY_GAIN, CarrierConfig, CfrConfig, ChainConfig, DpdConfig, random_lut, stimulus

BACKOFF_DB = 15.0
MODE_CAUSES = ("ENABLE", "JOB", "CAPTURE", "TRIAL", "IMPORT")
REASON_PULSE_BANK = 2
REASON_LUT_BANK = 3
REASON_MODE = 4
IMPORT_SELECTED = 2
IMPORT_LUT = 1
IMPORT_COEF = 2
LUT_HOST_BASE = 0x1_0000_0000
FULL_HALF = 127


# Carriers of the wide tests: two 100 MHz carriers at -150 and +150 MHz
@dataclass(frozen=True)
class WideCarrier:
    bw_class: int
    offset_hz: float
    gain: int
    modulation: str


LAYOUT_WIDE = (WideCarrier(3, -150e6, 11000, "256qam"), WideCarrier(3, 150e6, 11000, "64qam"))
LAYOUT_OTHER = (WideCarrier(2, -110e6, 12000, "64qam"), WideCarrier(1, 140e6, 12000, "256qam"))


def wide_config(layout, cfr_config=None, dpd=None, out_gain=UNITY_GAIN):
    carriers = tuple(CarrierConfig(True, c.bw_class, wide.wide_fcw(c.offset_hz), c.gain) for c in layout)
    return ChainConfig(enable=True, wide=True, carriers=carriers, cfr=cfr_config or CfrConfig(),
                       dpd=dpd or DpdConfig(), out_gain=out_gain)


def pulse_bands(layout):
    """Bands of the composite pulse, each carrier weighted by the root of its spectral density."""
    bands = []
    for carrier in layout:
        bandwidth = nr_case.OCCUPIED_HZ[carrier.bw_class]
        bands.append((carrier.offset_hz, bandwidth, carrier.gain / np.sqrt(bandwidth)))
    return bands


def bank_one(pulse):
    """Pulse banks of a wide chain with the pulse in bank 1 and bank 0 empty."""
    return np.stack([np.zeros(wide.WIDE_TAPS, dtype=complex), pulse])


def wide_streams(lead, layout, seed, symbols):
    carriers = [nr_case.nr_carrier(seed + index, c.bw_class, c.modulation, symbols, BACKOFF_DB)
                for index, c in enumerate(layout)]
    length = min(len(c.samples) for c in carriers)
    streams = [Stream(2 * lead + index, c.samples[:length], np.zeros(length, dtype=np.int64))
               for index, c in enumerate(carriers)]
    return streams, carriers


def random_streams(lead, seed, length, amplitude=6000):
    rng = np.random.default_rng(seed)
    return [Stream(2 * lead + index, stimulus.random_samples(int(rng.integers(1 << 30)), length, amplitude),
                   np.zeros(length, dtype=np.int64)) for index in range(2)]


class WideBench:
    """The top-level environment with the pair registers and the commit checks of a mode change."""

    def __init__(self, dut, seed, dfe=None):
        self.dut = dut
        self.dfe = dfe or Dfe(dut, seed=seed)
        self.regs = self.dfe.regs
        self.harness = self.dfe.harness
        self.rng = np.random.default_rng(seed)
        missing = [name for name in ("PAIR_CTRL", "CH_CFR_PULSE") if name not in self.regs]
        if "MODE_CAUSE" not in self.regs["COMMIT_STATUS"].fields:
            missing.append("COMMIT_STATUS.MODE_CAUSE")
        expect(not missing, f"the register header has no {', '.join(missing)}")

    async def start(self):
        await self.dfe.start()

    def log(self, text):
        self.dut._log.info(text)

    # Registers

    async def write_pairs(self, mask):
        await self.dfe.write("PAIR_CTRL", self.regs["PAIR_CTRL"].encode(wide=mask))

    async def write_chain(self, chain, config):
        await self.dfe.write_chain(chain, config)
        half = getattr(config.cfr, "pulse_half", (FULL_HALF, FULL_HALF))
        await self.dfe.write("CH_CFR_PULSE", self.regs["CH_CFR_PULSE"].encode(half0=half[0], half1=half[1]), chain)

    async def commit_status(self):
        word = await self.dfe.read("COMMIT_STATUS")
        reg = self.regs["COMMIT_STATUS"]
        cause = reg.decode(word, "MODE_CAUSE")
        return dict(reason=reg.decode(word, "REASON"), chain=reg.decode(word, "CHAIN"),
                    causes={name for bit, name in enumerate(MODE_CAUSES) if cause >> bit & 1})

    async def refused_commit(self, reason, chain=None, causes=None, label=""):
        """A commit write that must get PSLVERR with this REASON, and CHAIN and MODE_CAUSE if given."""
        error, _ = await self.dfe.commit_write()
        status = await self.commit_status()
        expect(error, f"{label}: commit accepted, COMMIT_STATUS {status}")
        expect(status["reason"] == reason, f"{label}: commit refused with {status}, expected REASON {reason}")
        if chain is not None:
            expect(status["chain"] == chain, f"{label}: commit refused with {status}, expected CHAIN {chain}")
        if causes is not None:
            expect(status["causes"] == set(causes), f"{label}: commit refused with {status}, expected causes {causes}")
        if reason != REASON_MODE:
            expect(not status["causes"], f"{label}: MODE_CAUSE {status['causes']} with REASON {reason}")
        return status

    async def bank_valid(self):
        word = await self.dfe.read("BANK_VALID")
        reg = self.regs["BANK_VALID"]
        return reg.decode(word, "PULSE"), reg.decode(word, "LUT")

    async def enter_mode(self, mask, label="mode change"):
        """Commit PAIR_CTRL.WIDE = mask with every chain of a changing pair disabled; returns k0."""
        await self.write_pairs(mask)
        k0 = await self.dfe.commit()
        status = await self.commit_status()
        expect(status["reason"] == 0 and not status["causes"], f"{label}: COMMIT_STATUS {status} after acceptance")
        return k0

    async def import_lut(self, chain, bank, table, address=LUT_HOST_BASE):
        await self.dfe.import_lut(chain, bank, table, address=address)

    async def import_start(self, target, chain, bank, address):
        """One IMP_START write; returns (pslverr, REASON)."""
        await self.dfe.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
        await self.dfe.write("IMP_ADDR_HI", address >> 32)
        start = self.regs["IMP_START"].encode(target=target, chain=chain, bank=bank)
        error = await self.dfe.apb.write(self.regs["IMP_START"].address(), start)
        status = await self.dfe.read("IMP_STATUS")
        return error, self.regs["IMP_STATUS"].decode(status, "REASON")

    # Streams and recording

    async def play(self, chains, configs, streams, record_clocks, on_valid=True, ignored=()):
        """Load and start the streams, write every chain, record, commit; returns (k0, strobe0).

        The ignored streams play on partner ports of wide pairs, which must accept none of them.
        """
        flat = [s for chain in sorted(streams) for s in streams[chain]]
        self.ignored = list(ignored)
        await self.dfe.load_streams(flat + self.ignored)
        await self.harness.start_players([s.port for s in self.ignored])
        for chain, config in configs.items():
            await self.write_chain(chain, config)
        await clear_counters(self.dfe, chains)
        await self.dfe.start_streams(flat)
        await self.dfe.record(chains, record_clocks, on_valid=on_valid)
        k0 = await self.dfe.commit()
        first = self.dfe.first_accept(flat[0].port)
        for stream in flat:
            expect(self.dfe.first_accept(stream.port) == first, f"port {stream.port} started at another strobe")
        return k0, first - 3 * k0

    def check_ignored(self, label):
        for stream in self.ignored:
            _, accepted, _ = self.harness.player_status(stream.port)
            expect(accepted == 0, f"{label}: partner carrier port {stream.port} accepted {accepted} samples")


async def clear_counters(dfe, chains):
    while dfe.harness.cycle() < LATENCY + 64:
        await dfe.harness.wait_cycles(64)
    for chain in chains:
        for name in ("EVT_CFR_MISS0", "EVT_CFR_MISS1", "EVT_CFR_MISS2", "EVT_CLIP", "EVT_SUM_SAT", "EVT_HB_SAT",
                     "EVT_DPD_SAT", "EVT_OUT_SAT"):
            await dfe.write(name, 0, chain)


async def check_counters(dfe, lead, events, label):
    """Event counters of the lead against the model's events of the wide chain, the partner's at zero."""
    names = {"cfr_miss": ("EVT_CFR_MISS0", "EVT_CFR_MISS1", "EVT_CFR_MISS2"), "clip": ("EVT_CLIP",),
             "sum_sat": ("EVT_SUM_SAT",), "hb_sat": ("EVT_HB_SAT",), "dpd_sat": ("EVT_DPD_SAT",),
             "out_sat": ("EVT_OUT_SAT",)}
    problems = []
    seen = {}
    for key, registers in names.items():
        if key not in events:
            continue
        expected = events[key] if isinstance(events[key], (list, tuple)) else [events[key]]
        for name, value in zip(registers, expected):
            got = await dfe.read(name, lead) & 0xFFFF
            seen[name] = got
            if got != min(int(value), 0xFFFF):
                problems.append(f"{name} {got}, model {value}")
            partner = await dfe.read(name, lead + 1) & 0xFFFF
            if partner:
                problems.append(f"{name} of the partner {partner}, expected 0")
    expect(not problems, f"{label}: " + "; ".join(problems))
    return seen


def pair_bits(lead):
    return 0xF << (2 * lead)


async def enter_wide_with_tables(bench, lead, pulses, lut=None, pulse_bank=1, lut_bank=1):
    """Make the pair wide, then import a wide pulse into both halves and a LUT bank into the lead."""
    await bench.enter_mode(1 << (lead // 2))
    pulse_valid, lut_valid = await bench.bank_valid()
    bits = pair_bits(lead)
    expect(not pulse_valid & bits and not lut_valid & bits,
           f"banks of the new wide pair valid after the mode change: pulse {pulse_valid:#x}, LUT {lut_valid:#x}")
    if pulses is not None:
        await wide.import_wide_pulse(bench.dfe, lead, pulse_bank, pulses[pulse_bank])
    if lut is not None:
        await bench.import_lut(lead, lut_bank, lut[lut_bank])
        _, lut_valid = await bench.bank_valid()
        bits = 1 << (2 * lead + lut_bank) | 1 << (2 * (lead + 1) + lut_bank)
        expect(lut_valid & bits == bits, f"LUT import to the lead left BANK_VALID.LUT at {lut_valid:#x}")


def deframe_wide(lanes):
    """Four samples (I and Q) per frame from the lane octet streams of a wide link.

    A frame has 16 octets, F = 16 / L on each lane: I of samples 0 to 3, then Q of samples 0 to
    3, each MSB first.
    """
    lanes = np.asarray(lanes, dtype=np.int64)
    count, length = lanes.shape
    per_lane = 16 // count
    octets = np.empty((length // per_lane, 16), dtype=np.int64)
    for octet in range(16):
        lane, position = divmod(octet, per_lane)
        octets[:, octet] = lanes[lane, position::per_lane]
    words = (octets[:, 0::2] << 8) | octets[:, 1::2]
    values = np.where(words >= 1 << 15, words - (1 << 16), words)
    return values[:, :4] + 1j * values[:, 4:]


def check_wide_link(recording, model, strobe0, lanes):
    """The wide pair framed on a JESD204 link, one frame per valid clock, deframed equal to the model."""
    link = frame_wide_recording(recording, wide_link(lanes))
    expect(np.array_equal(link.frames_per_clock, recording.valid), f"L = {lanes}: not one frame per valid clock")
    got = deframe_wide(link.lanes)
    index = link.frame_cycles - strobe0 - LATENCY
    wrong = np.flatnonzero(np.any(got != model.quads[index], axis=1))
    expect(not len(wrong), f"L = {lanes}: {len(wrong)} of {len(got)} frames differ from the model after deframing")
    return len(got)


def lane_peaks(model):
    """Played and missed peaks of every stage on lane 0 and lane 1 of the wide composite."""
    counts = []
    for stage in model.cfr.stages:
        played = stage.peaks[stage.generator >= 0]
        counts.append((int((played % 2 == 0).sum()), int((played % 2 == 1).sum()), stage.misses))
    return counts


# W-1: wide DAC samples bit-exact with CFR on both lanes and a random LUT

STRESS = CfrConfig(stages=3, thresholds=(10500, 9800, 9200), win_half=(1, 3, 7), clip_enable=True,
                   clip_threshold=9500, pulse_bank=1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_cfr_random_lut_bit_exact(dut):
    """Two 100 MHz carriers on a wide chain, three stages, clipper and a random LUT, bit-exact at both DAC ports."""
    bench = WideBench(dut, seed=61)
    await bench.start()
    lead = 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    pulses = bank_one(pulse)
    lut = random_lut(bench.rng, spread=1500)
    await enter_wide_with_tables(bench, lead, pulses, lut)
    dpd = DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF, cross_d=(1, 3, 0, 2), cross_e=(2, 0, 3, 1))
    config = wide_config(LAYOUT_WIDE, STRESS, dpd, out_gain=15000)
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 1100, symbols=2)
    length = len(streams[0].samples)
    # The partner's own fields enable both its carriers, which wide mode must ignore
    junk = random_streams(lead + 1, 1190, length, amplitude=20000)
    configs = {lead: config, lead + 1: normal_config(bench.rng)}
    k0, strobe0 = await bench.play([lead, lead + 1], configs, {lead: streams}, 3 * length - 3, ignored=junk)
    recording = await wide.collect_wide(bench.dfe, lead)
    bench.check_ignored("wide CFR and LUT")

    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + length + 300, pulses, lut)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="wide CFR and LUT")
    peaks = lane_peaks(model)
    expect(all(lane0 > 0 and lane1 > 0 for lane0, lane1, _ in peaks),
           f"a stage played no peak on one lane: (lane 0, lane 1, misses) per stage {peaks}")
    expect(model.cfr.clip_count > 0, "the clipper stayed idle")
    frames = [check_wide_link(recording, model, strobe0, lanes) for lanes in (2, 4, 8)]
    seen = await check_counters(bench.dfe, lead, model.events(), "wide CFR and LUT")
    bench.log(f"{compared} clocks of four samples bit-exact, {frames} frames on 2, 4 and 8 lanes; (lane 0, "
              f"lane 1, misses) per stage {peaks}; counters {seen}")


# PAR and EVM targets on a wide chain

PAR_LIMIT_DB = 7.0
EVM_LIMIT_PERCENT = 3.0
MIN_PAR_SAMPLES = 100_000
RECORD_CLOCKS = 65536
# Settings in composite LSBs against a composite RMS of about 5,500, as for the normal
# two-carrier case: the stages take the rare high peaks and the clipper the rest.
TARGET_CFR = CfrConfig(stages=3, thresholds=(15000, 15000, 15000), win_half=(3, 3, 3), clip_enable=True,
                       clip_threshold=12150, pulse_bank=1)


def wide_evm(composite, clean, carrier, nr, first_sample):
    """EVM of one carrier of the CFR output, equalized with the path without CFR, and that path's own EVM."""
    fcw = wide.wide_fcw(carrier.offset_hz)
    measured = nr_case.demodulate(wide.downconvert_wide(composite, fcw, first_sample), nr.grid, nr.cp_lengths)
    reference = nr_case.demodulate(wide.downconvert_wide(clean, fcw, first_sample), nr.grid, nr.cp_lengths)
    response = nr_case.channel(reference, nr.grid)
    return nr_case.evm_percent(measured, nr.grid, response), nr_case.evm_percent(reference, nr.grid, response)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def wide_par_and_evm_targets(dut):
    """Carriers at -150 and +150 MHz on a wide chain: PAR at 0.01 % CCDF and EVM per carrier of the CFR output."""
    bench = WideBench(dut, seed=62)
    await bench.start()
    lead = 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    pulses = bank_one(pulse)
    await enter_wide_with_tables(bench, lead, pulses)
    config = wide_config(LAYOUT_WIDE, TARGET_CFR)
    streams, carriers = wide_streams(lead, LAYOUT_WIDE, 1200, symbols=6)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, RECORD_CLOCKS)
    recording = await wide.collect_wide(bench.dfe, lead, max_cycles=600000)

    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + length + 300, pulses)
    wide.compare_wide(recording, model.quads, model.valid, strobe0, label="PAR and EVM run")
    output = wide.cfr_output(recording, strobe0, len(model.cfr_out))
    first = 6 * k0
    recorded = np.flatnonzero(~np.isnan(output.real))
    span = output[first : recorded.max() + 1]
    expect(not np.isnan(span.real).any(), "gaps in the recorded CFR output")
    expect(len(span) >= MIN_PAR_SAMPLES, f"only {len(span)} composite samples for the CCDF")
    par = wide.par_db(span)
    clean = model.cfr_in
    par_without = wide.par_db(clean[first : first + len(span)])
    bench.log(f"PAR at 0.01 % CCDF of the CFR output: {par:.2f} dB over {len(span)} samples at 737.28 Msps "
              f"(without CFR {par_without:.2f} dB), misses {model.cfr.miss_counts}, clips {model.cfr.clip_count}")

    failures = []
    if par > PAR_LIMIT_DB:
        failures.append(f"PAR {par:.2f} dB")
    composite = np.concatenate([np.zeros(first, dtype=complex), span])
    usable = (len(span) - 1) // 6 - 60
    for index, (carrier, nr) in enumerate(zip(LAYOUT_WIDE, carriers)):
        symbols = int(np.searchsorted(np.cumsum(nr.cp_lengths + nr_case.FFT_SIZE), usable, side="right"))
        expect(symbols >= 4, f"carrier {index}: only {symbols} whole symbols recorded")
        trimmed = nr_case.NrCarrier(nr.samples, nr.grid[:, :symbols], nr.cp_lengths[:symbols])
        evm, floor = wide_evm(composite, clean[: len(composite)], carrier, trimmed, first)
        bench.log(f"carrier {index} at {carrier.offset_hz / 1e6:+.0f} MHz: EVM {evm:.2f} % over {symbols} symbols "
                  f"(path without CFR {floor:.2f} %)")
        if evm > EVM_LIMIT_PERCENT:
            failures.append(f"carrier {index} EVM {evm:.2f} %")
    expect(not failures, "CFR targets missed on the wide chain: " + ", ".join(failures))


# Latency in both modes

SEGMENT_CLOCKS = 2400


def window(recording, strobe0, low, high):
    """The clocks of a recording whose modelled clock index lies in [low, high)."""
    index = recording.first_cycle + np.arange(len(recording.valid)) - strobe0 - LATENCY
    pick = (index >= low) & (index < high)
    expect(pick.any(), f"the recording holds no clock of {low}..{high}")
    first = int(recording.first_cycle + np.flatnonzero(pick)[0])
    fields = {name: getattr(recording, name)[pick] for name in recording.__dataclass_fields__ if name != "first_cycle"}
    return type(recording)(first_cycle=first, **fields)


def first_valid_cycle(recording, low_cycle):
    valid = np.flatnonzero((recording.valid == 1) & (recording.first_cycle + np.arange(len(recording.valid)) >= low_cycle))
    expect(len(valid) > 0, f"no dac_valid from cycle {low_cycle} on")
    return int(recording.first_cycle + valid[0])


def normal_config(rng, bw_classes=(3, 1)):
    offsets = (-40e6 - rng.uniform(0, 10e6), 60e6 + rng.uniform(0, 10e6))
    carriers = tuple(CarrierConfig(True, cls, stimulus.fcw_for(offset), int(rng.integers(9000, 14000)))
                     for cls, offset in zip(bw_classes, offsets))
    return ChainConfig(enable=True, carriers=carriers, out_gain=int(rng.integers(12000, 18000)))


async def commit_entry(bench, entries, changes, label):
    """Write the chains in changes (chain -> config) and commit; appends (k0, config) to entries of every chain."""
    for chain, config in changes.items():
        await bench.write_chain(chain, config)
    try:
        k0 = await bench.dfe.commit()
    except DfeTestError as error:
        raise DfeTestError(f"{label}: {error}") from None
    for chain in entries:
        config = changes[chain] if chain in changes else entries[chain][-1][1]
        entries[chain].append((k0, config))
    return k0


def disabled(config):
    return replace(config, enable=False)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def latency_wide_and_normal(dut):
    """The pair normal, wide and normal again, each segment bit-exact at 688 clocks and first valid in t + 688."""
    bench = WideBench(dut, seed=63)
    await bench.start()
    lead, partner = 0, 1
    length = 6000
    streams = {lead: random_streams(lead, 631, length), partner: random_streams(partner, 632, length)}
    flat = streams[lead] + streams[partner]
    await bench.dfe.load_streams(flat)
    normal = {lead: normal_config(bench.rng), partner: normal_config(bench.rng, (2, 0))}
    wide_cfg = wide_config(LAYOUT_OTHER, out_gain=14000)
    await bench.dfe.start_streams(flat)
    await bench.dfe.record([lead, partner], min(65536, 3 * length), on_valid=True)

    entries = {lead: [], partner: []}
    segments = []
    k = await commit_entry(bench, entries, normal, "normal")
    segments.append(("normal", k))
    await bench.harness.wait_cycles(SEGMENT_CLOCKS)
    k = await commit_entry(bench, entries, {c: disabled(normal[c]) for c in normal}, "disable")
    segments.append(("off", k))
    await bench.write_pairs(1)
    k = await commit_entry(bench, entries, {}, "wide on")
    segments.append(("off", k))
    k = await commit_entry(bench, entries, {lead: wide_cfg}, "wide enable")
    segments.append(("wide", k))
    await bench.harness.wait_cycles(SEGMENT_CLOCKS)
    k = await commit_entry(bench, entries, {lead: disabled(wide_cfg)}, "wide disable")
    segments.append(("off", k))
    await bench.write_pairs(0)
    k = await commit_entry(bench, entries, {lead: disabled(normal[lead])}, "wide off")
    segments.append(("off", k))
    k = await commit_entry(bench, entries, normal, "normal again")
    segments.append(("normal", k))
    await bench.harness.wait_cycles(SEGMENT_CLOCKS)
    k_end = await commit_entry(bench, entries, {c: disabled(normal[c]) for c in normal}, "end")
    recordings = await bench.dfe.collect([lead, partner])
    strobe0 = bench.dfe.first_accept(flat[0].port) - 3 * segments[0][1]
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected {CYCLE0}")

    schedules = [schedule_from(entries[lead]), schedule_from(entries[partner])]
    ports = wide.model_pair([streams[lead], streams[partner]], schedules, k_end + 300)
    for chain, port in zip((lead, partner), ports):
        compare_dac(recordings[chain], port, strobe0, label=f"chain {chain} over every mode")
    bounds = [k for _, k in segments] + [k_end]
    report = []
    for (mode, k0), k1 in zip(segments, bounds[1:]):
        if mode == "off":
            continue
        low, high = 3 * k0, 3 * k1
        expected_first = strobe0 + LATENCY + low
        measured, firsts = [], []
        for chain, port in zip((lead, partner), ports):
            measured.append(measure_latency(window(recordings[chain], strobe0, low, high), port, strobe0))
            firsts.append(first_valid_cycle(recordings[chain], expected_first - 200))
        report.append((mode, k0, measured, [f - strobe0 - low for f in firsts]))
        expect(all(m == LATENCY for m in measured), f"{mode} from strobe {k0}: measured latency {measured}")
        expect(all(f == expected_first for f in firsts),
               f"{mode} from strobe {k0}: first dac_valid in cycles {firsts}, expected {expected_first}")
    bench.log(f"(mode, strobe, measured latency, first valid after the commit clock): {report}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mixed_pairs_latency(dut):
    """Four-chain build with pair 0 wide and chains 2 and 3 normal, all enabled by one commit at 688 clocks."""
    bench = WideBench(dut, seed=64)
    await bench.start()
    expect(bench.dfe.chains == 4, f"the harness has {bench.dfe.chains} DAC ports, not the four-chain build")
    await bench.enter_mode(0b01)
    length = 4000
    streams = {0: random_streams(0, 641, length), 2: random_streams(2, 642, length), 3: random_streams(3, 643, length)}
    configs = {0: wide_config(LAYOUT_WIDE, out_gain=15000), 2: normal_config(bench.rng), 3: normal_config(bench.rng, (0, 2))}
    junk = random_streams(1, 649, length, amplitude=20000)
    k0, strobe0 = await bench.play([0, 1, 2, 3], configs, streams, 3 * length - 3, ignored=junk)
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected {CYCLE0}")
    recordings = await bench.dfe.collect([0, 1, 2, 3])
    bench.check_ignored("mixed pairs")

    expected_first = strobe0 + LATENCY + 3 * k0
    firsts = {chain: recording.first_cycle for chain, recording in recordings.items()}
    expect(all(first == expected_first for first in firsts.values()),
           f"first dac_valid per chain {firsts}, expected cycle {expected_first} on every chain")
    total = k0 + length + 300
    wide_model = wide.model_wide(streams[0], schedule_from([(k0, configs[0])]), total)
    pair = join_wide(recordings[0], recordings[1])
    compared = {0: wide.compare_wide(pair, wide_model.quads, wide_model.valid, strobe0, label="wide pair 0")}
    measured = {0: wide.best_latency(pair, wide_model.quads, strobe0)}
    for chain in (2, 3):
        model = model_chain(streams[chain], schedule_from([(k0, configs[chain])]), total)
        compared[chain] = compare_dac(recordings[chain], model, strobe0, label=f"normal chain {chain}")
        measured[chain] = measure_latency(recordings[chain], model, strobe0)
    expect(all(value == LATENCY for value in measured.values()), f"measured latency per chain {measured}")
    bench.log(f"clocks compared per chain {compared}, latency per chain {measured}, first valid in cycle "
              f"{expected_first} on all four ports")


# Image rejection and NCO spurs at the DAC ports

# 49,152 wide DAC samples give 30 kHz bins, so 122.88 and 737.28 MHz are whole numbers of
# bins, and the tone, its images and the NCO offset (833 << 20 is 149.94 MHz, a multiple of
# 30 kHz) all sit on bin centres.
SPECTRUM_CLOCKS = 12288
SETTLE_CLOCKS = 2000
DUC_IMAGE_LIMIT_DB = 60.0
NCO_SPUR_LIMIT_DBC = -80.0
ROUNDING_DB = 0.05


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_image_rejection_and_nco_spurs(dut):
    """A tone through class 3 at +149.94 MHz on a wide chain, measured on the joined DAC samples."""
    from mtp_model import tables

    bench = WideBench(dut, seed=65)
    await bench.start()
    lead = 0
    await bench.enter_mode(1)
    baseband_mhz, fcw = 9.6, 833 << 20
    offset_mhz = wide.fcw_offset_hz(fcw) / 1e6
    expect(abs(offset_mhz - 149.94) < 1e-9, f"NCO word gives {offset_mhz} MHz")
    strobes = (SPECTRUM_CLOCKS + SETTLE_CLOCKS) // 3 + 400
    stream = Stream(2 * lead, stimulus.tone(strobes, baseband_mhz / 122.88, amplitude=8000),
                    np.zeros(strobes, dtype=np.int64))
    config = ChainConfig(enable=True, wide=True, carriers=(CarrierConfig(True, 3, fcw, UNITY_GAIN), CarrierConfig()))
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: [stream]}, 3 * strobes - 3)
    recording = await wide.collect_wide(bench.dfe, lead)
    model = wide.model_wide([stream, None], schedule_from([(k0, config)]), k0 + strobes + 100)
    wide.compare_wide(recording, model.quads, model.valid, strobe0, label="tone")

    samples = recording.samples()[4 * SETTLE_CLOCKS : 4 * (SETTLE_CLOCKS + SPECTRUM_CLOCKS)]
    expect(len(samples) == 4 * SPECTRUM_CLOCKS, f"only {len(samples)} DAC samples recorded")
    tone_mhz = baseband_mhz + offset_mhz
    images = [tone_mhz + k * 122.88 for k in (-5, -4, -3, -2, -1, 1, 2, 3, 4, 5)]
    hb_images = [tone_mhz - 737.28]
    others = [f - 737.28 for f in images]
    rate = wide.WIDE_DAC_RATE_MHZ
    tone, duc_image, hb_image, spur = wide.tone_figures(samples, rate, tone_mhz, images, hb_images, others)
    duc_rejection, hb_rejection, spur_dbc = tone - duc_image, tone - hb_image, spur - tone
    bench.log(f"tone at {tone_mhz:.2f} MHz: DUC image rejection {duc_rejection:.1f} dB, half-band image rejection "
              f"{hb_rejection:.1f} dB, largest other spur {spur_dbc:.1f} dBc")

    stated = tables.load()
    expect(duc_rejection >= DUC_IMAGE_LIMIT_DB, f"DUC image rejection {duc_rejection:.1f} dB below 60 dB")
    class3 = stated["duc_wide_figures"][3]["rejection_db"]
    expect(duc_rejection >= class3 - ROUNDING_DB,
           f"DUC image rejection {duc_rejection:.1f} dB below the stated {class3} dB of the wide class 3 set")
    expect(hb_rejection >= stated["hb_figures"]["rejection_db"] - ROUNDING_DB,
           f"half-band image rejection {hb_rejection:.1f} dB below the stated {stated['hb_figures']['rejection_db']} dB")
    expect(spur_dbc <= NCO_SPUR_LIMIT_DBC, f"spur at {spur_dbc:.1f} dBc above the NCO spur limit of -80 dBc")


# Carrier layout change mid-stream

LAYOUT_CFR = CfrConfig(stages=3, thresholds=(10500, 9800, 9200), win_half=(1, 3, 7), clip_enable=True,
                       clip_threshold=9500)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_layout_change(dut):
    """Layout at -150 and +150 MHz, then -110 and +140 MHz with its pulse imported into the other bank mid-stream."""
    bench = WideBench(dut, seed=66)
    await bench.start()
    lead = 0
    pulse_a = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    pulse_b = wide.design_wide_pulse(pulse_bands(LAYOUT_OTHER))
    await enter_wide_with_tables(bench, lead, np.stack([pulse_b, pulse_a]))
    first = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1))
    second = wide_config(LAYOUT_OTHER, replace(LAYOUT_CFR, pulse_bank=0))
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 1300, symbols=3)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: first}, {lead: streams}, 3 * length - 3)
    await bench.harness.wait_cycles(3 * 1500)
    await wide.import_wide_pulse(bench.dfe, lead, 0, pulse_b, address=wide.PULSE_HOST_BASE + 0x4000)
    await bench.write_chain(lead, second)
    k1 = await bench.dfe.commit()
    expect(3 * (k1 - k0) < 3 * length - 3000, f"the layout change at strobe {k1} came too late in the stream")
    recording = await wide.collect_wide(bench.dfe, lead)

    schedule = schedule_from([(k0, first), (k1, second)])
    model = wide.model_wide(streams, schedule, k0 + length + 300, np.stack([pulse_b, pulse_a]))
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="wide layout change")
    after = [int((stage.peaks[stage.generator >= 0] >= 6 * k1).sum()) for stage in model.cfr.stages]
    expect(min(after) > 0, f"a stage played no peak after the layout change: {after}")
    seen = await check_counters(bench.dfe, lead, {"cfr_miss": model.cfr.miss_counts, "clip": model.cfr.clip_count},
                                "wide layout change")
    bench.log(f"layout change at strobe {k1}: {compared} clocks bit-exact, played peaks after it {after}, {seen}")


# Mode changes

def normal_pulse():
    return nr_case.pulse_for(nr_case.LAYOUT_A)


def normal_banks():
    """Normal-mode pulse banks with the pulse in bank 1 and bank 0 empty."""
    return np.stack([np.zeros(255), normal_pulse()])


async def import_normal_banks(bench, chains, lut):
    """Normal-mode pulse and LUT bank 1 on each chain, from its own host buffer."""
    for chain in chains:
        await wide.import_pulse_bank(bench.dfe, chain, 1, normal_pulse(), wide.PULSE_HOST_BASE + 0x1000 * chain)
        await bench.import_lut(chain, 1, lut[1], address=LUT_HOST_BASE + 0x1000 * chain)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mode_change_rules(dut):
    """Mode changes refused with REASON 4 and MODE_CAUSE ENABLE, accepted only with the pair disabled, banks invalid after."""
    bench = WideBench(dut, seed=67)
    await bench.start()
    dfe = bench.dfe
    lead, partner = 0, 1
    lut = random_lut(bench.rng, spread=1000)

    # Old-mode banks on both chains
    await import_normal_banks(bench, (lead, partner), lut)
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(pulse_valid & 0xF == 0b1010 and lut_valid & 0xF == 0b1010,
           f"after the normal-mode imports BANK_VALID pulse {pulse_valid:#x} LUT {lut_valid:#x}")

    # Chain 0 transmits in normal mode while the refused commits are written
    length = 3000
    streams = random_streams(lead, 671, length)
    config = replace(normal_config(bench.rng), cfr=replace(LAYOUT_CFR, pulse_bank=1),
                     dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=0x0F))
    k0, strobe0 = await bench.play([lead], {lead: config}, {lead: streams}, 3 * length - 3)
    await bench.harness.wait_cycles(1500)
    stamp = await dfe.read("COMMIT_STAMP")

    await bench.write_pairs(1)
    await bench.refused_commit(REASON_MODE, lead, {"ENABLE"}, "wide with chain 0 enabled")
    await bench.write_chain(lead, disabled(config))
    await bench.refused_commit(REASON_MODE, lead, {"ENABLE"}, "wide in the commit that disables chain 0")
    expect(await dfe.read("COMMIT_STAMP") == stamp, "a refused commit moved COMMIT_STAMP")
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(pulse_valid & 0xF == 0b1010 and lut_valid & 0xF == 0b1010,
           f"refused mode changes changed BANK_VALID: pulse {pulse_valid:#x} LUT {lut_valid:#x}")

    # Disable first, then change the mode
    await bench.write_pairs(0)
    k1 = await dfe.commit()
    recording = (await dfe.collect([lead]))[lead]
    model = wide.model_normal_cfr(streams, schedule_from([(k0, config), (k1, disabled(config))]), k1 + 300,
                                  normal_banks(), lut)
    compared = compare_dac(window(recording, strobe0, 0, 3 * k1 + 240), model, strobe0, label="normal under refusals")

    await bench.write_pairs(1)
    await bench.write_chain(lead, replace(config, enable=True))
    await bench.refused_commit(REASON_MODE, lead, {"ENABLE"}, "wide in the commit that enables chain 0")
    await bench.write_chain(lead, disabled(config))
    await bench.enter_mode(1, "entering wide mode")
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(not pulse_valid & pair_bits(lead) and not lut_valid & pair_bits(lead),
           f"old-mode banks valid after the change: pulse {pulse_valid:#x}, LUT {lut_valid:#x}")
    status = await dfe.read("CH_ADAPT_STATUS", lead)
    expect(not bench.regs["CH_ADAPT_STATUS"].decode(status, "BASELINE"), "a baseline survived the mode change")

    # The old banks are refused until new tables arrive
    wide_cfg = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1))
    await bench.write_chain(lead, wide_cfg)
    await bench.refused_commit(REASON_PULSE_BANK, lead, label="stages on an old pulse bank")
    await bench.write_chain(lead, replace(wide_cfg, cfr=CfrConfig(), dpd=DpdConfig(bypass=False, lut_bank=1,
                                                                                    branch_en=1)))
    await bench.refused_commit(REASON_LUT_BANK, lead, label="predistorter on an old LUT bank")
    error, reason = await bench.import_start(IMPORT_LUT, partner, 1, LUT_HOST_BASE)
    expect(error and reason == REASON_MODE, f"LUT import to the partner: pslverr {int(error)}, REASON {reason}")
    # The disabled chain still selects bank 1 of both kinds, so the new tables go to bank 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    await wide.import_wide_pulse(dfe, lead, 0, pulse)
    await bench.import_lut(lead, 0, lut[0])
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(pulse_valid & pair_bits(lead) == 0b0101 and lut_valid & pair_bits(lead) == 0b0101,
           f"after the wide imports BANK_VALID pulse {pulse_valid:#x} LUT {lut_valid:#x}")
    wide_cfg = replace(wide_cfg, cfr=replace(wide_cfg.cfr, pulse_bank=0), dpd=DpdConfig(bypass=False, branch_en=1))
    await bench.write_chain(lead, wide_cfg)
    await dfe.commit()

    # Leaving wide mode needs the partner's own enable clear as well
    await bench.write_chain(partner, normal_config(bench.rng))
    await dfe.commit()
    await bench.write_chain(lead, disabled(wide_cfg))
    await dfe.commit()
    await bench.write_pairs(0)
    await bench.refused_commit(REASON_MODE, partner, {"ENABLE"}, "normal mode with chain 1's own enable set")
    await bench.write_chain(partner, disabled(normal_config(bench.rng)))
    await bench.enter_mode(0, "leaving wide mode")
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(not pulse_valid & pair_bits(lead) and not lut_valid & pair_bits(lead),
           f"wide-mode banks valid after leaving: pulse {pulse_valid:#x}, LUT {lut_valid:#x}")
    bench.log(f"normal output bit-exact over {compared} pairs while the mode changes were refused; every rule held")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mode_change_starts_clean(dut):
    """Both chains busy in normal mode, then wide as soon as the rules allow: the first wide samples equal a clean start."""
    bench = WideBench(dut, seed=68)
    await bench.start()
    dfe = bench.dfe
    lead, partner = 0, 1
    lut = random_lut(bench.rng, spread=3000)
    await import_normal_banks(bench, (lead, partner), lut)

    # Normal mode with peaks in every stage and all eight branches
    length = 8000
    streams = {lead: random_streams(lead, 681, length, amplitude=9000),
               partner: random_streams(partner, 682, length, amplitude=9000)}
    dpd = DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF, cross_d=(3, 2, 1, 0), cross_e=(0, 1, 2, 3))
    normal = {chain: replace(normal_config(bench.rng), cfr=replace(STRESS, pulse_bank=1), dpd=dpd)
              for chain in (lead, partner)}
    k0, strobe0 = await bench.play([lead, partner], normal, streams, 3 * length - 3, on_valid=False)
    await bench.harness.wait_cycles(2000)

    # Disable, change the mode and enable the wide chain, each as early as allowed
    entries = {chain: [(k0, normal[chain])] for chain in (lead, partner)}
    k_off = await commit_entry(bench, entries, {c: disabled(normal[c]) for c in normal}, "disable")
    _, accepted, _ = bench.harness.player_status(streams[lead][0].port)
    await bench.write_pairs(1)
    await commit_entry(bench, entries, {}, "wide on")
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_OTHER))
    await wide.import_wide_pulse(dfe, lead, 0, pulse)
    await bench.import_lut(lead, 0, lut[0])
    wide_cfg = wide_config(LAYOUT_OTHER, replace(STRESS, pulse_bank=0), replace(dpd, lut_bank=0))
    _, still, _ = bench.harness.player_status(streams[lead][0].port)
    expect(still == accepted, f"the lead's port took {still - accepted} samples while the chain was disabled")
    k_on = await commit_entry(bench, entries, {lead: wide_cfg}, "wide enable")
    recordings = await dfe.collect([lead, partner])

    # The old mode up to its last sample, and the wide chain from a clean start
    pulses_normal = normal_banks()
    for chain in (lead, partner):
        model = wide.model_normal_cfr(streams[chain], schedule_from(entries[chain][:2]), k_off + 300, pulses_normal, lut)
        compare_dac(window(recordings[chain], strobe0, 0, 3 * k_off + 240), model, strobe0, label=f"normal chain {chain}")
    rest = [Stream(s.port, s.samples[accepted:], s.gaps[accepted:]) for s in streams[lead]]
    clean = wide.model_wide(rest, schedule_from([(k_on, wide_cfg)]), k_on + length - accepted,
                            np.stack([pulse, np.zeros(wide.WIDE_TAPS, dtype=complex)]), lut)
    pair = join_wide(window(recordings[lead], strobe0, 3 * k_on - 60, 3 * (k_on + length - accepted)),
                     window(recordings[partner], strobe0, 3 * k_on - 60, 3 * (k_on + length - accepted)))
    compared = wide.compare_wide(pair, clean.quads, clean.valid, strobe0, label="first wide samples")
    peaks = lane_peaks(clean)
    expect(any(lane0 + lane1 for lane0, lane1, _ in peaks), f"no peak in the wide segment: {peaks}")
    bench.log(f"wide from strobe {k_on}, {3 * (k_on - k_off)} clocks after the last normal strobe: {compared} "
              f"clocks equal to a clean start, peaks {peaks}")


# Bank switches and imports in wide traffic

SWITCH_CLOCKS = 1500


def forced_lut_bank(entries, bank):
    return [(k, replace(config, dpd=replace(config.dpd, lut_bank=bank))) for k, config in entries]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def bank_switches_and_imports_in_traffic(dut):
    """Pulse and LUT banks swapped three times in wide traffic, each idle bank re-imported while it drains."""
    bench = WideBench(dut, seed=69)
    await bench.start()
    dfe = bench.dfe
    lead = 0
    layouts = (LAYOUT_WIDE, LAYOUT_OTHER, LAYOUT_WIDE, LAYOUT_OTHER)
    pulses = [wide.design_wide_pulse(pulse_bands(layout), taps=509 - 40 * index) for index, layout in enumerate(layouts)]
    luts = [random_lut(bench.rng, spread=2500) for _ in range(2)]
    tables = [luts[0][0], luts[0][1], luts[1][0], luts[1][1]]

    # The reset configuration selects bank 0, so bank 1 is filled and selected first
    await bench.enter_mode(1)
    await wide.import_wide_pulse(dfe, lead, 1, pulses[1], wide.PULSE_HOST_BASE + 0x2000)
    await bench.import_lut(lead, 1, tables[1])
    await bench.write_chain(lead, ChainConfig(cfr=CfrConfig(pulse_bank=1), dpd=DpdConfig(bypass=True, lut_bank=1)))
    await dfe.commit()
    await wide.import_wide_pulse(dfe, lead, 0, pulses[0], wide.PULSE_HOST_BASE)
    await bench.import_lut(lead, 0, tables[0], address=LUT_HOST_BASE + 0x1000)

    dpd = DpdConfig(bypass=False, lut_bank=0, branch_en=0xFF, cross_d=(1, 2, 3, 0), cross_e=(3, 0, 1, 2))
    configs = [wide_config(LAYOUT_WIDE, replace(STRESS, pulse_bank=bank), replace(dpd, lut_bank=bank), out_gain=15000)
               for bank in (0, 1, 0, 1)]
    length = 9000
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 1400, symbols=7)
    streams = [Stream(s.port, s.samples[:length], s.gaps[:length]) for s in streams]
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: configs[0]}, {lead: streams}, 3 * length - 3)
    entries = [(k0, configs[0])]
    contents = [(0, 1), (0, 1)]
    for step in (1, 2, 3):
        await bench.harness.wait_cycles(SWITCH_CLOCKS)
        await bench.write_chain(lead, configs[step])
        entries.append((await dfe.commit(), configs[step]))
        if step < 3:
            # The bank just left gets new contents at once, so its writes wait for its last samples
            idle = configs[step - 1].cfr.pulse_bank
            await wide.import_wide_pulse(dfe, lead, idle, pulses[step + 1], wide.PULSE_HOST_BASE + 0x4000 * step)
            await bench.import_lut(lead, idle, tables[step + 1], address=LUT_HOST_BASE + 0x1000 * step)
            version = list(contents[-1])
            version[idle] = step + 1
            contents.append(tuple(version))
    recording = await wide.collect_wide(dfe, lead)
    expect(3 * (entries[-1][0] - k0) + 3000 < 3 * length, "the last swap came too late in the stream")

    # A peak reads the contents its bank held when the peak's window began, and each window's
    # LUT bank holds that window's contents throughout, so the CFR runs once with a contents
    # version per peak and the predistorter once per window.
    schedule = schedule_from(entries)
    bounds = [k for k, _ in entries] + [k0 + length]
    total = k0 + length + 300
    pulse_versions = [np.stack([pulses[v] for v in version]) for version in contents]
    window_of_sample = np.clip(np.searchsorted(6 * np.array(bounds[:-1]), np.arange(6 * total), side="right") - 1,
                               0, None)
    report = []
    for index, version in enumerate(contents):
        bank_lut = np.stack([tables[v] for v in version])
        model = wide.model_wide(streams, schedule, total, pulse_versions, bank_lut, version=window_of_sample)
        part = window(recording, strobe0, 3 * bounds[index], 3 * bounds[index + 1])
        compared = wide.compare_wide(part, model.quads, model.valid, strobe0,
                                     label=f"window {index} from strobe {bounds[index]}")
        report.append((bounds[index], compared))
        if index == 1:
            mixed = mixed_clocks(recording, streams, entries, strobe0, pulse_versions, window_of_sample, bank_lut,
                                 3 * bounds[1])
            expect(not mixed, f"clocks around the first LUT swap matching neither bank on all four samples: {mixed}")
    bench.log(f"(strobe, clocks bit-exact) per window {report}")


def mixed_clocks(recording, streams, entries, strobe0, pulse_versions, version, bank_lut, swap, span=12):
    """Clocks near a swap whose four samples are not all from the bank that the whole clock should use."""
    reference = {}
    total = len(version) // 6
    for bank in (0, 1):
        model = wide.model_wide(streams, schedule_from(forced_lut_bank(entries, bank)), total, pulse_versions,
                                bank_lut, version=version)
        reference[bank] = model.quads
    got = recording.i + 1j * recording.q
    index = recording.first_cycle + np.arange(len(got)) - strobe0 - LATENCY
    problems = []
    for row in np.flatnonzero((index >= swap - span) & (index < swap + span)):
        m = int(index[row])
        want = 1 if m >= swap else 0
        matches = [bank for bank in (0, 1) if np.array_equal(got[row], reference[bank][m])]
        if want not in matches:
            same = [bank for bank in (0, 1) if np.any(got[row] == reference[bank][m])]
            problems.append(f"clock {m}: all four from bank {matches}, some from {same}, expected bank {want}")
    return problems


# PA protection of a wide chain

FALL_START = 4
FALL_STEP = 4096
WIDE_ZERO_BOUND = 16
OUT_OF_DPD = 8


def ramp_after(cause_m, clocks):
    """Ramp gain R of model clocks 0..clocks-1 for a cause in model clock cause_m, from unity."""
    m = np.arange(clocks)
    steps = np.clip(m - (cause_m + FALL_START) + 1, 0, None)
    return np.maximum(16384 - FALL_STEP * steps, 0)


def ramped(quads, ramp):
    from mtp_model import fixed

    i = fixed.rnd(quads.real.astype(np.int64) * ramp[:, None], 14)
    q = fixed.rnd(quads.imag.astype(np.int64) * ramp[:, None], 14)
    return i + 1j * q


async def set_pin(bench, chain, level, pins):
    """Change one pa_fault pin a quarter clock after a falling edge; returns the tb_cycle of the sampling edge."""
    await FallingEdge(bench.dut.clk)
    cycle = bench.harness.cycle()
    from mtp_harness import CLOCK_PS

    await Timer(CLOCK_PS // 4, unit="ps")
    pins[0] = pins[0] | 1 << chain if level else pins[0] & ~(1 << chain)
    bench.dut.pa_fault.value = pins[0]
    return cycle + 1


async def watch_pins(bench, clocks):
    """pa_en and pa_ramp of every chain at the falling edges of the next clocks, by tb_cycle."""
    rows = {}
    for _ in range(clocks):
        await FallingEdge(bench.dut.clk)
        en, ramp = bench.dut.pa_en.value, bench.dut.pa_ramp.value
        if not en.is_resolvable or not ramp.is_resolvable:
            raise DfeTestError(f"pa_en {en} or pa_ramp {ramp} unknown in tb_cycle {bench.harness.cycle()}")
        rows[bench.harness.cycle()] = (int(en), int(ramp))
    return rows


def check_pins(rows, lead, ramp_by_cycle, label):
    """Lead's pa_ramp equal to R and pa_en to R > 0; the partner's pins at zero in every watched clock."""
    problems = []
    for cycle, (en, ramp) in sorted(rows.items()):
        lead_ramp = ramp >> (16 * lead) & 0xFFFF
        partner_ramp = ramp >> (16 * (lead + 1)) & 0xFFFF
        want = ramp_by_cycle(cycle)
        if lead_ramp != want or (en >> lead & 1) != int(want > 0):
            problems.append(f"tb_cycle {cycle}: lead pa_ramp {lead_ramp} pa_en {en >> lead & 1}, expected R {want}")
        if partner_ramp or en >> (lead + 1) & 1:
            problems.append(f"tb_cycle {cycle}: partner pa_ramp {partner_ramp} pa_en {en >> (lead + 1) & 1}")
    expect(not problems, f"{label}: " + "; ".join(problems[:6]))


async def pa_status(bench, chain):
    reg = bench.regs["PA_STATUS"]
    word = await bench.dfe.read("PA_STATUS")
    return {name.lower(): (reg.decode(word, name) >> chain) & 1 for name in reg.fields}


async def start_wide_traffic(bench, lead, seed, protect=None, clocks=6000):
    """Wide chain with two carriers and unity ramp; returns (streams, config, k0, strobe0)."""
    await bench.enter_mode(1 << (lead // 2))
    config = wide_config(LAYOUT_WIDE, out_gain=16000)
    if protect is not None:
        await bench.dfe.write("CH_OUT_CTRL", bench.regs["CH_OUT_CTRL"].encode(protect_enable=1), lead)
        await bench.dfe.write("CH_OUT_PEAK_THRESHOLD", protect, lead)
        await bench.dfe.write("CH_OUT_AVG_THRESHOLD", 0xFFFFFFFF, lead)
    streams, _ = wide_streams(lead, LAYOUT_WIDE, seed, symbols=2)
    streams = [Stream(s.port, s.samples[: clocks // 3 + 300], s.gaps[: clocks // 3 + 300]) for s in streams]
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, clocks)
    return streams, config, k0, strobe0


def check_fall(recording, model, strobe0, cause_m, label):
    """DAC samples equal the model scaled by the ramp of a cause in model clock cause_m, zero 7 clocks on."""
    ramp = ramp_after(cause_m, len(model.quads))
    wide.compare_wide(recording, ramped(model.quads, ramp), model.valid, strobe0, label=label)
    got = recording.i + 1j * recording.q
    m = recording.first_cycle + np.arange(len(got)) - strobe0 - LATENCY
    nonzero = m[np.any(got != 0, axis=1) & (m >= cause_m)]
    last = int(nonzero.max()) if len(nonzero) else cause_m
    return last


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pa_fault_lead_pin(dut):
    """The lead's pa_fault pin mid-traffic: all four samples of a clock fall together and are zero within 16 clocks."""
    bench = WideBench(dut, seed=70)
    await bench.start()
    lead = 0
    pins = [0]
    streams, config, k0, strobe0 = await start_wide_traffic(bench, lead, 1500)
    await bench.harness.wait_cycles(1200)
    edge = await set_pin(bench, lead, 1, pins)
    rows = await watch_pins(bench, 40)
    status = await pa_status(bench, lead)
    partner_status = await pa_status(bench, lead + 1)
    recording = await wide.collect_wide(bench.dfe, lead)

    model = wide.model_wide(streams, schedule_from([(k0, config)]), len(streams[0].samples) + k0)
    # The pin changes in the clock before the edge that samples it, and is a cause one clock later
    change_m = edge - 1 - strobe0 - LATENCY
    cause_m = edge + 1 - strobe0 - LATENCY
    last = check_fall(recording, model, strobe0, cause_m, "lead pin fault")
    expect(last < change_m + WIDE_ZERO_BOUND,
           f"output nonzero in clock {last}, {last - change_m} clocks after the pin changed (bound 16)")
    ramp = ramp_after(cause_m, len(model.quads))
    check_pins(rows, lead, lambda cycle: int(ramp[cycle - strobe0 - LATENCY]), "lead pin fault")
    expect(status["fault"] and status["pin"], f"PA_STATUS of the lead {status}")
    expect(not any(partner_status.values()), f"PA_STATUS of the partner {partner_status}")
    bench.log(f"pin changed in model clock {change_m}, last nonzero output in {last} ({last - change_m} clocks), "
              f"PA_STATUS {status}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def partner_pin_ignored(dut):
    """The partner's pa_fault pin high for 600 clocks changes no DAC sample, pin or status of the wide chain."""
    bench = WideBench(dut, seed=71)
    await bench.start()
    lead = 0
    pins = [0]
    streams, config, k0, strobe0 = await start_wide_traffic(bench, lead, 1600)
    await bench.harness.wait_cycles(1200)
    await set_pin(bench, lead + 1, 1, pins)
    rows = await watch_pins(bench, 40)
    await bench.harness.wait_cycles(560)
    statuses = [await pa_status(bench, chain) for chain in (lead, lead + 1)]
    await set_pin(bench, lead + 1, 0, pins)
    recording = await wide.collect_wide(bench.dfe, lead)

    model = wide.model_wide(streams, schedule_from([(k0, config)]), len(streams[0].samples) + k0)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="partner pin")
    check_pins(rows, lead, lambda cycle: 16384, "partner pin")
    expect(not any(statuses[0].values()) and not any(statuses[1].values()), f"PA_STATUS of the pair {statuses}")
    expect(not bench.regs["IRQ_RAW"].decode(await bench.dfe.read("IRQ_RAW"), "PA_FAULT"), "PA_FAULT interrupt raised")
    bench.log(f"{compared} clocks bit-exact with the partner's pin high in the middle")


def over_power_threshold(model, k0, half, settle=300):
    """(threshold, model clock) so that the first sample above the threshold is on the given half's port."""
    power = np.abs(model.quads) ** 2
    start = 3 * k0 + settle
    earlier = np.maximum.accumulate(power.max(axis=1))
    own = slice(2 * half, 2 * half + 2)
    other = slice(2 - 2 * half, 4 - 2 * half)
    for m in range(start, len(power)):
        ceiling = max(earlier[m - 1], power[m, other].max())
        if power[m, own].max() > ceiling + 2:
            return int(ceiling) + 1, m
    raise DfeTestError(f"no clock where half {half} alone sets a new power record")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def over_power_each_half(dut):
    """A peak over-power on a lead sample and, after a reset, on a partner sample: zero output within 16 clocks."""
    bench = WideBench(dut, seed=72)
    lead = 0
    report = []
    for half in (0, 1):
        if half == 0:
            await bench.start()
        else:
            await bench.harness.reset(8)
            bench.dfe.note_reset()
        seed = 1700 + half
        # A dry run of the model finds the threshold that the chosen half crosses first
        streams, _ = wide_streams(lead, LAYOUT_WIDE, seed, symbols=2)
        config = wide_config(LAYOUT_WIDE, out_gain=16000)
        k_guess = 300
        probe = wide.model_wide(streams, schedule_from([(k_guess, config)]), 2300 + k_guess)
        threshold, _ = over_power_threshold(probe, k_guess, half)
        streams, config, k0, strobe0 = await start_wide_traffic(bench, lead, seed, protect=threshold)
        model = wide.model_wide(streams, schedule_from([(k0, config)]), len(streams[0].samples) + k0)
        power = np.abs(model.quads) ** 2
        hits = np.flatnonzero(power.max(axis=1) > threshold)
        expect(len(hits) > 0, f"half {half}: no sample above the threshold {threshold}")
        over_m = int(hits[0])
        on_half = np.flatnonzero(power[over_m] > threshold) // 2
        expect(set(on_half.tolist()) == {half}, f"half {half}: the first over-power clock has samples on halves {on_half}")
        await bench.harness.wait_cycles(200)
        expected_cycle = strobe0 + LATENCY + over_m
        while bench.harness.cycle() < expected_cycle - 20:
            await bench.harness.wait_cycles(min(512, expected_cycle - 20 - bench.harness.cycle()))
        rows = await watch_pins(bench, 40)
        status = await pa_status(bench, lead)
        recording = await wide.collect_wide(bench.dfe, lead)
        last = check_fall(recording, model, strobe0, over_m, f"over-power on half {half}")
        leave_m = over_m - OUT_OF_DPD
        expect(last < leave_m + WIDE_ZERO_BOUND,
               f"half {half}: output nonzero in clock {last}, {last - leave_m} clocks after the sample left the "
               "predistorter (bound 16)")
        ramp = ramp_after(over_m, len(model.quads))
        check_pins(rows, lead, lambda cycle: int(ramp[cycle - strobe0 - LATENCY]), f"over-power on half {half}")
        expect(status["fault"] and status["peak"], f"half {half}: PA_STATUS of the lead {status}")
        report.append((half, threshold, over_m, last - leave_m))
    bench.log(f"(half, threshold, over-power clock, clocks from the predistorter to zero) {report}")


# Reset in wide traffic

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_in_wide_traffic(dut):
    """Reset mid-cycle in wide traffic with CFR on, ports closed in reset, a write in the first cycle out, a clean restart."""
    bench = WideBench(dut, seed=73)
    await bench.start()
    dfe = bench.dfe
    lead = 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    await enter_wide_with_tables(bench, lead, bank_one(pulse))
    config = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1))
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 1800, symbols=1)
    await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 500)
    await bench.harness.wait_cycles(1500)
    expect(int(dut.dac_valid.value) & 3 == 3, "the wide pair is not running before the reset")

    # Reset in the middle of a clock, then check every port while it is low
    await Timer(900, unit="ps")
    dut.rst_n.value = 0
    for _ in range(6):
        await FallingEdge(dut.clk)
        expect(int(dut.dac_valid.value) == 0 and int(dut.car_tready.value) == 0, "dac_valid or tready high in reset")
        expect(int(dut.pa_en.value) == 0 and int(dut.pa_ramp.value) == 0, "pa_en or pa_ramp nonzero in reset")
        expect(int(dut.pready.value) == 0 and int(dut.irq.value) == 0, "pready or irq high in reset")
        expect(int(dut.m_axi_arvalid.value) == 0 and int(dut.m_axi_awvalid.value) == 0, "an AXI valid high in reset")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dfe.note_reset()

    # The first write has its setup phase in the first clock out of reset and completes without a wait
    await dfe.first_clock_out_of_reset()
    error = await dfe.apb.write(bench.regs["PAIR_CTRL"].address(), 1)
    after = await dfe.cycle_after()
    expect(not error, "pslverr on the PAIR_CTRL write in the first cycle after reset")
    expect(after == CYCLE0 + 2, f"the first write completed in tb_cycle {after - 1}, expected {CYCLE0 + 1}")
    expect(await dfe.read("PAIR_CTRL") == 1, "the first write after reset was lost")
    problems = []
    for name in ("COMMIT_STAMP", "BANK_VALID", "CH_CTRL", "CH_CFR_PULSE", "EVT_CFR_MISS0", "EVT_CLIP", "PA_STATUS"):
        value = await dfe.read(name)
        if value != bench.regs[name].reset:
            problems.append(f"{name} = {value:#x}")
    expect(not problems, "after reset: " + "; ".join(problems))

    # The pair goes wide again from the written shadow and restarts bit-exact from a clean state
    await dfe.commit()
    await wide.import_wide_pulse(dfe, lead, 1, pulse)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 3 * len(streams[0].samples) - 3)
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected the first clock out of reset ({CYCLE0})")
    recording = await wide.collect_wide(dfe, lead)
    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + len(streams[0].samples) + 300,
                            bank_one(pulse))
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="after reset")
    bench.log(f"after reset: {compared} clocks bit-exact from strobe {k0}")


# W-3: a mode change meets a job, a capture, a trial and an import

async def engine_state(bench):
    word = await bench.dfe.read("ADAPT_STATUS")
    return {name: bench.regs["ADAPT_STATUS"].decode(word, name) for name in ("BUSY", "CHAIN", "STEP", "QUEUED")}


async def wait_idle(bench, max_clocks=600_000):
    """Poll until neither a job nor a capture runs or waits."""
    waited = 0
    while True:
        adapt = await bench.dfe.read("ADAPT_STATUS")
        capture = await bench.dfe.read("CAP_STATUS")
        busy = (bench.regs["ADAPT_STATUS"].decode(adapt, "BUSY") or bench.regs["ADAPT_STATUS"].decode(adapt, "QUEUED")
                or bench.regs["CAP_STATUS"].decode(capture, "BUSY"))
        if not busy:
            return waited
        expect(waited < max_clocks, f"a job or capture still runs after {waited} clocks")
        await bench.harness.wait_cycles(1024)
        waited += 1024


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def mode_change_in_flight_w3(dut):
    """Mode changes refused while chain 0 has a trial, a job, a capture or an import; after the change old banks are refused."""
    from tb_top_adapt_env import AdaptBench, End

    adapt = AdaptBench(dut, seed=74)
    await adapt.start(chains=(0,), keep_axi=True)
    bench = WideBench(dut, seed=74, dfe=adapt.dfe)
    dfe = bench.dfe
    lead = 0
    results = []
    for _ in range(4):
        results.append(await adapt.job(lead))
        if results[-1].end == End.UPDATE:
            break
    status = await adapt.status(lead)
    expect(status["trial"] == 1, f"no trial after the jobs {[str(r) for r in results]}: {status}")

    # A trial on air, the manager owning the bank, the chain enabled
    await bench.write_pairs(1)
    seen = [await bench.refused_commit(REASON_MODE, lead, {"ENABLE", "JOB", "TRIAL"}, "trial on air")]

    # A job in its capture
    await adapt.request(lead)
    while not bench.regs["CAP_STATUS"].decode(await dfe.read("CAP_STATUS"), "BUSY"):
        await bench.harness.wait_cycles(16)
    seen.append(await bench.refused_commit(REASON_MODE, lead, {"ENABLE", "JOB", "CAPTURE", "TRIAL"}, "job capturing"))

    # The job in the engine, with the chain still enabled
    while bench.regs["CAP_STATUS"].decode(await dfe.read("CAP_STATUS"), "BUSY"):
        await bench.harness.wait_cycles(64)
    engine = await engine_state(bench)
    expect(engine["BUSY"] or engine["QUEUED"], f"the job left the engine at the end of its capture: {engine}")
    seen.append(await bench.refused_commit(REASON_MODE, lead, {"ENABLE", "JOB", "TRIAL"}, "job in the engine"))

    # The pair disabled. A job still in flight when the next commit is checked refuses it with
    # JOB; one that the manager has already ended lets it through.
    await bench.write_pairs(0)
    await dfe.write("CH_ADAPT_CTRL", bench.regs["CH_ADAPT_CTRL"].encode(enable=0), lead)
    await bench.write_chain(lead, disabled(adapt.config[lead]))
    await dfe.commit()
    await bench.write_pairs(1)
    before = await engine_state(bench)
    error, _ = await dfe.commit_write()
    status = await bench.commit_status()
    after = await engine_state(bench)
    if error:
        expect(status["reason"] == REASON_MODE and "JOB" in status["causes"] and "ENABLE" not in status["causes"],
               f"after the disable: refused with {status}, engine {before}, expected JOB and no ENABLE")
        seen.append(status)
        waited = await wait_idle(bench)
        await bench.enter_mode(1, "after the job ended")
    else:
        expect(not (after["BUSY"] or after["QUEUED"]),
               f"after the disable: commit accepted while a job runs (engine {before} before, {after} after)")
        while bench.regs["COMMIT_STATUS"].decode(await dfe.read("COMMIT_STATUS"), "PENDING"):
            pass
        dfe.last_stamp = await dfe.read("COMMIT_STAMP")
        waited = 0
    end = await adapt.status(lead)
    bench.log(f"after the disable: engine {before}, commit {'refused' if error else 'accepted'} ({status}), "
              f"job end {end['end']}")

    # The change taken: banks invalid, baselines and trials gone, coefficients back to the identity
    pulse_valid, lut_valid = await bench.bank_valid()
    expect(not pulse_valid & pair_bits(lead) and not lut_valid & pair_bits(lead),
           f"old banks valid after the change: pulse {pulse_valid:#x}, LUT {lut_valid:#x}")
    for chain in (lead, lead + 1):
        status = await adapt.status(chain)
        expect(not status["baseline"] and not status["trial"] and status["active_bank"] == 0
               and status["good_bank"] == 0, f"chain {chain} adaptation state after the change: {status}")
    coefficients = await adapt.coefficients(lead, trial=False)
    identity = np.zeros_like(coefficients)
    identity[0, 0] = 1.0
    expect(np.array_equal(coefficients, identity), "chain 0's last good set is not the identity after the change")

    # Old banks refused until new imports. The manager wrote its bank back into the
    # configuration at the disable, so bank 1 is selected first to leave bank 0 free.
    wide_cfg = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1),
                           DpdConfig(bypass=False, lut_bank=0, branch_en=1))
    await bench.write_chain(lead, disabled(replace(wide_cfg, cfr=CfrConfig(), dpd=DpdConfig(lut_bank=1))))
    await dfe.commit()
    await bench.write_chain(lead, wide_cfg)
    await bench.refused_commit(REASON_PULSE_BANK, lead, label="old pulse bank")
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    await wide.import_wide_pulse(dfe, lead, 1, pulse)
    await bench.refused_commit(REASON_LUT_BANK, lead, label="old LUT bank")
    await bench.import_lut(lead, 0, random_lut(bench.rng, spread=500)[0])
    await dfe.commit()

    # An import in flight blocks the way back
    await bench.write_chain(lead, disabled(wide_cfg))
    await dfe.commit()
    bench.harness.axi.r_latency = 3000
    error, reason = await bench.import_start(IMPORT_LUT, lead, 1, LUT_HOST_BASE)
    expect(not error, f"slow LUT import refused with REASON {reason}")
    await bench.write_pairs(0)
    seen.append(await bench.refused_commit(REASON_MODE, lead, {"IMPORT"}, "import in flight"))
    await wide.wait_bank_valid(dfe, "LUT", lead, 1, max_cycles=40000)
    bench.harness.axi.r_latency = 4
    await bench.enter_mode(0, "back to normal mode")
    bench.log(f"jobs {[str(r) for r in results]}; refusals {seen}; idle {waited} clocks after the change was refused")
    await adapt.finish()


# W-4: LUT and coefficient imports to the partner of a wide pair

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def partner_lut_import_refused_w4(dut):
    """LUT and coefficient imports to chain 1 of a wide pair refused with REASON 4 and no AXI read; pulse imports go on."""
    bench = WideBench(dut, seed=75)
    await bench.start()
    dfe = bench.dfe
    lead, partner = 0, 1
    lut = random_lut(bench.rng, spread=2000)
    await enter_wide_with_tables(bench, lead, None, lut, lut_bank=1)
    config = wide_config(LAYOUT_WIDE, dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF), out_gain=15000)
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 1900, symbols=1)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 3 * length - 3)

    # The partner's own field names bank 0, which is idle on the lead; both banks are refused
    await bench.write_chain(partner, replace(config, wide=False, dpd=DpdConfig(bypass=False, lut_bank=0)))
    reads = len(bench.harness.axi.read_log)
    other = random_lut(bench.rng, spread=2000)
    bench.harness.axi.write_bytes(LUT_HOST_BASE + 0x8000, bytes(2048))
    outcomes = []
    for target, bank in ((IMPORT_LUT, 0), (IMPORT_LUT, 1), (IMPORT_COEF, 0)):
        error, reason = await bench.import_start(target, partner, bank, LUT_HOST_BASE + 0x8000)
        refused = bench.regs["IMP_STATUS"].decode(await dfe.read("IMP_STATUS"), "REFUSED")
        outcomes.append((target, bank, int(error), reason, refused))
        expect(error and reason == REASON_MODE and refused,
               f"import target {target} bank {bank} to the partner: pslverr {int(error)}, REASON {reason}, "
               f"REFUSED {refused}")
        await dfe.write("IMP_STATUS", bench.regs["IMP_STATUS"].encode(refused=1))
    await bench.harness.wait_cycles(200)
    expect(len(bench.harness.axi.read_log) == reads, "a refused import read host memory")

    # A pulse import to the partner and a LUT import to the lead's idle bank are accepted
    await wide.import_pulse_bank(dfe, partner, 1, wide.split_wide_pulse(wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE)))[1],
                                 wide.PULSE_HOST_BASE + 0x1000)
    await bench.import_lut(lead, 0, other[0], address=LUT_HOST_BASE + 0x4000)
    _, lut_valid = await bench.bank_valid()
    expect(lut_valid & 0xF == 0xF, f"BANK_VALID.LUT {lut_valid:#x} after the lead's import of bank 0")
    recording = await wide.collect_wide(dfe, lead)
    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + length + 300, None, lut)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="LUT bank 1 on air")
    bench.log(f"refusals (target, bank, pslverr, REASON, REFUSED) {outcomes}; {compared} clocks bit-exact on bank 1")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def partner_pulse_import_in_use_refused(dut):
    """A pulse import into the bank a wide pair applies is refused on both halves, whatever the partner's own field names."""
    bench = WideBench(dut, seed=83)
    await bench.start()
    dfe = bench.dfe
    lead, partner = 0, 1
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    await enter_wide_with_tables(bench, lead, bank_one(pulse))
    config = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1))
    await bench.write_chain(lead, config)

    # The partner's own struct, unused while the pair is wide, names bank 0 and is committed too
    idle = replace(config, enable=False, wide=False, cfr=replace(LAYOUT_CFR, stages=0, pulse_bank=0))
    await bench.write_chain(partner, idle)
    await dfe.commit()
    await bench.harness.wait_cycles(1000)

    even, odd = wide.split_wide_pulse(pulse)
    address = wide.PULSE_HOST_BASE + 0x8000
    dfe.harness.axi.write_bytes(address, cfr_table(odd))
    reads = len(bench.harness.axi.read_log)
    outcomes = []
    for chain in (partner, lead):
        error, reason = await bench.import_start(wide.IMPORT_PULSE, chain, 1, address)
        refused = bench.regs["IMP_STATUS"].decode(await dfe.read("IMP_STATUS"), "REFUSED")
        outcomes.append((chain, int(error), reason, refused))
        expect(error and reason == IMPORT_SELECTED and refused,
               f"pulse import to bank 1 of chain {chain}: pslverr {int(error)}, REASON {reason}, REFUSED {refused}")
        await dfe.write("IMP_STATUS", bench.regs["IMP_STATUS"].encode(refused=1))
    await bench.harness.wait_cycles(200)
    expect(len(bench.harness.axi.read_log) == reads, "a refused import read host memory")

    # The idle bank 0 of the partner still takes its half of the pulse
    await wide.import_pulse_bank(dfe, partner, 0, odd, address)
    pulse_valid, _ = await bench.bank_valid()
    expect(pulse_valid & 0b1010 == 0b1010 and pulse_valid & 0b0100,
           f"BANK_VALID.PULSE {pulse_valid:#x} after the partner's import of bank 0")
    bench.log(f"refusals (chain, pslverr, REASON, REFUSED) {outcomes}; BANK_VALID.PULSE {pulse_valid:#x}")


# W-2: the full peak queue counted at the top level

# Half length 7 makes i0 = 120, so every peak waits 120 clocks in the queue, and a window of
# one sample on each side still gives a peak in about every other clock. The 16 entries then
# fill within the wait.
SHORT_HALF = 7
QUEUE_CFR = CfrConfig(stages=1, thresholds=(7000, 0, 0), win_half=(1, 0, 0), clip_enable=False, pulse_bank=1,
                      pulse_half=(FULL_HALF, SHORT_HALF))


def queue_full_drops(stage, half, depth=16, decide_delay=32):
    """Peaks of a wide stage dropped at a full queue, counted from the peaks alone.

    With one length in use, peaks are due in order, one clock apart at least, so each leaves
    in its due clock d + i0, and a peak decided in clock t finds the queue full when 16
    earlier peaks wait with due clocks of t or later and none of them is due in t.
    """
    first = 8 * ((127 - half) >> 3)
    waiting = []
    drops = 0
    for clock in stage.peaks // 2:
        decided = int(clock) + decide_delay
        waiting = [due for due in waiting if due >= decided]
        if len(waiting) >= depth and decided not in waiting:
            drops += 1
            continue
        waiting.append(decided + first)
    return drops


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def queue_full_miss_w2(dut):
    """A short pulse and a peak in nearly every clock fill the 16-entry queue: EVT_CFR_MISS0 equals the model."""
    bench = WideBench(dut, seed=76)
    await bench.start()
    lead = 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE), taps=4 * SHORT_HALF + 1)
    pulses = bank_one(pulse)
    await enter_wide_with_tables(bench, lead, pulses)
    config = wide_config(LAYOUT_WIDE, QUEUE_CFR)
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 2000, symbols=1)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 3 * length - 3)
    recording = await wide.collect_wide(bench.dfe, lead)

    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + length + 300, pulses)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="queue full")
    stage = model.cfr.stages[0]
    full = queue_full_drops(stage, SHORT_HALF)
    expect(0 < full <= stage.misses,
           f"{full} queue-full drops counted from the peaks, {stage.misses} misses in the model of {len(stage.peaks)} peaks")
    seen = await check_counters(bench.dfe, lead, {"cfr_miss": model.cfr.miss_counts}, "queue full")
    bench.log(f"{compared} clocks bit-exact; {len(stage.peaks)} peaks, {stage.misses} misses of which {full} found the "
              f"queue full; counters {seen}")


# W-9: a full-scale block of 32,768 clocks in wide mode

BLOCK_LOG2 = 15
FULL_POWER = 2 * 32768**2


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def average_block_sum_w9(dut):
    """Every sample at (-32768, -32768) for a whole block of 2^15 clocks: S = 2^48 raises the average event."""
    bench = WideBench(dut, seed=77)
    await bench.start()
    dfe = bench.dfe
    lead = 0
    await bench.enter_mode(1)
    await dfe.write("CH_OUT_CTRL", bench.regs["CH_OUT_CTRL"].encode(protect_enable=1, avg_window_log2=BLOCK_LOG2),
                    lead)
    await dfe.write("CH_OUT_PEAK_THRESHOLD", 0xFFFFFFFF, lead)
    await dfe.write("CH_OUT_AVG_THRESHOLD", FULL_POWER - 1, lead)

    # Both carriers at full scale with the largest gain saturate the composite, and an output
    # gain near two saturates every sample at the DAC port.
    full = np.full(64, -32768 - 32768j)
    streams = [Stream(2 * lead + index, full, np.zeros(64, dtype=np.int64)) for index in range(2)]
    config = ChainConfig(enable=True, wide=True, out_gain=32767,
                         carriers=(CarrierConfig(True, 3, 0, 0xFFFF), CarrierConfig(True, 0, 0, 0xFFFF)))
    await dfe.load_streams(streams)
    await bench.write_chain(lead, config)
    await bench.harness.start_players([s.port for s in streams], repeat=True)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(streams[0].port) - 3 * k0
    first = strobe0 + LATENCY + 3 * k0 - CYCLE0
    block = 1 << BLOCK_LOG2
    # The first block whose every clock is at full scale, allowing 60 clocks for the filters
    end = ((first + 60) // block + 2) * block - 1
    while bench.harness.cycle() - CYCLE0 < end - 200:
        await bench.harness.wait_cycles(min(4096, end - 200 - (bench.harness.cycle() - CYCLE0)))
    status_before = await pa_status(bench, lead)
    await dfe.record([lead, lead + 1], 400)
    recording = await wide.collect_wide(dfe, lead)
    status_after = await pa_status(bench, lead)

    clocks = recording.first_cycle - CYCLE0 + np.arange(len(recording.valid))
    got = recording.i + 1j * recording.q
    ramp = np.array([16384 if c < end + 5 else max(16384 - FALL_STEP * (c - end - 4), 0) for c in clocks])
    expected = ramped(np.full((len(clocks), 4), -32768 - 32768j), ramp)
    wrong = np.flatnonzero(np.any(got != expected, axis=1))
    expect(not len(wrong), f"{len(wrong)} clocks differ from a ramp that falls from the block end {end} + 5, first in "
           f"clock {clocks[wrong[0]] if len(wrong) else None}: {format_row(got, wrong)}, expected "
           f"{format_row(expected, wrong)}")
    expect(not status_before["fault"], f"a fault before the block ended: {status_before}")
    expect(status_after["fault"] and status_after["avg"] and not status_after["peak"],
           f"PA_STATUS after the full-scale block {status_after}")
    bench.log(f"block ending in clock {end}: full scale up to it, zero from clock {end + 8}, PA_STATUS {status_after}")


def format_row(values, rows):
    return wide.format_quad(values[rows[0]]) if len(rows) else "-"


# W-8: a window of 0 on a wide stage

WINDOW_ZERO_CFR = CfrConfig(stages=2, thresholds=(8000, 7500, 0), win_half=(0, 0, 0), clip_enable=False, pulse_bank=1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def window_zero_w8(dut):
    """Stages with win_half 0 on a wide chain qualify peaks as with a window of one sample, bit-exact with the counters."""
    bench = WideBench(dut, seed=78)
    await bench.start()
    lead = 0
    pulse = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    pulses = bank_one(pulse)
    await enter_wide_with_tables(bench, lead, pulses)
    config = wide_config(LAYOUT_WIDE, WINDOW_ZERO_CFR)
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 2100, symbols=1)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 3 * length - 3)
    recording = await wide.collect_wide(bench.dfe, lead)

    model = wide.model_wide(streams, schedule_from([(k0, config)]), k0 + length + 300, pulses)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="window 0")
    stages = model.cfr.stages[: WINDOW_ZERO_CFR.stages]
    both = [int(np.count_nonzero(np.diff(stage.peaks // 2) == 0)) for stage in stages]
    expect(min(len(stage.peaks) for stage in stages) > 0 and not any(both),
           f"peaks per stage {[len(stage.peaks) for stage in stages]}, clocks with two peaks {both}")
    seen = await check_counters(bench.dfe, lead, {"cfr_miss": model.cfr.miss_counts}, "window 0")
    bench.log(f"{compared} clocks bit-exact; peaks per stage {[len(stage.peaks) for stage in stages]}, "
              f"misses {model.cfr.miss_counts}; counters {seen}")


# W-10: a wide pulse bank goes on air only with both halves from one pulse

REASON_WIDE_ADAPT = 5


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def wide_pulse_halves_w10(dut):
    """A new pulse's odd taps alone make bank 0 unusable; with its even taps too it plays exactly."""
    bench = WideBench(dut, seed=79)
    await bench.start()
    dfe = bench.dfe
    lead, partner = 0, 1
    old = wide.design_wide_pulse(pulse_bands(LAYOUT_OTHER))
    new = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE))
    on_air = wide.design_wide_pulse(pulse_bands(LAYOUT_WIDE), taps=401)
    await enter_wide_with_tables(bench, lead, bank_one(on_air))
    first = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=1))
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 2200, symbols=2)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: first}, {lead: streams}, 3 * length - 3)
    await wide.import_wide_pulse(dfe, lead, 0, old, wide.PULSE_HOST_BASE + 0x8000)
    pulse_valid, _ = await bench.bank_valid()
    expect(pulse_valid & 0b0101 == 0b0101, f"bank 0 of both halves not valid after the old pulse: {pulse_valid:#x}")

    # The partner's half of the new pulse, read slowly so the bits can be seen during the import
    even, odd = wide.split_wide_pulse(new)
    bench.harness.axi.r_latency = 1500
    dfe.harness.axi.write_bytes(wide.PULSE_HOST_BASE + 0xC000, cfr_table(odd))
    error, reason = await bench.import_start(wide.IMPORT_PULSE, partner, 0, wide.PULSE_HOST_BASE + 0xC000)
    expect(not error, f"the partner's pulse import refused with REASON {reason}")
    during, _ = await bench.bank_valid()
    await wide.wait_bank_valid(dfe, "PULSE", partner, 0, max_cycles=60000)
    bench.harness.axi.r_latency = 4
    after, _ = await bench.bank_valid()
    expect(not during & 0b0101, f"bank 0 bits during the partner's import: {during:#x}, expected both clear")
    expect(after & 0b0101 == 0b0100, f"bank 0 bits after the partner's import: {after:#x}, expected bit 2 only")
    second = wide_config(LAYOUT_WIDE, replace(LAYOUT_CFR, pulse_bank=0))
    await bench.write_chain(lead, second)
    await bench.refused_commit(REASON_PULSE_BANK, lead, label="bank 0 with one half of the new pulse")

    # The lead's half, then the switch
    await wide.import_pulse_bank(dfe, lead, 0, even, wide.PULSE_HOST_BASE + 0xD000)
    done, _ = await bench.bank_valid()
    expect(done & 0b0101 == 0b0101, f"bank 0 bits after both halves: {done:#x}")
    k1 = await dfe.commit()
    recording = await wide.collect_wide(dfe, lead)
    schedule = schedule_from([(k0, first), (k1, second)])
    model = wide.model_wide(streams, schedule, k0 + length + 300, np.stack([new, on_air]))
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="new pulse on bank 0")
    after_switch = [int((stage.peaks[stage.generator >= 0] >= 6 * k1).sum()) for stage in model.cfr.stages]
    expect(min(after_switch) > 0, f"no peak played from bank 0 after the switch: {after_switch}")
    bench.log(f"BANK_VALID.PULSE during {during:#x}, after the partner {after:#x}, after both {done:#x}; "
              f"{compared} clocks bit-exact, peaks after the switch {after_switch}")


def cfr_table(bank):
    from mtp_model import cfr

    return cfr.pulse_table_bytes(bank)


# W-6: the lead of a wide pair never adapts

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_lead_adapt_refused_w6(dut):
    """adapt.enable on the lead refuses a mode change and a commit of a wide pair with REASON 5, and nothing changes."""
    bench = WideBench(dut, seed=80)
    await bench.start()
    dfe = bench.dfe
    lead = 0
    adapt_on = bench.regs["CH_ADAPT_CTRL"].encode(enable=1, mu=8)
    adapt_off = bench.regs["CH_ADAPT_CTRL"].encode(enable=0, mu=8)
    outcomes = []

    # Normal mode, chain 0 idle and disabled with adapt.enable set: the mode change is refused
    await dfe.write("CH_ADAPT_CTRL", adapt_on, lead)
    await bench.write_pairs(1)
    outcomes.append(await bench.refused_commit(REASON_WIDE_ADAPT, lead, label="wide with adapt.enable on the lead"))
    pending = bench.regs["COMMIT_STATUS"].decode(await dfe.read("COMMIT_STATUS"), "PENDING")
    expect(not pending and await dfe.read("COMMIT_STAMP") == 0, "a refused commit left a pending struct or a stamp")
    await dfe.write("CH_ADAPT_CTRL", adapt_off, lead)
    await bench.enter_mode(1, "wide with adapt.enable clear")

    # Wide, enabled with an imported LUT: setting adapt.enable is refused, and the output goes on
    lut = random_lut(bench.rng, spread=1000)
    await bench.import_lut(lead, 1, lut[1])
    config = wide_config(LAYOUT_WIDE, dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=0x0F))
    streams, _ = wide_streams(lead, LAYOUT_WIDE, 2300, symbols=1)
    length = len(streams[0].samples)
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: streams}, 3 * length - 3)
    await dfe.write("CH_ADAPT_CTRL", adapt_on, lead)
    outcomes.append(await bench.refused_commit(REASON_WIDE_ADAPT, lead, label="adapt.enable on a wide lead"))
    await dfe.write("CH_ADAPT_CTRL", adapt_off, lead)
    await dfe.write("CH_OUT_GAIN", 12000, lead)
    k1 = await dfe.commit()
    recording = await wide.collect_wide(dfe, lead)
    schedule = schedule_from([(k0, config), (k1, replace(config, out_gain=12000))])
    model = wide.model_wide(streams, schedule, k0 + length + 300, None, lut)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="wide after the refusal")
    bench.log(f"refusals {outcomes}; {compared} clocks bit-exact across the refused and the accepted commit")


# Output saturation counted per sample

# A constant carrier mixed to just above 184.32 MHz makes a tone near an eighth of the DAC
# rate whose phase creeps by about 0.9 degrees a clock. With a gain of 2.0 a sample saturates
# while its larger rail is within about 32 degrees of an axis, so as the phase creeps each
# port sees clocks with s0 alone, s1 alone and both samples saturated.
SAT_FCW = 0x401B0000
SAT_LEVEL = 19300
SAT_STROBES = 1200
OUT_GAIN_TWO = 32767


def saturation_kinds(port):
    """Clocks of one DAC port with only s0, only s1 and both samples saturated."""
    s0, s1 = port[:, 0], port[:, 1]
    return {"s0": int((s0 & ~s1).sum()), "s1": int((s1 & ~s0).sum()), "both": int((s0 & s1).sum())}


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_out_sat_counts_samples(dut):
    """EVT_OUT_SAT of the lead counts every saturated sample of both DAC ports once, and the partner's stays 0."""
    bench = WideBench(dut, seed=81)
    await bench.start()
    lead = 0
    await bench.enter_mode(1)
    stream = Stream(2 * lead, np.full(SAT_STROBES, SAT_LEVEL + 0j), np.zeros(SAT_STROBES, dtype=np.int64))
    config = ChainConfig(enable=True, wide=True, out_gain=OUT_GAIN_TWO,
                         carriers=(CarrierConfig(True, 3, SAT_FCW, UNITY_GAIN), CarrierConfig()))
    k0, strobe0 = await bench.play([lead, lead + 1], {lead: config}, {lead: [stream]}, 3 * SAT_STROBES - 3)
    recording = await wide.collect_wide(bench.dfe, lead)
    model = wide.model_wide([stream, None], schedule_from([(k0, config)]), k0 + SAT_STROBES + 300)
    compared = wide.compare_wide(recording, model.quads, model.valid, strobe0, label="output saturation")

    # Stimulus check
    saturated = model.result.out_sat.reshape(-1, wide.SAMPLES_PER_CLOCK)
    kinds = {"lead": saturation_kinds(saturated[:, :2]), "partner": saturation_kinds(saturated[:, 2:])}
    expect(all(min(port.values()) > 0 for port in kinds.values()),
           f"the tone misses a kind of clock on a port: {kinds}")
    count = int(saturated.sum())
    # A counter that added each port's {s1, s0} flags as a number would read this instead
    as_number = int((saturated[:, 0::2] + 2 * saturated[:, 1::2]).sum())
    expect(0 < count < 0xFFFF and as_number != count,
           f"{count} saturated samples and {as_number} as flag numbers do not tell the two counts apart")

    # The tail of the last samples reaches the port after the recording ends
    last = int(np.flatnonzero(saturated.any(axis=1)).max())
    expect(last < len(saturated) - 300, f"saturation in model clock {last}, too close to the end of the model")
    while bench.harness.cycle() < strobe0 + LATENCY + last + 64:
        await bench.harness.wait_cycles(64)
    seen = await check_counters(bench.dfe, lead, model.events(), "output saturation")
    bench.log(f"{compared} clocks bit-exact; {count} saturated samples up to model clock {last} ({as_number} as "
              f"flag numbers), clocks per kind {kinds}; counters {seen}")


# Smoke case of the integrated top: CFR off, predistorter bypassed

FS_WIDE = 737.28e6
FS_DAC = 2 * FS_WIDE
OFFSETS_HZ = (-150e6, 150e6)
OCCUPIED_HZ = 49.14e6
# Between the carriers nothing but filter stopband and NCO spurs can land
QUIET_HZ = 60e6
QUIET_LIMIT_DB = -50.0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def wide_pair_bypass_smoke(dut):
    """Pair 0 wide with CFR off and the predistorter bypassed: both DAC ports carry the wide stream."""
    dfe = Dfe(dut)
    await dfe.start()
    await dfe.write("PAIR_CTRL", dfe.regs["PAIR_CTRL"].encode(wide=1))
    await dfe.commit()
    expect(await dfe.read("PAIR_CTRL") == 1, "PAIR_CTRL.WIDE of pair 0 did not stick")

    carriers = tuple(CarrierConfig(True, 3, wide.wide_fcw(offset), 12000) for offset in OFFSETS_HZ)
    await dfe.write_chain(0, ChainConfig(enable=True, carriers=carriers))
    streams = []
    for port in range(2):
        samples = stimulus.nr_carrier(40 + port, symbols=1, bw_class=3, backoff_db=BACKOFF_DB)
        streams.append(Stream(port, samples, np.zeros(len(samples), dtype=np.int64)))
    await dfe.load_streams(streams)
    length = min(s.strobes for s in streams)
    clocks = 3 * length - 3
    await dfe.start_streams(streams)
    await dfe.record([0, 1], clocks, on_valid=True)
    await dfe.commit()
    recordings = await dfe.collect([0, 1])

    for port in range(2):
        dfe.first_accept(port)
    lead, partner = recordings[0], recordings[1]
    expect(lead.first_cycle == partner.first_cycle, f"DAC valid rises in clock {lead.first_cycle} on the lead "
           f"and {partner.first_cycle} on the partner")
    lanes = [lead.samples().reshape(-1, 2), partner.samples().reshape(-1, 2)]
    expect(len(lanes[0]) == len(lanes[1]) > 1000, f"{len(lanes[0])} and {len(lanes[1])} clocks on the two ports")
    count = min(len(lanes[0]), len(lanes[1]))
    for index, lane in enumerate(lanes):
        expect(np.max(np.abs(lane)) > 1000, f"port {index} carries no signal")

    # The four samples of a clock in the order lead s0, s1, partner s0, s1 make the wide stream
    stream = np.concatenate([lanes[0][:count], lanes[1][:count]], axis=1).reshape(-1)
    body = stream[len(stream) // 8 : len(stream) - len(stream) // 8]
    window = np.hanning(len(body))
    spectrum = np.abs(np.fft.fftshift(np.fft.fft(body * window))) ** 2
    freq = np.fft.fftshift(np.fft.fftfreq(len(body), 1 / FS_DAC))
    figures = {}
    for offset in OFFSETS_HZ:
        band = np.abs(freq - offset) <= OCCUPIED_HZ
        figures[offset] = float(np.mean(spectrum[band]))
    quiet = np.abs(freq) <= QUIET_HZ
    gap_db = float(10 * np.log10(np.mean(spectrum[quiet]) / min(figures.values())))
    dut._log.info(f"wide pair: {count} clocks on both ports, carrier power densities {figures}, "
                  f"gap between carriers {gap_db:.1f} dB")
    expect(gap_db <= QUIET_LIMIT_DB, f"gap between the carriers at {gap_db:.1f} dB, limit {QUIET_LIMIT_DB} dB")
    ratio = max(figures.values()) / min(figures.values())
    expect(ratio < 4, f"carriers differ by {10 * np.log10(ratio):.1f} dB")
