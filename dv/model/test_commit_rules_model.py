"""Commit and import checks of a pair's mode change, worked through the configuration unit's examples."""

from dataclasses import replace

import numpy as np

from mtp_model import CarrierConfig, CfrConfig, ChainConfig, DpdConfig
from mtp_model.commit_rules import (
    BlockState,
    ChainLive,
    ImportReason,
    ModeCause,
    Reason,
    Target,
    accept,
    check_commit,
    check_import,
    check_job_request,
    import_done,
    start_import,
    take_marker,
)

LIVE = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, 0), CarrierConfig()),
                   dpd=DpdConfig(bypass=False, lut_bank=0, branch_en=1), cfr=CfrConfig(stages=1))


def with_wide(struct, pair, wide):
    struct = list(struct)
    struct[2 * pair] = replace(struct[2 * pair], wide=wide)
    struct[2 * pair + 1] = replace(struct[2 * pair + 1], wide=wide)
    return tuple(struct)


def disabled(struct, *chains):
    return tuple(replace(config, enable=False) if index in chains else config for index, config in enumerate(struct))


def bank_valid_word(state):
    pulse = sum(1 << (2 * chain + bank) for chain in range(state.chains) for bank in range(2)
                if state.pulse_valid[chain][bank])
    lut = sum(1 << (2 * chain + bank) for chain in range(state.chains) for bank in range(2)
              if state.lut_valid[chain][bank])
    return pulse | (lut << 8)


def normal_block():
    """Chains 0 and 1 transmit in normal mode with valid banks, chain 0 adapts with a trial."""
    committed = (replace(LIVE, adapt_enable=True), LIVE, ChainConfig(), ChainConfig())
    live = (ChainLive(owned=True, trial=True), ChainLive(), ChainLive(), ChainLive())
    valid = np.zeros((4, 2), dtype=bool)
    valid[:2] = True
    return BlockState(committed, pulse_valid=valid.copy(), lut_valid=valid.copy(), live=live)


def test_entering_wide_mode_follows_the_examples():
    state = normal_block()

    # 1. Still enabled: refused on chain 0 with every cause it has
    outcome = check_commit(state, with_wide(state.committed, 0, True))
    assert (outcome.reason, outcome.chain) == (Reason.MODE_CHANGE, 0)
    assert outcome.mode_cause == ModeCause.ENABLE | ModeCause.JOB | ModeCause.TRIAL

    # 2. Disable both, no mode change
    off = disabled(state.committed, 0, 1)
    state, outcome = accept(state, off)
    assert outcome.reason == Reason.ACCEPTED and outcome.mode_cause == ModeCause.NONE
    state = take_marker(state)

    # 3. With adapt.enable still set on the lead the change is refused with REASON 5 once
    # nothing is live, and with the trial there REASON 4 comes first.
    idle = replace(state, live=(ChainLive(),) * 4)
    outcome = check_commit(idle, with_wide(off, 0, True))
    assert (outcome.reason, outcome.chain, outcome.mode_cause) == (Reason.WIDE_ADAPT, 0, ModeCause.NONE)
    assert check_commit(state, with_wide(off, 0, True)).reason == Reason.MODE_CHANGE
    off = tuple(replace(config, adapt_enable=False) for config in off)
    outcome = check_commit(state, with_wide(off, 0, True))
    assert (outcome.reason, outcome.chain, outcome.mode_cause) == (Reason.MODE_CHANGE, 0,
                                                                    ModeCause.JOB | ModeCause.TRIAL)
    state = replace(state, live=(ChainLive(),) * 4)
    state, outcome = accept(state, with_wide(off, 0, True))
    assert outcome.accepted and outcome.changed_pairs == (0,)
    assert bank_valid_word(state) & 0x0F0F == 0

    # Between the commit and its marker, LUT and coefficient imports to the pair are refused
    assert check_import(state, Target.LUT, 0, 0).reason == ImportReason.WIDE_PARTNER
    assert check_import(state, Target.COEF, 0).reason == ImportReason.WIDE_PARTNER
    assert check_import(state, Target.PULSE, 0, 1).accepted
    state = take_marker(state)

    # 4. Pulse bank 0 of both halves and LUT bank 0 of the lead
    for target, chain in ((Target.PULSE, 0), (Target.PULSE, 1), (Target.LUT, 0)):
        assert check_import(state, target, chain, 0).reason == ImportReason.BANK_SELECTED
    state = replace(state, committed=tuple(replace(config, cfr=replace(config.cfr, pulse_bank=1),
                                                   dpd=replace(config.dpd, lut_bank=1))
                                           for config in state.committed))
    for target, chain in ((Target.PULSE, 0), (Target.PULSE, 1), (Target.LUT, 0)):
        state = start_import(state, target, chain, 0)
        state = import_done(state)
    assert bank_valid_word(state) == (1 << 0) | (1 << 2) | (1 << 8) | (1 << 10)
    assert check_import(state, Target.LUT, 1, 1).reason == ImportReason.WIDE_PARTNER
    assert check_import(state, Target.COEF, 1).reason == ImportReason.WIDE_PARTNER

    # 5. Enable the wide chain on bank 0; the partner's own fields stay off
    lead = replace(LIVE, wide=True)
    snapshot = (lead, replace(ChainConfig(), wide=True), ChainConfig(), ChainConfig())
    outcome = check_commit(state, snapshot)
    assert outcome.accepted

    # The partner's pulse bank 0 alone invalid fails the lead's slice on chain 1
    broken = replace(state, pulse_valid=state.pulse_valid.copy())
    broken.pulse_valid[1][0] = False
    outcome = check_commit(broken, snapshot)
    assert (outcome.reason, outcome.chain) == (Reason.PULSE_BANK, 1)


def test_leaving_wide_mode_checks_the_partner_own_enable():
    lead = replace(LIVE, wide=True)
    partner = replace(LIVE, wide=True)  # its own fields say enabled, and are ignored
    state = BlockState((replace(lead, enable=False), partner, ChainConfig(), ChainConfig()))
    snapshot = with_wide(state.committed, 0, False)
    outcome = check_commit(state, snapshot)
    assert (outcome.reason, outcome.chain, outcome.mode_cause) == (Reason.MODE_CHANGE, 1, ModeCause.ENABLE)
    outcome = check_commit(state, disabled(snapshot, 1))
    assert outcome.accepted and outcome.changed_pairs == (0,)


def test_mode_change_causes_per_chain():
    off = (ChainConfig(),) * 4
    snapshot = with_wide(off, 1, True)
    base = BlockState(off)
    assert check_commit(base, snapshot).accepted
    cases = [
        (ChainLive(scheduler_job=True), ModeCause.JOB),
        (ChainLive(manager_job=True), ModeCause.JOB),
        (ChainLive(owned=True), ModeCause.JOB),
        (ChainLive(capture=True), ModeCause.CAPTURE),
        (ChainLive(trial=True), ModeCause.TRIAL),
    ]
    for live, cause in cases:
        for chain in (2, 3):
            lives = [ChainLive()] * 4
            lives[chain] = live
            outcome = check_commit(replace(base, live=tuple(lives)), snapshot)
            assert (outcome.reason, outcome.chain, outcome.mode_cause) == (Reason.MODE_CHANGE, chain, cause)
        # A cause on the other pair does not block pair 1
        lives = [live, ChainLive(), ChainLive(), ChainLive()]
        assert check_commit(replace(base, live=tuple(lives)), snapshot).accepted
    busy = start_import(base, Target.PULSE, 3, 1)
    outcome = check_commit(busy, snapshot)
    assert (outcome.reason, outcome.chain, outcome.mode_cause) == (Reason.MODE_CHANGE, 3, ModeCause.IMPORT)
    # A pending struct wins over the mode change
    pending = replace(base, pending=off)
    assert check_commit(pending, snapshot).reason == Reason.PENDING


def test_partner_of_a_wide_pair_follows_the_lead():
    lead = replace(ChainConfig(), wide=True, adapt_enable=True, enable=True)
    state = BlockState((lead, replace(ChainConfig(), wide=True), ChainConfig(), ChainConfig()),
                       live=(ChainLive(owned=True, owned_bank=1), ChainLive(), ChainLive(), ChainLive()))
    state.lut_valid[:2] = True
    assert not check_job_request(state, 1) and check_job_request(state, 0) and check_job_request(state, 3)
    # The lead's owned bank counts as selected for the partner, and the partner adapts
    assert check_import(state, Target.LUT, 1, 1).reason == ImportReason.WIDE_PARTNER
    assert check_import(state, Target.PULSE, 1, 0).reason == ImportReason.BANK_SELECTED
    assert check_import(state, Target.PULSE, 1, 1).accepted
    # A LUT import to the lead invalidates and then validates the bank of both halves
    free = replace(state, committed=(replace(lead, adapt_enable=False),) + state.committed[1:],
                   live=(ChainLive(),) * 4)
    started = start_import(free, Target.LUT, 0, 1)
    assert not started.lut_valid[0][1] and not started.lut_valid[1][1]
    done = import_done(started)
    assert done.lut_valid[0][1] and done.lut_valid[1][1]
    failed = import_done(started, error=True)
    assert not failed.lut_valid[0][1] and not failed.lut_valid[1][1]


def test_wide_lead_may_not_adapt():
    lead = replace(ChainConfig(), wide=True)
    state = BlockState((lead, replace(ChainConfig(), wide=True), ChainConfig(), ChainConfig()))
    snapshot = (replace(lead, adapt_enable=True),) + state.committed[1:]
    outcome = check_commit(state, snapshot)
    assert (outcome.reason, outcome.chain) == (Reason.WIDE_ADAPT, 0)
    # The partner's own adapt.enable is never used, and chain 2 is in normal mode
    snapshot = (lead, replace(ChainConfig(), wide=True, adapt_enable=True), replace(ChainConfig(), adapt_enable=True),
                ChainConfig())
    assert check_commit(state, snapshot).accepted
    # The lowest wide pair names its lead
    both = BlockState(with_wide(with_wide((ChainConfig(),) * 4, 0, True), 1, True))
    snapshot = tuple(replace(config, adapt_enable=index in (0, 2)) for index, config in enumerate(both.committed))
    assert (check_commit(both, snapshot).reason, check_commit(both, snapshot).chain) == (Reason.WIDE_ADAPT, 0)


def test_wide_pulse_bank_needs_both_halves_imported():
    """The example of the configuration unit: the partner's import alone leaves bank 0 unusable."""
    lead = replace(LIVE, wide=True, dpd=DpdConfig(), cfr=CfrConfig(stages=1, pulse_bank=1))
    committed = (lead, replace(ChainConfig(), wide=True), ChainConfig(), ChainConfig())
    state = BlockState(committed)
    state.pulse_valid[:2] = True
    select_bank0 = (replace(lead, cfr=CfrConfig(stages=1, pulse_bank=0)),) + committed[1:]
    assert check_commit(state, select_bank0).accepted

    state = start_import(state, Target.PULSE, 1, 0)
    assert bank_valid_word(state) & 0xF == 0b1010
    state = import_done(state)
    assert bank_valid_word(state) & 0xF == 0b1110
    outcome = check_commit(state, select_bank0)
    assert (outcome.reason, outcome.chain) == (Reason.PULSE_BANK, 0)
    state = import_done(start_import(state, Target.PULSE, 0, 0))
    assert bank_valid_word(state) & 0xF == 0b1111
    assert check_commit(state, select_bank0).accepted

    # In normal mode each half keeps its own validity
    normal = BlockState(tuple(replace(config, wide=False) for config in committed))
    normal.pulse_valid[:2] = True
    normal = start_import(normal, Target.PULSE, 1, 1)
    assert bank_valid_word(normal) & 0xF == 0b0111
