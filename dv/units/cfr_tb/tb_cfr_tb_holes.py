"""cocotb tests of mtp_cfr for the cases the main suite leaves out, against the CFR model."""

import cocotb

from mtp_model import CfrConfig
from tb_cfr_tb import Bench, Commit, Plan, bursty, commit_samples, random_pulse


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def one_stage(dut):
    """One cancellation stage with and without the clipper, then two and back to one."""
    bench = Bench(dut, seed=41)
    await bench.start()
    rng = bench.rng
    await bench.initial_banks([random_pulse(rng), random_pulse(rng, spread=6000)])
    count = 5000
    s_i, s_q = bursty(rng, count, 9000)
    settings = [
        CfrConfig(stages=1, thresholds=(9000, 0, 0), win_half=(3, 0, 0), pulse_bank=0),
        CfrConfig(stages=1, thresholds=(12000, 0, 0), win_half=(6, 0, 0), clip_enable=True,
                  clip_threshold=20000, pulse_bank=0),
        CfrConfig(stages=2, thresholds=(9000, 11000, 0), win_half=(2, 4, 0), pulse_bank=0),
        CfrConfig(stages=1, thresholds=(7000, 0, 0), win_half=(0, 0, 0), pulse_bank=0),
    ]
    commits = [Commit(0, settings[0])]
    commits += [Commit(n, config) for n, config in zip(commit_samples(count, 3), settings[1:])]
    await bench.run(Plan(s_i, s_q, commits), "one stage")
