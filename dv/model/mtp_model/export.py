"""Host memory layout of capture export and LUT import, and AXI burst splitting."""

import numpy as np

from .capture import length

BEAT_BYTES = 16
BURST_BYTES = 256
LUT_BRANCHES = 8
LUT_ENTRIES = 64
LUT_TABLE_BYTES = LUT_BRANCHES * LUT_ENTRIES * 4


def aligned(address):
    return int(address) & ~(BEAT_BYTES - 1)


def bursts(address, beats):
    """(address, beats) of each burst of a transfer, split at 256-byte boundaries."""
    address = aligned(address)
    result = []
    while beats > 0:
        room = (BURST_BYTES - address % BURST_BYTES) // BEAT_BYTES
        count = min(room, beats)
        result.append((address, count))
        address += count * BEAT_BYTES
        beats -= count
    return result


def export_beats(cap_len, ref, fb):
    regions = int(bool(ref)) + int(bool(fb))
    return regions * length(cap_len) * 4 // BEAT_BYTES


def export_image(ref_words, fb_words, ref=True, fb=True):
    """Host bytes of an export, the reference region first when both are exported."""
    parts = []
    if ref:
        parts.append(np.asarray(ref_words, dtype=np.int64).astype("<u4").tobytes())
    if fb:
        parts.append(np.asarray(fb_words, dtype=np.int64).astype("<u4").tobytes())
    return b"".join(parts)


def words_from_image(image):
    """32-bit sample words from host bytes."""
    return np.frombuffer(bytes(image), dtype="<u4").astype(np.int64)


def beat_data(image):
    """128-bit beat values in W-channel order."""
    image = bytes(image)
    return [int.from_bytes(image[k:k + BEAT_BYTES], "little") for k in range(0, len(image), BEAT_BYTES)]


def lut_table_bytes(bank_lut):
    """Host table of one LUT bank given as (branch, entry, rail) with rail 0 = I."""
    bank_lut = np.asarray(bank_lut, dtype=np.int64)
    if bank_lut.shape != (LUT_BRANCHES, LUT_ENTRIES, 2):
        raise ValueError(f"a LUT bank is {LUT_BRANCHES} x {LUT_ENTRIES} complex entries")
    words = ((bank_lut[..., 1] & 0xFFFF) << 16) | (bank_lut[..., 0] & 0xFFFF)
    return words.reshape(-1).astype("<u4").tobytes()


def lut_from_table(table):
    """(branch, entry, rail) array from a 2,048-byte host table."""
    words = np.frombuffer(bytes(table), dtype="<u4").astype(np.int64)
    if len(words) != LUT_BRANCHES * LUT_ENTRIES:
        raise ValueError(f"a LUT table is {LUT_TABLE_BYTES} bytes")
    i = words & 0xFFFF
    q = words >> 16
    i = i - ((i & 0x8000) << 1)
    q = q - ((q & 0x8000) << 1)
    return np.stack([i, q], axis=-1).reshape(LUT_BRANCHES, LUT_ENTRIES, 2)


def lut_writes(table):
    """(branch, entry, I, Q) of each LUT write of an import, in the order they leave."""
    lut = lut_from_table(table)
    return [(b, e, int(lut[b, e, 0]), int(lut[b, e, 1])) for b in range(LUT_BRANCHES) for e in range(LUT_ENTRIES)]


def apply_import(lut, bank, table):
    """LUT contents (bank, branch, entry, rail) after a completed import into bank."""
    result = np.array(lut, dtype=np.int64, copy=True)
    result[bank] = lut_from_table(table)
    return result
