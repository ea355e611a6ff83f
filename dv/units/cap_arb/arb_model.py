"""Cycle model of the capture arbiter, writer FIFOs and access pipeline."""

from collections import deque
from dataclasses import dataclass, field

REF, FB, ADAPT, EXPORT = range(4)
REQUESTERS = 4
READERS = (ADAPT, EXPORT)
WRITERS = (REF, FB)

WORD_BITS = 256
ADDR_BITS = 11
WINDOW_BITS = 13
BUDGET_BITS = 13
WEIGHT_BITS = 4
URGENT_LEVEL = 3
LEVEL_BOUND = 3
READ_LATENCY = 3
WINDOW_MIN = 256
WINDOW_MAX = 4096
REGION_WORDS = 1024
PUSH_GAP = 4


@dataclass
class ArbCfg:
    window: int = WINDOW_MIN
    budget: list = field(default_factory=lambda: [(1 << BUDGET_BITS) - 1] * REQUESTERS)
    weight: list = field(default_factory=lambda: [1] * REQUESTERS)

    def pack(self):
        """Bits of mtp_arb_cfg_t: window, budget[3:0], weight[3:0]."""
        bits = self.window
        for r in reversed(range(REQUESTERS)):
            bits = (bits << BUDGET_BITS) | self.budget[r]
        for r in reversed(range(REQUESTERS)):
            bits = (bits << WEIGHT_BITS) | self.weight[r]
        return bits

    def window_length(self):
        return min(max(self.window, WINDOW_MIN), WINDOW_MAX)

    def effective_weight(self, r):
        return self.weight[r] or 1


def pack_req(write, addr, wdata=0):
    """Bits of mtp_cap_req_t: write, addr, wdata."""
    return (int(write) << (ADDR_BITS + WORD_BITS)) | (addr << WORD_BITS) | wdata


class ArbState:
    """Window counter, grant counts, credits and pointer."""

    def __init__(self):
        self.win_count = 0
        self.used = [0] * REQUESTERS
        self.credit = [0] * REQUESTERS
        self.ptr = 0
        # Cycles since each writer last pushed, up to PUSH_GAP
        self.quiet = [PUSH_GAP, PUSH_GAP]

    def blocked(self, cfg, r):
        """Budget used up, waived for a writer that has not pushed for PUSH_GAP cycles."""
        if r in WRITERS and self.quiet[r] >= PUSH_GAP:
            return False
        return self.used[r] >= cfg.budget[r]

    def pushed(self, pushes):
        """Writer pushes of this cycle, seen by the tail rule from the next cycle."""
        for w in WRITERS:
            self.quiet[w] = 0 if pushes[w] else min(self.quiet[w] + 1, PUSH_GAP)

    def step(self, cfg, levels, reader_valid):
        """One cycle of arbitration. Returns the grant (or None) and whether a writer was urgent."""
        requests = [levels[REF] > 0, levels[FB] > 0, reader_valid[0], reader_valid[1]]
        urgent = [level >= URGENT_LEVEL for level in levels]
        grant = None

        # Deadline first
        if urgent[REF] and (not urgent[FB] or levels[REF] >= levels[FB]):
            grant = REF
        elif urgent[FB]:
            grant = FB

        # Regulator and round robin
        if grant is None:
            candidates = [requests[r] and not self.blocked(cfg, r) for r in range(REQUESTERS)]
            order = [(self.ptr + k) % REQUESTERS for k in range(REQUESTERS)]
            with_credit = [r for r in order if candidates[r] and self.credit[r] > 0]
            if with_credit:
                grant = with_credit[0]
                self.credit[grant] -= 1
            elif any(candidates):
                grant = next(r for r in order if candidates[r])
                self.credit = [cfg.effective_weight(r) for r in range(REQUESTERS)]
                self.credit[grant] -= 1
            if grant is not None:
                self.ptr = (grant + 1) % REQUESTERS

        # Window counting
        if self.win_count >= cfg.window_length() - 1:
            self.win_count = 0
            self.used = [0] * REQUESTERS
        else:
            self.win_count += 1
            if grant is not None:
                self.used[grant] += 1
        return grant, any(urgent)


class CapModel:
    """Arbiter, writer FIFOs, access pipeline and memory of mtp_cap.

    A memory word holds either one known value, a set of values (a write cut by reset), or is
    absent when it has never been written.
    """

    def __init__(self):
        self.memory = {}
        self.reset()

    def reset(self):
        self.arb = ArbState()
        self.fifo = [deque(), deque()]
        self.last_access = None
        # Reads started in the last two cycles, newest first
        self.responses = deque([None] * (READ_LATENCY - 1), maxlen=READ_LATENCY - 1)

    def cut_by_reset(self):
        """Reset asserted. The write granted in the last cycle may or may not reach the RAM."""
        access = self.last_access
        if access is not None and access[0] == "write":
            _, addr, data = access
            old = self.memory.get(addr)
            options = set(old) if isinstance(old, frozenset) else {old}
            self.memory[addr] = frozenset(options | {data})
        self.reset()

    def levels(self):
        return [len(queue) for queue in self.fifo]

    def step(self, cfg, pushes, reader_valid, reader_addr):
        """Advance one cycle. pushes holds (addr, data) or None for each writer.

        Returns the grant, the urgency flag, the response due in this cycle as
        (reader, addr, value) or None, and the levels at the start of the cycle.
        """
        levels = self.levels()
        response = self.responses[-1]
        grant, urgent = self.arb.step(cfg, levels, reader_valid)

        # Access performed in this cycle, granted one cycle ago
        access = self.last_access
        read_due = None
        if access is not None:
            kind, addr, data = access
            if kind == "write":
                self.memory[addr] = data
            else:
                read_due = (data, addr, self.memory.get(addr))

        # Grant of this cycle enters the pipeline
        new_access = None
        if grant in WRITERS:
            addr, data = self.fifo[grant].popleft()
            new_access = ("write", addr, data)
        elif grant in READERS:
            new_access = ("read", reader_addr[grant - ADAPT], grant)
        self.last_access = new_access
        self.responses.appendleft(read_due)

        for w in WRITERS:
            if pushes[w] is not None:
                self.fifo[w].append(pushes[w])
        self.arb.pushed([p is not None for p in pushes])
        return grant, urgent, response, levels
