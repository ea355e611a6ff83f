"""Observation path: DC removal, sample marks, capture words and screening."""

from dataclasses import dataclass

import numpy as np

RAW_MIN = -8192
RAW_MAX = 8191
DC_STATE_BITS = 31
DC_FRACTION_BITS = 16
MARK_SATURATED = 0x1
MARK_DROPPED = 0x2
RATIO_ONE = 4096


@dataclass(frozen=True)
class ObsConfig:
    settle: int = 0
    cap_len: int = 0
    flat_len: int = 0
    sat_limit: int = 0
    drop_limit: int = 0
    ratio_lo: int = 0
    ratio_hi: int = 0
    dc_shift: int = 0


@dataclass
class Feedback:
    """Feedback pairs per clock as the port shows them, 14-bit rails."""

    i0: np.ndarray
    q0: np.ndarray
    i1: np.ndarray
    q1: np.ndarray
    valid: np.ndarray

    def __len__(self):
        return len(self.valid)

    def window(self, start, count):
        end = start + count
        if start < 0 or end > len(self):
            raise ValueError(f"feedback clocks {start} to {end} are outside the {len(self)} modelled")
        return Feedback(self.i0[start:end], self.q0[start:end], self.i1[start:end], self.q1[start:end],
                        self.valid[start:end])

    def samples(self):
        """Raw (I, Q) per capture sample, sample 0 of each pair first, and the drop flag per sample."""
        i = np.stack([self.i0, self.i1], axis=1).reshape(-1)
        q = np.stack([self.q0, self.q1], axis=1).reshape(-1)
        dropped = np.repeat(~np.asarray(self.valid, dtype=bool), 2)
        return i.astype(np.int64), q.astype(np.int64), dropped


def sat14(value):
    return np.clip(value, RAW_MIN, RAW_MAX)


def dc_remove(feedback, shift, clear=None, hold=None):
    """DC-removed pairs (y0, y1) per clock and rail, for one clock per entry of feedback.

    shift is dc_shift per clock (or one value). clear marks clocks whose state update is
    replaced by zero (reset, the start of a chain switch), and hold marks settle clocks.
    The state starts at zero before the first clock.
    """
    count = len(feedback)
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), (count,))
    clear = np.zeros(count, dtype=bool) if clear is None else np.asarray(clear, dtype=bool)
    hold = np.zeros(count, dtype=bool) if hold is None else np.asarray(hold, dtype=bool)
    valid = np.asarray(feedback.valid, dtype=bool)
    rails = {}
    limit = 1 << (DC_STATE_BITS - 1)
    for name, x0, x1 in (("i", feedback.i0, feedback.i1), ("q", feedback.q0, feedback.q1)):
        x0 = [int(v) for v in x0]
        x1 = [int(v) for v in x1]
        y0 = np.zeros(count, dtype=np.int64)
        y1 = np.zeros(count, dtype=np.int64)
        state = 0
        for t in range(count):
            s = int(shift[t])
            if s:
                estimate = state >> DC_FRACTION_BITS
                y0[t] = min(max(x0[t] - estimate, RAW_MIN), RAW_MAX)
                y1[t] = min(max(x1[t] - estimate, RAW_MIN), RAW_MAX)
            else:
                y0[t] = x0[t]
                y1[t] = x1[t]
            if clear[t] or s == 0:
                state = 0
            elif hold[t] or not valid[t]:
                pass
            else:
                update = (x0[t] + x1[t]) << 15
                state = state - (state >> s) + (update >> s)
                if not -limit <= state < limit:
                    raise OverflowError(f"DC state {state} leaves {DC_STATE_BITS} bits at clock {t}")
        rails[name] = (y0, y1)
    return rails


def feedback_words(raw_i, raw_q, dropped, y_i, y_q):
    """32-bit capture words {Q, I} and the saturation flags of feedback samples."""
    saturated = ~dropped & ((raw_i == RAW_MIN) | (raw_i == RAW_MAX) | (raw_q == RAW_MIN) | (raw_q == RAW_MAX))
    rail_i = (y_i << 2) | saturated.astype(np.int64)
    rail_q = y_q << 2
    rail_i = np.where(dropped, MARK_DROPPED, rail_i)
    rail_q = np.where(dropped, 0, rail_q)
    words = ((rail_q & 0xFFFF) << 16) | (rail_i & 0xFFFF)
    return words.astype(np.int64), saturated


def reference_words(pairs_i, pairs_q):
    """Capture words of reference samples given as interleaved sample streams."""
    return (((np.asarray(pairs_q, dtype=np.int64) & 0xFFFF) << 16)
            | (np.asarray(pairs_i, dtype=np.int64) & 0xFFFF)).astype(np.int64)


@dataclass
class Screening:
    sat_count: int
    drop_count: int
    ref_power: int
    fb_power: int
    flat: bool
    ratio_ok: bool
    fail: bool


def flatline(raw_i, raw_q, dropped, flat_len):
    """True when a run of identical undropped raw samples is longer than flat_len."""
    run = 0
    previous = None
    for i, q, drop in zip(raw_i.tolist(), raw_q.tolist(), dropped.tolist()):
        if drop:
            run = 0
        elif previous == (i, q):
            run += 1
        else:
            run = 1
        previous = (i, q)
        if run > flat_len:
            return True
    return False


def screen(ref_i, ref_q, raw_i, raw_q, dropped, y_i, y_q, saturated, config):
    sat_count = int(saturated.sum())
    drop_count = int(dropped.sum())
    ref_power = int(np.sum(np.asarray(ref_i, dtype=np.int64) ** 2 + np.asarray(ref_q, dtype=np.int64) ** 2))
    fb_power = int(np.sum(np.where(dropped, 0, 16 * (y_i**2 + y_q**2))))
    flat = flatline(raw_i, raw_q, dropped, config.flat_len)
    scaled = fb_power * RATIO_ONE
    ratio_ok = config.ratio_lo * ref_power <= scaled <= config.ratio_hi * ref_power
    fail = sat_count > config.sat_limit or drop_count > config.drop_limit or flat or not ratio_ok
    return Screening(sat_count, drop_count, ref_power, fb_power, flat, ratio_ok, fail)


@dataclass
class Capture:
    """One capture: its 32-bit sample words per region and its screening."""

    ref_words: np.ndarray
    fb_words: np.ndarray
    screening: Screening

    @property
    def length(self):
        return len(self.ref_words)


def capture(ref_i, ref_q, window_feedback, y_rails, config):
    """Capture of N = 2 * clocks samples from the window's reference and feedback.

    ref_i, ref_q: reference samples in time order (two per clock). window_feedback:
    the raw feedback of the window clocks, y_rails: their DC-removed rails as returned
    by dc_remove and cut to the window.
    """
    raw_i, raw_q, dropped = window_feedback.samples()
    y_i = np.stack(y_rails["i"], axis=1).reshape(-1)
    y_q = np.stack(y_rails["q"], axis=1).reshape(-1)
    fb, saturated = feedback_words(raw_i, raw_q, dropped, y_i, y_q)
    result = screen(ref_i, ref_q, raw_i, raw_q, dropped, y_i, y_q, saturated, config)
    return Capture(reference_words(ref_i, ref_q), fb, result)


def cut_rails(rails, start, count):
    return {name: (y0[start:start + count], y1[start:start + count]) for name, (y0, y1) in rails.items()}
