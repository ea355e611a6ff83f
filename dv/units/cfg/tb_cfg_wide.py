"""Cocotb tests of the wide pair in mtp_cfg: the pair's wide bit, the partner's slice, the
mode-change rules, bank ownership, the scheduler guard and the event counting. The unit runs
against its cycle model on every clock, and the values asserted here come from the
configuration unit specification, 400 MHz mode chapter."""

import random

import cocotb

from cfg_model import (
    CAUSE_CAPTURE,
    CAUSE_ENABLE,
    CAUSE_IMPORT,
    CAUSE_JOB,
    CAUSE_TRIAL,
    COMMIT_MODE,
    COMMIT_WIDE_ADAPT,
    IMPORT_SELECTED,
    IMPORT_WIDE,
    TARGET_COEF,
    TARGET_LUT,
    TARGET_PULSE,
)
from tb_cfg import Bench, chain_setup, counter_traffic, finish_import, import_start, random_events
from tb_cfg_sched import Env


async def status(bench):
    """REASON, CHAIN and MODE_CAUSE of COMMIT_STATUS."""
    return (await bench.field("COMMIT_STATUS", "REASON"),
            await bench.field("COMMIT_STATUS", "CHAIN"),
            await bench.field("COMMIT_STATUS", "MODE_CAUSE"))


async def commit_ok(bench):
    assert await bench.write("COMMIT", 1) == 0, f"commit refused: {await status(bench)}"
    await bench.until_idle()


async def set_wide(bench, value):
    assert await bench.write("PAIR_CTRL", value) == 0


async def import_bank(bench, target, chain, bank):
    assert await import_start(bench, target, chain, bank) == 0, f"import {target} {chain} {bank}"
    await finish_import(bench)


def pairs(bench):
    return bench.num_chains // 2


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def pair_register(dut):
    """PAIR_CTRL holds one bit per pair of the build; absent pairs read 0 and ignore writes."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.write("PAIR_CTRL", 0xFFFFFFFF) == 0
    value, error = await bench.read("PAIR_CTRL")
    assert (value, error) == ((1 << pairs(bench)) - 1, 0)
    # Committing it with every chain disabled changes the mode of every pair, and cfg is
    # checked against the model on every clock
    await commit_ok(bench)
    assert all(bench.model.is_partner(bench.model.committed, 2 * p + 1) for p in range(pairs(bench)))
    assert await bench.write("PAIR_CTRL", 0) == 0
    await commit_ok(bench)
    # Both pulse lengths of every chain, read back and committed
    for chain in range(bench.num_chains):
        word = (chain + 5) | ((100 - chain) << 8)
        assert await bench.write("CH_CFR_PULSE", word, chain) == 0
        assert await bench.read("CH_CFR_PULSE", chain) == (word, 0)
    await commit_ok(bench)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def partner_follows_lead(dut):
    """The partner's slice in cfg is the lead's while the pair is wide, and its own fields
    read back as written in every copy."""
    bench = Bench(dut)
    rng = random.Random(41)
    await bench.start()
    if pairs(bench) == 0:
        return
    for chain in range(bench.num_chains):
        for name, ch, value in chain_setup(bench, rng, chain):
            if name == "CH_ADAPT_CTRL" and ch % 2 == 0:
                # A wide lead may not adapt (REASON 5)
                value &= ~bench.mask(name, "ENABLE")
            assert await bench.write(name, value, ch) == 0
    own = {}
    for name in ("CH_CAR0_NCO", "CH_CFR_PULSE", "CH_OUT_GAIN", "CH_ADAPT_ORDER"):
        own[name] = (await bench.read(name, 1))[0]
    await set_wide(bench, 1)
    await commit_ok(bench)
    assert bench.model.is_partner(bench.model.committed, 1)
    # A lead change reaches the partner, a partner write only its own registers
    assert await bench.write("CH_CAR1_NCO", 0x0BADCAFE, 0) == 0
    assert await bench.write("CH_OUT_GAIN", 0x1234, 1) == 0
    await commit_ok(bench)
    assert await bench.read("CH_OUT_GAIN", 1) == (0x1234, 0)
    for name in ("CH_CAR0_NCO", "CH_CFR_PULSE", "CH_ADAPT_ORDER"):
        assert await bench.read(name, 1) == (own[name], 0)
    # Leaving wide mode gives the partner its own slice back
    await set_wide(bench, 0)
    await commit_ok(bench)
    assert not bench.model.is_partner(bench.model.committed, 1)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def mode_change_refusals(dut):
    """A change of the wide bit meets each cause in turn, REASON 4 with CHAIN and MODE_CAUSE."""
    bench = Bench(dut)
    await bench.start()
    if pairs(bench) == 0:
        # No pair: the bit reads 0 and a commit never changes a mode
        await set_wide(bench, 1)
        assert await bench.read("PAIR_CTRL") == (0, 0)
        await commit_ok(bench)
        return
    last = 2 * (pairs(bench) - 1)

    # Lead enabled in cfg, then the partner enabled in cfg
    assert await bench.write("CH_CTRL", 1, 0) == 0
    await commit_ok(bench)
    await set_wide(bench, 1)
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 0, CAUSE_ENABLE)
    await set_wide(bench, 0)
    assert await bench.write("CH_CTRL", 0, 0) == 0
    assert await bench.write("CH_CTRL", 1, 1) == 0
    await commit_ok(bench)
    await set_wide(bench, 1)
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 1, CAUSE_ENABLE)
    # Disabled in cfg but enabled by the commit itself
    assert await bench.write("CH_CTRL", 0, 1) == 0
    await set_wide(bench, 0)
    await commit_ok(bench)
    await set_wide(bench, 1)
    assert await bench.write("CH_CTRL", 1, 0) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 0, CAUSE_ENABLE)
    assert await bench.write("CH_CTRL", 0, 0) == 0

    # Manager state, one cause at a time, on the partner
    for level, cause in (("trial", CAUSE_TRIAL), ("lut_bank_own", CAUSE_JOB)):
        bench.levels[level] = 1 << 1
        assert await bench.write("COMMIT", 1) == 1
        assert await status(bench) == (COMMIT_MODE, 1, cause)
        bench.levels[level] = 0
    bench.levels["job_busy"] = 1
    bench.levels["job_chain"] = 0
    bench.levels["trial"] = 1
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 0, CAUSE_JOB | CAUSE_TRIAL)
    bench.levels["job_busy"] = 0
    bench.levels["trial"] = 0

    # A software capture of the partner, from its start until the path is idle again
    assert await bench.write("CAP_START", 1) == 0
    assert await bench.write("COMMIT", 1, with_status={"cap_busy": 1}) == 1
    bench.levels["cap_busy"] = 1
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 1, CAUSE_CAPTURE)
    # A start while the path is busy is ignored by it and does not move the capture chain
    assert await bench.write("CAP_START", 0) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 1, CAUSE_CAPTURE)
    bench.levels["cap_busy"] = 0

    # An import of either chain, any target, holds the change off
    assert await import_start(bench, TARGET_PULSE, 1, 1) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_MODE, 1, CAUSE_IMPORT)
    await finish_import(bench)

    # The other pair is unaffected by pair 0's causes
    if last:
        await set_wide(bench, 2)
        bench.levels["trial"] = 1
        await commit_ok(bench)
        bench.levels["trial"] = 0
        assert await status(bench) == (0, 0, 0)
        await set_wide(bench, 0)
        await commit_ok(bench)

    # The lead's adaptation enable refuses the change even with the chain off
    await set_wide(bench, 1)
    assert await bench.write("CH_ADAPT_CTRL", 1, 0) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_WIDE_ADAPT, 0, 0)
    assert await bench.field("COMMIT_STATUS", "PENDING") == 0
    assert await bench.write("CH_ADAPT_CTRL", 0, 0) == 0

    # Now it goes through, and an accepted commit clears the status
    await commit_ok(bench)
    assert await status(bench) == (0, 0, 0)

    # With the pair wide, setting the lead's adaptation is refused, the partner's own is not
    assert await bench.write("CH_ADAPT_CTRL", 1, 0) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (COMMIT_WIDE_ADAPT, 0, 0)
    assert await bench.write("CH_ADAPT_CTRL", 0, 0) == 0
    assert await bench.write("CH_ADAPT_CTRL", 1, 1) == 0
    await commit_ok(bench)
    assert await status(bench) == (0, 0, 0)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def mode_change_clears(dut):
    """An accepted change invalidates every bank of the pair and clears the manager, both ways."""
    bench = Bench(dut)
    await bench.start()
    if pairs(bench) == 0:
        return
    # Fill bank 1, move every chain to it, then fill bank 0
    for chain in range(bench.num_chains):
        await import_bank(bench, TARGET_PULSE, chain, 1)
        await import_bank(bench, TARGET_LUT, chain, 1)
        assert await bench.write("CH_CFR_CTRL", 1 << 8, chain) == 0
        assert await bench.write("CH_DPD_CTRL", (1 << 4) | 1, chain) == 0
    await commit_ok(bench)
    for chain in range(bench.num_chains):
        await import_bank(bench, TARGET_PULSE, chain, 0)
        await import_bank(bench, TARGET_LUT, chain, 0)
    all_valid = await bench.read("BANK_VALID")
    full = (1 << (2 * bench.num_chains)) - 1
    assert all_valid == (full | (full << 8), 0)
    for wide in (1, 0):
        await set_wide(bench, wide)
        req = await bench.transfer(1, bench.addr("COMMIT"), 1)
        assert req["error"] == 0
        # The coef_clear pulse and the bank bits are checked against the model on every clock
        valid, _ = await bench.read("BANK_VALID")
        assert valid & 0x0F0F == 0, f"pair 0 banks still valid: {valid:#x}"
        assert valid & ~0x0F0F == all_valid[0] & ~0x0F0F
        await bench.until_idle()
        # Bank 1 is selected, so bank 0 takes the new tables; the partner's LUT only in
        # normal mode
        for chain in (0, 1):
            await import_bank(bench, TARGET_PULSE, chain, 0)
            if chain == 0 or not wide:
                await import_bank(bench, TARGET_LUT, chain, 0)
        valid, _ = await bench.read("BANK_VALID")
        assert valid & 0x0F0F == 0x0505, f"{valid:#x}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_imports(dut):
    """Imports of a wide pair: LUT and coefficients only through the lead, pulses per half,
    and every check of a partner's bank made on the lead's state."""
    bench = Bench(dut)
    await bench.start()
    if pairs(bench) == 0:
        return
    # A first marker in flight keeps the mode change pending for a while
    assert await bench.write("COMMIT", 1) == 0
    await set_wide(bench, 1)
    assert await bench.write("COMMIT", 1) == 0
    assert await bench.field("COMMIT_STATUS", "PENDING") == 1
    # While the change is pending, LUT and coefficient imports of the pair are refused
    for target, chain in ((TARGET_LUT, 0), (TARGET_COEF, 0), (TARGET_LUT, 1)):
        assert await import_start(bench, target, chain, 1) == 1
        assert await bench.field("IMP_STATUS", "REASON") == IMPORT_WIDE
    assert await bench.field("COMMIT_STATUS", "PENDING") == 1
    await bench.until_idle()

    # The partner takes no LUT or coefficient import, whatever the bank
    for target in (TARGET_LUT, TARGET_COEF):
        for bank in range(2):
            assert await import_start(bench, target, 1, bank) == 1
            assert await bench.field("IMP_STATUS", "REASON") == IMPORT_WIDE
            assert await bench.field("IMP_STATUS", "REFUSED") == 1

    # A LUT import to the lead covers the partner's bank too
    await import_bank(bench, TARGET_LUT, 0, 1)
    assert await bench.field("BANK_VALID", "LUT") & 0b1010 == 0b1010
    # Pulse halves go to their own banks; the partner's bank 0 is selected through the lead
    assert await bench.write("CH_CFR_CTRL", 1 << 8, 1) == 0
    assert await import_start(bench, TARGET_PULSE, 1, 0) == 1
    assert await bench.field("IMP_STATUS", "REASON") == IMPORT_SELECTED
    await import_bank(bench, TARGET_PULSE, 1, 1)
    await import_bank(bench, TARGET_PULSE, 0, 1)
    assert await bench.field("BANK_VALID", "PULSE") & 0b1010 == 0b1010
    # A new partner half alone leaves bank 1 invalid in both halves until the lead's follows
    await import_bank(bench, TARGET_PULSE, 1, 1)
    assert await bench.field("BANK_VALID", "PULSE") & 0b1010 == 0b1000
    assert await bench.write("CH_CFR_CTRL", (1 << 8) | 1, 0) == 0
    assert await bench.write("CH_CTRL", 1, 0) == 0
    assert await bench.write("COMMIT", 1) == 1
    assert await status(bench) == (2, 0, 0)
    assert await bench.write("CH_CTRL", 0, 0) == 0
    assert await bench.write("CH_CFR_CTRL", 1 << 8, 0) == 0
    await import_bank(bench, TARGET_PULSE, 0, 1)
    assert await bench.field("BANK_VALID", "PULSE") & 0b1010 == 0b1010

    # The manager's bank select of the lead counts for the partner, and its updates too
    bench.levels["lut_bank_own"] = 1
    bench.levels["lut_bank_sel"] = 1
    await bench.cycles(3)
    bench.pulse(lut_write_begin=0b01)
    await bench.cycles(2)
    assert await bench.field("BANK_VALID", "LUT") & 0b0101 == 0
    bench.pulse(lut_write_end=0b01)
    await bench.cycles(2)
    assert await bench.field("BANK_VALID", "LUT") & 0b0101 == 0b0101
    bench.levels["lut_bank_own"] = 0

    # Enable the wide chain on the imported banks, with the partner's own fields off
    assert await bench.write("CH_CFR_CTRL", (1 << 8) | 1, 0) == 0
    assert await bench.write("CH_DPD_CTRL", (1 << 4), 0) == 0
    assert await bench.write("CH_CTRL", 1, 0) == 0
    await commit_ok(bench)
    # An invalid bank of the partner refuses the wide chain with CHAIN 1
    assert await bench.write("CH_CFR_CTRL", 1, 0) == 0
    await import_bank(bench, TARGET_PULSE, 0, 0)
    assert await bench.write("COMMIT", 1) == 1
    assert await bench.field("COMMIT_STATUS", "CHAIN") == 1
    assert await bench.field("COMMIT_STATUS", "REASON") == 2


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def wide_jobs_and_events(dut):
    """The partner never adapts or takes a job request, and the lead counts both halves."""
    bench = Bench(dut)
    rng = random.Random(43)
    await bench.start()
    if pairs(bench) == 0:
        return
    # The capture length does not match the one in force, so the scheduler, which the model
    # leaves out, never starts a capture here
    assert await bench.write("OBS_CAP_LEN", 1) == 0
    await set_wide(bench, 1)
    await commit_ok(bench)
    await import_bank(bench, TARGET_LUT, 0, 1)
    # The partner's own adaptation is set and ignored, the lead may not adapt
    assert await bench.write("CH_ADAPT_CTRL", 1, 1) == 0
    assert await bench.write("CH_ADAPT_ORDER", 1, 1) == 0
    for chain in (0, 1):
        assert await bench.write("CH_DPD_CTRL", (1 << 4) | 1, chain) == 0
        assert await bench.write("CH_CTRL", 1, chain) == 0
    await commit_ok(bench)
    assert int(dut.adapt_enable.value) & 0b11 == 0
    assert await bench.write("ADAPT_JOB", 1) == 1
    assert await bench.write("ADAPT_JOB", 0) == 0
    assert await bench.write("ADAPT_JOB", 1, strb=0x2) == 0

    names = ["EVT_UNDERFLOW1", "EVT_CLIP", "EVT_DPD_SAT", "EVT_OUT_SAT"]
    await counter_traffic(bench, rng, 0.4, names, reads=0.6, gap=4, accesses=30)
    for name in ("EVT_CLIP", "EVT_DPD_SAT", "EVT_UNDERFLOW0", "EVT_SUM_SAT"):
        assert await bench.read(name, 1) == (0, 0), f"partner {name} counted in wide mode"
    raw = await bench.field("IRQ_RAW", "UNDERFLOW")
    assert raw & 0b1100 == 0, "partner underflow interrupt set in wide mode"

    # Two halves in one clock add 2, and 2 + 2 saturated samples add 4
    for name in ("EVT_CLIP", "EVT_OUT_SAT"):
        assert await bench.write(name, 0, 0) == 0
    events = random_events(rng, 0.0)
    events["clip"][0] = events["clip"][1] = 1
    events["out_sat"][0] = events["out_sat"][1] = 2
    bench.events = events
    await bench.tick()
    bench.events = random_events(rng, 0.0)
    assert await bench.read("EVT_CLIP", 0) == (2, 0)
    assert await bench.read("EVT_OUT_SAT", 0) == (4, 0)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def events_across_a_mode_change(dut):
    """Events raised while a mode-change marker travels are counted in the mode of the unit
    that raised them, for both directions of the change."""
    bench = Bench(dut)
    rng = random.Random(44)
    await bench.start()
    if pairs(bench) == 0:
        return
    bench.event_source = lambda: random_events(rng, 0.2)
    for wide in (1, 0):
        await set_wide(bench, wide)
        req = await bench.transfer(1, bench.addr("COMMIT"), 1)
        assert req["error"] == 0
        # Counters are read on both sides of each unit's switch
        for _ in range(24):
            chain = rng.randrange(2)
            name = rng.choice(["EVT_UNDERFLOW0", "EVT_SUM_SAT", "EVT_CFR_MISS1", "EVT_CLIP",
                               "EVT_HB_SAT", "EVT_OUT_SAT"])
            await bench.read(name, chain)
            await bench.cycles(rng.randrange(20, 40))
        await bench.until_idle()
    bench.event_source = None
    bench.events = random_events(rng, 0.0)
    for chain in range(bench.num_chains):
        for name in ("EVT_CLIP", "EVT_DPD_SAT", "EVT_OUT_SAT"):
            await bench.read(name, chain)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def scheduler_skips_partner(dut):
    """The partner of a wide pair is never captured and its job requests are refused, while
    the chains of a normal pair keep their turns."""
    env = Env(dut, capture_clocks=100, job_clocks=200)
    await env.start()
    if env.chains < 2:
        return
    markers = []
    env.watch.append(lambda cycle: markers.append(cycle) if int(dut.marker.value) else None)
    assert await env.write("PAIR_CTRL", 1) == 0
    await env.commit()
    await env.wait_for(lambda: markers, 100, "mode change marker")
    # The lead transmits without adapting, the partner's own adaptation is set and ignored
    assert await env.write("CH_CTRL", 1, 0) == 0
    await env.setup_chain(1, 0)
    for chain in range(2, env.chains):
        await env.setup_chain(chain, 0)
    await env.commit()
    assert await env.write("ADAPT_JOB", 1) == 1
    assert await env.write("ADAPT_JOB", 0) == 0
    await env.cycles(3000)
    assert not [c for _, c in env.starts if c < 2], f"pair 0 captured: {env.starts[:4]}"
    if env.chains > 2:
        assert {c for _, c in env.starts} == set(range(2, env.chains)), "normal pair not served"
    assert int(dut.adapt_enable.value) & 0b11 == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def mode_change_waits_for_job(dut):
    """A job of a disabled chain still waiting in the queue holds the mode change off with
    MODE_CAUSE JOB until the manager has ended it."""
    env = Env(dut, capture_clocks=100, job_clocks=300)
    await env.start()
    if env.chains < 2:
        return
    env.job_ready = False
    await env.setup_chain(1, 0)
    await env.commit()
    await env.wait_for(lambda: env.starts and not env.cap_busy, 3000, "capture of chain 1")
    assert await env.write("CH_CTRL", 0, 1) == 0
    await env.commit()
    while True:
        word = await env.read("COMMIT_STATUS")
        if not env.decode("COMMIT_STATUS", word, "PENDING"):
            break
        await env.cycles(16)
    assert await env.write("CH_ADAPT_CTRL", 0, 1) == 0
    assert await env.write("PAIR_CTRL", 1) == 0
    assert await env.write("COMMIT", 1) == 1
    word = await env.read("COMMIT_STATUS")
    assert env.decode("COMMIT_STATUS", word, "REASON") == COMMIT_MODE
    assert env.decode("COMMIT_STATUS", word, "CHAIN") == 1
    assert env.decode("COMMIT_STATUS", word, "MODE_CAUSE") == CAUSE_JOB
    env.job_ready = True
    await env.wait_for(lambda: env.job_ends, 1000, "end of the aborted job")
    assert await env.write("COMMIT", 1) == 0
