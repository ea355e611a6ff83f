"""Field layout of mtp_chain_cfg_t as the CFR unit testbenches pack it."""

# Most significant field first
CHAIN_FIELDS = [
    ("enable", 1),
    ("wide", 1),
    ("carriers", 102),
    ("stages", 2),
    ("stage2_threshold", 16),
    ("stage2_win_half", 3),
    ("stage1_threshold", 16),
    ("stage1_win_half", 3),
    ("stage0_threshold", 16),
    ("stage0_win_half", 3),
    ("clip_enable", 1),
    ("clip_threshold", 16),
    ("pulse_bank", 1),
    ("pulse_half1", 7),
    ("pulse_half0", 7),
    ("dpd", 26),
    ("out", 101),
    ("adapt", 57),
]
CHAIN_WIDTH = sum(width for _, width in CHAIN_FIELDS)
