"""Checks of the coefficient manager model against the Adaptation and Adaptation engine specifications."""

import struct

import numpy as np
import pytest

from mtp_model import coef
from mtp_model.coef import Cause, CoefModel, End, Verdict

ORDERS = (5, 3, 2, 0, 2, 0, 0, 0)
# Length and ADAPT_JUDGE_SCATTER of the cases that test the noise term alone
NOISE_ONLY = (2048, 0.0)


def single(value):
    """Nearest single by the standard library, as an independent rounding."""
    return struct.unpack("<f", struct.pack("<f", value))[0]


def random_set(rng, count, scale=0.3):
    values = np.zeros((coef.MAX_COEFS, 2), dtype=np.float32)
    values[:count] = (rng.standard_normal((count, 2)) * scale).astype(np.float32)
    return values


# Arithmetic

def test_add_and_multiply_round_to_nearest():
    rng = np.random.default_rng(1)
    a = rng.standard_normal(2000).astype(np.float32) * np.float32(1e3)
    b = rng.standard_normal(2000).astype(np.float32)
    assert [coef.bits(v) for v in coef.fadd(a, b)] == [coef.bits(single(float(x) + float(y))) for x, y in zip(a, b)]
    assert [coef.bits(v) for v in coef.fmul(a, b)] == [coef.bits(single(float(x) * float(y))) for x, y in zip(a, b)]


def test_denormals_flush():
    tiny = np.float32(2.0**-127)
    assert coef.bits(coef.fadd(tiny, np.float32(0))) == 0
    assert coef.bits(coef.fmul(np.float32(2.0**-70), np.float32(-(2.0**-70)))) == 0x80000000
    assert coef.fadd(np.float32(2.0**-126), np.float32(0)) == np.float32(2.0**-126)
    # A denormal input is read as zero, so it cannot change a sum with a normal number.
    assert coef.fadd(np.float32(1.0), tiny) == np.float32(1.0)
    assert coef.bits(coef.fadd(np.float32(-0.0), np.float32(-0.0))) == 0x80000000
    assert coef.bits(coef.fadd(np.float32(1.5), np.float32(-1.5))) == 0


def test_overflow_and_f2i16():
    assert np.isinf(coef.fmul(np.float32(3e38), np.float32(2.0)))
    assert list(coef.f2i16([0.5, 1.5, 2.5, -0.5, -1.5, 40000.0, -40000.0, np.nan])) == [
        0, 2, 2, 0, -2, 32767, -32768, 0]


# Update and conversion

def test_identity_set_gives_unity_on_branch_zero():
    for orders in [(1, 0, 0, 0, 0, 0, 0, 0), ORDERS, (7, 7, 3, 0, 7, 0, 0, 0)]:
        lut = coef.lut_from_coefs(coef.identity_set(), orders)
        assert np.all(lut[0, :, 0] == 16384)
        assert np.all(lut[0, :, 1] == 0)
        assert np.all(lut[1:] == 0)


def test_known_polynomial_against_float64():
    rng = np.random.default_rng(2)
    coefs = random_set(rng, sum(ORDERS))
    lut = coef.lut_from_coefs(coefs, ORDERS)
    radius = np.arange(64) / 64.0
    start = 0
    for branch, order in enumerate(ORDERS):
        block = coefs[start : start + order].astype(np.float64)
        start += order
        values = block[:, 0] + 1j * block[:, 1]
        powers = range(order) if branch < 4 else range(1, order + 1)
        exact = sum(c * radius**p for c, p in zip(values, powers)) * 16384 if order else np.zeros(64)
        # Each Horner step rounds once on each operation, so a few units of the last place
        # of values near 1.0 are at most a fraction of one LUT step.
        assert np.max(np.abs(lut[branch, :, 0] - exact.real)) <= 1
        assert np.max(np.abs(lut[branch, :, 1] - exact.imag)) <= 1


def test_horner_order_of_operations():
    # With c = (1, 1, 1) on one memory branch, entry 63 is ((r + 1) * r + 1) computed in
    # single precision rail by rail.
    coefs = np.zeros((24, 2), dtype=np.float32)
    coefs[:3, 0] = [np.float32(1 / 3), np.float32(0.1), np.float32(0.7)]
    lut = coef.lut_from_coefs(coefs, (3, 0, 0, 0, 0, 0, 0, 0))
    r = single(63 / 64)
    acc = single(single(single(0.7) * r) + single(0.1))
    acc = single(single(acc * r) + single(1 / 3))
    assert lut[0, 63, 0] == int(np.rint(single(acc * 16384)))


def test_cross_branch_starts_at_power_one():
    coefs = np.zeros((24, 2), dtype=np.float32)
    coefs[0, 0] = 1.0
    coefs[1, 1] = 0.5
    lut = coef.lut_from_coefs(coefs, (1, 0, 0, 0, 1, 0, 0, 0))
    assert np.all(lut[4, :, 1] == np.rint(0.5 * np.arange(64) / 64 * 16384))
    assert np.all(lut[4, :, 0] == 0)


def test_damped_update():
    rng = np.random.default_rng(3)
    count = 12
    c = random_set(rng, count)
    delta = random_set(rng, count)
    delta[count:] = 5.0
    out = coef.damped_update(c, delta, 96, count)
    expected = [[single(float(c[i, r]) + single(0.75 * float(delta[i, r]))) for r in range(2)] for i in range(count)]
    assert np.array_equal(out[:count], np.array(expected, dtype=np.float32))
    assert np.all(out[count:] == 0)


# Judging

def baseline(model, nmse=0.01, sigma=0.0005):
    assert model.judge(0, nmse, sigma, *NOISE_ONLY) == Verdict.MEASURE
    assert model.judge(0, nmse * 1.1, sigma, *NOISE_ONLY) == Verdict.SOLVE
    assert model.chains[0].baseline.count == 2


def trial(model, mu=128):
    delta = np.zeros((24, 2), dtype=np.float32)
    delta[0, 0] = 0.01
    model.update(0, delta, mu, ORDERS)
    model.end(0, End.UPDATE)


def test_first_measurements():
    model = CoefModel()
    assert model.judge(0, 0.01, 0.001, *NOISE_ONLY) == Verdict.MEASURE
    # More than 1 dB apart: the newer one replaces the older
    assert model.judge(0, 0.02, 0.001, *NOISE_ONLY) == Verdict.MEASURE
    assert model.chains[0].measurement == np.float32(0.02)
    assert model.judge(0, 0.017, 0.001, *NOISE_ONLY) == Verdict.SOLVE
    mean = model.chains[0].baseline.mean()
    assert abs(mean - 0.0185) < 1e-7


def test_one_db_edge_of_the_baseline_pair():
    model = CoefModel()
    model.judge(0, 0.01, 0.001, *NOISE_ONLY)
    assert model.judge(0, float(np.float32(0.01) * coef.MEAN_LIMIT), 0.001, *NOISE_ONLY) == Verdict.SOLVE
    model = CoefModel()
    model.judge(0, 0.01, 0.001, *NOISE_ONLY)
    assert model.judge(0, 0.0126, 0.001, *NOISE_ONLY) == Verdict.MEASURE


def test_trial_accepted_rejected_and_undecided():
    model = CoefModel()
    baseline(model)
    trial(model)
    state = model.chains[0]
    assert state.active_bank == 1 and state.good_bank == 0
    assert model.judge(0, 0.001, 0.0001, *NOISE_ONLY) == Verdict.SOLVE
    assert state.good_bank == 1 and state.trial is None and state.baseline.count == 1

    model = CoefModel()
    baseline(model)
    trial(model)
    assert model.judge(0, 0.1, 0.0005, *NOISE_ONLY) == Verdict.ROLLBACK
    model.end(0, End.REJECT, Cause.ROLLBACK)
    state = model.chains[0]
    assert state.active_bank == 0 and state.trial is None and state.rejects == 1

    model = CoefModel()
    baseline(model, sigma=0.005)
    trial(model)
    for _ in range(7):
        assert model.judge(0, 0.0105, 0.005, *NOISE_ONLY) == Verdict.HOLD
        assert not model.chains[0].hold
    assert model.judge(0, 0.0105, 0.005, *NOISE_ONLY) == Verdict.HOLD
    state = model.chains[0]
    # Rolled back at the eighth capture, and with a baseline of two the chain goes on adapting
    assert not state.hold and state.trial is None and state.active_bank == state.good_bank == 0


def test_three_sigma_rule_on_the_mean():
    # B = 0.01 with VB = 2e-8 (sigma 2e-4 on each of two captures), one trial capture.
    # lim = 0.012589, var = sigma_t^2 + 1.585 * 2e-8; d = T - lim.
    for trial_nmse, sigma, verdict in [
        (0.0133, 0.0001, Verdict.ROLLBACK),
        (0.0133, 0.0003, Verdict.HOLD),
        (0.0119, 0.0001, Verdict.SOLVE),
        (0.0119, 0.0003, Verdict.HOLD),
    ]:
        model = CoefModel()
        model.judge(0, 0.01, 0.0002, *NOISE_ONLY)
        model.judge(0, 0.01, 0.0002, *NOISE_ONLY)
        trial(model)
        assert model.judge(0, trial_nmse, sigma, *NOISE_ONLY) == verdict, (trial_nmse, sigma)


def test_capture_variance_rounds_each_step():
    rng = np.random.default_rng(9)
    for length, scale in ((2048, 1.0), (4096, 0.5), (8192, 0.25)):
        for _ in range(300):
            x = single(float(rng.uniform(1e-4, 0.1)))
            sigma = single(float(rng.uniform(0.0, 1e-3)))
            c = single(float(rng.uniform(0.0, 0.5)))
            q = single(x * c)
            w = single(q * scale)
            expected = single(single(q * w) + single(sigma * sigma))
            assert coef.capture_variance(x, sigma, length, c) == np.float32(expected)


def test_scatter_reset_value_is_the_register_reset():
    assert coef.bits(coef.SCATTER_RESET) == 0x3E4CCCCD


def test_scatter_term_widens_the_three_sigma_rule():
    # B = 0.01 from two captures at sigma 0, so VB = 2e-6 * s with c = 0.2. A trial capture of
    # 0.0133 (d * d = 5e-7) holds at either length, where c = 0 rolls it back. 0.02 (d * d =
    # 5.5e-5) is rolled back at 8,192 (9 * var = 4.3e-5) and held at 2,048 (1.7e-4). A better
    # capture takes its scatter at its own level: 0.007 (d * d = 3.1e-5) holds at 2,048, where
    # 9 * var = 4.6e-5, and 0.005 (5.8e-5 against 3.8e-5) is accepted.
    for trial_nmse, length, c, verdict in [
        (0.0133, 2048, 0.0, Verdict.ROLLBACK),
        (0.0133, 2048, 0.2, Verdict.HOLD),
        (0.0133, 8192, 0.2, Verdict.HOLD),
        (0.02, 8192, 0.2, Verdict.ROLLBACK),
        (0.02, 2048, 0.2, Verdict.HOLD),
        (0.005, 2048, 0.2, Verdict.SOLVE),
        (0.007, 2048, 0.2, Verdict.HOLD),
    ]:
        model = CoefModel()
        model.judge(0, 0.01, 0.0, length, c)
        model.judge(0, 0.01, 0.0, length, c)
        trial(model)
        assert model.judge(0, trial_nmse, 0.0, length, c) == verdict, (trial_nmse, length, c)


def test_baseline_grows_only_while_no_trial_is_on_air():
    model = CoefModel()
    state = model.chains[0]
    values = [0.01, 0.011, 0.0105, 0.0098, 0.0102, 0.0107, 0.0099, 0.0101, 0.0103, 0.0104]
    assert model.judge(0, values[0], 0.0001, 4096, 0.2) == Verdict.MEASURE
    for x in values[1:]:
        assert model.judge(0, x, 0.0001, 4096, 0.2) == Verdict.SOLVE
    assert state.baseline.count == coef.MAX_BASELINE

    # S and V by the standard library, each capture at its own level
    def v(level):
        q = single(level * single(0.2))
        return single(single(q * single(q * 0.5)) + single(0.0001 * 0.0001))

    total = single(values[0] + values[1])
    variance = single(v(values[0]) + v(values[1]))
    for x in values[2 : coef.MAX_BASELINE]:
        total = single(total + x)
        variance = single(variance + v(x))
    assert state.baseline.total == np.float32(total) and state.baseline.variance_total == np.float32(variance)

    trial(model)
    assert model.judge(0, 0.0104, 0.0001, 4096, 0.2) == Verdict.HOLD
    assert state.baseline.count == coef.MAX_BASELINE and state.trial.count == 1


def test_capture_that_disagrees_with_the_baseline_starts_over():
    model = CoefModel()
    state = model.chains[0]
    baseline(model, sigma=0.0001)
    # B = 0.0105 with c = 0: e * e = 2.5e-5 against 9 * (1e-8 + 5e-9)
    assert model.judge(0, 0.0155, 0.0001, *NOISE_ONLY) == Verdict.MEASURE
    assert state.baseline is None and state.measurement == np.float32(0.0155)
    assert model.judge(0, 0.016, 0.0001, *NOISE_ONLY) == Verdict.SOLVE
    assert state.baseline.count == 2


def test_hold_needs_a_full_baseline():
    model = CoefModel()
    state = model.chains[0]
    assert model.judge(0, 0.01, 0.002, *NOISE_ONLY) == Verdict.MEASURE
    for _ in range(coef.MAX_BASELINE - 1):
        assert model.judge(0, 0.01, 0.002, *NOISE_ONLY) == Verdict.SOLVE
    assert state.baseline.count == coef.MAX_BASELINE
    trial(model)
    for _ in range(coef.MAX_TRIAL):
        assert model.judge(0, 0.0105, 0.005, *NOISE_ONLY) == Verdict.HOLD
    assert state.hold and state.trial is None and state.active_bank == state.good_bank == 0


def test_pa_fault_clears_the_baseline():
    model = CoefModel()
    baseline(model)
    trial(model)
    model.pa_fault(0)
    state = model.chains[0]
    assert state.baseline is None and state.measurement is None and state.trial is None


def test_baseline_takes_the_captures_after_a_rollback():
    model = CoefModel()
    baseline(model)
    trial(model)
    assert model.judge(0, 0.1, 0.0005, *NOISE_ONLY) == Verdict.ROLLBACK
    model.end(0, End.REJECT, Cause.ROLLBACK)
    assert model.judge(0, 0.0102, 0.0005, *NOISE_ONLY) == Verdict.SOLVE
    assert model.chains[0].baseline.count == 3


def test_non_finite_capture_is_rejected():
    model = CoefModel()
    assert model.judge(0, np.nan, 0.001, *NOISE_ONLY) == Verdict.CAPTURE
    assert model.judge(0, 0.01, np.inf, *NOISE_ONLY) == Verdict.CAPTURE
    assert model.chains[0].measurement is None


def test_three_rejects_freeze_with_last_good_bank():
    model = CoefModel()
    baseline(model)
    trial(model)
    assert model.chains[0].active_bank == 1
    model.end(0, End.REJECT, Cause.CAPTURE)
    model.end(0, End.REJECT, Cause.PIVOT)
    assert not model.chains[0].frozen
    model.end(0, End.ABORT)
    model.end(0, End.MEASURE)
    assert model.chains[0].rejects == 2
    model.end(0, End.REJECT, Cause.CONFIDENCE)
    state = model.chains[0]
    assert state.frozen and state.freeze_irq and state.active_bank == state.good_bank == 0
    assert state.reject_total == 3 and state.aborts == 1
    model.unfreeze(0)
    assert not state.frozen and state.rejects == 0


def test_update_clears_reject_count():
    model = CoefModel()
    baseline(model)
    model.end(0, End.REJECT, Cause.PIVOT)
    model.end(0, End.REJECT, Cause.PIVOT)
    trial(model)
    assert model.chains[0].rejects == 0


def test_transmit_change_clears_baseline_and_rolls_back():
    model = CoefModel()
    baseline(model)
    trial(model)
    model.tx_change(0)
    state = model.chains[0]
    assert state.baseline is None and state.measurement is None and state.trial is None
    assert state.active_bank == 0
    assert model.judge(0, 0.01, 0.001, *NOISE_ONLY) == Verdict.MEASURE


def test_update_uses_the_set_active_during_the_capture():
    model = CoefModel()
    baseline(model)
    delta = np.zeros((24, 2), dtype=np.float32)
    delta[1, 1] = 0.25
    first, _ = model.update(0, delta, 128, ORDERS)
    assert first[1, 1] == np.float32(0.25)
    model.end(0, End.UPDATE)
    assert model.judge(0, 0.001, 0.0001, *NOISE_ONLY) == Verdict.SOLVE
    second, lut = model.update(0, delta, 64, ORDERS)
    assert second[1, 1] == np.float32(0.375)
    assert model.chains[0].active_bank == 0
    assert np.array_equal(lut, coef.lut_from_coefs(second, ORDERS))


@pytest.mark.parametrize("orders, count", [((5, 3, 2, 0, 2, 0, 0, 0), 12), ((7, 7, 7, 3, 0, 0, 0, 0), 24)])
def test_layout(orders, count):
    slots = coef.layout(orders)
    assert len(slots) == count
    if orders[4]:
        assert slots[10] == (4, 1) and slots[11] == (4, 2)
