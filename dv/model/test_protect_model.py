"""Checks of the output protection model against the Transmit path specification."""

import numpy as np

from mtp_model import CarrierConfig, ChainConfig, Schedule, run_chain, stimulus
from mtp_model.protect import PEAK, PIN, AVERAGE, UNITY, ProtectConfig, at_clocks, run_protect

CLOCKS = 3000


def flat_settings(clocks=CLOCKS, **values):
    settings = {name: np.zeros(clocks, dtype=np.int64) for name in
                ("ramp_step", "protect_enable", "avg_window_log2", "avg_threshold", "peak_threshold")}
    for name, value in values.items():
        settings[name][:] = value
    return settings


def constant_pairs(value, clocks=CLOCKS):
    return np.full((clocks, 4), value, dtype=np.int64)


def first(mask, start=0):
    hits = np.flatnonzero(np.asarray(mask)[start:])
    return start + int(hits[0]) if len(hits) else None


# Ramp

def test_unity_ramp_passes_y1_exactly():
    rng = np.random.default_rng(1)
    y1 = rng.integers(-32768, 32768, size=(CLOCKS, 4))
    result = run_protect(y1, np.ones(CLOCKS, dtype=bool), flat_settings())
    assert np.all(result.ramp == UNITY)
    assert np.array_equal(result.pairs, y1)
    assert result.pa_en.all()


def test_ramp_rounding_of_negative_samples():
    y1 = np.array([[-3, 3, -32768, 32767]] * 4)
    settings = flat_settings(4, ramp_step=8192)
    result = run_protect(y1, np.ones(4, dtype=bool), settings)
    assert result.ramp.tolist() == [8192, 16384, 16384, 16384]
    # round(-3 / 2) = -1 and round(3 / 2) = 2 with round half up
    assert result.pairs[0].tolist() == [-1, 2, -16384, 16384]


def test_specification_example():
    """ramp_step 256 reaches unity in 64 clocks, a peak in clock 1000 zeroes R by 1007."""
    enabled = np.zeros(CLOCKS, dtype=bool)
    enabled[100:] = True
    y1 = constant_pairs(1000)
    y1[1000] = [30000, 0, 0, 0]
    settings = flat_settings(ramp_step=256, protect_enable=1, peak_threshold=20000 ** 2,
                             avg_threshold=2 ** 31, avg_window_log2=4)
    result = run_protect(y1, enabled, settings)
    assert result.ramp[99] == 0 and result.ramp[100] == 256
    assert first(result.ramp == UNITY) == 100 + 63
    assert result.ramp[1003] == UNITY
    assert result.ramp[1004:1008].tolist() == [12288, 8192, 4096, 0]
    assert first(~result.pa_en, 100) == 1007
    assert not result.ramp[1007:].any() and not result.pa_en[1007:].any()
    assert result.latch[1001] and not result.latch[1000]
    assert result.bits[1001].tolist() == [False, True, False]
    assert np.flatnonzero(result.irq).tolist() == [1001]


def test_disabled_chain_holds_ramp_at_zero_and_restarts():
    enabled = np.ones(CLOCKS, dtype=bool)
    enabled[500:600] = False
    result = run_protect(constant_pairs(100), enabled, flat_settings(ramp_step=1000))
    assert not result.ramp[500:600].any() and not result.pa_en[500:600].any()
    assert result.ramp[600] == 1000 and result.ramp[616] == UNITY
    assert np.all(result.dac_valid == enabled)


# Bounds of the specification's timing table

def test_timing_table_and_bound():
    enabled = np.ones(CLOCKS, dtype=bool)
    settings = flat_settings(protect_enable=1, peak_threshold=2 ** 32 - 1, avg_threshold=2 ** 32 - 1)

    # Peak: pair at the DAC port in t0, which left the predistorter in t0 - 8
    t0 = 1200
    y1 = constant_pairs(10)
    y1[t0, 2] = 200
    peak = run_protect(y1, enabled, {**settings, "peak_threshold": np.full(CLOCKS, 200 ** 2 - 1)})
    assert first(peak.ramp < UNITY) == t0 + 4
    assert first(peak.ramp == 0) == t0 + 7
    assert t0 + 7 - (t0 - 8) <= 16

    # Average: block of 16 clocks ending in t0 = 1215
    t0 = 1215
    y1 = constant_pairs(10)
    y1[t0 - 15:t0 + 1] = 100
    average = run_protect(y1, enabled, {**settings, "avg_window_log2": np.full(CLOCKS, 4),
                                        "avg_threshold": np.full(CLOCKS, 2 * 100 ** 2 - 1)})
    assert np.flatnonzero(average.average_event).tolist() == [t0]
    assert first(average.ramp < UNITY) == t0 + 5
    assert first(average.ramp == 0) == t0 + 8
    assert t0 + 8 - (t0 - 8) <= 16

    # Pin high from the edge that starts clock s, so it changed in clock s - 1
    s = 1300
    pin = np.zeros(CLOCKS, dtype=bool)
    pin[s:] = True
    fault = run_protect(constant_pairs(10), enabled, flat_settings(), pin_edge=pin)
    assert first(fault.ramp < UNITY) == s + 5
    assert first(fault.ramp == 0) == s + 8
    assert s + 8 - (s - 1) <= 16
    assert fault.bits[s + 2].tolist() == [True, False, False] and not fault.latch[s + 1]


def test_pin_cause_ignores_protect_enable_and_reset_edge():
    pin = np.ones(100, dtype=bool)
    result = run_protect(constant_pairs(0, 100), np.ones(100, dtype=bool), flat_settings(100), pin_edge=pin)
    # The edge that starts clock 0 is still in reset, so the first cause is in clock 2.
    assert first(result.latch) == 3
    assert result.bits[3].tolist() == [True, False, False]


# Latch and clear

def test_fault_is_sticky_until_clear_and_ramps_up_after():
    enabled = np.ones(CLOCKS, dtype=bool)
    pin = np.zeros(CLOCKS, dtype=bool)
    pin[1000:1100] = True
    clear = np.zeros(CLOCKS, dtype=bool)
    clear[1050] = True   # pin still high: relatches
    clear[1500] = True   # pin low: clears
    result = run_protect(constant_pairs(10), enabled, flat_settings(ramp_step=512), pin_edge=pin, clear=clear)
    assert result.latch[1002:1501].all()
    assert not result.latch[1501]
    assert result.ramp[1503] == 0 and result.ramp[1504] == 512
    assert result.ramp[1504 + 31] == UNITY
    assert np.flatnonzero(result.irq).tolist() == [1002, 1051]


def test_clear_with_detector_still_tripping_relatches():
    enabled = np.ones(CLOCKS, dtype=bool)
    y1 = constant_pairs(300)
    clear = np.zeros(CLOCKS, dtype=bool)
    clear[800] = True
    result = run_protect(y1, enabled, flat_settings(protect_enable=1, peak_threshold=1000,
                                                    avg_threshold=2 ** 32 - 1), clear=clear)
    assert result.latch[1:].all()
    assert result.irq[801]
    assert not result.ramp[20:].any()


def test_clear_in_quiet_clock_only_clears_that_cause():
    y1 = constant_pairs(10)
    y1[1000] = [0, 0, 300, 0]
    pin = np.zeros(CLOCKS, dtype=bool)
    pin[1200:] = True
    clear = np.zeros(CLOCKS, dtype=bool)
    clear[1100] = True
    result = run_protect(y1, np.ones(CLOCKS, dtype=bool),
                         flat_settings(protect_enable=1, peak_threshold=200 ** 2, avg_threshold=2 ** 32 - 1),
                         pin_edge=pin, clear=clear)
    assert result.bits[1100].tolist() == [False, True, False]
    assert not result.latch[1101:1202].any()
    assert result.bits[1202].tolist() == [True, False, False]


# Detectors

def test_peak_threshold_is_strict_and_either_sample_counts():
    y1 = constant_pairs(0, 10)
    y1[3] = [3, 4, 0, 0]
    y1[6] = [0, 0, 4, 4]
    result = run_protect(y1, np.ones(10, dtype=bool), flat_settings(10, protect_enable=1, peak_threshold=25,
                                                                     avg_threshold=2 ** 32 - 1))
    assert np.flatnonzero(result.peak_event).tolist() == [6]
    off = run_protect(y1, np.ones(10, dtype=bool), flat_settings(10, peak_threshold=0))
    assert not off.peak_event.any() and not off.latch.any()


def test_average_matches_block_mean():
    clocks = 2048
    rng = np.random.default_rng(7)
    y1 = rng.integers(-20000, 20000, size=(clocks, 4))
    window = 5
    p = y1.astype(np.float64) ** 2
    sample_power = np.stack([p[:, 0] + p[:, 1], p[:, 2] + p[:, 3]], axis=1)
    means = np.floor(sample_power.reshape(-1, 1 << window, 2).mean(axis=(1, 2))).astype(np.int64)
    threshold = int(np.median(means))
    result = run_protect(y1, np.ones(clocks, dtype=bool),
                         flat_settings(clocks, protect_enable=1, avg_window_log2=window, avg_threshold=threshold,
                                       peak_threshold=2 ** 32 - 1))
    block_ends = np.arange((1 << window) - 1, clocks, 1 << window)
    assert np.array_equal(np.flatnonzero(result.average_event), block_ends[means > threshold])


def test_window_change_runs_from_previous_block_end():
    clocks = 200
    window = np.full(clocks, 3)
    window[100:] = 5
    y1 = constant_pairs(0, clocks)
    y1[96:128, 0] = 100
    settings = flat_settings(clocks, protect_enable=1, avg_threshold=0, peak_threshold=2 ** 32 - 1)
    settings["avg_window_log2"] = window
    result = run_protect(y1, np.ones(clocks, dtype=bool), settings)
    # Blocks of 8 end at 95, then the first block of 32 runs 96..127 and holds 32 pairs of
    # power 10^4 in sample 0 only, so S >> 6 = 5000.
    ends = np.flatnonzero(result.average_event)
    assert ends.tolist() == [127]


# Model chain to clocks

def test_at_clocks_places_pairs_after_the_latency():
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, stimulus.fcw_for(10e6), 14000), CarrierConfig()))
    samples = stimulus.nr_carrier(5, backoff_db=15.0)[:400]
    chain = run_chain([samples, np.zeros(400)], Schedule([(0, ChainConfig()), (10, config)]))
    protect = Schedule([(0, ProtectConfig()), (10, ProtectConfig(ramp_step=100))])
    clocks = 688 + 1000
    y1, enabled, settings = at_clocks(chain, protect, clocks)
    assert not enabled[:688 + 30].any() and enabled[688 + 30:].all()
    assert not y1[:688 + 30].any()
    assert np.array_equal(y1[688:], chain.pairs[:1000])
    assert settings["ramp_step"][688 + 29] == 0 and settings["ramp_step"][688 + 30] == 100
    result = run_protect(y1, enabled, settings)
    assert result.ramp[688 + 30] == 100
    assert np.array_equal(result.pairs[688 + 30 + 164:], y1[688 + 30 + 164:])
