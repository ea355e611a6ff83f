"""Cycle model of the capture memory arbiter, slots and memory, from the capture specification."""

from dataclasses import dataclass, field

REQUESTERS = 4
REF, FB, ADAPT, EXPORT = range(REQUESTERS)
FIFO_DEPTH = 4
URGENT_LEVEL = 3
READ_LATENCY = 3
WINDOW_MIN = 256
WINDOW_MAX = 4096
SLOTS = 4
PUSH_GAP = 4


@dataclass
class ArbCfg:
    window: int = 1024
    budget: list = field(default_factory=lambda: [4096] * REQUESTERS)
    weight: list = field(default_factory=lambda: [1] * REQUESTERS)

    def pack(self):
        """Bits of mtp_arb_cfg_t: window, then budget[3..0], then weight[3..0]."""
        value = self.window
        for r in reversed(range(REQUESTERS)):
            value = (value << 13) | self.budget[r]
        for r in reversed(range(REQUESTERS)):
            value = (value << 4) | self.weight[r]
        return value


class ArbModel:
    def __init__(self):
        self.win_count = 0
        self.used = [0] * REQUESTERS
        self.credit = [0] * REQUESTERS
        self.ptr = 0
        self.level = [0, 0]
        self.quiet = [PUSH_GAP, PUSH_GAP]

    def blocked(self, cfg, r):
        """A writer that has not pushed for PUSH_GAP cycles is never blocked."""
        if r in (REF, FB) and self.quiet[r] >= PUSH_GAP:
            return False
        return self.used[r] >= cfg.budget[r]

    def urgent(self, writer):
        return self.level[writer] >= URGENT_LEVEL

    def step(self, cfg, push, adapt_valid, exp_valid):
        """Advance one cycle and return the granted requester or None."""
        window = min(max(cfg.window, WINDOW_MIN), WINDOW_MAX)
        last = self.win_count >= window - 1
        req = [self.level[REF] > 0, self.level[FB] > 0, adapt_valid, exp_valid]
        grant = None

        if self.urgent(REF) or self.urgent(FB):
            if self.urgent(REF) and (not self.urgent(FB) or self.level[REF] >= self.level[FB]):
                grant = REF
            else:
                grant = FB
        else:
            candidate = [req[r] and not self.blocked(cfg, r) for r in range(REQUESTERS)]
            if any(candidate):
                weight = [w if w else 1 for w in cfg.weight]
                with_credit = [candidate[r] and self.credit[r] > 0 for r in range(REQUESTERS)]
                new_round = not any(with_credit)
                pool = candidate if new_round else with_credit
                order = [(self.ptr + i) % REQUESTERS for i in range(REQUESTERS)]
                grant = next(r for r in order if pool[r])
                if new_round:
                    self.credit = list(weight)
                    self.credit[grant] = weight[grant] - 1
                else:
                    self.credit[grant] -= 1
                self.ptr = (grant + 1) % REQUESTERS

        if last:
            self.win_count = 0
            self.used = [0] * REQUESTERS
        else:
            self.win_count += 1
            if grant is not None:
                self.used[grant] += 1

        for writer in (REF, FB):
            self.level[writer] += push[writer] - (grant == writer)
            self.quiet[writer] = 0 if push[writer] else min(self.quiet[writer] + 1, PUSH_GAP)
        return grant


class SlotModel:
    def __init__(self):
        self.capture = [False] * SLOTS
        self.hold = [False] * SLOTS
        self.export = [False] * SLOTS
        self.eff_len = 0

    def exists(self, slot):
        return slot < (SLOTS >> self.eff_len)

    def owned(self, slot):
        return self.capture[slot] or self.hold[slot] or self.export[slot]

    def free_map(self):
        return sum(1 << s for s in range(SLOTS) if self.exists(s) and not self.owned(s))

    def alloc(self):
        """alloc_ok and alloc_slot."""
        free = self.free_map()
        if not free:
            return False, 0
        return True, (free & -free).bit_length() - 1

    def exp_acquire_ok(self, slot):
        return self.exists(slot) and self.hold[slot] and not self.export[slot]

    def step(self, cap_len, alloc=False, cap_end=None, keep=False, hold_release=None,
             exp_acquire=None, exp_release=None):
        """Apply one cycle of commands, each evaluated against the state at the start."""
        alloc_ok, alloc_slot = self.alloc()
        acquire_ok = exp_acquire is not None and self.exp_acquire_ok(exp_acquire)
        all_free = not any(self.owned(s) for s in range(SLOTS))
        capture = list(self.capture)
        hold = list(self.hold)
        export = list(self.export)
        if cap_end is not None:
            assert self.capture[cap_end], "capture end on a slot without capture"
            capture[cap_end] = False
        if alloc and alloc_ok:
            capture[alloc_slot] = True
        if hold_release is not None:
            hold[hold_release] = False
        if cap_end is not None and keep:
            hold[cap_end] = True
        if exp_release is not None:
            assert self.export[exp_release], "export release on a slot without export"
            export[exp_release] = False
        if acquire_ok:
            export[exp_acquire] = True
        if all_free and not alloc:
            self.eff_len = min(cap_len, 2)
        self.capture, self.hold, self.export = capture, hold, export
        return (alloc_ok and alloc), alloc_slot, acquire_ok
