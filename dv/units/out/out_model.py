"""Clock model of the output stage and PA protection, written from the transmit specification."""

from dataclasses import dataclass

LAT_OUT = 8
UNITY = 16384
RAMP_FALL = 4096
# F(t) = L(t - 3)
LATCH_TO_RAMP = 3
# The average cause of clock t is the block that ended in clock t - 1
AVERAGE_DELAY = 1
RAIL_MIN = -32768
RAIL_MAX = 32767

# Output configuration fields that travel with a pair
OUT_FIELDS = [
    "wide",
    "out_gain",
    "out_ramp_step",
    "out_avg_window_log2",
    "out_avg_threshold",
    "out_peak_threshold",
    "out_protect_enable",
]
RESET_CFG = dict.fromkeys(OUT_FIELDS, 0)


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return min(max(value, RAIL_MIN), RAIL_MAX), value < RAIL_MIN or value > RAIL_MAX


@dataclass
class Outputs:
    data: int
    valid: int
    sat: int
    pa_en: int
    pa_ramp: int
    status: int
    fault_set: int

    def as_tuple(self):
        return (self.data, self.valid, self.sat, self.pa_en, self.pa_ramp, self.status, self.fault_set)


@dataclass
class HalfInputs:
    """Per-cycle inputs of one output stage, as driven before the rising edge of the cycle."""

    rails: list
    markers: list
    cfgs: list
    rst: list
    pin_at_edge: list
    clear: list


def pack_rails(rails):
    word = 0
    for index, value in enumerate(rails):
        word |= (value & 0xFFFF) << (16 * index)
    return word


def scaled_pairs(rails, markers, cfgs, rst):
    """y1 rails, valid, saturated sample count and configuration of the pair taken in each cycle."""
    enable = 0
    cfg = dict(RESET_CFG)
    pairs = []
    for c in range(len(rails)):
        if not rst[c]:
            enable = 0
            cfg = dict(RESET_CFG)
            pairs.append(((0, 0, 0, 0), 0, 0, dict(cfg)))
            continue
        if markers[c]:
            enable = cfgs[c]["enable"]
            cfg = {name: cfgs[c][name] for name in OUT_FIELDS}
        if not enable:
            pairs.append(((0, 0, 0, 0), 0, 0, cfg))
            continue
        y1 = []
        sat = [False, False]
        for index, x in enumerate(rails[c]):
            value, clipped = sat16(rnd(int(x) * cfg["out_gain"], 14))
            y1.append(value)
            sat[index // 2] |= clipped
        pairs.append((tuple(y1), 1, sum(sat), cfg))
    return pairs


def sample_powers(y1):
    i0, q0, i1, q1 = y1
    return i0 * i0 + q0 * q0, i1 * i1 + q1 * q1


INVALID = ((0, 0, 0, 0), 0, 0, dict(RESET_CFG))


class Half:
    """State of one output stage: latch, ramp and average block sum."""

    def __init__(self, inputs, partner):
        self.inputs = inputs
        self.partner = partner
        self.pairs = scaled_pairs(inputs.rails, inputs.markers, inputs.cfgs, inputs.rst)
        self.expected = []
        self.t = None

    def start_clock(self, m):
        rst = self.inputs.rst
        if m == 0 or not rst[m - 1]:
            self.t = 0
            self.latch = {"pin": 0, "peak": 0, "avg": 0}
            self.latch_history = []
            self.ramp = 0
            self.block_sum = 0
            self.avg_events = {}
            self.fault_set = 0
        else:
            self.t += 1
        # A pair needs LAT_OUT clocks since reset to reach the port
        self.port = self.pairs[m - LAT_OUT] if self.t >= LAT_OUT else INVALID

    def wide(self):
        return bool(self.port[3]["wide"])

    def powers(self, other):
        """Sample powers seen by this half's detectors: its own two, and the other half's two when wide."""
        own = list(sample_powers(self.port[0]))
        if self.wide() and not self.partner:
            own += list(sample_powers(other.port[0])) if other is not None else [0, 0]
        return own

    def detect(self, other):
        """Peak event of the pair at the port, and the average event of a block ending in this clock."""
        _, _, _, cfg = self.port
        powers = self.powers(other)
        self.block_sum += sum(powers)
        window = cfg["out_avg_window_log2"]
        if self.t % (1 << window) == (1 << window) - 1:
            shift = window + (2 if self.wide() and not self.partner else 1)
            mean = self.block_sum >> shift
            self.avg_events[self.t] = int(bool(cfg["out_protect_enable"]) and mean > cfg["out_avg_threshold"])
            self.block_sum = 0
        return int(bool(cfg["out_protect_enable"]) and max(powers) > cfg["out_peak_threshold"])

    def step_ramp(self):
        """Own ramp gain R of this clock."""
        y1, valid, _, cfg = self.port
        self.latch_history.append(int(any(self.latch.values())))
        t = self.t
        fault = self.latch_history[t - LATCH_TO_RAMP] if t >= LATCH_TO_RAMP else 0
        if not valid:
            ramp = 0
        elif fault:
            ramp = max(self.ramp - RAMP_FALL, 0)
        elif cfg["out_ramp_step"] == 0:
            ramp = UNITY
        else:
            ramp = min(self.ramp + cfg["out_ramp_step"], UNITY)
        self.ramp = ramp
        return ramp

    def output(self, applied, pins_active):
        y1, valid, sat, _ = self.port
        latch = self.latch
        data = pack_rails([rnd(v * applied, 14) for v in y1]) if valid else 0
        status = int(any(latch.values())) | (latch["pin"] << 1) | (latch["peak"] << 2) | (latch["avg"] << 3)
        pa_en = int(bool(valid) and applied > 0 and pins_active)
        pa_ramp = applied if pins_active else 0
        self.expected.append(Outputs(data, valid, sat, pa_en, pa_ramp, status, self.fault_set))

    def update_latch(self, m, peak):
        t = self.t
        pin = self.inputs.pin_at_edge[m - 2] if t >= 2 else 0
        avg = self.avg_events.get(t - AVERAGE_DELAY, 0)
        cause = {"pin": pin, "peak": peak, "avg": avg}
        if self.partner and self.wide():
            cause = dict.fromkeys(cause, 0)
        clear = self.inputs.clear[m]
        was_set = any(self.latch.values())
        self.fault_set = int(any(cause.values()) and (not was_set or clear))
        self.latch = {name: int(cause[name] or (self.latch[name] and not clear)) for name in self.latch}


def reference_halves(lead_inputs, partner_inputs=None):
    """Expected outputs of a lead and, if given, its partner, in every cycle.

    Inputs are per cycle: the pair, marker and configuration driven before the rising edge
    of the cycle, rst (0 holds reset over that edge), the pa_fault level seen by that edge
    and the clear pulse. Cycle m shows the state after the edge of cycle m - 1. A lead with
    no partner sees a partner whose powers are zero, as in the one-chain build.
    """
    lead = Half(lead_inputs, partner=False)
    partner = Half(partner_inputs, partner=True) if partner_inputs is not None else None
    halves = [lead] + ([partner] if partner else [])
    for m in range(len(lead_inputs.rails)):
        for half in halves:
            half.start_clock(m)
        peaks = [lead.detect(partner)]
        if partner:
            peaks.append(partner.detect(lead))
        lead_ramp = lead.step_ramp()
        lead.output(lead_ramp, pins_active=True)
        if partner:
            own_ramp = partner.step_ramp()
            wide = partner.wide()
            partner.output(lead_ramp if wide else own_ramp, pins_active=not wide)
        for half, peak in zip(halves, peaks):
            half.update_latch(m, peak)
    return [half.expected for half in halves]


def reference(rails, markers, cfgs, rst, pin_at_edge, clear):
    """Expected outputs of one output stage with its link input at zero."""
    return reference_halves(HalfInputs(rails, markers, cfgs, rst, pin_at_edge, clear))[0]
