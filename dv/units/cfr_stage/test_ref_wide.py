"""The reference's wide pulse placement against a direct convolution with the 509-tap pulse."""

import numpy as np

import ref_cfr_stage as ref


def test_wide_placement_matches_direct_convolution():
    rng = np.random.default_rng(41)
    count = 1500
    for _ in range(4):
        u_i = rng.integers(-32768, 32768, ref.WIDE_TAPS)
        u_q = rng.integers(-32768, 32768, ref.WIDE_TAPS)
        lead, partner = ref.split_wide(u_i, u_q)
        peaks = []
        placed = []
        for w in sorted(rng.choice(np.arange(100, 2 * count - 100), 12, replace=False)):
            c = (int(rng.integers(-20000, 20000)), int(rng.integers(-20000, 20000)))
            length = int(rng.choice([0, 1, 7, 40, 63, 120, 126, 127]))
            # Only the taps around the centre are played, so window the pulse to them
            peaks.append((int(w), c, length))
            placed.append((int(w) // 2, int(w) % 2, c, length, lead, partner))
        got_i, got_q = ref.place_halves(count, placed)
        # The direct pulse is windowed to 254 - 2L .. 255 + 2L, which is what both halves play
        want_i, want_q = ref.direct_wide(count, peaks, (u_i, u_q))
        for lane in (0, 1):
            assert np.array_equal(got_i[lane], want_i[lane]), f"lane {lane} I differs"
            assert np.array_equal(got_q[lane], want_q[lane]), f"lane {lane} Q differs"
        assert any(w % 2 for w, _, _ in peaks) and any(w % 2 == 0 for w, _, _ in peaks)


def test_worked_example():
    """The example of the specification: L = 127, a peak at wide sample 2001."""
    count = 1200
    taps = np.zeros(ref.WIDE_TAPS, dtype=np.int64)
    marks = {0: 1000, 1: 1001, 253: 2530, 254: 2540, 255: 2550, 508: 5080}
    for u, value in marks.items():
        taps[u] = value
    lead, partner = ref.split_wide(taps, np.zeros(ref.WIDE_TAPS, dtype=np.int64))
    cancel_i, _ = ref.place_halves(count, [(1000, 1, (32768, 0), 127, lead, partner)])
    seen = {(lane, m): int(cancel_i[lane][m]) for lane in (0, 1) for m in range(count) if cancel_i[lane][m]}
    assert seen == {(1, 873): 1000, (0, 874): 1001, (0, 1000): 2530, (1, 1000): 2540, (0, 1001): 2550,
                    (1, 1127): 5080}, seen
