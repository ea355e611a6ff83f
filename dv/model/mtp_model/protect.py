"""Output-stage ramp gain, power detectors and PA fault latch, clock by clock."""

from dataclasses import dataclass

import numpy as np

from . import fixed
from .transmit import LATENCY

UNITY = 16384
FALL_STEP = 4096
LATCH_TO_RAMP = 3
AVERAGE_DELAY = 1
CAUSES = ("pin", "peak", "average")
PIN, PEAK, AVERAGE = range(3)


@dataclass(frozen=True)
class ProtectConfig:
    """Output protection fields of one chain's configuration."""

    ramp_step: int = 0
    protect_enable: bool = False
    avg_window_log2: int = 0
    avg_threshold: int = 0
    peak_threshold: int = 0


@dataclass
class ProtectResult:
    """Per clock t from reset, with pair t - 688 at the DAC port."""

    ramp: np.ndarray
    pa_en: np.ndarray
    latch: np.ndarray
    bits: np.ndarray
    irq: np.ndarray
    power: np.ndarray
    peak_event: np.ndarray
    average_event: np.ndarray
    dac_valid: np.ndarray
    pairs: np.ndarray


def power(i, q):
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    return i * i + q * q


def apply_ramp(y1, ramp):
    """y = round(y1 * R, 14) per rail, with y1 of shape (clocks, 4) and R per clock."""
    return fixed.rnd(np.asarray(y1, dtype=np.int64) * np.asarray(ramp, dtype=np.int64)[:, None], 14)


def run_protect(y1, enabled, settings, pin_edge=None, clear=None):
    """Ramp, detectors and latch of one chain over clocks 0..T-1.

    y1: (T, 4) pairs (i0, q0, i1, q1) at the DAC port before the ramp, zero where disabled.
    enabled: chain enable of the pair at the DAC port. settings: a dict of per-clock arrays
    ramp_step, protect_enable, avg_window_log2, avg_threshold and peak_threshold, each of the
    pair at the DAC port. pin_edge[s]: pin level at the rising edge that starts clock s.
    clear[t]: clear pulse at the output stage.
    """
    y1 = np.asarray(y1, dtype=np.int64)
    clocks = len(y1)
    enabled = np.asarray(enabled, dtype=bool)
    pin_edge = np.zeros(clocks, dtype=bool) if pin_edge is None else np.asarray(pin_edge, dtype=bool)
    clear = np.zeros(clocks, dtype=bool) if clear is None else np.asarray(clear, dtype=bool)
    step = np.asarray(settings["ramp_step"], dtype=np.int64)
    protect = np.asarray(settings["protect_enable"], dtype=bool)
    window = np.asarray(settings["avg_window_log2"], dtype=np.int64)
    average_threshold = np.asarray(settings["avg_threshold"], dtype=np.int64)
    peak_threshold = np.asarray(settings["peak_threshold"], dtype=np.int64)

    # Detectors
    p = np.stack([power(y1[:, 0], y1[:, 1]), power(y1[:, 2], y1[:, 3])], axis=1)
    peak_event = protect & np.any(p > peak_threshold[:, None], axis=1)
    average_event = np.zeros(clocks, dtype=bool)
    pair_power = p.sum(axis=1)
    block_sum = 0
    for t in range(clocks):
        block_sum += int(pair_power[t])
        length = 1 << int(window[t])
        if t % length == length - 1:
            average_event[t] = bool(protect[t]) and (block_sum >> (int(window[t]) + 1)) > int(average_threshold[t])
            block_sum = 0

    # Causes of each clock
    cause = np.zeros((clocks, 3), dtype=bool)
    synchronized = np.asarray(pin_edge, dtype=bool).copy()
    # The synchronizer flops are still in reset at the edge that starts clock 0.
    synchronized[0] = False
    cause[1:, PIN] = synchronized[:-1]
    cause[:, PEAK] = peak_event
    cause[AVERAGE_DELAY:, AVERAGE] = average_event[:-AVERAGE_DELAY]

    # Latch and interrupt
    bits = np.zeros((clocks, 3), dtype=bool)
    irq = np.zeros(clocks, dtype=bool)
    for t in range(clocks - 1):
        bits[t + 1] = cause[t] | (bits[t] & ~clear[t])
        irq[t + 1] = cause[t].any() and (not bits[t].any() or bool(clear[t]))
    latch = bits.any(axis=1)

    # Ramp gain
    ramp = np.zeros(clocks, dtype=np.int64)
    previous = 0
    for t in range(clocks):
        falling = t >= LATCH_TO_RAMP and latch[t - LATCH_TO_RAMP]
        if not enabled[t]:
            value = 0
        elif falling:
            value = max(previous - FALL_STEP, 0)
        elif step[t] == 0:
            value = UNITY
        else:
            value = min(previous + int(step[t]), UNITY)
        ramp[t] = value
        previous = value

    pairs = apply_ramp(y1, ramp)
    return ProtectResult(
        ramp=ramp,
        pa_en=enabled & (ramp > 0),
        latch=latch,
        bits=bits,
        irq=irq,
        power=p,
        peak_event=peak_event,
        average_event=average_event,
        dac_valid=enabled,
        pairs=pairs,
    )


def settings_per_pair(schedule, pairs):
    """Per-pair settings arrays from a Schedule whose entries are ProtectConfig."""
    segments = schedule.segment_of_sample(np.arange(pairs))
    return {
        name: schedule.field(lambda config, name=name: int(getattr(config, name)), segments)
        for name in ("ramp_step", "protect_enable", "avg_window_log2", "avg_threshold", "peak_threshold")
    }


def at_clocks(chain, protect_schedule, clocks, latency=LATENCY):
    """y1, enable and settings of the pair at the DAC port in clocks 0..clocks-1.

    chain is a ChainResult whose DAC pairs are y1 (the output gain applied, zero where the
    chain is disabled). Clocks before pair 0 reaches the DAC port carry zero pairs under the
    reset configuration, and clocks past the modelled pairs are not allowed.
    """
    count = len(chain.pairs)
    if clocks > latency + count:
        raise ValueError(f"{clocks} clocks need {clocks - latency} pairs, the chain result has {count}")
    pairs = max(clocks - latency, 0)
    y1 = np.zeros((clocks, 4), dtype=np.int64)
    enabled = np.zeros(clocks, dtype=bool)
    y1[latency:] = chain.pairs[:pairs]
    enabled[latency:] = chain.dac_valid[:pairs]
    per_pair = settings_per_pair(protect_schedule, pairs)
    settings = {}
    for name, values in per_pair.items():
        reset_value = int(getattr(ProtectConfig(), name))
        settings[name] = np.concatenate([np.full(clocks - pairs, reset_value, dtype=np.int64), values])
    return y1, enabled, settings
