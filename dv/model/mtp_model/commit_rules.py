"""Commit and import checks of the configuration unit, with the pair's wide bit."""

from dataclasses import dataclass, field, replace
from enum import IntEnum, IntFlag

import numpy as np


class Reason(IntEnum):
    ACCEPTED = 0
    PENDING = 1
    PULSE_BANK = 2
    LUT_BANK = 3
    MODE_CHANGE = 4
    WIDE_ADAPT = 5


class ImportReason(IntEnum):
    ACCEPTED = 0
    BUSY = 1
    BANK_SELECTED = 2
    BAD_TARGET = 3
    WIDE_PARTNER = 4


class ModeCause(IntFlag):
    """COMMIT_STATUS.MODE_CAUSE, bit 0 of the field being register bit 12."""

    NONE = 0
    ENABLE = 1
    JOB = 2
    CAPTURE = 4
    TRIAL = 8
    IMPORT = 16


class Target(IntEnum):
    PULSE = 0
    LUT = 1
    COEF = 2


@dataclass(frozen=True)
class ChainLive:
    """What the configuration unit sees of one chain's adaptation in the access cycle."""

    scheduler_job: bool = False  # capture start to job end, the queued job included
    manager_job: bool = False  # job_busy with job_chain naming the chain
    owned: bool = False  # lut_bank_own
    owned_bank: int = 0  # lut_bank_sel
    capture: bool = False
    trial: bool = False


@dataclass(frozen=True)
class Import:
    target: Target
    chain: int
    bank: int = 0


@dataclass
class Outcome:
    accepted: bool
    reason: int
    chain: int = 0
    mode_cause: ModeCause = ModeCause.NONE
    changed_pairs: tuple = ()


@dataclass
class BlockState:
    """Committed and pending structs (a tuple of ChainConfig each), bank validity and live state.

    The wide bit of pair k is the lead's ``wide`` field; a write of PAIR_CTRL sets both chains'
    fields, so the two are always equal.
    """

    committed: tuple
    pending: tuple = None
    pulse_valid: np.ndarray = None
    lut_valid: np.ndarray = None
    live: tuple = None
    busy_import: Import = None

    def __post_init__(self):
        chains = len(self.committed)
        if self.pulse_valid is None:
            self.pulse_valid = np.zeros((chains, 2), dtype=bool)
        if self.lut_valid is None:
            self.lut_valid = np.zeros((chains, 2), dtype=bool)
        if self.live is None:
            self.live = tuple(ChainLive() for _ in range(chains))

    @property
    def chains(self):
        return len(self.committed)

    def pairs(self):
        return range(self.chains // 2)


def pair_wide(struct, pair):
    return bool(struct[2 * pair].wide)


def effective(struct, chain):
    """The slice that chain's units load: the lead's for the partner of a wide pair."""
    if chain % 2 and chain < len(struct) and pair_wide(struct, chain // 2):
        return struct[chain - 1]
    return struct[chain]


def effective_struct(struct):
    return tuple(effective(struct, chain) for chain in range(len(struct)))


def mode_changes(state, snapshot):
    return tuple(pair for pair in state.pairs() if pair_wide(snapshot, pair) != pair_wide(state.committed, pair))


def mode_causes(state, snapshot, chain):
    live = state.live[chain]
    causes = ModeCause.NONE
    if effective(state.committed, chain).enable or effective(snapshot, chain).enable:
        causes |= ModeCause.ENABLE
    if live.scheduler_job or live.manager_job or live.owned:
        causes |= ModeCause.JOB
    if live.capture:
        causes |= ModeCause.CAPTURE
    if live.trial:
        causes |= ModeCause.TRIAL
    if state.busy_import is not None and state.busy_import.chain == chain:
        causes |= ModeCause.IMPORT
    return causes


def starts_to_adapt(state, snapshot, chain):
    new = effective(snapshot, chain)
    old = effective(state.committed, chain)
    return bool(new.enable and new.adapt_enable) and not (old.enable and old.adapt_enable)


def bank_failures(state, snapshot, chain):
    """(fails reason 2, fails reason 3) for one chain, on its effective slice."""
    config = effective(snapshot, chain)
    busy = state.busy_import
    pulse = bool(config.enable and config.cfr.stages and not state.pulse_valid[chain][config.cfr.pulse_bank])
    if busy is not None and busy.chain == chain and busy.target == Target.PULSE and busy.bank == config.cfr.pulse_bank:
        pulse = True
    bank = config.dpd.lut_bank
    lut = bool(config.enable and not config.dpd.bypass and not state.lut_valid[chain][bank])
    if starts_to_adapt(state, snapshot, chain) and not state.lut_valid[chain][bank]:
        lut = True
    if busy is not None and busy.chain == chain:
        if busy.target == Target.LUT and busy.bank == bank:
            lut = True
        if busy.target in (Target.LUT, Target.COEF) and config.adapt_enable:
            lut = True
    return pulse, lut


def check_commit(state, snapshot):
    """Outcome of a COMMIT.GO write whose shadow is snapshot, against the state of its cycle."""
    snapshot = tuple(snapshot)
    if state.pending is not None:
        return Outcome(False, Reason.PENDING)

    changed = mode_changes(state, snapshot)
    for pair in changed:
        for chain in (2 * pair, 2 * pair + 1):
            causes = mode_causes(state, snapshot, chain)
            if causes:
                return Outcome(False, Reason.MODE_CHANGE, chain, causes)

    for pair in state.pairs():
        if pair_wide(snapshot, pair) and snapshot[2 * pair].adapt_enable:
            return Outcome(False, Reason.WIDE_ADAPT, 2 * pair)

    for chain in range(state.chains):
        pulse, lut = bank_failures(state, snapshot, chain)
        if pulse:
            return Outcome(False, Reason.PULSE_BANK, chain)
        if lut:
            return Outcome(False, Reason.LUT_BANK, chain)
    return Outcome(True, Reason.ACCEPTED, changed_pairs=changed)


def accept(state, snapshot):
    """The state from the cycle after an accepted commit, before its marker."""
    outcome = check_commit(state, snapshot)
    if not outcome.accepted:
        raise ValueError(f"commit refused with reason {outcome.reason}")
    pulse_valid = state.pulse_valid.copy()
    lut_valid = state.lut_valid.copy()
    for pair in outcome.changed_pairs:
        pulse_valid[2 * pair:2 * pair + 2] = False
        lut_valid[2 * pair:2 * pair + 2] = False
    return replace(state, pending=tuple(snapshot), pulse_valid=pulse_valid, lut_valid=lut_valid), outcome


def take_marker(state):
    """The pending struct becomes the committed one."""
    if state.pending is None:
        return state
    return replace(state, committed=state.pending, pending=None)


def wide_for_imports(state, pair):
    return pair_wide(state.committed, pair) or (state.pending is not None and pair_wide(state.pending, pair))


def bank_selected(state, target, chain, bank):
    structs = [state.committed] + ([state.pending] if state.pending is not None else [])
    for struct in structs:
        config = effective(struct, chain)
        selected = config.cfr.pulse_bank if target == Target.PULSE else config.dpd.lut_bank
        if selected == bank:
            return True
    if target == Target.LUT:
        owner = chain - 1 if chain % 2 and pair_wide(state.committed, chain // 2) else chain
        live = state.live[owner]
        if live.owned and live.owned_bank == bank:
            return True
    return False


def adapts(state, chain):
    structs = [state.committed] + ([state.pending] if state.pending is not None else [])
    if any(effective(struct, chain).adapt_enable for struct in structs):
        return True
    owners = [chain]
    if chain % 2 and pair_wide(state.committed, chain // 2):
        owners.append(chain - 1)
    return any(state.live[owner].owned or state.live[owner].manager_job for owner in owners)


def check_import(state, target, chain, bank=0):
    """Outcome of an IMP_START write against the state of its cycle."""
    target = int(target)
    if target == 3 or chain >= state.chains:
        return Outcome(False, ImportReason.BAD_TARGET)
    if state.busy_import is not None:
        return Outcome(False, ImportReason.BUSY)
    if target in (Target.LUT, Target.COEF) and chain < 2 * (state.chains // 2):
        pair = chain // 2
        if chain % 2 and wide_for_imports(state, pair):
            return Outcome(False, ImportReason.WIDE_PARTNER)
        if state.pending is not None and pair_wide(state.pending, pair) != pair_wide(state.committed, pair):
            return Outcome(False, ImportReason.WIDE_PARTNER)
    if target in (Target.PULSE, Target.LUT) and bank_selected(state, Target(target), chain, bank):
        return Outcome(False, ImportReason.BANK_SELECTED)
    if target in (Target.LUT, Target.COEF) and adapts(state, chain):
        return Outcome(False, ImportReason.BANK_SELECTED)
    return Outcome(True, ImportReason.ACCEPTED)


def start_import(state, target, chain, bank=0):
    """The state after an accepted IMP_START: the target bank (and a wide partner's) reads invalid."""
    outcome = check_import(state, target, chain, bank)
    if not outcome.accepted:
        raise ValueError(f"import refused with reason {outcome.reason}")
    state = replace(state, busy_import=Import(Target(int(target)), chain, bank), pulse_valid=state.pulse_valid.copy(),
                    lut_valid=state.lut_valid.copy())
    if target == Target.PULSE:
        # Both halves of a wide pulse bank must come from one pulse, so an import into one
        # half of a bank valid in both takes the other half out too.
        if chain < 2 * (state.chains // 2) and wide_for_imports(state, chain // 2):
            other = chain ^ 1
            if state.pulse_valid[chain][bank] and state.pulse_valid[other][bank]:
                state.pulse_valid[other][bank] = False
        state.pulse_valid[chain][bank] = False
    elif target == Target.LUT:
        for each in _lut_followers(state, chain):
            state.lut_valid[each][bank] = False
    return state


def import_done(state, error=False):
    busy = state.busy_import
    if busy is None:
        return state
    state = replace(state, busy_import=None, pulse_valid=state.pulse_valid.copy(), lut_valid=state.lut_valid.copy())
    if not error:
        if busy.target == Target.PULSE:
            state.pulse_valid[busy.chain][busy.bank] = True
        elif busy.target == Target.LUT:
            for each in _lut_followers(state, busy.chain):
                state.lut_valid[each][busy.bank] = True
    return state


def _lut_followers(state, chain):
    """The lead of a pair wide in the committed struct carries the partner's LUT validity along."""
    if chain % 2 == 0 and chain + 1 < state.chains and pair_wide(state.committed, chain // 2):
        return (chain, chain + 1)
    return (chain,)


def check_job_request(state, chain):
    """An ADAPT_JOB write for the partner of a pair wide in cfg gets PSLVERR."""
    return not (chain % 2 and chain < state.chains and pair_wide(state.committed, chain // 2))
