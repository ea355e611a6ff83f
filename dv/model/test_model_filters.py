"""Filter tables against their stated figures and against an equiripple design."""

import numpy as np
import pytest

from mtp_model import filters, tables

# One bit of coefficient precision
REMEZ_MARGIN_DB = 6.02


@pytest.mark.parametrize("bw_class", [0, 1, 2, 3])
def test_duc_figures(bw_class):
    table = tables.load()
    stated = table["duc_figures"][bw_class]
    taps = table["duc"][bw_class]
    passband, stopband = filters.duc_band_edges(stated["passband_mhz"])
    ripple, rejection = filters.response_figures(taps / 32768, filters.COMPOSITE_RATE_MHZ, passband, stopband, 3)

    assert np.array_equal(taps, taps[::-1])
    assert abs(ripple - stated["ripple_db"]) <= 0.0005 + 1e-9
    assert abs(rejection - stated["rejection_db"]) <= 0.05 + 1e-9

    reference = filters.remez_reference(54, filters.COMPOSITE_RATE_MHZ, passband, stopband, 3, ripple)
    _, reference_rejection = filters.response_figures(
        reference / 32768, filters.COMPOSITE_RATE_MHZ, passband, stopband, 3
    )
    assert rejection >= reference_rejection - REMEZ_MARGIN_DB, (rejection, reference_rejection)


def test_duc_phase_gains():
    """Each polyphase branch sums to unity, which gives the stated DC gain of three."""
    for taps in tables.load()["duc"]:
        for phase in range(3):
            assert abs(taps[phase::3].sum() - 32768) <= 600


def test_halfband_figures():
    table = tables.load()
    stated = table["hb_figures"]
    taps = table["hb"]
    assert taps[9] == 32768
    assert not np.delete(taps[1::2], 4).any()
    assert np.array_equal(taps, taps[::-1])

    passband, stopband = filters.hb_band_edges(stated["passband_mhz"])
    ripple, rejection = filters.response_figures(taps / 32768, filters.DAC_RATE_MHZ, passband, stopband, 2)
    assert abs(ripple - stated["ripple_db"]) <= 0.00005 + 1e-9
    assert abs(rejection - stated["rejection_db"]) <= 0.05 + 1e-9

    reference = filters.remez_reference(19, filters.DAC_RATE_MHZ, passband, stopband, 2, ripple)
    _, reference_rejection = filters.response_figures(reference / 32768, filters.DAC_RATE_MHZ, passband, stopband, 2)
    assert rejection >= reference_rejection - REMEZ_MARGIN_DB, (rejection, reference_rejection)


def test_nco_tables_follow_sine():
    table = tables.load()
    angle = np.arange(256) * np.pi / 2 / 256
    assert np.max(np.abs(table["sin"] - 32767 * np.sin(angle))) <= 1
    assert np.max(np.abs(table["cos"] - 32767 * np.cos(angle))) <= 1
    # KC and KS are the derivatives scaled to one table step in Q15 (128 * 32767 * pi / 512)
    slope = 128 * 32767 * np.pi / 512
    assert np.max(np.abs(table["kc"] - slope * np.cos(angle))) <= 0.5
    assert np.max(np.abs(table["ks"] - slope * np.sin(angle))) <= 0.5
