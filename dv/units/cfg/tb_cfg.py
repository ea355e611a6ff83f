"""Cocotb tests of the configuration unit against its cycle model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cfg_model import (
    CFR_STAGES,
    FLIGHT,
    MAX_CHAINS,
    CfgModel,
    Packer,
    parse_header,
)
from tb_cfg_sched import COEF_STATUS_FIELDS, pack

CLOCK_PS = 2712

# Inputs from the coefficient manager, alignment and engine, idle in these tests
ADAPT_INPUTS = [
    "eff_len",
    "job_ready",
    "job_end_valid",
    "job_end_chain",
    "job_end",
    "job_busy",
    "job_chain",
    "job_step",
    "coef_status",
    "coef_rd_data",
    "align_result_valid",
    "align_result",
    "nmse_done",
    "nmse_result",
    "lut_bank_own",
    "lut_bank_sel",
    "lut_bank_writeback",
    "lut_write_begin",
    "lut_write_end",
]

STATUS_FIELDS = [
    ("cap_busy", 1),
    ("cap_done", 1),
    ("cap_fail", 1),
    ("cap_discard", 1),
    ("cap_slot", 2),
    ("cap_sat_count", 16),
    ("cap_drop_count", 16),
    ("cap_ref_power", 48),
    ("cap_fb_power", 48),
    ("cap_flat", 1),
    ("slot_free", 4),
    ("exp_busy", 1),
    ("exp_done", 1),
    ("exp_error", 1),
    ("exp_refused", 1),
    ("imp_busy", 1),
    ("imp_done", 1),
    ("imp_error", 1),
]


def no_events():
    return {
        "underflow": [[0, 0] for _ in range(MAX_CHAINS)],
        "sum_sat": [0] * MAX_CHAINS,
        "cfr_miss": [[0] * CFR_STAGES for _ in range(MAX_CHAINS)],
        "clip": [0] * MAX_CHAINS,
        "hb_sat": [0] * MAX_CHAINS,
        "dpd_sat": [0] * MAX_CHAINS,
        "out_sat": [0] * MAX_CHAINS,
    }


async def counter_traffic(bench, rng, rate, names, reads, gap, accesses):
    """Random counter reads and clears while events arrive at rate, then no more events."""
    bench.event_source = lambda: random_events(rng, rate)
    for _ in range(accesses):
        chain = rng.randrange(bench.num_chains)
        name = rng.choice(names)
        if rng.random() < reads:
            await bench.read(name, chain)
        else:
            assert await bench.write(name, 0, chain) == 0
        await bench.cycles(rng.randrange(gap))
    bench.event_source = None
    bench.events = random_events(rng, 0.0)


def random_events(rng, rate):
    ev = no_events()
    for ch in range(MAX_CHAINS):
        for c in range(2):
            ev["underflow"][ch][c] = int(rng.random() < rate)
        for s in range(CFR_STAGES):
            ev["cfr_miss"][ch][s] = int(rng.random() < rate)
        for name in ["sum_sat", "clip", "hb_sat"]:
            ev[name][ch] = int(rng.random() < rate)
        for name in ["dpd_sat", "out_sat"]:
            ev[name][ch] = rng.randrange(3) if rng.random() < rate else 0
    return ev


def pack_events(ev):
    p = Packer()
    for ch in reversed(range(MAX_CHAINS)):
        for c in reversed(range(2)):
            p.put(1, ev["underflow"][ch][c])
    for ch in reversed(range(MAX_CHAINS)):
        p.put(1, ev["sum_sat"][ch])
    for ch in reversed(range(MAX_CHAINS)):
        for s in reversed(range(CFR_STAGES)):
            p.put(1, ev["cfr_miss"][ch][s])
    for name in ["clip", "hb_sat"]:
        for ch in reversed(range(MAX_CHAINS)):
            p.put(1, ev[name][ch])
    # Saturated samples of the clock's pair, so never 3 in the two-bit field
    for name in ["dpd_sat", "out_sat"]:
        for ch in reversed(range(MAX_CHAINS)):
            assert 0 <= ev[name][ch] <= 2, f"{name}[{ch}] driven with {ev[name][ch]}"
            p.put(2, ev[name][ch])
    return p.value


def pack_status(status):
    p = Packer()
    for name, width in STATUS_FIELDS:
        p.put(width, status[name])
    return p.value


class Bench:
    """Drives the unit one clock at a time and checks every output against the model."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.regs = parse_header()
        self.num_chains = int(dut.NumChains.value)
        self.model = CfgModel(self.regs, self.num_chains)
        self.rst = 0
        self.events = no_events()
        self.event_source = None
        self.levels = {name: 0 for name, _ in STATUS_FIELDS}
        # The capture memory frees every slot in reset
        self.levels["slot_free"] = 0xF
        # Output stage inputs, driven apart from cmd_status
        self.levels["pa_status"] = 0
        self.levels["pa_fault_set"] = 0
        self.pulses = {}
        self.queue = deque()
        self.current = None
        self.phase = None
        self.drop_on_reset = True
        self.markers = []
        self.cycle_count = 0
        self.started = False

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.events.value = 0
        dut.cmd_status.value = 0
        dut.pa_status.value = 0
        dut.pa_fault_set.value = 0
        for name in ADAPT_INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await self.reset(3)

    # Stimulus

    def addr(self, name, chain=0):
        reg = self.regs[name]
        return reg["offset"] + chain * reg["stride"]

    def mask(self, name, field):
        return self.regs[name]["fields"][field]["mask"]

    def shift(self, name, field):
        return self.regs[name]["fields"][field]["shift"]

    async def reset(self, cycles):
        self.rst = 0
        for _ in range(cycles):
            await self.tick()
        self.rst = 1

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = self.rst

        # APB request of this cycle
        if self.rst == 0 and self.drop_on_reset:
            self.current = None
            self.phase = None
        if self.phase == "access" and self.current["done"]:
            self.current = None
            self.phase = None
        if self.phase is None and self.queue:
            self.current = self.queue.popleft()
            self.phase = "setup"
        elif self.phase == "setup":
            self.phase = "access"
        if self.current is None:
            dut.psel.value = 0
            dut.penable.value = 0
        else:
            req = self.current
            dut.psel.value = 1
            dut.penable.value = int(self.phase == "access")
            dut.paddr.value = req["addr"]
            dut.pwrite.value = req["write"]
            dut.pwdata.value = req["data"]
            dut.pstrb.value = req["strb"]

        # Events and status of this cycle
        if self.event_source is not None:
            self.events = self.event_source()
        status = dict(self.levels)
        if self.phase == "access" and self.current.get("with_status") and self.model.pready():
            status.update(self.current["with_status"])
        status.update(self.pulses)
        self.pulses = {}
        dut.events.value = pack_events(self.events)
        dut.cmd_status.value = pack_status(status)
        dut.pa_status.value = status["pa_status"]
        dut.pa_fault_set.value = status["pa_fault_set"]
        self.drive_manager(status)

        await ReadOnly()
        if self.rst == 0:
            self.model.reset()
        expected = self.model.outputs(status)
        self.check("pready", expected["pready"])
        self.check("strobe", expected["strobe"])
        self.check("marker", expected["marker"])
        self.check("irq", expected["irq"])
        self.check("cfg", expected["cfg"])
        self.check("cmd", expected["cmd"])
        self.check("bank_use", expected["bank_use"])
        self.check("pa_clear", expected["pa_clear"])
        self.check("coef_clear", expected["coef_clear"])
        self.check("adapt_enable", expected["adapt_enable"])
        if expected["marker"]:
            self.markers.append((self.model.cycle, int(dut.cfg.value)))

        apb = None
        if self.phase == "access" and expected["pready"]:
            req = self.current
            error = int(dut.pslverr.value)
            if req["write"]:
                want_error = self.model.write_error(req["addr"], req["data"], req["strb"], status)
            else:
                want, want_error = self.model.read(req["addr"], status)
                value = int(dut.prdata.value)
                assert value == want, (
                    f"cycle {self.model.cycle}: read 0x{req['addr']:04x} gave 0x{value:08x}, "
                    f"model 0x{want:08x}"
                )
                req["value"] = value
            assert error == int(want_error), (
                f"cycle {self.model.cycle}: pslverr {error} at 0x{req['addr']:04x}, model {want_error}"
            )
            req["error"] = error
            req["cycle"] = self.model.cycle
            req["done"] = True
            apb = (req["write"], req["addr"], req["data"], req["strb"])
        if self.rst == 1:
            self.model.step(apb, self.events, status)
        self.cycle_count += 1

    def drive_manager(self, status):
        """Manager inputs that the model follows, driven only by the tests that set them."""
        dut = self.dut
        dut.lut_bank_own.value = status.get("lut_bank_own", 0)
        dut.lut_bank_sel.value = status.get("lut_bank_sel", 0)
        dut.job_busy.value = status.get("job_busy", 0)
        dut.job_chain.value = status.get("job_chain", 0)
        dut.lut_write_begin.value = status.get("lut_write_begin", 0)
        dut.lut_write_end.value = status.get("lut_write_end", 0)
        trial = status.get("trial", 0)
        word = 0
        for chain in reversed(range(self.num_chains)):
            word = (word << self.coef_status_width) | pack(
                COEF_STATUS_FIELDS, {"trial": trial >> chain & 1})
        dut.coef_status.value = word

    coef_status_width = sum(width for _, width in COEF_STATUS_FIELDS)

    def check(self, name, want):
        got = getattr(self.dut, name).value
        assert got.is_resolvable, f"cycle {self.model.cycle}: {name} is not resolvable"
        assert int(got) == want, f"cycle {self.model.cycle}: {name} 0x{int(got):x}, model 0x{want:x}"

    async def transfer(self, write, addr, data=0, strb=0xF, with_status=None):
        req = {
            "write": write,
            "addr": addr,
            "data": data,
            "strb": strb,
            "done": False,
            "with_status": with_status,
        }
        self.queue.append(req)
        while not req["done"]:
            await self.tick()
        return req

    async def write(self, name, data, chain=0, strb=0xF, with_status=None):
        addr = self.addr(name, chain) if isinstance(name, str) else name
        req = await self.transfer(1, addr, data, strb, with_status)
        return req["error"]

    async def read(self, name, chain=0):
        addr = self.addr(name, chain) if isinstance(name, str) else name
        req = await self.transfer(0, addr)
        return req["value"], req["error"]

    async def field(self, name, field, chain=0):
        value, error = await self.read(name, chain)
        assert error == 0
        return (value & self.mask(name, field)) >> self.shift(name, field)

    async def cycles(self, count):
        for _ in range(count):
            await self.tick()

    async def until_idle(self):
        """Wait until no commit is pending or in flight."""
        while self.model.pending is not None or self.model.busy():
            await self.tick()

    def next_cycle(self):
        """Cycle number that the next tick processes."""
        return 0 if self.model.cycle is None else self.model.cycle

    def pulse(self, **fields):
        self.pulses.update(fields)


# Register map


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_values(dut):
    """Every mapped register reads its header reset value after reset."""
    bench = Bench(dut)
    await bench.start()
    for name, reg in bench.regs.items():
        copies = bench.num_chains if reg["stride"] else 1
        for chain in range(copies):
            value, error = await bench.read(name, chain)
            assert error == 0, f"{name}[{chain}] read error"
            want = reg["reset"]
            if name == "ID":
                want = (want & ~bench.mask("ID", "CHAINS")) | bench.num_chains
            if name == "STROBE_COUNT":
                continue
            if name == "ADAPT_COEF_RE":
                # The bench ties the coefficient store's read data to 0
                want = 0
            assert value == want, f"{name}[{chain}] reset 0x{value:08x}, header 0x{want:08x}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def access_types(dut):
    """Each field behaves as its header access type says, with byte enables."""
    bench = Bench(dut)
    await bench.start()
    for name, reg in bench.regs.items():
        fields = reg["fields"].values()
        kinds = {f["access"] for f in fields}
        all_bits = sum(f["mask"] for f in fields)
        if name == "PAIR_CTRL":
            # Pairs absent from the build read 0
            all_bits &= (1 << bench.model.pairs()) - 1
        chain = bench.num_chains - 1 if reg["stride"] else 0
        if kinds == {"RO"}:
            before, _ = await bench.read(name, chain)
            assert await bench.write(name, 0xFFFFFFFF, chain) == 1, f"{name} RO write accepted"
            if name not in ("STROBE_COUNT",):
                after, _ = await bench.read(name, chain)
                assert after == before, f"{name} changed by a refused write"
        elif kinds == {"RW"}:
            assert await bench.write(name, 0xFFFFFFFF, chain) == 0
            value, _ = await bench.read(name, chain)
            assert value == all_bits, f"{name} all-ones reads 0x{value:08x}"
            for byte in range(4):
                assert await bench.write(name, 0, chain, strb=1 << byte) == 0
                value, _ = await bench.read(name, chain)
                want = all_bits & ~(0xFF << (8 * byte))
                assert value == want, f"{name} byte {byte} write reads 0x{value:08x}"
                assert await bench.write(name, 0xFFFFFFFF, chain) == 0
            assert await bench.write(name, reg["reset"], chain) == 0
            value, _ = await bench.read(name, chain)
            assert value == reg["reset"]
        elif kinds == {"WO"}:
            # A write without pstrb[0] triggers nothing
            assert await bench.write(name, 0xFFFFFFFF, chain, strb=0xE) == 0
            value, error = await bench.read(name, chain)
            assert (value, error) == (0, 0), f"{name} write-only reads 0x{value:08x}"
        elif kinds == {"WC"}:
            value, error = await bench.read(name, chain)
            assert error == 0
            assert await bench.write(name, 0, chain) == 0
        elif "W1C" in kinds:
            assert await bench.write(name, 0xFFFFFFFF, chain) == 0
        else:
            raise AssertionError(f"{name}: no check for access types {kinds}")


UNMAPPED = [0x0002, 0x002C, 0x0030, 0x00FC, 0x0140, 0x0200, 0x0428, 0x0800, 0x1004, 0x10A0]
UNMAPPED += [0x10FC, 0x1400, 0x201C, 0x20C8, 0x2098, 0x3000, 0xFFFC, 0x1011]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def unmapped_addresses(dut):
    """Unmapped and unaligned addresses and chains above NumChains give PSLVERR."""
    bench = Bench(dut)
    await bench.start()
    addresses = list(UNMAPPED)
    for chain in range(bench.num_chains, MAX_CHAINS):
        addresses += [bench.addr("CH_CTRL") + 0x100 * chain, bench.addr("EVT_CLIP") + 0x40 * chain]
    for addr in addresses:
        value, error = await bench.read(addr)
        assert (value, error) == (0, 1), f"read 0x{addr:04x}"
        assert await bench.write(addr, 0xFFFFFFFF) == 1, f"write 0x{addr:04x}"
    value, error = await bench.read("CH_CTRL")
    assert (value, error) == (0, 0)


# Commit


def chain_setup(bench, rng, chain):
    """Random values for the shadow registers of one chain, chain kept off."""
    writes = []
    for name, reg in bench.regs.items():
        if not name.startswith("CH_") or name == "CH_CTRL":
            continue
        if all(f["access"] == "RO" for f in reg["fields"].values()):
            continue
        value = rng.getrandbits(32) & sum(f["mask"] for f in reg["fields"].values())
        if name == "CH_CFR_CTRL":
            value &= ~bench.mask(name, "STAGES")
        if name == "CH_DPD_CTRL":
            value |= bench.mask(name, "BYPASS")
        writes.append((name, chain, value))
    return writes


async def commit(bench):
    error = await bench.write("COMMIT", 1)
    return error


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commit_snapshot(dut):
    """DR-3: each committed struct equals the shadow at its own commit write."""
    bench = Bench(dut)
    rng = random.Random(3)
    await bench.start()
    expected = []

    async def load(seed_chain):
        for name, chain, value in chain_setup(bench, rng, seed_chain):
            assert await bench.write(name, value, chain) == 0
        assert await bench.write("OBS_RATIO", rng.getrandbits(32)) == 0
        assert await bench.write("ARB_WEIGHT", rng.getrandbits(32)) == 0

    # A, then B while A is in flight, then shadow writes C while B is held
    await load(0)
    expected.append(bench.model.cfg_value(bench.model.snapshot()))
    assert await commit(bench) == 0
    await bench.cycles(5)
    assert bench.model.busy()
    await load(bench.num_chains - 1)
    expected.append(bench.model.cfg_value(bench.model.snapshot()))
    assert await commit(bench) == 0
    assert await bench.field("COMMIT_STATUS", "PENDING") == 1
    assert await bench.field("COMMIT_STATUS", "BUSY") == 1
    await load(0)
    assert await bench.write("CH_CAR0_NCO", 0x12345678) == 0
    assert await commit(bench) == 1, "commit with the pending struct occupied was accepted"
    assert await bench.field("COMMIT_STATUS", "REASON") == 1
    await bench.until_idle()
    expected.append(bench.model.cfg_value(bench.model.snapshot()))
    assert await commit(bench) == 0
    await bench.until_idle()

    got = [value for _, value in bench.markers]
    assert len(got) == 3, f"{len(got)} markers"
    for index, (want, value) in enumerate(zip(expected, got)):
        assert value == want, f"commit {index}: cfg differs from its snapshot"
    assert int(dut.cfg.value) == expected[2]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commit_timing(dut):
    """The marker falls on the first strobe two or more cycles after the write and after the flight."""
    bench = Bench(dut)
    await bench.start()
    for phase in range(3):
        await bench.until_idle()
        while (bench.next_cycle() + 1) % 3 != phase:
            await bench.tick()
        req = await bench.transfer(1, bench.addr("COMMIT"), 1)
        assert req["error"] == 0
        count = len(bench.markers)
        while len(bench.markers) == count:
            await bench.tick()
        marker_cycle = bench.markers[-1][0]
        first = req["cycle"] + 2
        want = first + (-first) % 3
        assert marker_cycle == want, f"write in {req['cycle']}: marker in {marker_cycle}, want {want}"
        assert await bench.field("COMMIT_STAMP", "COUNT") == marker_cycle // 3
        assert await bench.field("COMMIT_STATUS", "BUSY") == 1

    # Back to back: the second marker waits for the flight
    await bench.until_idle()
    assert await bench.write("COMMIT", 1) == 0
    assert await bench.write("COMMIT", 1) == 1
    await bench.cycles(3)
    assert await bench.write("COMMIT", 1) == 0
    await bench.until_idle()
    cycles = [c for c, _ in bench.markers]
    assert all(c % 3 == 0 for c in cycles)
    assert cycles[-1] - cycles[-2] == FLIGHT + (-FLIGHT) % 3

    # The strobe counter counts the strobes before the access cycle
    req = await bench.transfer(0, bench.addr("STROBE_COUNT"))
    assert req["value"] == (req["cycle"] + 2) // 3


# Banks and import


async def import_start(bench, target, chain, bank, address=0):
    assert await bench.write("IMP_ADDR_LO", address & 0xFFFFFFFF) == 0
    assert await bench.write("IMP_ADDR_HI", address >> 32) == 0
    return await bench.write("IMP_START", target | (chain << 4) | (bank << 6))


async def finish_import(bench, error=False):
    await bench.cycles(4)
    if error:
        bench.pulse(imp_error=1)
    else:
        bench.pulse(imp_done=1)
    await bench.cycles(2)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def import_and_banks(dut):
    """Import acceptance, bank validity and the commit checks that depend on it."""
    bench = Bench(dut)
    await bench.start()
    last = bench.num_chains - 1

    # Bank 0 is selected at reset, so it cannot be imported
    assert await import_start(bench, 0, 0, 0) == 1
    assert await bench.field("IMP_STATUS", "REASON") == 2
    assert await bench.field("IMP_STATUS", "REFUSED") == 1
    assert await bench.write("IMP_STATUS", 1 << 8) == 0
    assert await bench.field("IMP_STATUS", "REFUSED") == 0

    # Import pulse bank 1, then try to commit it before and after the import ends
    assert await import_start(bench, 0, last, 1, 0xAB_1234_5678) == 0
    assert await bench.field("IMP_STATUS", "BUSY") == 1
    assert await import_start(bench, 1, 0, 1) == 1
    assert await bench.field("IMP_STATUS", "REASON") == 1
    assert await bench.write("CH_CTRL", 1, last) == 0
    assert await bench.write("CH_CFR_CTRL", (1 << 8) | 2, last) == 0
    assert await commit(bench) == 1
    assert await bench.field("COMMIT_STATUS", "REASON") == 2
    assert await bench.field("COMMIT_STATUS", "CHAIN") == last
    await finish_import(bench)
    assert await bench.field("BANK_VALID", "PULSE") == 1 << (2 * last + 1)
    assert await commit(bench) == 0
    assert await bench.field("COMMIT_STATUS", "REASON") == 0
    await bench.cycles(10)

    # Bank 1 is now selected, bank 0 still draining, so bank 0 imports but bank 1 does not
    assert await import_start(bench, 0, last, 1) == 1
    assert await import_start(bench, 0, last, 0) == 0
    await finish_import(bench, error=True)
    assert await bench.field("BANK_VALID", "PULSE") == 1 << (2 * last + 1)
    assert await bench.field("IMP_STATUS", "BUSY") == 0

    # Done and error in one cycle count as an error
    assert await import_start(bench, 0, last, 0) == 0
    await bench.cycles(4)
    bench.pulse(imp_done=1, imp_error=1)
    await bench.cycles(2)
    assert await bench.field("BANK_VALID", "PULSE") == 1 << (2 * last + 1)
    assert await bench.field("IMP_STATUS", "BUSY") == 0

    # LUT bank 1: invalid until imported, and a commit meeting imp_done is still refused
    assert await bench.write("CH_DPD_CTRL", 1 << 4, last) == 0
    assert await commit(bench) == 1
    assert await bench.field("COMMIT_STATUS", "REASON") == 3
    await bench.until_idle()
    assert await import_start(bench, 1, last, 1) == 0
    await bench.cycles(3)
    assert await bench.write("COMMIT", 1, with_status={"imp_done": 1}) == 1
    assert await bench.field("BANK_VALID", "LUT") == 1 << (2 * last + 1)
    assert await commit(bench) == 0
    await bench.until_idle()

    # Coefficient import changes no bank, target 3 and bad chains are refused
    valid_before = await bench.read("BANK_VALID")
    assert await import_start(bench, 2, 0, 0) == 0
    await finish_import(bench)
    assert await bench.read("BANK_VALID") == valid_before
    assert await import_start(bench, 3, 0, 1) == 1
    assert await bench.field("IMP_STATUS", "REASON") == 3
    if bench.num_chains < MAX_CHAINS:
        assert await import_start(bench, 0, bench.num_chains, 1) == 1
        assert await bench.field("IMP_STATUS", "REASON") == 3


def encode(bench, name, **fields):
    return sum((value << bench.shift(name, field.upper())) & bench.mask(name, field.upper())
               for field, value in fields.items())


async def commit_status(bench):
    return (await bench.field("COMMIT_STATUS", "REASON"), await bench.field("COMMIT_STATUS", "CHAIN"))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commit_keeps_off_import(dut):
    """A commit may not select a bank under import, or enable adaptation of its chain, whatever the settings."""
    bench = Bench(dut)
    await bench.start()
    last = bench.num_chains - 1
    other = 0 if last else None

    # Pulse import into bank 1 of a chain with CFR off, disabled and then enabled
    assert await import_start(bench, 0, last, 1) == 0
    assert await bench.write("CH_CFR_CTRL", encode(bench, "CH_CFR_CTRL", stages=0, pulse_bank=1), last) == 0
    assert await commit(bench) == 1, "CFR-off commit selecting the pulse bank under import was accepted"
    assert await commit_status(bench) == (2, last)
    assert await bench.write("CH_CTRL", 1, last) == 0
    assert await commit(bench) == 1
    assert await commit_status(bench) == (2, last)
    assert await bench.field("COMMIT_STATUS", "PENDING") == 0

    # Other bank, or the same bank number on another chain, is still free to select
    assert await bench.write("CH_CFR_CTRL", encode(bench, "CH_CFR_CTRL", stages=0, pulse_bank=0), last) == 0
    if other is not None:
        assert await bench.write("CH_CFR_CTRL", encode(bench, "CH_CFR_CTRL", stages=0, pulse_bank=1), other) == 0
    assert await commit(bench) == 0
    await bench.until_idle()

    # A commit in the imp_done cycle still sees the import, then the bank is free
    assert await bench.write("CH_CFR_CTRL", encode(bench, "CH_CFR_CTRL", stages=0, pulse_bank=1), last) == 0
    assert await bench.write("COMMIT", 1, with_status={"imp_done": 1}) == 1
    assert await commit_status(bench) == (2, last)
    assert await bench.field("IMP_STATUS", "BUSY") == 0
    assert await commit(bench) == 0
    await bench.until_idle()

    # LUT import: bypassed predistorter, then adaptation enable
    assert await import_start(bench, 1, last, 1) == 0
    assert await bench.write("CH_DPD_CTRL", encode(bench, "CH_DPD_CTRL", bypass=1, lut_bank=1), last) == 0
    assert await commit(bench) == 1, "bypassed commit selecting the LUT bank under import was accepted"
    assert await commit_status(bench) == (3, last)
    assert await bench.write("CH_DPD_CTRL", encode(bench, "CH_DPD_CTRL", bypass=1, lut_bank=0), last) == 0
    assert await bench.write("CH_ADAPT_CTRL", encode(bench, "CH_ADAPT_CTRL", enable=1), last) == 0
    assert await commit(bench) == 1, "adaptation enabled during a LUT import of its chain"
    assert await commit_status(bench) == (3, last)
    if other is not None:
        assert await bench.write("CH_ADAPT_CTRL", 0, last) == 0
        assert await bench.write("CH_DPD_CTRL", encode(bench, "CH_DPD_CTRL", bypass=1, lut_bank=1), other) == 0
        assert await commit(bench) == 0
        await bench.until_idle()
    await finish_import(bench, error=True)
    assert await bench.field("BANK_VALID", "LUT") == 0

    # A chain that starts to adapt needs a valid bank even in bypass, so bank 1 is imported
    assert await bench.write("CH_ADAPT_CTRL", encode(bench, "CH_ADAPT_CTRL", enable=1), last) == 0
    assert await bench.write("CH_DPD_CTRL", encode(bench, "CH_DPD_CTRL", bypass=1, lut_bank=1), last) == 0
    assert await commit(bench) == 1, "adaptation started on an invalid LUT bank"
    assert await commit_status(bench) == (3, last)
    assert await bench.write("CH_ADAPT_CTRL", 0, last) == 0
    assert await import_start(bench, 1, last, 1) == 0
    await finish_import(bench)

    # Coefficient import: only the adaptation enable of its chain is refused
    assert await import_start(bench, 2, last, 0) == 0
    assert await bench.write("CH_ADAPT_CTRL", encode(bench, "CH_ADAPT_CTRL", enable=1), last) == 0
    assert await bench.write("CH_DPD_CTRL", encode(bench, "CH_DPD_CTRL", bypass=1, lut_bank=1), last) == 0
    assert await commit(bench) == 1
    assert await commit_status(bench) == (3, last)
    await finish_import(bench)
    assert await commit(bench) == 0
    assert await commit_status(bench) == (0, 0)
    await bench.until_idle()


# Commands, counters and interrupts


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commands(dut):
    """Trigger registers pulse their command for one clock with the written fields."""
    bench = Bench(dut)
    await bench.start()

    async def watch(name, data):
        assert await bench.write(name, data) == 0
        await bench.tick()
        return bench.model.cmd

    assert await bench.write("EXP_ADDR_LO", 0x89ABCDEF) == 0
    assert await bench.write("EXP_ADDR_HI", 0x5A) == 0
    assert (await watch("CAP_START", 2))["cap_chain"] == 2
    assert (await watch("SLOT_RELEASE", 3))["slot_release_idx"] == 3
    cmd = await watch("EXP_START", 0x31)
    assert (cmd["exp_slot"], cmd["exp_ref"], cmd["exp_fb"]) == (1, 1, 1)
    assert await bench.write("EXP_ADDR_HI", 0x11) == 0
    await bench.cycles(2)
    assert bench.model.cmd["exp_addr"] == 0x5A_89AB_CDEF
    # Byte 0 disabled: nothing starts
    assert await bench.write("CAP_START", 1, strb=0x2) == 0
    await bench.cycles(2)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def counters_and_interrupts(dut):
    """Saturating event counters, clears, interrupt latching and capture status."""
    bench = Bench(dut)
    rng = random.Random(5)
    await bench.start()
    names = ["EVT_UNDERFLOW0", "EVT_CFR_MISS2", "EVT_DPD_SAT", "EVT_OUT_SAT"]
    await counter_traffic(bench, rng, 0.3, names, reads=0.5, gap=5, accesses=40)
    await bench.write("IRQ_STATUS", 0xFFFFFFFF)

    # Interrupts: enable capture done only, and a clear meeting a new event
    assert await bench.write("IRQ_ENABLE", 1 << 8) == 0
    bench.pulse(cap_fail=1)
    await bench.cycles(2)
    assert int(dut.irq.value) == 0
    bench.pulse(cap_done=1, cap_slot=2, cap_sat_count=7, cap_drop_count=9, cap_ref_power=1 << 40)
    await bench.cycles(2)
    assert int(dut.irq.value) == 1
    assert await bench.field("CAP_STATUS", "SLOT") == 2
    assert await bench.read("CAP_COUNTS") == ((9 << 16) | 7, 0)
    assert await bench.read("CAP_REF_POWER_HI") == (1 << 8, 0)
    assert await bench.write("IRQ_STATUS", 1 << 8, with_status={"cap_done": 1}) == 0
    assert int(dut.irq.value) == 1
    assert await bench.write("IRQ_STATUS", 1 << 8, strb=0x1) == 0
    assert int(dut.irq.value) == 1
    assert await bench.write("IRQ_STATUS", 1 << 8) == 0
    await bench.cycles(1)
    assert int(dut.irq.value) == 0
    assert await bench.field("IRQ_RAW", "CAP_FAIL") == 1

    # Saturation at 65535
    chain = bench.num_chains - 1
    names = ["EVT_DPD_SAT", "EVT_OUT_SAT"]
    for name in names:
        assert await bench.write(name, 0, chain) == 0
    events = no_events()
    events["dpd_sat"][chain] = 2
    events["out_sat"][chain] = 2
    events["underflow"][chain][1] = 1
    bench.events = events
    await bench.cycles(65534 // 2)
    bench.events = no_events()
    for name in names:
        assert await bench.field(name, "COUNT", chain) == 65534
    bench.events = events
    await bench.tick()
    bench.events = no_events()
    for name in names:
        assert await bench.field(name, "COUNT", chain) == 0xFFFF
    bench.events = events
    await bench.cycles(5)
    bench.events = no_events()
    for name in names:
        assert await bench.field(name, "COUNT", chain) == 0xFFFF
    assert await bench.field("IRQ_RAW", "UNDERFLOW") == 1 << (2 * chain + 1)

    # A clear meeting a dpd_sat of 2 loads 2. The event is raised in the access cycle only,
    # so the read shows the clear and nothing after it.
    def clear_cycle_events():
        ev = no_events()
        if bench.phase == "access" and bench.current["write"] and bench.model.pready():
            ev["dpd_sat"][chain] = 2
        return ev

    bench.event_source = clear_cycle_events
    assert await bench.write("EVT_DPD_SAT", 0, chain) == 0
    bench.event_source = None
    bench.events = no_events()
    value = await bench.field("EVT_DPD_SAT", "COUNT", chain)
    assert value == 2, f"cleared counter reads {value}"
    assert await bench.field("EVT_OUT_SAT", "COUNT", chain) == 0xFFFF


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def pa_registers(dut):
    """PA_STATUS shows each chain's latch and causes, PA_CLEAR pulses per chain, PA_FAULT interrupts latch."""
    bench = Bench(dut)
    rng = random.Random(9)
    await bench.start()
    mapped = (1 << bench.num_chains) - 1

    # Status view, checked against the model on every read
    for _ in range(20):
        bench.levels["pa_status"] = rng.getrandbits(16)
        assert (await bench.read("PA_STATUS"))[1] == 0
    # Chain 0 latched by the pin and the average detector
    bench.levels["pa_status"] = 0b1011
    assert await bench.read("PA_STATUS") == (0x1011, 0)
    bench.levels["pa_status"] = 0

    # Clear pulses last one cycle and only reach mapped chains
    for data in [0x1, 0xF, 0xA, 0x5]:
        assert await bench.write("PA_CLEAR", data) == 0
        await bench.tick()
        assert int(dut.pa_clear.value) == data & mapped
        await bench.tick()
        assert int(dut.pa_clear.value) == 0
    assert await bench.write("PA_CLEAR", 0xF, strb=0xE) == 0
    for _ in range(3):
        await bench.tick()
        assert int(dut.pa_clear.value) == 0

    # A latch pulse sets its chain's PA_FAULT bit whatever the enable, and irq follows the enable
    chain = bench.num_chains - 1
    assert await bench.write("IRQ_ENABLE", 1 << (14 + chain)) == 0
    bench.pulse(pa_fault_set=0xF)
    await bench.cycles(2)
    assert await bench.field("IRQ_RAW", "PA_FAULT") == mapped
    assert int(dut.irq.value) == 1
    assert await bench.write("IRQ_STATUS", 1 << (14 + chain)) == 0
    await bench.cycles(1)
    assert int(dut.irq.value) == 0
    assert await bench.field("IRQ_RAW", "PA_FAULT") == mapped & ~(1 << chain)
    # A pulse in the cycle of the clear keeps the bit set
    assert await bench.write("IRQ_STATUS", 0xFFFFFFFF, with_status={"pa_fault_set": 1 << chain}) == 0
    await bench.cycles(1)
    assert await bench.field("IRQ_RAW", "PA_FAULT") == 1 << chain
    assert int(dut.irq.value) == 1


# Reset


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset during commits, imports and APB traffic, then an access right after reset."""
    bench = Bench(dut)
    rng = random.Random(7)
    await bench.start()
    bench.event_source = lambda: random_events(rng, 0.2)
    for name, chain, value in chain_setup(bench, rng, 0):
        await bench.write(name, value, chain)
    assert await bench.write("CH_CFR_CTRL", 0) == 0
    assert await commit(bench) == 0
    assert await import_start(bench, 0, 0, 1) == 0
    await bench.cycles(20)
    assert await commit(bench) == 0

    # Reset asserted in the access phase of a write that the requester drops
    req = {"write": 1, "addr": bench.addr("CH_CTRL"), "data": 1, "strb": 0xF, "done": False}
    bench.queue.append(req)
    await bench.tick()
    bench.rst = 0
    await bench.cycles(3)
    bench.rst = 1
    assert not req["done"]
    assert await bench.field("CH_CTRL", "ENABLE") == 0

    # Reset asserted in the access phase of a write that the requester holds
    bench.drop_on_reset = False
    req = {"write": 1, "addr": bench.addr("CH_OUT_GAIN"), "data": 0x1234, "strb": 0xF, "done": False}
    bench.queue.append(req)
    await bench.tick()
    bench.rst = 0
    await bench.cycles(2)
    bench.rst = 1
    while not req["done"]:
        await bench.tick()
    assert req["cycle"] == 1, f"held write completed in cycle {req['cycle']}"
    bench.drop_on_reset = True
    assert await bench.field("CH_OUT_GAIN", "GAIN") == 0x1234

    # Setup in cycle 0, access in cycle 1
    bench.rst = 0
    await bench.cycles(2)
    bench.rst = 1
    req = {"write": 0, "addr": bench.addr("ID"), "data": 0, "strb": 0, "done": False}
    bench.queue.append(req)
    while not req["done"]:
        await bench.tick()
    assert req["cycle"] == 1
    assert req["value"] >> 16 == 0x4D44
    assert await bench.field("BANK_VALID", "PULSE") == 0
    assert await bench.field("IMP_STATUS", "BUSY") == 0
    assert await commit(bench) == 0
    await bench.until_idle()
