"""Cycle model of the observation unit, from its specification."""

from dataclasses import dataclass, field

FLUSH_WAIT = 16
FB_REGION = 1024
FB_MAX = 8191
FB_MIN = -8192
DROP_MARK = 0x0002


@dataclass
class ObsCfg:
    settle: int = 0
    cap_len: int = 0
    flat_len: int = 0xFFFF
    sat_limit: int = 0xFFFF
    drop_limit: int = 0xFFFF
    ratio_lo: int = 0
    ratio_hi: int = 0xFFFF
    dc_shift: int = 0


@dataclass
class Inputs:
    """Port values of mtp_obs in one cycle."""
    cfg: ObsCfg
    cap_start: int = 0
    cap_chain: int = 0
    ref: list = field(default_factory=lambda: [((0, 0), (0, 0))] * 4)
    marker: list = field(default_factory=lambda: [0] * 4)
    fb: tuple = ((0, 0), (0, 0))
    fb_valid: int = 1
    ref_level: int = 0
    fb_level: int = 0
    alloc_ok: int = 0
    alloc_slot: int = 0
    eff_len: int = 0


@dataclass
class Outputs:
    obs_sel: int = 0
    cap_busy: int = 0
    alloc_valid: int = 0
    cap_end_valid: int = 0
    cap_end_slot: int = None
    cap_end_keep: int = None
    cap_done: int = 0
    cap_fail: int = 0
    cap_discard: int = 0
    cap_slot: int = 0
    cap_sat_count: int = 0
    cap_drop_count: int = 0
    cap_ref_power: int = 0
    cap_fb_power: int = 0
    cap_flat: int = 0
    ref_push: tuple = None
    fb_push: tuple = None


def sat14(value):
    return max(FB_MIN, min(FB_MAX, value))


def u16(value):
    return value & 0xFFFF


def pack_sample(i, q):
    return (u16(q) << 16) | u16(i)


def pack_word(samples):
    """Eight (I, Q) samples, sample 0 in bits [31:0]."""
    word = 0
    for k, (i, q) in enumerate(samples):
        word |= pack_sample(i, q) << (32 * k)
    return word


class DcRail:
    """DC removal of one rail."""

    def __init__(self):
        self.m = 0

    def output(self, x, shift):
        if shift == 0:
            return x
        return sat14(x - (self.m >> 16))

    def update(self, x0, x1, shift, clear, hold):
        if clear or shift == 0:
            self.m = 0
        elif not hold:
            u = (x0 + x1) << 15
            self.m = self.m - (self.m >> shift) + (u >> shift)
            assert -(1 << 30) <= self.m < (1 << 30), "DC state outside 31 bits"


class Capture:
    """One capture attempt in its slot."""

    def __init__(self, alloc_cycle, slot, eff_len, cfg):
        self.a = alloc_cycle
        self.slot = slot
        self.n = 2048 << min(eff_len, 2)
        self.limits = (cfg.flat_len, cfg.sat_limit, cfg.drop_limit, cfg.ratio_lo, cfg.ratio_hi)
        self.ref = []
        self.fb = []
        self.raw = []
        self.valid = []
        self.marker_pair = None

    @property
    def pairs(self):
        return self.n // 2

    def base(self):
        return self.slot * self.n // 8

    def word(self, w):
        ref_samples = []
        fb_samples = []
        for m in range(4 * w, 4 * w + 4):
            ref_samples += list(self.ref[m])
            fb_samples += list(self.fb[m])
        return pack_word(ref_samples), pack_word(fb_samples)

    def results(self):
        sat = drop = 0
        ref_power = fb_power = 0
        flat = False
        run = 0
        previous = None
        for m in range(self.pairs):
            for k in range(2):
                i, q = self.ref[m][k]
                ref_power += i * i + q * q
                if not self.valid[m]:
                    drop += 1
                    run = 0
                    previous = None
                    continue
                raw = self.raw[m][k]
                if FB_MIN in raw or FB_MAX in raw:
                    sat += 1
                run = run + 1 if (run and raw == previous) else 1
                previous = raw
                flat |= run > self.limits[0]
                fi, fq = self.fb[m][k]
                fb_power += (fi & ~3) ** 2 + fq * fq
        return sat, drop, ref_power, fb_power, int(flat)

    def failed(self):
        sat, drop, ref_power, fb_power, flat = self.results()
        _, sat_limit, drop_limit, ratio_lo, ratio_hi = self.limits
        scaled = fb_power * 4096
        ratio_ok = ratio_lo * ref_power <= scaled <= ratio_hi * ref_power
        return int(sat > sat_limit or drop > drop_limit or flat or not ratio_ok)


class ObsModel:
    def __init__(self, num_chains=4):
        self.num_chains = num_chains
        self.reset()

    def reset(self):
        self.cycle = 0
        self.state = "idle"
        self.obs_sel = 0
        self.settle_left = 0
        self.dc = [DcRail(), DcRail()]
        self.capture = None
        self.end_from = None
        self.last_push = None
        self.captures = []

    def step(self, inp):
        """Outputs of the current cycle, then the state at its end."""
        t = self.cycle
        out = Outputs(obs_sel=self.obs_sel, cap_busy=int(self.state != "idle"))
        start = switch = False
        next_state = self.state
        capture = self.capture

        if self.state == "idle" and inp.cap_start:
            start = True
            chain = inp.cap_chain if inp.cap_chain < self.num_chains else 0
            switch = chain != self.obs_sel
            if switch:
                self.obs_sel_next = chain
            if switch and inp.cfg.settle:
                self.settle_left = inp.cfg.settle
                next_state = "settle"
            else:
                next_state = "alloc"
        elif self.state == "settle":
            self.settle_left -= 1
            if self.settle_left == 0:
                next_state = "alloc"
        elif self.state == "alloc":
            out.alloc_valid = 1
            if inp.alloc_ok:
                capture = Capture(t, inp.alloc_slot, inp.eff_len, inp.cfg)
                self.captures.append(capture)
                next_state = "run"
            else:
                out.cap_fail = 1
                next_state = "idle"
        elif self.state == "run":
            m = t - capture.a - 1
            self.take_pair(capture, inp)
            if inp.marker[self.obs_sel]:
                capture.marker_pair = m
                self.end_from = t + 2
                next_state = "discard"
            elif m == capture.pairs - 1:
                self.end_from = capture.a + capture.pairs + FLUSH_WAIT
                next_state = "flush"
        elif self.state == "flush":
            if t >= self.end_from and inp.ref_level == 0 and inp.fb_level == 0:
                sat, drop, ref_power, fb_power, flat = capture.results()
                out.cap_end_valid, out.cap_end_slot, out.cap_end_keep = 1, capture.slot, 1
                out.cap_done = 1
                out.cap_fail = capture.failed()
                out.cap_slot = capture.slot
                out.cap_sat_count, out.cap_drop_count = sat, drop
                out.cap_ref_power, out.cap_fb_power, out.cap_flat = ref_power, fb_power, flat
                next_state = "idle"
        elif self.state == "discard":
            if t >= self.end_from and inp.ref_level == 0 and inp.fb_level == 0:
                out.cap_end_valid, out.cap_end_slot, out.cap_end_keep = 1, capture.slot, 0
                out.cap_discard = 1
                out.cap_slot = capture.slot
                next_state = "alloc"

        # Pushes of any live capture
        if capture is not None and self.state in ("run", "flush", "discard"):
            w, rest = divmod(t - capture.a - 8, 4)
            stop = None if capture.marker_pair is None else capture.a + capture.marker_pair + 2
            if rest == 0 and 0 <= w < capture.pairs // 4 and (stop is None or t <= stop):
                ref_word, fb_word = capture.word(w)
                out.ref_push = (capture.base() + w, ref_word)
                out.fb_push = (FB_REGION + capture.base() + w, fb_word)

        # DC removal runs in every cycle
        shift = inp.cfg.dc_shift
        hold = self.state == "settle" or not inp.fb_valid
        for rail, dc in enumerate(self.dc):
            dc.update(inp.fb[0][rail], inp.fb[1][rail], shift, switch, hold)

        if switch:
            self.obs_sel = self.obs_sel_next
        self.state = next_state
        self.capture = capture
        self.cycle += 1
        return out

    def take_pair(self, capture, inp):
        shift = inp.cfg.dc_shift
        capture.ref.append(inp.ref[self.obs_sel])
        capture.valid.append(inp.fb_valid)
        capture.raw.append(inp.fb)
        if not inp.fb_valid:
            capture.fb.append(((DROP_MARK, 0), (DROP_MARK, 0)))
            return
        samples = []
        for k in range(2):
            raw_i, raw_q = inp.fb[k]
            y_i = self.dc[0].output(raw_i, shift)
            y_q = self.dc[1].output(raw_q, shift)
            sat = int(FB_MIN in (raw_i, raw_q) or FB_MAX in (raw_i, raw_q))
            samples.append(((y_i << 2) | sat, y_q << 2))
        capture.fb.append(tuple(samples))
