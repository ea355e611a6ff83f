"""Cycle model of the configuration unit, written from its specification."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "include" / "mtp_dfe_regs.h"

MAX_CHAINS = 4
CARRIERS = 2
CFR_STAGES = 3
LAT_TOTAL = 16 + 3 * 200 + 16 + 16 + 32 + 8
FLIGHT = LAT_TOTAL + 9
EVENTS_PER_CHAIN = 10
COUNT_MAX = 0xFFFF

COMMIT_PENDING = 1
COMMIT_PULSE = 2
COMMIT_LUT = 3
COMMIT_MODE = 4
COMMIT_WIDE_ADAPT = 5
IMPORT_IN_FLIGHT = 1
IMPORT_SELECTED = 2
IMPORT_BAD = 3
IMPORT_WIDE = 4
TARGET_PULSE = 0
TARGET_LUT = 1
TARGET_COEF = 2

# Causes of a refused mode change, bit order of COMMIT_STATUS.MODE_CAUSE
CAUSE_ENABLE = 1
CAUSE_JOB = 2
CAUSE_CAPTURE = 4
CAUSE_TRIAL = 8
CAUSE_IMPORT = 16

# Clocks from a marker to the unit that raises each event, in EVENT_REGS order: carrier
# ports, DUC output, the three CFR stage inputs, the clipper, the half-band filter, the
# predistorter and the output stage
EVENT_OFFSET = [0, 0, 16, 16, 16 + 192, 16 + 2 * 192, 16 + 3 * 192, 16 + 616, 16 + 632, 16 + 664]

# Event counter order in a chain block, with the matching event field and index
EVENT_REGS = [
    ("EVT_UNDERFLOW0", "underflow", 0),
    ("EVT_UNDERFLOW1", "underflow", 1),
    ("EVT_SUM_SAT", "sum_sat", None),
    ("EVT_CFR_MISS0", "cfr_miss", 0),
    ("EVT_CFR_MISS1", "cfr_miss", 1),
    ("EVT_CFR_MISS2", "cfr_miss", 2),
    ("EVT_CLIP", "clip", None),
    ("EVT_HB_SAT", "hb_sat", None),
    ("EVT_DPD_SAT", "dpd_sat", None),
    ("EVT_OUT_SAT", "out_sat", None),
]

# Interrupt sources, bit order of IRQ_RAW above the underflow bits
IRQ_SOURCES = ["cap_done", "cap_fail", "exp_done", "exp_error", "imp_done", "imp_error"]
# PA fault interrupts, one bit per chain from this bit on
IRQ_PA_FAULT = 8 + len(IRQ_SOURCES)
# PA_STATUS fields in the order of the bits of a chain's pa_status
PA_STATUS_FIELDS = ["FAULT", "PIN", "PEAK", "AVG"]


def parse_header(path=HEADER):
    """Registers of the generated C header: offsets, strides, resets and fields."""
    text = Path(path).read_text()
    access_codes = {
        int(value): name for name, value in re.findall(r"#define MTP_DFE_ACCESS_(\w+) (\d+)u", text)
    }
    regs = {}
    for name, base, stride in re.findall(
        r"#define MTP_DFE_(\w+)_OFFSET\(n\) \(0x([0-9a-f]+)u \+ 0x([0-9a-f]+)u \* \(n\)\)", text
    ):
        regs[name] = {"offset": int(base, 16), "stride": int(stride, 16), "fields": {}}
    for name, base in re.findall(r"#define MTP_DFE_(\w+)_OFFSET 0x([0-9a-f]+)u", text):
        regs[name] = {"offset": int(base, 16), "stride": 0, "fields": {}}
    for name, value in re.findall(r"#define MTP_DFE_(\w+)_RESET 0x([0-9a-f]+)u", text):
        if name in regs:
            regs[name]["reset"] = int(value, 16)
    # Field names are found through their SHIFT line, longest register name first
    names = sorted(regs, key=len, reverse=True)
    for full, shift in re.findall(r"#define MTP_DFE_(\w+)_SHIFT (\d+)u", text):
        reg = next(n for n in names if full.startswith(n + "_"))
        field = full[len(reg) + 1 :]
        mask = int(re.search(rf"#define MTP_DFE_{full}_MASK 0x([0-9a-f]+)u", text).group(1), 16)
        reset = int(re.search(rf"#define MTP_DFE_{full}_RESET 0x([0-9a-f]+)u", text).group(1), 16)
        code = re.search(rf"#define MTP_DFE_{full}_ACCESS MTP_DFE_ACCESS_(\w+)", text).group(1)
        regs[reg]["fields"][field] = {
            "shift": int(shift),
            "mask": mask,
            "reset": reset,
            "access": code,
        }
    assert access_codes, "no access codes in the header"
    for name, reg in regs.items():
        assert "reset" in reg, f"{name} has no reset value"
        assert reg["fields"], f"{name} has no fields"
    return regs


class Packer:
    """Builds a packed SystemVerilog struct, first field at the MSB."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, width, value):
        assert 0 <= value < (1 << width), (width, value)
        self.value = (self.value << width) | value
        self.width += width


class CfgModel:
    def __init__(self, regs, num_chains):
        self.regs = regs
        self.num_chains = num_chains
        self.by_offset = {}
        for name, reg in regs.items():
            copies = num_chains if reg["stride"] else 1
            for chain in range(copies):
                self.by_offset[reg["offset"] + chain * reg["stride"]] = (name, chain)
        self.reset_words = {self.offset(n, 0): r["reset"] for n, r in regs.items() if r["stride"]}
        self.packed = {}
        self.reset()

    # State

    def reset(self):
        self.cycle = None
        self.words = {}
        for offset, (name, _) in self.by_offset.items():
            if self.is_stored(name):
                self.words[offset] = self.regs[name]["reset"]
        self.shadow_cfg = None
        self.committed = self.snapshot()
        self.pending = None
        self.pending_cycle = None
        self.last_marker = None
        self.stamp = 0
        self.draining = None
        self.commit_reason = 0
        self.commit_chain = 0
        self.mode_cause = 0
        self.coef_clear = 0
        # Chain of the capture running on the observation path
        self.cap_chain = 0
        # Committed struct before the last marker, for the events still in flight
        self.before = self.committed
        self.pulse_valid = [[False, False] for _ in range(MAX_CHAINS)]
        self.lut_valid = [[False, False] for _ in range(MAX_CHAINS)]
        self.imp_busy = False
        self.imp_job = (0, 0, 0)
        # A LUT import to the lead of a pair wide in cfg also covers the partner's bank
        self.imp_mirror = False
        self.imp_reason = 0
        self.imp_refused = False
        self.exp_refused = False
        self.counts = [[0] * EVENTS_PER_CHAIN for _ in range(MAX_CHAINS)]
        self.irq_raw = 0
        self.pa_clear = 0
        self.cap = {
            "done": 0,
            "fail": 0,
            "discard": 0,
            "flat": 0,
            "slot": 0,
            "sat": 0,
            "drop": 0,
            "ref_power": 0,
            "fb_power": 0,
        }
        self.cmd = {
            "cap_start": 0,
            "cap_chain": 0,
            "slot_release": 0,
            "slot_release_idx": 0,
            "exp_start": 0,
            "exp_slot": 0,
            "exp_ref": 0,
            "exp_fb": 0,
            "exp_addr": 0,
            "imp_start": 0,
            "imp_target": 0,
            "imp_chain": 0,
            "imp_bank": 0,
            "imp_addr": 0,
        }

    def is_stored(self, name):
        """Registers whose value is a software-written word."""
        fields = self.regs[name]["fields"].values()
        return all(f["access"] == "RW" for f in fields)

    def offset(self, name, chain=0):
        return self.regs[name]["offset"] + chain * self.regs[name]["stride"]

    def field(self, words, name, field, chain=0):
        info = self.regs[name]["fields"][field]
        return (words[self.offset(name, chain)] & info["mask"]) >> info["shift"]

    def snapshot(self):
        return {
            offset: word
            for offset, word in self.words.items()
            if self.by_offset[offset][0].startswith(("CH_", "OBS_", "ADAPT_", "ARB_", "PAIR_"))
        }

    # Derived values

    def chain_words(self, snap, chain):
        """A chain's view of a snapshot; unmapped chains use the reset values."""
        if chain < self.num_chains:
            return snap, chain
        return self.reset_words, 0

    def pairs(self):
        return self.num_chains // 2

    def wide(self, snap, pair):
        """Wide bit of a pair in a snapshot; absent pairs are never wide."""
        if pair >= self.pairs():
            return 0
        return self.field(snap, "PAIR_CTRL", "WIDE") >> pair & 1

    def is_partner(self, snap, chain):
        return chain % 2 == 1 and bool(self.wide(snap, chain // 2))

    def effective(self, snap, chain):
        """A chain's effective slice: the partner of a wide pair takes the lead's."""
        if self.is_partner(snap, chain):
            return self.chain_words(snap, chain - 1)
        return self.chain_words(snap, chain)

    def chain_field(self, snap, chain, name, field):
        words, index = self.effective(snap, chain)
        return self.field(words, name, field, index)

    def pulse_bank(self, snap, chain):
        return self.chain_field(snap, chain, "CH_CFR_CTRL", "PULSE_BANK")

    def lut_bank(self, snap, chain):
        return self.chain_field(snap, chain, "CH_DPD_CTRL", "LUT_BANK")

    def adapts(self, snap, chain):
        return bool(self.chain_field(snap, chain, "CH_CTRL", "ENABLE")
                    and self.chain_field(snap, chain, "CH_ADAPT_CTRL", "ENABLE"))

    def adapt_enable(self):
        """adapt_enable output: masked for the partner of a pair wide in cfg."""
        value = 0
        for chain in range(self.num_chains):
            if self.adapts(self.committed, chain) and not self.is_partner(self.committed, chain):
                value |= 1 << chain
        return value

    def lead_of(self, snap, chain):
        """Chain whose manager state stands for this chain's banks."""
        return chain - 1 if self.is_partner(snap, chain) else chain

    def busy(self):
        return self.last_marker is not None and self.cycle <= self.last_marker + FLIGHT - 1

    def pready(self):
        return self.cycle is not None and self.cycle >= 1

    def strobe(self):
        return self.cycle is None or self.cycle % 3 == 0

    def marker(self):
        return self.cycle is not None and self.cycle == self.last_marker

    def strobe_count(self):
        return 0 if self.cycle is None else ((self.cycle + 2) // 3) & 0xFFFFFFFF

    def selected(self, kind, chain, bank, manager=None):
        pick = self.pulse_bank if kind == TARGET_PULSE else self.lut_bank
        hit = pick(self.committed, chain) == bank
        if self.pending is not None:
            hit = hit or pick(self.pending, chain) == bank
        if kind == TARGET_LUT and manager is not None:
            owner = self.lead_of(self.committed, chain)
            if manager["lut_bank_own"] >> owner & 1 and (manager["lut_bank_sel"] >> owner & 1) == bank:
                hit = True
        return hit

    def irq_enable(self):
        return self.words[self.offset("IRQ_ENABLE")]

    # Outputs

    def cfg_value(self, snap=None):
        # The tests compare the cfg output every cycle, and packing it takes about 2 ms of
        # Python, so each distinct snapshot is packed once. The key is the snapshot's content.
        snap = self.committed if snap is None else snap
        key = tuple(snap.items())
        if key not in self.packed:
            if len(self.packed) > 64:
                self.packed.clear()
            self.packed[key] = self.pack_cfg(snap)
        return self.packed[key]

    def pack_cfg(self, snap):
        p = Packer()
        for chain in reversed(range(MAX_CHAINS)):
            words, n = self.effective(snap, chain)

            def f(name, field):
                return self.field(words, name, field, n)

            p.put(1, f("CH_CTRL", "ENABLE"))
            p.put(1, self.wide(snap, chain // 2) if chain < self.num_chains else 0)
            for car in reversed(range(CARRIERS)):
                p.put(1, f(f"CH_CAR{car}_CTRL", "ENABLE"))
                p.put(2, f(f"CH_CAR{car}_CTRL", "BW_CLASS"))
                p.put(32, f(f"CH_CAR{car}_NCO", "FCW"))
                p.put(16, f(f"CH_CAR{car}_GAIN", "GAIN"))
            p.put(2, f("CH_CFR_CTRL", "STAGES"))
            for stage in reversed(range(CFR_STAGES)):
                p.put(16, f(f"CH_CFR_STAGE{stage}", "THRESHOLD"))
                p.put(3, f(f"CH_CFR_STAGE{stage}", "WIN_HALF"))
            p.put(1, f("CH_CFR_CTRL", "CLIP_ENABLE"))
            p.put(16, f("CH_CFR_CLIP", "THRESHOLD"))
            p.put(1, f("CH_CFR_CTRL", "PULSE_BANK"))
            p.put(7, f("CH_CFR_PULSE", "HALF1"))
            p.put(7, f("CH_CFR_PULSE", "HALF0"))
            p.put(1, f("CH_DPD_CTRL", "BYPASS"))
            p.put(1, f("CH_DPD_CTRL", "LUT_BANK"))
            p.put(8, f("CH_DPD_CTRL", "BRANCH_EN"))
            p.put(8, f("CH_DPD_CROSS", "D"))
            p.put(8, f("CH_DPD_CROSS", "E"))
            p.put(16, f("CH_OUT_GAIN", "GAIN"))
            p.put(16, f("CH_OUT_RAMP", "STEP"))
            p.put(4, f("CH_OUT_CTRL", "AVG_WINDOW_LOG2"))
            p.put(32, f("CH_OUT_AVG_THRESHOLD", "THRESHOLD"))
            p.put(32, f("CH_OUT_PEAK_THRESHOLD", "THRESHOLD"))
            p.put(1, f("CH_OUT_CTRL", "PROTECT_ENABLE"))
            p.put(1, f("CH_ADAPT_CTRL", "ENABLE"))
            p.put(24, f("CH_ADAPT_INTERVAL", "INTERVAL"))
            p.put(24, f("CH_ADAPT_ORDER", "ORDER"))
            p.put(8, f("CH_ADAPT_CTRL", "MU"))

        def g(name, field):
            return self.field(snap, name, field)

        p.put(12, g("OBS_SETTLE", "SETTLE"))
        p.put(2, g("OBS_CAP_LEN", "CAP_LEN"))
        p.put(16, g("OBS_FLAT_LEN", "FLAT_LEN"))
        p.put(16, g("OBS_SAT_LIMIT", "LIMIT"))
        p.put(16, g("OBS_DROP_LIMIT", "LIMIT"))
        p.put(16, g("OBS_RATIO", "LO"))
        p.put(16, g("OBS_RATIO", "HI"))
        p.put(4, g("OBS_DC", "SHIFT"))
        p.put(10, g("ADAPT_LAG_RANGE", "LAG_RANGE"))
        p.put(16, g("ADAPT_CONF_THRESHOLD", "THRESHOLD"))
        p.put(32, g("ADAPT_PIVOT_THRESHOLD", "THRESHOLD"))
        p.put(32, g("ADAPT_LAMBDA", "LAMBDA"))
        p.put(32, g("ADAPT_NOISE_POWER", "POWER"))
        p.put(32, g("ADAPT_JUDGE_SCATTER", "SCATTER"))
        p.put(13, g("ARB_WINDOW", "WINDOW"))
        for req in reversed(range(4)):
            p.put(13, g(f"ARB_BUDGET{req}", "BUDGET"))
        for name in ["EXPORT", "ADAPT", "FB", "REF"]:
            p.put(4, g("ARB_WEIGHT", name))
        return p.value

    def cmd_value(self):
        c = self.cmd
        p = Packer()
        for name, width in [
            ("cap_start", 1),
            ("cap_chain", 2),
            ("slot_release", 1),
            ("slot_release_idx", 2),
            ("exp_start", 1),
            ("exp_slot", 2),
            ("exp_ref", 1),
            ("exp_fb", 1),
            ("exp_addr", 40),
            ("imp_start", 1),
            ("imp_target", 2),
            ("imp_chain", 2),
            ("imp_bank", 1),
            ("imp_addr", 40),
        ]:
            p.put(width, c[name])
        return p.value

    def bank_use_value(self, manager=None):
        groups = {"pulse_selected": 0, "pulse_draining": 0, "lut_selected": 0, "lut_draining": 0}
        for chain in range(self.num_chains):
            for bank in range(2):
                bit = 1 << (2 * chain + bank)
                if self.selected(TARGET_PULSE, chain, bank):
                    groups["pulse_selected"] |= bit
                if self.selected(TARGET_LUT, chain, bank, manager):
                    groups["lut_selected"] |= bit
                if self.busy() and self.draining is not None:
                    if self.draining[0][chain] == bank:
                        groups["pulse_draining"] |= bit
                    if self.draining[1][chain] == bank:
                        groups["lut_draining"] |= bit
        p = Packer()
        for name in ["pulse_selected", "pulse_draining", "lut_selected", "lut_draining"]:
            p.put(8, groups[name])
        return p.value

    def irq(self):
        return int(bool(self.irq_raw & self.irq_enable()))

    def outputs(self, status=None):
        manager = manager_inputs(status)
        return {
            "pready": int(self.pready()),
            "strobe": int(self.strobe()),
            "marker": int(self.marker()),
            "irq": self.irq(),
            "cfg": self.cfg_value(),
            "cmd": self.cmd_value(),
            "bank_use": self.bank_use_value(manager),
            "pa_clear": self.pa_clear,
            "coef_clear": self.coef_clear,
            "adapt_enable": self.adapt_enable(),
        }

    # APB view

    def decode(self, addr):
        return self.by_offset.get(addr)

    def read(self, addr, status):
        """Read value and error of an access in this cycle."""
        hit = self.decode(addr)
        if hit is None:
            return 0, True
        name, chain = hit
        if self.is_stored(name):
            return self.words[addr], False
        if name == "ID":
            return (0x4D44 << 16) | (1 << 8) | self.num_chains, False
        if name == "COMMIT_STATUS":
            value = int(self.pending is not None) | (int(self.busy()) << 1)
            value |= self.mode_cause << 12
            return value | (self.commit_reason << 4) | (self.commit_chain << 8), False
        if name == "STROBE_COUNT":
            return self.strobe_count(), False
        if name == "COMMIT_STAMP":
            return self.stamp, False
        if name == "BANK_VALID":
            value = 0
            for chain in range(MAX_CHAINS):
                for bank in range(2):
                    value |= int(self.pulse_valid[chain][bank]) << (2 * chain + bank)
                    value |= int(self.lut_valid[chain][bank]) << (8 + 2 * chain + bank)
            return value, False
        if name == "IRQ_RAW":
            return self.irq_raw, False
        if name == "IRQ_STATUS":
            return self.irq_raw & self.irq_enable(), False
        if name == "PA_STATUS":
            value = 0
            for chain in range(self.num_chains):
                nibble = (status["pa_status"] >> (4 * chain)) & 0xF
                for bit, field in enumerate(PA_STATUS_FIELDS):
                    if nibble >> bit & 1:
                        value |= 1 << (self.regs["PA_STATUS"]["fields"][field]["shift"] + chain)
            return value, False
        if name == "CAP_STATUS":
            c = self.cap
            value = status["cap_busy"] | (c["done"] << 4) | (c["fail"] << 5) | (c["discard"] << 6)
            return value | (c["flat"] << 7) | (c["slot"] << 8) | (status["slot_free"] << 12), False
        if name == "CAP_COUNTS":
            return self.cap["sat"] | (self.cap["drop"] << 16), False
        if name == "CAP_REF_POWER_LO":
            return self.cap["ref_power"] & 0xFFFFFFFF, False
        if name == "CAP_REF_POWER_HI":
            return self.cap["ref_power"] >> 32, False
        if name == "CAP_FB_POWER_LO":
            return self.cap["fb_power"] & 0xFFFFFFFF, False
        if name == "CAP_FB_POWER_HI":
            return self.cap["fb_power"] >> 32, False
        if name == "EXP_STATUS":
            return status["exp_busy"] | (int(self.exp_refused) << 1), False
        if name == "IMP_STATUS":
            return int(self.imp_busy) | (self.imp_reason << 4) | (int(self.imp_refused) << 8), False
        if name.startswith("EVT_"):
            index = [r[0] for r in EVENT_REGS].index(name)
            return self.counts[chain][index], False
        # Write-only trigger registers
        return 0, False

    def mode_causes(self, chain, status):
        """MODE_CAUSE bits of one chain of a pair whose wide bit a commit changes."""
        manager = manager_inputs(status)
        causes = 0
        if (self.chain_field(self.committed, chain, "CH_CTRL", "ENABLE")
                or self.chain_field(self.words, chain, "CH_CTRL", "ENABLE")):
            causes |= CAUSE_ENABLE
        if (manager["in_flight"] >> chain & 1 or manager["lut_bank_own"] >> chain & 1
                or (manager["job_busy"] and manager["job_chain"] == chain)):
            causes |= CAUSE_JOB
        cap_busy = status.get("cap_busy", 0) if status else 0
        if (cap_busy and self.cap_chain == chain) or (
                self.cmd["cap_start"] and self.cmd["cap_chain"] == chain):
            causes |= CAUSE_CAPTURE
        if manager["trial"] >> chain & 1:
            causes |= CAUSE_TRIAL
        if self.imp_busy and self.imp_job[1] == chain:
            causes |= CAUSE_IMPORT
        return causes

    def mode_changes(self):
        """Pairs whose wide bit differs between the shadow and the committed struct."""
        return [pair for pair in range(self.pairs())
                if self.wide(self.words, pair) != self.wide(self.committed, pair)]

    def commit_check(self, status=None):
        """(REASON, CHAIN, MODE_CAUSE) of a commit write in this cycle."""
        if self.pending is not None:
            return COMMIT_PENDING, 0, 0
        for pair in self.mode_changes():
            for chain in (2 * pair, 2 * pair + 1):
                causes = self.mode_causes(chain, status)
                if causes:
                    return COMMIT_MODE, chain, causes
        # A wide chain does not adapt in this release
        for pair in range(self.pairs()):
            if self.wide(self.words, pair) and self.field(self.words, "CH_ADAPT_CTRL", "ENABLE", 2 * pair):
                return COMMIT_WIDE_ADAPT, 2 * pair, 0
        snap = self.words
        for chain in range(self.num_chains):
            def f(name, field):
                return self.chain_field(snap, chain, name, field)

            enable = f("CH_CTRL", "ENABLE")
            stages = f("CH_CFR_CTRL", "STAGES")
            bypass = f("CH_DPD_CTRL", "BYPASS")
            pulse = f("CH_CFR_CTRL", "PULSE_BANK")
            lut = f("CH_DPD_CTRL", "LUT_BANK")
            adapt = f("CH_ADAPT_CTRL", "ENABLE")
            if enable and stages and not self.pulse_valid[chain][pulse]:
                return COMMIT_PULSE, chain, 0
            if self.importing(TARGET_PULSE, chain, pulse):
                return COMMIT_PULSE, chain, 0
            # A chain that starts to adapt hands its bank to the manager, bypassed or not
            adapting = self.adapts(self.committed, chain)
            if enable and (not bypass or (adapt and not adapting)) and not self.lut_valid[chain][lut]:
                return COMMIT_LUT, chain, 0
            if self.importing(TARGET_LUT, chain, lut):
                return COMMIT_LUT, chain, 0
            if adapt and self.imp_busy and self.imp_job[0] != TARGET_PULSE and self.imp_job[1] == chain:
                return COMMIT_LUT, chain, 0
        return 0, 0, 0

    def importing(self, target, chain, bank):
        """The import in flight writes this bank, whatever the chain's settings."""
        return self.imp_busy and self.imp_job == (target, chain, bank)

    def pair_wide_for_imports(self, pair):
        """Wide in the committed or the occupied pending struct."""
        if pair >= self.pairs():
            return False
        return bool(self.wide(self.committed, pair)
                    or (self.pending is not None and self.wide(self.pending, pair)))

    def import_check(self, target, chain, bank, status=None):
        manager = manager_inputs(status)
        if target == 3 or chain >= self.num_chains:
            return IMPORT_BAD
        if self.imp_busy:
            return IMPORT_IN_FLIGHT
        pair = chain // 2
        if target != TARGET_PULSE and pair < self.pairs():
            wide_now = self.wide(self.committed, pair)
            wide_next = self.wide(self.pending, pair) if self.pending is not None else wide_now
            if chain % 2 == 1 and (wide_now or wide_next):
                return IMPORT_WIDE
            if wide_next != wide_now:
                return IMPORT_WIDE
        if target in (TARGET_PULSE, TARGET_LUT) and self.selected(target, chain, bank, manager):
            return IMPORT_SELECTED
        if target != TARGET_PULSE and self.adapting(chain, manager):
            return IMPORT_SELECTED
        return 0

    def adapting(self, chain, manager=None):
        """Adaptation enabled in the committed or the pending struct, or the manager busy
        with the chain (with the lead for the partner of a wide pair)."""
        manager = manager or manager_inputs(None)
        snaps = [self.committed] + ([self.pending] if self.pending is not None else [])
        for snap in snaps:
            if self.chain_field(snap, chain, "CH_ADAPT_CTRL", "ENABLE"):
                return True
        owner = self.lead_of(self.committed, chain)
        if manager["lut_bank_own"] >> owner & 1:
            return True
        return bool(manager["job_busy"] and manager["job_chain"] == owner)

    def write_error(self, addr, data, strb, status=None):
        """Error of a write in this cycle, without side effects."""
        hit = self.decode(addr)
        if hit is None:
            return True
        name, _ = hit
        if all(f["access"] == "RO" for f in self.regs[name]["fields"].values()):
            return True
        if name == "COMMIT" and strb & 1 and data & 1:
            return self.commit_check(status)[0] != 0
        if name == "IMP_START" and strb & 1:
            return self.import_check(data & 3, (data >> 4) & 3, (data >> 6) & 1, status) != 0
        if name == "ADAPT_JOB" and strb & 1:
            chain = data & 3
            return chain < self.num_chains and self.is_partner(self.committed, chain)
        return False

    # Clock step

    def step(self, apb, events, status):
        """Advance one clock. apb is None or (write, addr, data, strb) for a completing access.
        status may also hold the manager inputs named in manager_inputs()."""
        manager = manager_inputs(status)
        if self.cycle is None:
            self.cycle = 0
        nxt_cycle = self.cycle + 1
        cmd = dict(self.cmd)
        exp_start_now = self.cmd["exp_start"]
        for start in ["cap_start", "slot_release", "exp_start", "imp_start"]:
            cmd[start] = 0
        words = dict(self.words)
        irq_clear = 0
        counter_clear = None
        pending = self.pending
        pending_cycle = self.pending_cycle
        commit_reason, commit_chain = self.commit_reason, self.commit_chain
        mode_cause = self.mode_cause
        coef_clear = 0
        # The observation path takes a start only while idle
        cap_chain = self.cap_chain
        if self.cmd["cap_start"] and not status["cap_busy"]:
            cap_chain = self.cmd["cap_chain"]
        imp_busy, imp_job = self.imp_busy, self.imp_job
        imp_mirror = self.imp_mirror
        imp_reason, imp_refused = self.imp_reason, self.imp_refused
        pulse_valid = [list(v) for v in self.pulse_valid]
        lut_valid = [list(v) for v in self.lut_valid]
        accepted_import = False
        pa_clear = 0

        cleared_pairs = []
        if apb is not None and apb[0] and not self.write_error(*apb[1:], status):
            _, addr, data, strb = apb
            name, chain = self.decode(addr)
            byte_mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
            fields = self.regs[name]["fields"]
            if self.is_stored(name):
                mask = sum(f["mask"] for f in fields.values())
                if name == "PAIR_CTRL":
                    # Bits of pairs absent from the build read 0 and ignore writes
                    mask &= (1 << self.pairs()) - 1
                words[addr] = ((words[addr] & ~byte_mask) | (data & byte_mask)) & mask
            elif name == "IRQ_STATUS":
                irq_clear = data & byte_mask
            elif name == "IMP_STATUS":
                if data & byte_mask & fields["REFUSED"]["mask"]:
                    imp_refused = False
            elif strb & 1:
                if name == "COMMIT" and data & 1:
                    cleared_pairs = self.mode_changes()
                    pending = self.snapshot()
                    pending_cycle = self.cycle
                    commit_reason, commit_chain, mode_cause = 0, 0, 0
                elif name == "CAP_START":
                    cmd.update(cap_start=1, cap_chain=data & 3)
                elif name == "SLOT_RELEASE":
                    cmd.update(slot_release=1, slot_release_idx=data & 3)
                elif name == "EXP_START":
                    addr40 = self.words[self.offset("EXP_ADDR_LO")] | (
                        self.words[self.offset("EXP_ADDR_HI")] << 32
                    )
                    cmd.update(
                        exp_start=1,
                        exp_slot=data & 3,
                        exp_ref=(data >> 4) & 1,
                        exp_fb=(data >> 5) & 1,
                        exp_addr=addr40,
                    )
                elif name == "IMP_START":
                    target, ichain, bank = data & 3, (data >> 4) & 3, (data >> 6) & 1
                    addr40 = self.words[self.offset("IMP_ADDR_LO")] | (
                        self.words[self.offset("IMP_ADDR_HI")] << 32
                    )
                    cmd.update(imp_start=1, imp_target=target, imp_chain=ichain, imp_bank=bank)
                    cmd["imp_addr"] = addr40
                    imp_busy, imp_job, imp_reason = True, (target, ichain, bank), 0
                    imp_mirror = (target == TARGET_LUT and ichain % 2 == 0
                                  and bool(self.wide(self.committed, ichain // 2)))
                    accepted_import = True
                    if target == TARGET_PULSE:
                        # A wide pulse bank valid in both halves starts over in both
                        other = ichain ^ 1
                        if (self.pair_wide_for_imports(ichain // 2) and pulse_valid[ichain][bank]
                                and pulse_valid[other][bank]):
                            pulse_valid[other][bank] = False
                        pulse_valid[ichain][bank] = False
                    if target == TARGET_LUT:
                        lut_valid[ichain][bank] = False
                        if imp_mirror:
                            lut_valid[ichain + 1][bank] = False
                elif name == "PA_CLEAR":
                    pa_clear = data & ((1 << self.num_chains) - 1)
                elif name.startswith("EVT_"):
                    counter_clear = (chain, [r[0] for r in EVENT_REGS].index(name))
        elif apb is not None and apb[0]:
            _, addr, data, strb = apb
            hit = self.decode(addr)
            name = hit[0] if hit else None
            if name == "COMMIT":
                commit_reason, commit_chain, mode_cause = self.commit_check(status)
            if name == "IMP_START":
                imp_reason = self.import_check(data & 3, (data >> 4) & 3, (data >> 6) & 1, status)
                imp_refused = True

        # Import end
        if self.imp_busy and not accepted_import and (status["imp_done"] or status["imp_error"]):
            imp_busy = False
            target, ichain, bank = self.imp_job
            if status["imp_done"] and not status["imp_error"]:
                if target == TARGET_PULSE:
                    pulse_valid[ichain][bank] = True
                if target == TARGET_LUT:
                    lut_valid[ichain][bank] = True
                    if self.imp_mirror:
                        lut_valid[ichain + 1][bank] = True

        # Updates of the coefficient manager, the lead's acting on its partner too
        for chain in range(self.num_chains):
            source = self.lead_of(self.committed, chain)
            for bank in range(2):
                bit = 1 << (2 * source + bank)
                if manager["lut_write_begin"] & bit:
                    lut_valid[chain][bank] = False
                elif manager["lut_write_end"] & bit:
                    lut_valid[chain][bank] = True

        # An accepted mode change invalidates every bank of the pair and clears the manager
        for pair in cleared_pairs:
            for chain in (2 * pair, 2 * pair + 1):
                pulse_valid[chain] = [False, False]
                lut_valid[chain] = [False, False]
                coef_clear |= 1 << chain

        # Counters, a wide pair counting both halves on the lead, each event in the mode
        # of the struct that its unit is working under
        def increment(field, sub, chain, index):
            def raw(ch):
                return events[field][ch] if sub is None else events[field][ch][sub]
            snap = self.committed
            if self.last_marker is not None and self.cycle - self.last_marker < EVENT_OFFSET[index]:
                snap = self.before
            if self.is_partner(snap, chain):
                return 0
            if chain % 2 == 0 and self.is_partner(snap, chain + 1):
                return raw(chain) + raw(chain + 1)
            return raw(chain)

        counts = [list(c) for c in self.counts]
        for chain in range(self.num_chains):
            for index, (_, field, sub) in enumerate(EVENT_REGS):
                value = increment(field, sub, chain, index)
                if counter_clear == (chain, index):
                    counts[chain][index] = value
                else:
                    counts[chain][index] = min(COUNT_MAX, counts[chain][index] + value)

        # Interrupts
        raw_set = 0
        for chain in range(self.num_chains):
            for car in range(CARRIERS):
                if increment("underflow", car, chain, car):
                    raw_set |= 1 << (2 * chain + car)
        for bit, name in enumerate(IRQ_SOURCES):
            if status[name]:
                raw_set |= 1 << (8 + bit)
        for chain in range(self.num_chains):
            if status["pa_fault_set"] >> chain & 1:
                raw_set |= 1 << (IRQ_PA_FAULT + chain)
        irq_raw = (self.irq_raw & ~irq_clear) | raw_set

        # Capture outcome
        cap = dict(self.cap)
        if status["cap_done"] or status["cap_fail"] or status["cap_discard"]:
            cap = {
                "done": status["cap_done"],
                "fail": status["cap_fail"],
                "discard": status["cap_discard"],
                "flat": status["cap_flat"],
                "slot": status["cap_slot"],
                "sat": status["cap_sat_count"],
                "drop": status["cap_drop_count"],
                "ref_power": status["cap_ref_power"],
                "fb_power": status["cap_fb_power"],
            }

        # Commit launch at the next cycle
        committed, stamp, last_marker, draining = (
            self.committed,
            self.stamp,
            self.last_marker,
            self.draining,
        )
        if (
            self.pending is not None
            and nxt_cycle % 3 == 0
            and nxt_cycle >= self.pending_cycle + 2
            and (self.last_marker is None or nxt_cycle >= self.last_marker + FLIGHT)
        ):
            draining = (
                [self.pulse_bank(self.committed, c) for c in range(MAX_CHAINS)],
                [self.lut_bank(self.committed, c) for c in range(MAX_CHAINS)],
            )
            self.before = self.committed
            committed = self.pending
            stamp = nxt_cycle // 3
            last_marker = nxt_cycle
            pending = None if pending is self.pending else pending

        self.cycle = nxt_cycle
        self.words = words
        self.cmd = cmd
        self.pending, self.pending_cycle = pending, pending_cycle
        self.committed, self.stamp, self.last_marker, self.draining = (
            committed,
            stamp,
            last_marker,
            draining,
        )
        self.commit_reason, self.commit_chain = commit_reason, commit_chain
        self.mode_cause, self.coef_clear = mode_cause, coef_clear
        self.cap_chain = cap_chain
        self.imp_busy, self.imp_job, self.imp_mirror = imp_busy, imp_job, imp_mirror
        self.imp_reason, self.imp_refused = imp_reason, imp_refused
        if exp_start_now:
            self.exp_refused = False
        elif status["exp_error"]:
            self.exp_refused = bool(status.get("exp_refused", 0))
        self.pulse_valid, self.lut_valid = pulse_valid, lut_valid
        self.counts = counts
        self.irq_raw = irq_raw
        self.pa_clear = pa_clear
        self.cap = cap


def manager_inputs(status):
    """Inputs from the coefficient manager and the scheduler's flight, zero when absent."""
    status = status or {}
    return {
        name: status.get(name, 0)
        for name in ("lut_bank_own", "lut_bank_sel", "job_busy", "job_chain", "trial",
                     "in_flight", "lut_write_begin", "lut_write_end")
    }
