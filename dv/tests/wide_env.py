"""Helpers of the top-level tests of wide pairs: pulse halves, imports, joined DAC ports and figures."""

from dataclasses import dataclass

import numpy as np
from scipy import signal

from dfe_env import DfeTestError, expect
from jesd_transport import join_wide
from mtp_model import LATENCY, cfr, filters

WIDE_RATE = 737.28e6
WIDE_DAC_RATE_MHZ = 1474.56
WIDE_TAPS = 509
WIDE_CENTRE = 254
SAMPLES_PER_CLOCK = 4
PULSE_HOST_BASE = 0x2_0000_0000
IMPORT_PULSE = 0


def wide_fcw(offset_hz):
    """NCO word of a wide chain's carrier; the word is the phase step of one wide sample."""
    return int(round(offset_hz / WIDE_RATE * 2**32)) & 0xFFFFFFFF


def fcw_offset_hz(fcw):
    signed = fcw - (1 << 32) if fcw >= 1 << 31 else fcw
    return signed * WIDE_RATE / 2**32


# Wide pulses

def design_wide_pulse(bands, taps=WIDE_TAPS, beta=6.0):
    """Composite pulse at 737.28 Msps, centre tap 254 at 32767 + 0j, zero outside taps."""
    pulse = cfr.design_pulse(bands, rate=WIDE_RATE, taps=taps, beta=beta)
    pad = (WIDE_TAPS - taps) // 2
    return np.concatenate([np.zeros(pad, dtype=complex), pulse, np.zeros(pad, dtype=complex)])


def split_wide_pulse(pulse):
    """Even taps for the lead's bank and odd taps for the partner's, both as 255-tap banks."""
    pulse = np.asarray(pulse, dtype=complex)
    if len(pulse) != WIDE_TAPS:
        raise ValueError(f"a wide pulse has {WIDE_TAPS} taps, not {len(pulse)}")
    return pulse[0::2], np.concatenate([pulse[1::2], [0j]])


async def import_pulse_bank(dfe, chain, bank, pulse, address, max_cycles=20000, expect_refusal=False):
    """Import one 255-tap bank; returns IMP_STATUS. With expect_refusal the start must be refused."""
    dfe.harness.axi.write_bytes(address, cfr.pulse_table_bytes(pulse))
    await dfe.write("IMP_ADDR_LO", address & 0xFFFFFFFF)
    await dfe.write("IMP_ADDR_HI", address >> 32)
    start = dfe.regs["IMP_START"].encode(target=IMPORT_PULSE, chain=chain, bank=bank)
    error = await dfe.apb.write(dfe.regs["IMP_START"].address(), start)
    status = await dfe.read("IMP_STATUS")
    if expect_refusal:
        expect(error, f"pulse import to chain {chain} bank {bank} accepted, IMP_STATUS {status:#x}")
        return status
    if error:
        raise DfeTestError(f"pulse import to chain {chain} bank {bank} refused, IMP_STATUS {status:#x}")
    await wait_bank_valid(dfe, "PULSE", chain, bank, max_cycles)
    return status


async def wait_bank_valid(dfe, kind, chain, bank, max_cycles=20000):
    bit = 1 << (2 * chain + bank)
    waited = 0
    while not dfe.regs["BANK_VALID"].decode(await dfe.read("BANK_VALID"), kind) & bit:
        if waited >= max_cycles:
            raise DfeTestError(f"{kind} bank {bank} of chain {chain} not valid {max_cycles} clocks after the "
                               f"import start (IMP_STATUS {await dfe.read('IMP_STATUS'):#x})")
        await dfe.harness.wait_cycles(256)
        waited += 256


async def import_wide_pulse(dfe, lead, bank, pulse, address=PULSE_HOST_BASE):
    """Both halves of a wide pulse into bank `bank` of the lead and of the partner."""
    even, odd = split_wide_pulse(pulse)
    await import_pulse_bank(dfe, lead, bank, even, address)
    await import_pulse_bank(dfe, lead + 1, bank, odd, address + 0x1000)


# DAC ports of a wide pair

async def collect_wide(dfe, lead, max_cycles=400000):
    recordings = await dfe.collect([lead, lead + 1], max_cycles=max_cycles)
    try:
        return join_wide(recordings[lead], recordings[lead + 1])
    except ValueError as error:
        raise DfeTestError(f"pair {lead // 2}: {error}") from None


def compare_wide(wide, expected, expected_valid, strobe0, latency=LATENCY, label=""):
    """Every recorded clock against model clock m = cycle - strobe0 - latency.

    expected is (M, 4) complex, the wide samples 4m .. 4m + 3 of clock m; expected_valid is (M,).
    Returns the number of clocks compared.
    """
    count = len(expected)
    cycles = wide.first_cycle + np.arange(len(wide.valid))
    index = cycles - strobe0 - latency
    inside = (index >= 0) & (index < count)
    if not inside.any():
        raise DfeTestError(f"{label}: the recording holds no clock of the modelled range")
    expect(np.all(wide.rst_n[inside] == 1), f"{label}: reset asserted inside the compared window")
    got = wide.i[inside] + 1j * wide.q[inside]
    want = expected[index[inside]]
    data = np.flatnonzero(np.any(got != want, axis=1))
    valid = np.flatnonzero(wide.valid[inside] != expected_valid[index[inside]])
    if len(data) or len(valid):
        first = min(list(data[:1]) + list(valid[:1]))
        m = int(index[inside][first])
        lanes = np.flatnonzero(got[first] != want[first]).tolist()
        measured = best_latency(wide, expected, strobe0)
        raise DfeTestError(
            f"{label}: {len(data)} data and {len(valid)} valid mismatches of {int(inside.sum())} clocks; first at "
            f"clock m = {m} (cycle {int(cycles[inside][first])}), samples {lanes} of 4: expected "
            f"{format_quad(want[first])} valid {int(expected_valid[m])}, seen {format_quad(got[first])} valid "
            f"{int(wide.valid[inside][first])}; best-matching latency {measured}"
        )
    before = (index < 0) & (wide.rst_n == 1)
    expect(not np.any(wide.valid[before]) and not np.any(wide.i[before]) and not np.any(wide.q[before]),
           f"{label}: dac_valid or data nonzero before the first modelled clock")
    return int(inside.sum())


def format_quad(values):
    return "[" + ", ".join(f"{int(v.real)}{int(v.imag):+d}j" for v in values) + "]"


def best_latency(wide, expected, strobe0, span=96):
    """Latency in clocks at which the recording best matches the model (99% of clocks), or None."""
    got = wide.i + 1j * wide.q
    cycles = wide.first_cycle + np.arange(len(got))
    best = None
    for latency in range(LATENCY - span, LATENCY + span + 1):
        index = cycles - strobe0 - latency
        inside = (index >= 0) & (index < len(expected))
        if inside.sum() < 16 or not np.abs(expected[index[inside]]).any():
            continue
        score = np.mean(np.all(got[inside] == expected[index[inside]], axis=1))
        if best is None or score > best[1]:
            best = (latency, score)
    if best is None or best[1] < 0.99:
        return None
    return best[0]


# Figures

def par_db(samples, probability=1e-4):
    power = np.abs(np.asarray(samples, dtype=complex)) ** 2
    return 10 * np.log10(np.quantile(power, 1 - probability) / power.mean())


def downconvert_wide(composite, fcw, first_sample, decimation=6):
    """Carrier at 122.88 Msps from a 737.28 Msps composite, undoing the NCO from first_sample."""
    n = np.arange(len(composite))
    phase = ((n - first_sample) * fcw) % (1 << 32)
    mixed = np.asarray(composite, dtype=complex) * np.exp(-2j * np.pi * phase / 2**32)
    taps = signal.firwin(601, 61.44e6 * 0.85, fs=WIDE_RATE)
    filtered = np.convolve(mixed, taps)[300 : 300 + len(mixed)]
    return filtered[first_sample::decimation]


def tone_figures(samples, rate_mhz, tone_mhz, images_mhz, hb_images_mhz, exclude_mhz, width_bins=6):
    """Tone power, worst DUC image, worst half-band image and worst other spur, in dB."""
    freq, power = filters.spectrum(samples, rate_mhz)
    width = width_bins * rate_mhz / len(samples)

    def wrap(mhz):
        return (mhz + rate_mhz / 2) % rate_mhz - rate_mhz / 2

    def near(mhz):
        return filters.peak_in(freq, power, wrap(mhz) - width, wrap(mhz) + width)

    tone = near(tone_mhz)
    duc_image = max(near(f) for f in images_mhz)
    hb_image = max(near(f) for f in hb_images_mhz)
    mask = np.ones(len(freq), dtype=bool)
    for mhz in [tone_mhz] + list(images_mhz) + list(hb_images_mhz) + list(exclude_mhz):
        mask &= np.abs(freq - wrap(mhz)) > width
    return tone, duc_image, hb_image, power[mask].max()


# Odd wide DAC samples are z[2w + 1] = s[w - 4], the CFR output itself with the predistorter
# in bypass and unity output gain.
HB_ODD_DELAY = 4


def cfr_output(wide_recording, strobe0, count, latency=LATENCY):
    """CFR output s[w] for w < count from the odd samples of a wide recording, NaN where not recorded."""
    out = np.full(count, np.nan + 0j)
    m = wide_recording.first_cycle + np.arange(len(wide_recording.valid)) - strobe0 - latency
    for lane in (0, 1):
        w = 2 * m + lane - HB_ODD_DELAY
        keep = (w >= 0) & (w < count) & (wide_recording.valid == 1)
        column = 2 * lane + 1
        out[w[keep]] = wide_recording.i[keep, column] + 1j * wide_recording.q[keep, column]
    return out


# Model of a wide chain

@dataclass
class WideModel:
    """Model outputs of a wide chain by clock m: the four DAC samples, dac_valid and the CFR in and out."""

    quads: np.ndarray
    valid: np.ndarray
    cfr_in: np.ndarray
    cfr_out: np.ndarray
    cfr: object
    result: object

    def events(self):
        return self.result.events()


def model_wide(streams, schedule, total_strobes, pulses=None, lut=None, version=None):
    """Model a wide chain from the lead's two port streams.

    pulses holds the two banks as 509-tap wide pulses, or None with the CFR off throughout.
    When the banks are rewritten during the run, pulses is a list of such pairs of banks and
    version gives, for every wide composite sample, the entry that a peak there reads.
    """
    from dfe_env import chain_inputs
    from mtp_model import cfr as cfr_model
    from mtp_model import cfr_wide
    from mtp_model.wide import RATIO, run_wide_chain, wide_back_end, wide_duc

    def halves(banks):
        split = [split_wide_pulse(pulse) for pulse in banks]
        return np.stack([lead for lead, _ in split]), np.stack([partner for _, partner in split])

    carriers, valid = chain_inputs(streams, schedule, total_strobes)
    if version is None:
        banks = None if pulses is None else halves(pulses)
        result = run_wide_chain(carriers, schedule, lut=lut, valid=valid, pulses=banks)
        quads = (result.dac_i + 1j * result.dac_q).reshape(-1, SAMPLES_PER_CLOCK)
        return WideModel(quads, result.dac_valid, result.s_i + 1j * result.s_q, result.c_i + 1j * result.c_q,
                         result.cfr, result)

    _, _, _, s_i, s_q, _ = wide_duc(carriers, schedule, valid)
    settings = cfr_model.CfrSettings.from_schedule(schedule, len(s_i), ratio=RATIO)
    cfr_result = cfr_wide.run_cfr_wide(s_i, s_q, settings, [halves(banks) for banks in pulses], version)
    back = wide_back_end(cfr_result.y_i, cfr_result.y_q, schedule, lut)
    quads = (back[6] + 1j * back[7]).reshape(-1, SAMPLES_PER_CLOCK)
    clocks = len(s_i) // 2
    enabled = schedule.field(lambda c: c.enable, schedule.segment_of_strobe(np.arange(clocks) // 3)).astype(bool)
    return WideModel(quads, enabled, s_i + 1j * s_q, cfr_result.y_i + 1j * cfr_result.y_q, cfr_result, None)


@dataclass
class PortModel:
    """One DAC port of a pair in the form that dfe_env.compare_dac takes."""

    pairs: np.ndarray
    dac_valid: np.ndarray


def model_pair(streams, schedules, total_strobes, luts=(None, None)):
    """Both DAC ports of pair (lead, partner) across mode changes, as two PortModels."""
    from dfe_env import chain_inputs
    from mtp_model.wide import run_pair

    (lead_carriers, lead_valid), (partner_carriers, partner_valid) = [
        chain_inputs(chain_streams, schedule, total_strobes) for chain_streams, schedule in zip(streams, schedules)]
    result = run_pair(lead_carriers, partner_carriers, schedules[0], schedules[1], lead_lut=luts[0],
                      partner_lut=luts[1], lead_valid=lead_valid, partner_valid=partner_valid)
    return (PortModel(result.lead_pairs, result.lead_valid), PortModel(result.partner_pairs, result.partner_valid),
            result)



def model_normal_cfr(streams, schedule, total_strobes, pulses, lut=None):
    """A normal chain with the CFR model in place, as a ChainResult."""
    from dfe_env import chain_inputs

    carriers, valid = chain_inputs(streams, schedule, total_strobes)
    return cfr.run_chain_cfr(carriers, schedule, pulses, lut=lut, valid=valid).chain
