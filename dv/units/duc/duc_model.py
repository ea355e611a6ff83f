"""Reference model of the DUC, from the transmit path specification."""

import re
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
COEFFICIENTS = ROOT / "doc/spec/coefficients.rst"

CARRIERS = 2
TAPS = 54
INTERP = 3
WIDE_TAPS = 108
WIDE_INTERP = 6
TAPS_PER_PHASE = 18


def _literal_blocks(text):
    """Integer lists of the literal blocks that follow a line ending in '::'."""
    blocks = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].rstrip().endswith("::"):
            title = lines[index].strip()
            index += 1
            values = []
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
                values += [int(v) for v in re.findall(r"-?\d+", lines[index])]
                index += 1
            blocks.append((title, values))
        else:
            index += 1
    return blocks


def load_tables(path=COEFFICIENTS):
    blocks = dict(_literal_blocks(path.read_text()))
    duc = []
    for bw_class in range(4):
        taps = blocks[f"Class {bw_class} taps h[0..53]::"]
        assert len(taps) == TAPS
        duc.append(taps)
    wide = []
    for bw_class in range(4):
        taps = blocks[f"Wide class {bw_class} taps H[0..107]::"]
        assert len(taps) == WIDE_TAPS
        wide.append(taps)
    nco = next(v for k, v in blocks.items() if k.startswith("Entries a = 0..255"))
    assert len(nco) == 4 * 256
    sine, cosine, slope_cos, slope_sin = (nco[256 * i : 256 * (i + 1)] for i in range(4))
    return duc, wide, sine, cosine, slope_cos, slope_sin


DUC_TAPS, DUC_WIDE_TAPS, NCO_S, NCO_C, NCO_KC, NCO_KS = load_tables()


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-32768, min(32767, value))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def nco_phasor(phi):
    """(cos, sin) of a 32-bit phase."""
    pt = (phi & 0xFFFFFFFF) >> 14
    quadrant = pt >> 16
    a = (pt >> 8) & 0xFF
    f = pt & 0xFF
    s1 = min(32767, NCO_S[a] + round_shift(f * NCO_KC[a], 15))
    c1 = NCO_C[a] - round_shift(f * NCO_KS[a], 15)
    return [(c1, s1), (-s1, c1), (-c1, -s1), (s1, -c1)][quadrant]


@dataclass
class CarrierCfg:
    enable: int = 0
    bw_class: int = 0
    nco_fcw: int = 0
    gain: int = 0


@dataclass
class ChainCfg:
    enable: int = 0
    carrier: list = field(default_factory=lambda: [CarrierCfg() for _ in range(CARRIERS)])
    wide: int = 0

    def active(self, c):
        return bool(self.enable and self.carrier[c].enable)


@dataclass
class Strobe:
    """Inputs at one strobe: the configuration that applies and the carrier ports."""

    cfg: ChainCfg
    commit: bool
    tdata: list
    tvalid: list


@dataclass
class Result:
    composite: list  # (i, q) per composite sample n
    marker: list  # per composite sample
    sum_sat: list  # per composite sample
    tready: list  # per strobe, per carrier
    underflow: list  # per strobe, per carrier
    stats: dict


def run(strobes, half=0):
    """Composite samples 0 .. 3K-1 of one half (0 lead, 1 partner) for strobes 0 .. K-1 after
    reset. In wide mode sample n of half l is wide composite sample 2n + l."""
    history = [[] for _ in range(CARRIERS)]
    phi = [0] * CARRIERS
    prev_cfg = ChainCfg()
    out, markers, sats, treadys, underflows = [], [], [], [], []
    stats = {"u_sat": 0, "w_sat": 0, "g_sat": 0, "sum_sat": 0, "restart": 0}

    for k, strobe in enumerate(strobes):
        cfg = strobe.cfg
        wide_partner = bool(cfg.wide) and half == 1
        ready = [cfg.active(c) for c in range(CARRIERS)]
        under = [ready[c] and not strobe.tvalid[c] and not wide_partner for c in range(CARRIERS)]
        treadys.append([ready[c] and not wide_partner for c in range(CARRIERS)])
        underflows.append(under)
        for c in range(CARRIERS):
            if ready[c] and strobe.tvalid[c]:
                word = strobe.tdata[c]
                history[c].insert(0, (signed16(word), signed16(word >> 16)))
            else:
                history[c].insert(0, (0, 0))
            del history[c][TAPS_PER_PHASE:]

        restart = [False] * CARRIERS
        if strobe.commit:
            for c in range(CARRIERS):
                new, old = cfg.carrier[c], prev_cfg.carrier[c]
                restart[c] = (
                    new.nco_fcw != old.nco_fcw
                    or (cfg.active(c) and not prev_cfg.active(c))
                    or cfg.wide != prev_cfg.wide
                )
        prev_cfg = cfg

        for p in range(INTERP):
            n = INTERP * k + p
            total = [0, 0]
            for c in range(CARRIERS):
                car = cfg.carrier[c]
                step = 2 * car.nco_fcw if cfg.wide else car.nco_fcw
                if n > 0:
                    phi[c] = (phi[c] + step) & 0xFFFFFFFF
                if p == 0 and restart[c]:
                    phi[c] = car.nco_fcw if wide_partner else 0
                    stats["restart"] += 1
                if cfg.wide:
                    taps, stride, offset = DUC_WIDE_TAPS[car.bw_class], WIDE_INTERP, 2 * p + half
                else:
                    taps, stride, offset = DUC_TAPS[car.bw_class], INTERP, p
                u = []
                for rail in range(2):
                    v = 0
                    for j in range(TAPS_PER_PHASE):
                        x = history[c][j][rail] if j < len(history[c]) else 0
                        v += (taps[stride * j + offset] * x) >> 2
                    value = round_shift(v, 13)
                    stats["u_sat"] += value != sat16(value)
                    u.append(sat16(value))
                cos, sin = nco_phasor(phi[c])
                w = []
                for value in (u[0] * cos - u[1] * sin, u[0] * sin + u[1] * cos):
                    value = round_shift(value, 15)
                    stats["w_sat"] += value != sat16(value)
                    w.append(sat16(value))
                for rail in range(2):
                    if cfg.active(c):
                        value = round_shift(w[rail] * car.gain, 14)
                        stats["g_sat"] += value != sat16(value)
                        total[rail] += sat16(value)
            sat = total[0] != sat16(total[0]) or total[1] != sat16(total[1])
            stats["sum_sat"] += sat
            out.append((sat16(total[0]), sat16(total[1])))
            sats.append(sat)
            markers.append(strobe.commit and p == 0)
    return Result(out, markers, sats, treadys, underflows, stats)
