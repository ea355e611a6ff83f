"""The testbench's observation receiver in loopback mode, clock by clock."""

import numpy as np

from .observation import RAW_MAX, RAW_MIN, Feedback


def dac_source(model, strobe0, first, clocks, selected=None):
    """DAC samples (I, Q) of one chain per clock from clock first, two per clock.

    Pair n of the transmit model is on the DAC port in clock strobe0 + LATENCY + n. Clocks
    where the chain's dac_valid is low, or where selected (one flag per clock) is false,
    give zero, as the loopback takes them.
    """
    from .transmit import LATENCY

    pairs = model.pairs
    index = first + np.arange(clocks) - strobe0 - LATENCY
    inside = (index >= 0) & (index < len(pairs))
    take = np.zeros((clocks, 4), dtype=np.int64)
    take[inside] = pairs[index[inside]]
    valid = np.zeros(clocks, dtype=bool)
    valid[inside] = model.dac_valid[index[inside]]
    if selected is not None:
        valid &= np.asarray(selected, dtype=bool)
    take[~valid] = 0
    i = np.stack([take[:, 0], take[:, 2]], axis=1).reshape(-1)
    q = np.stack([take[:, 1], take[:, 3]], axis=1).reshape(-1)
    return i, q


def reference_pairs(model, strobe0, first, clocks, tap_latency):
    """Predistorter input samples (I, Q) per clock from clock first, two per clock, and the marker.

    Pair n reaches the tap in clock strobe0 + tap_latency + n. Clocks before pair 0 carry zeros.
    """
    index = first + np.arange(clocks) - strobe0 - tap_latency
    count = len(model.z_i) // 2
    inside = (index >= 0) & (index < count)
    if not inside[index >= 0].all():
        raise ValueError("the transmit model is too short for the requested clocks")
    i = np.zeros((clocks, 2), dtype=np.int64)
    q = np.zeros((clocks, 2), dtype=np.int64)
    for lane in range(2):
        i[inside, lane] = model.z_i[2 * index[inside] + lane]
        q[inside, lane] = model.z_q[2 * index[inside] + lane]
    return i.reshape(-1), q.reshape(-1), index


def loopback(source_i, source_q, delay, gain, shift, start, noise=None, drops=None):
    """Feedback per clock for the source samples, with clock 0 the first of the arrays.

    The loopback started in clock start, which indexes noise (rows of I0, Q0, I1, Q1) and
    drops (one flag per clock), each repeating with its own length. Samples before clock 0
    are taken as zero.
    """
    source_i = np.asarray(source_i, dtype=np.int64)
    source_q = np.asarray(source_q, dtype=np.int64)
    total = len(source_i)
    clocks = total // 2
    index = np.arange(total) - int(delay)
    x_i = np.where(index >= 0, source_i[np.maximum(index, 0)], 0)
    x_q = np.where(index >= 0, source_q[np.maximum(index, 0)], 0)
    gain = complex(gain)
    g_i, g_q = int(gain.real), int(gain.imag)
    p_i = x_i * g_i - x_q * g_q
    p_q = x_i * g_q + x_q * g_i
    bias = 0 if shift == 0 else 1 << (shift - 1)
    r_i = (p_i + bias) >> shift
    r_q = (p_q + bias) >> shift

    since = np.arange(clocks) - int(start)
    if noise is not None and len(noise):
        noise = np.asarray(noise, dtype=np.int64)
        rows = noise[np.mod(since, len(noise))]
        r_i = r_i + np.stack([rows[:, 0], rows[:, 2]], axis=1).reshape(-1)
        r_q = r_q + np.stack([rows[:, 1], rows[:, 3]], axis=1).reshape(-1)
    r_i = np.clip(r_i, RAW_MIN, RAW_MAX)
    r_q = np.clip(r_q, RAW_MIN, RAW_MAX)

    valid = np.ones(clocks, dtype=bool)
    if drops is not None and len(drops):
        drops = np.asarray(drops, dtype=bool)
        valid = ~drops[np.mod(since, len(drops))]
    r_i = r_i.reshape(clocks, 2)
    r_q = r_q.reshape(clocks, 2)
    r_i[~valid] = 0
    r_q[~valid] = 0
    return Feedback(r_i[:, 0], r_q[:, 0], r_i[:, 1], r_q[:, 1], valid)
