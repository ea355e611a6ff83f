"""cocotb tests of mtp_cfr_stage for the cases the main suite leaves out, against ref_cfr_stage."""

import numpy as np

import cocotb

import ref_cfr_stage as ref
from tb_cfr_stage import Bench, cfg, make_banks


@cocotb.test()
async def output_saturation(dut):
    """A pulse bank of taps at -1 doubles every peak instead of cancelling it, so the
    difference leaves the 16-bit range on both sides and the output clamps."""
    rng = np.random.default_rng(31)
    banks = make_banks(rng)
    banks[1] = (np.full(ref.TAPS, -32768, dtype=np.int64), np.zeros(ref.TAPS, dtype=np.int64))
    bench = Bench(dut)
    await bench.start(banks)

    x_i = np.zeros(1400, dtype=np.int64)
    x_q = np.zeros(1400, dtype=np.int64)
    x_i[200] = 30000
    x_i[700] = -30000
    x_q[1100] = -31000
    peaks, missed = await bench.segment(x_i, x_q, {0: cfg(threshold=8000, win_half=3, pulse_bank=1)})
    assert len(peaks) == 3 and not missed, f"{len(peaks)} peaks, {len(missed)} missed"

    # The reference must clamp too, or the case would not reach the saturation
    y_i, y_q, _, _ = ref.stage(x_i, x_q, [(1, 8000, 3, 1)] * len(x_i), [banks] * len(x_i))
    assert y_i.max() == 32767 and y_i.min() == -32768, "the stimulus does not saturate the I rail"
    assert y_q.min() == -32768, "the stimulus does not saturate the Q rail"
