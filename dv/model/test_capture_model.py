"""Checks of the capture-side model against the examples and rules of the specification."""

import numpy as np
import pytest

from mtp_model import capture, export, loopback, observation
from mtp_model.observation import Feedback, ObsConfig


def constant_feedback(clocks, i=0, q=0, valid=True):
    ones = np.ones(clocks, dtype=np.int64)
    return Feedback(i * ones, q * ones, i * ones, q * ones, np.full(clocks, valid))


# DC removal

def test_dc_example_from_the_specification():
    rails = observation.dc_remove(constant_feedback(3, i=800), shift=4)
    y0, y1 = rails["i"]
    assert y0.tolist()[:2] == [800, 750] and y1.tolist()[:2] == [800, 750]
    assert rails["q"][0].tolist() == [0, 0, 0]


def test_dc_converges_on_a_constant_offset():
    rails = observation.dc_remove(constant_feedback(2000, i=-1234, q=777), shift=3)
    assert abs(rails["i"][0][-1]) <= 1 and abs(rails["q"][1][-1]) <= 1


def test_dc_holds_on_drops_and_settle_and_clears_on_shift_zero():
    feedback = constant_feedback(8, i=800)
    feedback.valid[1] = False
    hold = np.zeros(8, dtype=bool)
    hold[2] = True
    shift = np.array([4, 4, 4, 4, 0, 4, 4, 4])
    y0, _ = observation.dc_remove(feedback, shift=shift, hold=hold)["i"]
    # The state moves after clocks 0 and 3 only, and shift 0 clears it.
    assert y0.tolist()[:5] == [800, 750, 750, 750, 800]
    assert y0[5] == 800 and y0[6] == 750


def test_dc_clear_at_a_chain_switch():
    feedback = constant_feedback(4, i=800)
    clear = np.array([False, True, False, False])
    y0, _ = observation.dc_remove(feedback, shift=4, clear=clear)["i"]
    assert y0.tolist() == [800, 750, 800, 750]


def test_dc_output_saturates_at_14_bits():
    feedback = constant_feedback(3, i=8191)
    feedback.i0[1:] = -8192
    feedback.i1[1:] = -8192
    y0, _ = observation.dc_remove(feedback, shift=1)["i"]
    assert y0[1] == -8192


# Marks and words

def test_feedback_word_marks():
    raw_i = np.array([100, 8191, 5, -8192, 0])
    raw_q = np.array([-3, 0, -8192, 7, 0])
    dropped = np.array([False, False, False, False, True])
    words, saturated = observation.feedback_words(raw_i, raw_q, dropped, raw_i, raw_q)
    assert saturated.tolist() == [False, True, True, True, False]
    assert words[0] == ((-3 * 4) & 0xFFFF) << 16 | (100 * 4)
    assert words[1] == (8191 * 4 | 1)
    assert words[2] == ((-8192 * 4) & 0xFFFF) << 16 | (5 * 4 | 1)
    assert words[4] == 0x0000_0002


def test_reference_words_pack_q_over_i():
    assert observation.reference_words([-1], [2]).tolist() == [0x0002_FFFF]


# Screening

def screen_case(raw_i, raw_q, dropped, config, ref_i=None, ref_q=None):
    raw_i, raw_q, dropped = (np.asarray(x) for x in (raw_i, raw_q, dropped))
    ref_i = raw_i * 4 if ref_i is None else np.asarray(ref_i)
    ref_q = raw_q * 4 if ref_q is None else np.asarray(ref_q)
    _, saturated = observation.feedback_words(raw_i, raw_q, dropped, raw_i, raw_q)
    return observation.screen(ref_i, ref_q, raw_i, raw_q, dropped, raw_i, raw_q, saturated, config)


def test_power_ratio_bounds_are_inclusive():
    # Feedback rails times four equal the reference, so F = 16 * 4096 * P_y = 4096 * R.
    raw_i, raw_q = np.array([10, -20, 30, 5]), np.array([1, 2, 3, 4])
    dropped = np.zeros(4, dtype=bool)
    exact = ObsConfig(flat_len=10, ratio_lo=4096, ratio_hi=4096)
    result = screen_case(raw_i, raw_q, dropped, exact)
    assert result.fb_power * 4096 == 4096 * result.ref_power and result.ratio_ok and not result.fail
    assert screen_case(raw_i, raw_q, dropped, ObsConfig(flat_len=10, ratio_lo=4097, ratio_hi=8000)).fail
    assert screen_case(raw_i, raw_q, dropped, ObsConfig(flat_len=10, ratio_lo=0, ratio_hi=4095)).fail


def test_counts_limits_and_dropped_power():
    raw_i = np.array([8191, 3, 0, 4, 5, 6])
    raw_q = np.array([0, 3, 0, 4, -8192, 6])
    dropped = np.array([False, False, True, False, False, False])
    config = ObsConfig(flat_len=10, ratio_lo=0, ratio_hi=0xFFFF, sat_limit=2, drop_limit=1)
    result = screen_case(raw_i, raw_q, dropped, config)
    assert (result.sat_count, result.drop_count) == (2, 1) and not result.fail
    assert result.fb_power == 16 * int(np.sum(np.where(dropped, 0, raw_i**2 + raw_q**2)))
    assert screen_case(raw_i, raw_q, dropped, ObsConfig(flat_len=10, ratio_hi=0xFFFF, sat_limit=1,
                                                        drop_limit=1)).fail
    assert screen_case(raw_i, raw_q, dropped, ObsConfig(flat_len=10, ratio_hi=0xFFFF, sat_limit=2)).fail


def test_flatline_runs():
    raw_i = np.array([1, 1, 1, 2, 2, 2, 2])
    raw_q = np.zeros(7, dtype=np.int64)
    dropped = np.zeros(7, dtype=bool)
    assert observation.flatline(raw_i, raw_q, dropped, 3)
    assert not observation.flatline(raw_i, raw_q, dropped, 4)
    dropped[4] = True
    assert not observation.flatline(raw_i, raw_q, dropped, 3)
    # At the reset value flat_len = 0 any undropped sample is a flatline.
    assert observation.flatline(np.array([5]), np.array([6]), np.array([False]), 0)
    assert not observation.flatline(np.array([5]), np.array([6]), np.array([True]), 0)


# Memory layout and slots

def test_layout_example_from_the_specification():
    assert capture.sample_location(capture.FB, 1, 1, 100) == (1548, 128)
    assert [capture.length(code) for code in range(4)] == [2048, 4096, 8192, 8192]
    assert [capture.slot_count(code) for code in range(3)] == [4, 2, 1]


def test_pack_words_puts_sample_zero_low():
    words = capture.pack_words(np.arange(16))
    assert words[0] & 0xFFFFFFFF == 0 and words[0] >> 224 == 7 and words[1] >> 224 == 15


def test_discard_stops_pushes():
    # Word w is pushed only when 4w + 6 <= m.
    assert [capture.pushed_words_before_discard(m) for m in (0, 5, 6, 9, 10, 1023)] == [0, 0, 1, 1, 2, 255]
    assert capture.push_cycles(1101, 0)[:2].tolist() == [1109, 1113]


def test_length_change_waits_for_every_slot():
    table = capture.SlotTable()
    for _ in range(4):
        table.cycle(0, alloc=True)
    for slot in range(4):
        table.cycle(0, cap_end=(slot, True))
    for slot in range(3):
        table.cycle(2, hold_release=slot)
    assert table.free_map == 0b0111 and table.eff_len == 0
    table.cycle(2, hold_release=3)
    assert table.eff_len == 0
    table.cycle(2)
    assert table.eff_len == 2 and table.free_map == 0b0001


def test_export_keeps_a_released_slot_and_allocation_blocks_the_change():
    table = capture.SlotTable()
    table.cycle(0, alloc=True)
    table.cycle(0, cap_end=(0, True))
    _, _, ok = table.cycle(1, hold_release=0, exp_acquire=0)
    assert ok and not table.free(0)
    table.cycle(1, exp_release=0)
    table.cycle(1, alloc=True)
    assert table.eff_len == 0 and table.capture[0]
    with pytest.raises(ValueError):
        table.cycle(1, exp_release=0)


def test_release_and_keep_in_one_cycle_leave_the_slot_held():
    table = capture.SlotTable()
    table.cycle(0, alloc=True)
    table.cycle(0, cap_end=(0, True), hold_release=0)
    assert table.holder[0]


def test_window_starts():
    starts = capture.window_starts(np.full(1000, 256))
    assert starts.tolist() == [0, 256, 512, 768]
    # A shorter setting ends a window that has already run past it at once.
    settings = np.concatenate([np.full(300, 4096), np.full(600, 256)])
    assert capture.window_starts(settings).tolist() == [0, 301, 557, 813]
    assert capture.window_length(0) == 256 and capture.window_length(8191) == 4096


# Export and import layout

def test_burst_example_from_the_specification():
    bursts = export.bursts(0x1_0000_0F40, 1024)
    assert bursts[0] == (0x1_0000_0F40, 12)
    assert bursts[1] == (0x1_0000_1000, 16) and len(bursts) == 65
    assert all(beats == 16 for _, beats in bursts[1:-1])
    assert bursts[-1] == (0x1_0000_4F00, 4)
    assert sum(beats for _, beats in bursts) == 1024


def test_bursts_never_cross_4k():
    rng = np.random.default_rng(3)
    for _ in range(200):
        address = int(rng.integers(0, 1 << 40))
        beats = int(rng.integers(1, 3000))
        for start, count in export.bursts(address, beats):
            assert 1 <= count <= 16 and start // 4096 == (start + 16 * count - 1) // 4096
        assert export.bursts(address, beats)[0][0] == address & ~15


def test_export_image_places_the_second_region_after_4n_bytes():
    ref = np.arange(2048)
    fb = 0x10000 + np.arange(2048)
    image = export.export_image(ref, fb)
    assert len(image) == 2 * 4 * 2048 == 16 * export.export_beats(0, True, True)
    words = export.words_from_image(image)
    assert words[5] == 5 and words[2048 + 7] == 0x10007
    beats = export.beat_data(image)
    assert beats[0] & 0xFFFFFFFF == 0 and beats[1] & 0xFFFFFFFF == 4


def test_lut_table_layout():
    rng = np.random.default_rng(4)
    bank = rng.integers(-32768, 32768, size=(8, 64, 2))
    table = export.lut_table_bytes(bank)
    assert len(table) == export.LUT_TABLE_BYTES
    beat = int.from_bytes(table[17 * 16:18 * 16], "little")
    assert beat & 0xFFFF == bank[1, 4, 0] & 0xFFFF and (beat >> 16) & 0xFFFF == bank[1, 4, 1] & 0xFFFF
    assert np.array_equal(export.lut_from_table(table), bank)
    writes = export.lut_writes(table)
    assert writes[65][:2] == (1, 1) and len(writes) == 512
    lut = export.apply_import(np.zeros((2, 8, 64, 2), dtype=np.int64), 1, table)
    assert np.array_equal(lut[1], bank) and not lut[0].any()


# Harness loopback

def test_loopback_matches_a_sample_by_sample_computation():
    rng = np.random.default_rng(5)
    clocks = 300
    source_i = rng.integers(-32768, 32768, 2 * clocks)
    source_q = rng.integers(-32768, 32768, 2 * clocks)
    noise = rng.integers(-40, 41, size=(7, 4))
    drops = np.zeros(11, dtype=bool)
    drops[3] = True
    gain, shift, delay, start = complex(20000, -9000), 16, 37, 5
    result = loopback.loopback(source_i, source_q, delay, gain, shift, start, noise=noise, drops=drops)
    for t in range(clocks):
        dropped = drops[(t - start) % 11]
        assert result.valid[t] == (not dropped)
        for lane in range(2):
            j = 2 * t + lane - delay
            xi, xq = (int(source_i[j]), int(source_q[j])) if j >= 0 else (0, 0)
            pi = xi * 20000 - xq * -9000
            pq = xi * -9000 + xq * 20000
            row = noise[(t - start) % 7]
            ri = min(max(((pi + (1 << 15)) >> 16) + int(row[2 * lane]), -8192), 8191)
            rq = min(max(((pq + (1 << 15)) >> 16) + int(row[2 * lane + 1]), -8192), 8191)
            got_i = (result.i0, result.i1)[lane][t]
            got_q = (result.q0, result.q1)[lane][t]
            assert (got_i, got_q) == ((0, 0) if dropped else (ri, rq))


def test_full_scale_lands_on_14_bits():
    result = loopback.loopback(np.array([32767, -32768]), np.array([0, 0]), 0, 16384, 16, 0)
    assert (result.i0[0], result.i1[0]) == (8191, -8192)


def test_capture_of_a_window():
    clocks = 64
    feedback = constant_feedback(clocks, i=100, q=-50)
    feedback.valid[10] = False
    rails = observation.dc_remove(feedback, shift=0)
    config = ObsConfig(flat_len=1000, drop_limit=2, ratio_lo=0, ratio_hi=0xFFFF)
    ref_i = np.full(2 * clocks, 400)
    ref_q = np.full(2 * clocks, -200)
    result = observation.capture(ref_i, ref_q, feedback, rails, config)
    assert result.length == 128 and result.screening.drop_count == 2 and not result.screening.fail
    assert result.fb_words[20] == 2 and result.fb_words[0] == ((-200) & 0xFFFF) << 16 | 400


def small_chain():
    from mtp_model import CarrierConfig, ChainConfig, Schedule, run_chain, stimulus

    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, 0, 16384), CarrierConfig()))
    samples = stimulus.random_samples(8, 300)
    schedule = Schedule([(0, ChainConfig()), (10, config)])
    padded = np.concatenate([np.zeros(10), samples])
    return run_chain([padded, np.zeros(len(padded))], schedule)


def test_dac_source_follows_latency_valid_and_selection():
    model = small_chain()
    strobe0, latency = 2, 688
    first = strobe0 + latency + 25
    i, q = loopback.dac_source(model, strobe0, first, 50)
    assert i[0] == 0 and i[10] == model.dac_i[2 * 30] and q[11] == model.dac_q[2 * 30 + 1]
    i, _ = loopback.dac_source(model, strobe0, first + 10, 4)
    assert i[0] == model.dac_i[2 * 35] and model.dac_valid[35]
    selected = np.zeros(4, dtype=bool)
    i, _ = loopback.dac_source(model, strobe0, first + 10, 4, selected)
    assert not i.any()


def test_reference_pairs_take_the_predistorter_input():
    model = small_chain()
    i, q, index = loopback.reference_pairs(model, 2, 2 + 648 + 40, 8, 648)
    assert index.tolist() == list(range(40, 48))
    assert i[0] == model.z_i[80] and q[1] == model.z_q[81] and i[15] == model.z_i[95]
    with pytest.raises(ValueError):
        loopback.reference_pairs(model, 2, 2 + 648 + len(model.z_i), 8, 648)
