"""Checks of the wide-pair test helpers and the wide JESD204 transport on model data, with no simulator."""

import numpy as np
import pytest

import wide_env as wide
from dfe_env import DfeTestError, Stream, schedule_from
from jesd_transport import TransportFramer, frame_wide_recording, join_wide, wide_link
from mtp_harness import Recording
from mtp_model import LATENCY, CarrierConfig, ChainConfig, stimulus
from tb_top_wide import FALL_STEP, ramp_after, ramped

STROBE0 = 4
K0 = 20


def small_wide_model():
    streams = [Stream(port, stimulus.random_samples(70 + port, 300), np.zeros(300, dtype=np.int64)) for port in (0, 1)]
    config = ChainConfig(enable=True, wide=True, out_gain=15000, carriers=(
        CarrierConfig(True, 3, wide.wide_fcw(-150e6), 12000), CarrierConfig(True, 1, wide.wide_fcw(140e6), 9000)))
    return wide.model_wide(streams, schedule_from([(K0, config)]), K0 + 360)


def recordings_from(model, first_cycle, clocks, shift=0):
    """The lead's and the partner's recordings as a correct pair would give them, optionally late."""
    index = first_cycle + np.arange(clocks) - STROBE0 - LATENCY - shift
    inside = (index >= 0) & (index < len(model.quads))
    quads = np.zeros((clocks, 4), dtype=complex)
    valid = np.zeros(clocks, dtype=np.int64)
    quads[inside] = model.quads[index[inside]]
    valid[inside] = model.valid[index[inside]]
    ones = np.ones(clocks, dtype=np.int64)
    ports = []
    for first in (0, 2):
        a, b = quads[:, first], quads[:, first + 1]
        ports.append(Recording(first_cycle, ones, valid, a.real.astype(np.int64), a.imag.astype(np.int64),
                               b.real.astype(np.int64), b.imag.astype(np.int64)))
    return ports


def test_join_orders_lead_then_partner():
    lead = Recording(10, np.ones(2, int), np.ones(2, int), np.array([1, 5]), np.array([2, 6]), np.array([3, 7]),
                     np.array([4, 8]))
    partner = Recording(10, np.ones(2, int), np.ones(2, int), np.array([9, 13]), np.array([10, 14]),
                        np.array([11, 15]), np.array([12, 16]))
    joined = join_wide(lead, partner)
    assert joined.samples().tolist() == [1 + 2j, 3 + 4j, 9 + 10j, 11 + 12j, 5 + 6j, 7 + 8j, 13 + 14j, 15 + 16j]
    late = Recording(11, *[getattr(partner, name) for name in ("rst_n", "valid", "i0", "q0", "i1", "q1")])
    with pytest.raises(ValueError):
        join_wide(lead, late)
    partner.valid[1] = 0
    with pytest.raises(ValueError):
        join_wide(lead, partner)


@pytest.mark.parametrize("lanes", [1, 2, 4, 8])
def test_wide_frame_layout(lanes):
    """Converter 0 (I) then converter 1 (Q), samples 4m to 4m + 3 each, MSB first, F octets per lane."""
    framer = TransportFramer(wide_link(lanes))
    assert framer.push(0, [(0x1234, 0x5678, -2, 0x0102), (0x0A0B, -32768, 0x7FFF, 0)]) == 1
    octets = bytes.fromhex("1234 5678 fffe 0102 0a0b 8000 7fff 0000")
    per_lane = 16 // lanes
    expected = [list(octets[lane * per_lane : (lane + 1) * per_lane]) for lane in range(lanes)]
    assert framer.lane_octets().tolist() == expected


def test_wide_link_frames_every_valid_clock():
    model = small_wide_model()
    lead, partner = recordings_from(model, STROBE0 + LATENCY + 3 * K0 - 5, 200)
    link = frame_wide_recording(join_wide(lead, partner), wide_link(4))
    assert link.frames_per_clock.tolist() == lead.valid.tolist()


def test_compare_accepts_the_model_and_rejects_a_shift_or_one_sample():
    model = small_wide_model()
    first = STROBE0 + LATENCY + 3 * K0 - 5
    lead, partner = recordings_from(model, first, 600)
    assert wide.compare_wide(join_wide(lead, partner), model.quads, model.valid, STROBE0) == 600
    lead, partner = recordings_from(model, first, 600, shift=1)
    with pytest.raises(DfeTestError):
        wide.compare_wide(join_wide(lead, partner), model.quads, model.valid, STROBE0)
    lead, partner = recordings_from(model, first, 600)
    partner.q1[300] += 1
    with pytest.raises(DfeTestError):
        wide.compare_wide(join_wide(lead, partner), model.quads, model.valid, STROBE0)


def test_odd_samples_are_the_delayed_composite():
    """With bypass and unity output gain, the odd DAC samples give back the CFR output."""
    streams = [Stream(0, stimulus.random_samples(81, 300), np.zeros(300, dtype=np.int64)), None]
    config = ChainConfig(enable=True, wide=True, carriers=(CarrierConfig(True, 3, wide.wide_fcw(50e6), 12000),
                                                           CarrierConfig()))
    model = wide.model_wide(streams, schedule_from([(K0, config)]), K0 + 360)
    lead, partner = recordings_from(model, STROBE0 + LATENCY, 3 * (K0 + 300))
    output = wide.cfr_output(join_wide(lead, partner), STROBE0, len(model.cfr_out))
    known = ~np.isnan(output.real)
    assert known.sum() > 1500 and np.abs(model.cfr_out[known]).max() > 1000
    assert np.array_equal(output[known], model.cfr_out[known])


def test_wide_pulse_halves():
    pulse = wide.design_wide_pulse([(-150e6, 98e6, 1.0), (150e6, 98e6, 1.0)])
    assert len(pulse) == wide.WIDE_TAPS and pulse[wide.WIDE_CENTRE] == 32767
    short = wide.design_wide_pulse([(0.0, 98e6, 1.0)], taps=29)
    assert np.flatnonzero(short).min() == 240 and np.flatnonzero(short).max() == 268
    even, odd = wide.split_wide_pulse(pulse)
    assert len(even) == len(odd) == 255 and odd[254] == 0
    assert np.array_equal(even[127], pulse[254]) and np.array_equal(odd[126], pulse[253])


def test_ramp_follows_the_fault_timing_table():
    ramp = ramp_after(100, 110)
    assert ramp[100:108].tolist() == [16384] * 4 + [16384 - FALL_STEP, 8192, 4096, 0]
    quads = np.full((110, 4), 1000 - 300j)
    assert np.all(ramped(quads, ramp)[107:] == 0) and np.all(ramped(quads, ramp)[:104] == quads[:104])


def test_fcw_of_the_example():
    """The spec's example: +150 MHz is fcw 0x34155555."""
    assert wide.wide_fcw(150e6) == 0x34155555


@pytest.mark.parametrize("lanes", [2, 4, 8])
def test_wide_deframer_inverts_the_framer(lanes):
    from tb_top_wide import deframe_wide

    model = small_wide_model()
    lead, partner = recordings_from(model, STROBE0 + LATENCY + 3 * K0, 100)
    wide_recording = join_wide(lead, partner)
    link = frame_wide_recording(wide_recording, wide_link(lanes))
    assert np.array_equal(deframe_wide(link.lanes), wide_recording.i + 1j * wide_recording.q)
