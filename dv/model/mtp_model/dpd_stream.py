"""Half-band filter and predistorter of one chain as a stream from reset, with LUT banks that change over time."""

from dataclasses import dataclass

import numpy as np

from . import transmit
from .config import DpdConfig


@dataclass
class UnitResult:
    """Pair stream of one run, indexed by composite sample n (rows are i0, q0, i1, q1)."""

    z: np.ndarray
    y: np.ndarray
    hb_sat: np.ndarray
    dpd_sat: np.ndarray


def _split_pairs(rail_i, rail_q):
    return np.stack([rail_i[0::2], rail_q[0::2], rail_i[1::2], rail_q[1::2]], axis=1)


def predistort_constant(z_i, z_q, config, lut):
    """Actuator output for the whole stream under one DpdConfig and one set of LUT banks."""
    count = len(z_i)
    sample_delay, envelope_delay = config.delays()
    sample_delay = np.repeat(np.asarray(sample_delay, dtype=np.int64)[:, None], count, axis=1)
    envelope_delay = np.repeat(np.asarray(envelope_delay, dtype=np.int64)[:, None], count, axis=1)
    bank = np.full(count, config.lut_bank, dtype=np.int64)
    branch_en = np.full(count, config.branch_en, dtype=np.int64)
    bypass = np.full(count, bool(config.bypass))
    return transmit.predistort(z_i, z_q, bank, branch_en, sample_delay, envelope_delay, bypass,
                               None if config.bypass else lut)


def run_unit(s_i, s_q, segments):
    """Pairs P[n] of composite samples s[0..N-1] taken from reset.

    segments: list of (n0, DpdConfig, lut) sorted by n0, the first with n0 = 0. Pairs n0 up
    to the next segment's n0 use that configuration, and lut holds both banks as they
    stand for that segment (bank, branch, entry, rail), or None in bypass.
    """
    z_i, z_q, hb_sat = transmit.halfband(np.asarray(s_i, dtype=np.int64), np.asarray(s_q, dtype=np.int64))
    count = len(s_i)
    y_i = np.zeros(2 * count, dtype=np.int64)
    y_q = np.zeros(2 * count, dtype=np.int64)
    saturated = np.zeros(2 * count, dtype=bool)
    bounds = [n0 for n0, _, _ in segments[1:]] + [count]
    for (n0, config, lut), n1 in zip(segments, bounds):
        if n1 <= n0:
            continue
        seg_i, seg_q, seg_sat = predistort_constant(z_i, z_q, config, lut)
        y_i[2 * n0:2 * n1] = seg_i[2 * n0:2 * n1]
        y_q[2 * n0:2 * n1] = seg_q[2 * n0:2 * n1]
        saturated[2 * n0:2 * n1] = seg_sat[2 * n0:2 * n1]
    return UnitResult(
        z=_split_pairs(z_i, z_q),
        y=_split_pairs(y_i, y_q),
        hb_sat=hb_sat.astype(np.int64),
        dpd_sat=saturated[0::2].astype(np.int64) + saturated[1::2].astype(np.int64),
    )


def reset_config():
    """Predistorter slice after reset: bypass, bank 0, no branch."""
    return DpdConfig(bypass=True, lut_bank=0, branch_en=0)


__all__ = ["UnitResult", "predistort_constant", "reset_config", "run_unit"]
