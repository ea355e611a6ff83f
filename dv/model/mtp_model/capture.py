"""Capture memory layout, slot ownership and the arbiter's regulator windows."""

import numpy as np

WORDS = 2048
REGION_WORDS = 1024
SAMPLES_PER_WORD = 8
FEEDBACK_BASE = REGION_WORDS
MIN_WINDOW = 256
MAX_WINDOW = 4096
WRITER_PUSH_OFFSET = 8
REF = 0
FB = 1


def length(cap_len):
    """Capture length N in samples of a cap_len code (3 is taken as 2)."""
    return 2048 << min(int(cap_len), 2)


def slot_count(eff_len):
    return 4 >> min(int(eff_len), 2)


def words_per_slot(cap_len):
    return length(cap_len) // SAMPLES_PER_WORD


def word_address(region, slot, cap_len, word):
    base = FEEDBACK_BASE if region == FB else 0
    return base + slot * words_per_slot(cap_len) + word


def sample_location(region, slot, cap_len, sample):
    """(memory word, low bit) of a capture sample."""
    return word_address(region, slot, cap_len, sample // SAMPLES_PER_WORD), 32 * (sample % SAMPLES_PER_WORD)


def pack_words(samples):
    """256-bit memory words (Python ints) from 32-bit sample words, sample 0 in bits [31:0]."""
    samples = np.asarray(samples, dtype=np.int64)
    if len(samples) % SAMPLES_PER_WORD:
        raise ValueError("a capture fills whole words")
    words = []
    for row in samples.reshape(-1, SAMPLES_PER_WORD).tolist():
        value = 0
        for position, sample in enumerate(row):
            value |= (sample & 0xFFFFFFFF) << (32 * position)
        words.append(value)
    return words


def push_cycles(allocation_cycle, cap_len):
    """Cycle in which each word of a capture is pushed on both writer ports."""
    count = words_per_slot(cap_len)
    return allocation_cycle + 4 * np.arange(count) + WRITER_PUSH_OFFSET


def pushed_words_before_discard(marker_pair):
    """Words pushed by a capture discarded for a marker on window pair m."""
    return max(0, (marker_pair - 6) // 4 + 1) if marker_pair >= 6 else 0


class SlotTable:
    """Slot owners and the length in force, one command batch per cycle.

    Commands in one cycle are evaluated against the flags at the start of the cycle and
    applied together. The length takes cap_len in a cycle where every slot is free and no
    allocation is made.
    """

    def __init__(self):
        self.eff_len = 0
        self.capture = [False] * 4
        self.holder = [False] * 4
        self.export = [False] * 4

    def exists(self, slot):
        return slot < slot_count(self.eff_len)

    def free(self, slot):
        return self.exists(slot) and not (self.capture[slot] or self.holder[slot] or self.export[slot])

    @property
    def free_map(self):
        return sum(1 << slot for slot in range(4) if self.free(slot))

    def all_free(self):
        return not any(self.capture) and not any(self.holder) and not any(self.export)

    def cycle(self, cap_len, alloc=False, cap_end=None, hold_release=None, exp_acquire=None, exp_release=None):
        """Apply one cycle; returns (alloc_ok, alloc_slot, exp_acquire_ok)."""
        free = [self.free(slot) for slot in range(4)]
        alloc_ok = any(free)
        alloc_slot = free.index(True) if alloc_ok else 0
        acquire_ok = False
        if exp_acquire is not None:
            acquire_ok = self.exists(exp_acquire) and self.holder[exp_acquire] and not self.export[exp_acquire]
        length_may_change = self.all_free() and not alloc

        capture, holder, export = list(self.capture), list(self.holder), list(self.export)
        if alloc and alloc_ok:
            capture[alloc_slot] = True
        if hold_release is not None:
            holder[hold_release] = False
        if cap_end is not None:
            slot, keep = cap_end
            if not self.capture[slot]:
                raise ValueError(f"capture end on slot {slot}, which has no capture")
            capture[slot] = False
            if keep:
                holder[slot] = True
        if acquire_ok:
            export[exp_acquire] = True
        if exp_release is not None:
            if not self.export[exp_release]:
                raise ValueError(f"export release of slot {exp_release}, which is not exported")
            export[exp_release] = False
        self.capture, self.holder, self.export = capture, holder, export
        if length_may_change:
            self.eff_len = min(int(cap_len), 2)
        return alloc_ok, alloc_slot, acquire_ok


def window_length(window):
    return min(max(int(window), MIN_WINDOW), MAX_WINDOW)


def window_starts(window_by_cycle, first_cycle=0):
    """Cycles in which regulator windows start, given the window setting of every cycle.

    window_by_cycle[k] is the setting in cycle first_cycle + k, and cycle first_cycle is
    the first one after reset, where the first window starts.
    """
    settings = np.asarray(window_by_cycle, dtype=np.int64)
    starts = [first_cycle]
    count = 0
    for offset, setting in enumerate(settings.tolist()):
        if count >= window_length(setting) - 1:
            count = 0
            if offset + 1 < len(settings):
                starts.append(first_cycle + offset + 1)
        else:
            count += 1
    return np.array(starts, dtype=np.int64)
