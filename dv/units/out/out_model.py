"""Clock model of the output stage and PA protection, written from the transmit specification."""

from dataclasses import dataclass

LAT_OUT = 8
UNITY = 16384
RAMP_FALL = 1024
RAIL_MIN = -32768
RAIL_MAX = 32767

# Output configuration fields that travel with a pair
OUT_FIELDS = [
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


def pack_rails(rails):
    word = 0
    for index, value in enumerate(rails):
        word |= (value & 0xFFFF) << (16 * index)
    return word


def scaled_pairs(rails, markers, cfgs, rst):
    """y1 rails, valid, saturation flags and configuration of the pair taken in each cycle."""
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
        pairs.append((tuple(y1), 1, int(sat[0]) | (int(sat[1]) << 1), cfg))
    return pairs


def sample_powers(y1):
    i0, q0, i1, q1 = y1
    return i0 * i0 + q0 * q0, i1 * i1 + q1 * q1


def reference(rails, markers, cfgs, rst, pin_at_edge, clear):
    """Expected outputs in every cycle.

    Inputs are per cycle: the pair, marker and configuration driven before the rising edge
    of the cycle, rst (0 holds reset over that edge), the pa_fault level seen by that edge
    and the clear pulse. Cycle m shows the state after the edge of cycle m - 1.
    """
    cycles = len(rails)
    pairs = scaled_pairs(rails, markers, cfgs, rst)
    invalid = ((0, 0, 0, 0), 0, 0, dict(RESET_CFG))

    def dac_pair(m, t):
        # A pair needs LAT_OUT clocks since reset to reach the port
        return pairs[m - LAT_OUT] if t >= LAT_OUT else invalid

    expected = []
    t = None
    for m in range(cycles):
        if m == 0 or not rst[m - 1]:
            t = 0
            latch = {"pin": 0, "peak": 0, "avg": 0}
            latch_history = []
            ramp_prev = 0
            block_sum = 0
            avg_events = {}
            fault_set = 0
        else:
            t += 1

        # Average detector on the pair at the port in this clock
        y1, valid, sat, cfg = dac_pair(m, t)
        p0, p1 = sample_powers(y1)
        block_sum += p0 + p1
        window = cfg["out_avg_window_log2"]
        if t % (1 << window) == (1 << window) - 1:
            mean = block_sum >> (window + 1)
            avg_events[t] = int(bool(cfg["out_protect_enable"]) and mean > cfg["out_avg_threshold"])
            block_sum = 0

        # Ramp gain and the output of this clock
        latch_history.append(int(any(latch.values())))
        fault = latch_history[t - 4] if t >= 4 else 0
        if not valid:
            ramp = 0
        elif fault:
            ramp = max(ramp_prev - RAMP_FALL, 0)
        elif cfg["out_ramp_step"] == 0:
            ramp = UNITY
        else:
            ramp = min(ramp_prev + cfg["out_ramp_step"], UNITY)
        data = pack_rails([rnd(v * ramp, 14) for v in y1]) if valid else 0
        status = int(any(latch.values())) | (latch["pin"] << 1) | (latch["peak"] << 2) | (latch["avg"] << 3)
        expected.append(Outputs(data, valid, sat, int(bool(valid) and ramp > 0), ramp, status, fault_set))
        ramp_prev = ramp

        # Causes of this clock and the latch of the next
        pin = pin_at_edge[m - 2] if t >= 2 else 0
        peak = 0
        if m + 1 < cycles:
            y1_next, _, _, cfg_next = dac_pair(m + 1, t + 1)
            if cfg_next["out_protect_enable"]:
                peak = int(max(sample_powers(y1_next)) > cfg_next["out_peak_threshold"])
        avg = avg_events.get(t - 3, 0)
        cause = {"pin": pin, "peak": peak, "avg": avg}
        was_set = any(latch.values())
        fault_set = int(any(cause.values()) and (not was_set or clear[m]))
        latch = {name: int(cause[name] or (latch[name] and not clear[m])) for name in latch}
    return expected
