"""Checks of the top-level test helpers on model data, with no simulator."""

import numpy as np

from dfe_env import CYCLE0, Dfe, DfeTestError, Stream, compare_dac, measure_latency, model_chain, schedule_from
from mtp_harness import Recording
from mtp_model import LATENCY, CarrierConfig, ChainConfig, fixed, stimulus
import pytest
import regmap


def recording_from(model, strobe0, first_cycle, clocks, shift=0):
    """A recording as a correct design would give it, optionally late by shift clocks."""
    cycles = first_cycle + np.arange(clocks)
    index = cycles - strobe0 - LATENCY - shift
    pairs = np.zeros((clocks, 4), dtype=np.int64)
    valid = np.zeros(clocks, dtype=np.int64)
    inside = (index >= 0) & (index < len(model.pairs))
    pairs[inside] = model.pairs[index[inside]]
    valid[inside] = model.dac_valid[index[inside]]
    return Recording(first_cycle, np.ones(clocks, dtype=np.int64), valid, *pairs.T)


def small_run(gaps=None):
    samples = stimulus.random_samples(1, 400)
    gaps = np.zeros(400, dtype=np.int64) if gaps is None else gaps
    stream = Stream(0, samples, gaps)
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, 12345, 14000), CarrierConfig()))
    later = config.with_carrier(0, enable=False)
    schedule = schedule_from([(5, config), (200, later), (260, config)])
    return stream, schedule, model_chain([stream, None], schedule, 700)


def test_stream_moves_only_on_active_strobes():
    gaps = np.zeros(400, dtype=np.int64)
    gaps[3] = 1
    stream, schedule, model = small_run(gaps)
    values, valid = model.x[0], model.accepted[0]
    assert not valid[:5].any()
    assert np.array_equal(values[0][5:8], stream.samples[:3].real)
    assert not valid[8] and valid[9] and values[0][9] == stream.samples[3].real
    # Carrier off from 200 to 259: the player holds its next sample until strobe 260
    assert not valid[200:260].any()
    assert values[0][260] == stream.samples[200 - 5 - 1].real
    assert model.underflow[0].sum() == 1 + (700 - 260 - (400 - 194))


def test_compare_accepts_the_model_and_rejects_a_shift():
    _, _, model = small_run()
    strobe0 = 2
    good = recording_from(model, strobe0, 100, 2000)
    assert compare_dac(good, model, strobe0) > 1000
    assert measure_latency(good, model, strobe0) == LATENCY
    late = recording_from(model, strobe0, 100, 2000, shift=1)
    with pytest.raises(DfeTestError):
        compare_dac(late, model, strobe0)
    assert measure_latency(late, model, strobe0) == LATENCY + 1


def test_compare_rejects_one_wrong_sample_and_stray_valid():
    _, _, model = small_run()
    bad = recording_from(model, 2, 100, 2000)
    bad.i1[900] += 1
    with pytest.raises(DfeTestError):
        compare_dac(bad, model, 2)
    early = recording_from(model, 2, 0, 2000)
    early.valid[10] = 1
    with pytest.raises(DfeTestError):
        compare_dac(early, model, 2)


def test_commit_timing_example():
    """The example of the configuration unit: commits in cycles 4 and 10 take strobes 2 and 235."""
    dfe = Dfe.__new__(Dfe)
    dfe.last_stamp = None
    assert dfe.expected_stamp(4) == 2
    dfe.last_stamp = 2
    assert dfe.expected_stamp(10) == 235
    # Two synchronizer flops and two reset tree stages after the edge that samples rst_n high
    assert CYCLE0 == 4


def test_register_header_parses():
    regs = regmap.registers()
    assert regs["CH_DPD_CTRL"].address(3) == 0x1350
    assert regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1, branch_en=0x81) == 0x8111
    assert regs["EVT_OUT_SAT"].fields["COUNT"].access == "WC"
    assert regs["ID"].read_only and not regs["IMP_STATUS"].read_only
    with pytest.raises(ValueError):
        regs["CH_CAR0_CTRL"].encode(bw_class=4)


def test_pair_packing_round_trip():
    rng = np.random.default_rng(2)
    i0, q0, i1, q1 = (rng.integers(-32768, 32768, 50) for _ in range(4))
    words = fixed.pack_pair(i0, q0, i1, q1)
    back = fixed.unpack_pair(words)
    assert all(np.array_equal(a, b) for a, b in zip(back, (i0, q0, i1, q1)))
