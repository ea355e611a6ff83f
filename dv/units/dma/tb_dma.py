"""Cocotb tests of the AXI manager with the capture memory, an AXI memory and LUT and pulse sinks."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from axi_sub import DECERR, SLVERR, AxiSubordinate, CoefSink, LutSink, PulseSink, value

CLOCK_PS = 2712
CHAINS = 4
REGION_WORDS = 1024
WORD_BYTES = 32
BEAT_BYTES = 16
ROW_BYTES = 256
MAX_BURST = 16
BUFFER_WORDS = 4
MAX_WRITE_OUTSTANDING = 8
MAX_READ_OUTSTANDING = 4
TABLE_ENTRIES = 512
TABLE_BEATS = 128
PULSE_ROWS = 32
PULSE_BEATS = 64
COEFS = 24
COEF_BEATS = 12
PUSH_GAP = 4
TARGET_PULSE, TARGET_LUT, TARGET_COEF = 0, 1, 2
STATUS = ("exp_done", "exp_error", "exp_refused", "imp_done", "imp_error", "exp_release_valid")
QUIET_IN_RESET = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready",
                  "m_axi_rready", "exp_req_valid", "lut_wr_valid", "pulse_wr_valid", "coef_wr_valid",
                  "exp_busy", "imp_busy",
                  "exp_done", "exp_error", "exp_refused", "imp_done", "imp_error")


def arb_cfg(window=256, budget=(4096,) * 4, weight=(1,) * 4):
    """Bits of mtp_arb_cfg_t: window, budget[3:0], weight[3:0]."""
    bits = window
    for r in reversed(range(4)):
        bits = (bits << 13) | budget[r]
    for r in reversed(range(4)):
        bits = (bits << 4) | weight[r]
    return bits


def region_words(length):
    return 256 << min(length, 2)


def expected_bursts(addr, beats):
    """Bursts end at the next 256-byte boundary or at the end of the transfer."""
    addr &= ~0xF
    bursts = []
    while beats:
        count = min(beats, (ROW_BYTES - addr % ROW_BYTES) // BEAT_BYTES)
        bursts.append((addr, count - 1))
        addr += count * BEAT_BYTES
        beats -= count
    return bursts


def export_words(slot, ref, fb, length):
    """Capture memory addresses of an export, in host order."""
    words = region_words(length)
    regions = ([0] if ref else []) + ([1] if fb else [])
    return [r * REGION_WORDS + slot * words + k for r in regions for k in range(words)]


class Bench:
    """One clock of every model per step, inputs applied after the falling edge."""

    def __init__(self, dut, rng, sub, lut, pulse):
        self.dut = dut
        self.rng = rng
        self.sub = sub
        self.lut = lut
        self.pulse = pulse
        self.coef = CoefSink(rng, CHAINS)
        self.cycle = 0
        self.in_reset = False
        self.pulses = {name: [] for name in STATUS}
        self.release_slots = []
        self.grants = []
        self.req_since = 0
        self.req_held = False
        self.track = None
        self.words = {}

    async def step(self, count=1):
        dut = self.dut
        for _ in range(count):
            self.sub.drive(dut, self.cycle)
            self.lut.drive(dut)
            self.pulse.drive(dut)
            self.coef.drive(dut)
            await Timer(1, unit="ps")
            if self.in_reset:
                for name in QUIET_IN_RESET:
                    assert value(getattr(dut, name)) == 0, f"cycle {self.cycle}: {name} high in reset"
            else:
                self.sample()
            await FallingEdge(dut.clk)
            self.cycle += 1

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        for name in STATUS:
            if value(getattr(dut, name)):
                self.pulses[name].append(cycle)
        if value(dut.exp_release_valid):
            self.release_slots.append(value(dut.exp_release_slot))
        req_valid = value(dut.exp_req_valid)
        track = self.track
        if track is not None and value(dut.exp_busy):
            errors = [c for c, resp in self.sub.b_log[track["b0"]:] if resp >= SLVERR]
            consumed = (len(self.sub.w_log) - track["w0"]) // 2
            reserved = track["grants"] - consumed
            if not errors:
                assert 0 <= reserved <= BUFFER_WORDS, f"cycle {cycle}: {reserved} words counted"
                if track["grants"] < track["total"] and reserved < BUFFER_WORDS:
                    assert req_valid, f"cycle {cycle}: export idle with buffer room"
        if not self.req_held:
            self.req_since = cycle
        granted = req_valid and value(dut.exp_req_ready)
        self.req_held = req_valid and not granted
        if granted:
            self.grants.append((cycle, value(dut.exp_req_addr), self.req_since))
            if track is not None:
                track["grants"] += 1
        self.sub.sample(dut, cycle)
        self.lut.sample(dut, cycle)
        self.pulse.sample(dut, cycle)
        self.coef.sample(dut, cycle)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), f"cycle {self.cycle}: watchdog of {limit} cycles waiting for {what}"


def idle_inputs(dut):
    dut.arb_cfg.value = arb_cfg()
    for name in ("cap_len", "ref_push_valid", "ref_push_addr", "ref_push_data", "fb_push_valid",
                 "fb_push_addr", "fb_push_data", "adapt_load", "alloc_valid", "cap_end_valid",
                 "cap_end_slot", "hold_release_valid", "hold_release_slot", "exp_start",
                 "exp_slot", "exp_ref", "exp_fb", "exp_addr", "imp_start", "imp_target",
                 "imp_chain", "imp_bank", "imp_addr", "m_axi_awready", "m_axi_wready",
                 "m_axi_bvalid", "m_axi_bresp", "m_axi_bid", "m_axi_arready", "m_axi_rvalid",
                 "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rid", "lut_wr_ready",
                 "pulse_wr_ready", "coef_wr_ready"):
        getattr(dut, name).value = 0


async def start(dut, seed, **sub_args):
    rng = random.Random(seed)
    idle_inputs(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    lut_ready = sub_args.pop("lut_ready", 1.0)
    pulse_ready = sub_args.pop("pulse_ready", 1.0)
    coef_ready = sub_args.pop("coef_ready", 1.0)
    bench = Bench(dut, rng, AxiSubordinate(rng, **sub_args), LutSink(rng, CHAINS, lut_ready),
                  PulseSink(rng, CHAINS, pulse_ready))
    bench.coef.ready_p = coef_ready
    bench.in_reset = True
    await FallingEdge(dut.clk)
    await bench.step(3)
    dut.rst_n.value = 1
    bench.in_reset = False
    return bench


async def fill_memory(bench):
    """Random words into both regions through the writer ports."""
    dut = bench.dut
    for offset in range(REGION_WORDS):
        for region, name in ((0, "ref"), (1, "fb")):
            word = bench.rng.getrandbits(256)
            addr = region * REGION_WORDS + offset
            bench.words[addr] = word
            getattr(dut, f"{name}_push_valid").value = 1
            getattr(dut, f"{name}_push_addr").value = addr
            getattr(dut, f"{name}_push_data").value = word
        await bench.step()
        dut.ref_push_valid.value = 0
        dut.fb_push_valid.value = 0
        await bench.step(PUSH_GAP - 1)
    await bench.step(8)


async def set_length(bench, length):
    bench.dut.cap_len.value = length
    await bench.wait_for(lambda: value(bench.dut.eff_len) == min(length, 2), 16, "eff_len")


async def hold_slots(bench):
    """Allocate every slot at the current length and keep it for a holder."""
    dut = bench.dut
    slots = []
    for _ in range(4 >> value(dut.eff_len)):
        dut.alloc_valid.value = 1
        await Timer(1, unit="ps")
        assert value(dut.alloc_ok), "no free slot to allocate"
        slot = value(dut.alloc_slot)
        await bench.step()
        dut.alloc_valid.value = 0
        dut.cap_end_valid.value = 1
        dut.cap_end_slot.value = slot
        await bench.step()
        dut.cap_end_valid.value = 0
        slots.append(slot)
    await bench.step()
    assert value(dut.slot_free) == 0
    return slots


async def release_slots(bench, slots):
    dut = bench.dut
    for slot in slots:
        dut.hold_release_valid.value = 1
        dut.hold_release_slot.value = slot
        await bench.step()
    dut.hold_release_valid.value = 0
    await bench.step()


async def start_export(bench, slot, ref, fb, addr, track=True):
    dut = bench.dut
    length = value(dut.eff_len)
    words = export_words(slot, ref, fb, length)
    bench.sub.mem = {}
    job = {"slot": slot, "ref": ref, "fb": fb, "addr": addr, "length": length, "words": words,
           "cycle": bench.cycle, "aw0": len(bench.sub.aw_log), "w0": len(bench.sub.w_log),
           "b0": len(bench.sub.b_log), "g0": len(bench.grants),
           "pulses0": {name: len(bench.pulses[name]) for name in STATUS}}
    bench.track = {"total": len(words), "grants": 0, "w0": job["w0"], "b0": job["b0"]} if track else None
    dut.exp_start.value = 1
    dut.exp_slot.value = slot
    dut.exp_ref.value = int(ref)
    dut.exp_fb.value = int(fb)
    dut.exp_addr.value = addr
    await bench.step()
    dut.exp_start.value = 0
    return job


def new_pulses(bench, job, name):
    return bench.pulses[name][job["pulses0"][name]:]


async def finish_export(bench, job, limit=40000):
    await bench.wait_for(
        lambda: new_pulses(bench, job, "exp_done") or new_pulses(bench, job, "exp_error"),
        limit, "export end")
    await bench.step()
    bench.track = None


def check_export_ok(bench, job, ignore=()):
    """Host bytes, burst list, beat order, read order and status timing of a clean export."""
    sub = bench.sub
    base = job["addr"] & ~0xF
    expected = b"".join(bench.words[a].to_bytes(WORD_BYTES, "little") for a in job["words"])
    missing = [k for k in range(len(expected)) if base + k not in sub.mem]
    assert not missing, f"{len(missing)} host bytes never written, first at offset {missing[0]}"
    got = bytes(sub.mem[base + k] for k in range(len(expected)))
    assert got == expected, "exported bytes differ from the capture words"
    stray = [k for k in sub.mem if (k < base or k >= base + len(expected)) and k not in ignore]
    assert not stray, f"bytes written outside the export, first at {min(stray):#x}"

    bursts = [(a, n) for _, a, n, _ in sub.aw_log[job["aw0"]:]]
    assert bursts == expected_bursts(job["addr"], 2 * len(job["words"])), "AW bursts differ from the splitting rule"
    beats = sub.w_log[job["w0"]:]
    assert all(strb == 0xFFFF for _, _, strb, _, _, _ in beats), "a data beat without every strobe"
    assert [a for _, a, _ in bench.grants[job["g0"]:]] == job["words"], "memory words read out of order"

    done = new_pulses(bench, job, "exp_done")
    assert len(done) == 1 and not new_pulses(bench, job, "exp_error"), f"done {done}"
    assert not new_pulses(bench, job, "exp_refused")
    last_b = sub.b_log[-1][0]
    assert done[0] == last_b + 1, f"exp_done in cycle {done[0]}, last response in {last_b}"
    release = new_pulses(bench, job, "exp_release_valid")
    assert release == done and bench.release_slots[-1] == job["slot"], "slot release"
    assert sub.idle() and sub.outstanding == 0


def write_table(bench, addr):
    """A random LUT table in host memory; returns its entries in table order."""
    entries = [bench.rng.getrandbits(32) for _ in range(TABLE_ENTRIES)]
    for e, gain in enumerate(entries):
        for k in range(4):
            bench.sub.mem[(addr & ~0xF) + 4 * e + k] = (gain >> (8 * k)) & 0xFF
    return entries


async def start_import(bench, target, chain, bank, addr):
    dut = bench.dut
    job = {"target": target, "chain": chain, "bank": bank, "addr": addr, "cycle": bench.cycle,
           "ar0": len(bench.sub.ar_log), "r0": len(bench.sub.r_log), "lut0": len(bench.lut.writes),
           "pulse0": len(bench.pulse.writes), "coef0": len(bench.coef.writes),
           "pulses0": {name: len(bench.pulses[name]) for name in STATUS}}
    dut.imp_start.value = 1
    dut.imp_target.value = target
    dut.imp_chain.value = chain
    dut.imp_bank.value = bank
    dut.imp_addr.value = addr
    await bench.step()
    dut.imp_start.value = 0
    return job


async def finish_import(bench, job, limit=20000):
    await bench.wait_for(
        lambda: new_pulses(bench, job, "imp_done") or new_pulses(bench, job, "imp_error"),
        limit, "import end")
    await bench.step()


def check_import_ok(bench, job, entries):
    writes = bench.lut.writes[job["lut0"]:]
    want = [(job["chain"], job["bank"], e >> 6, e & 63, gain) for e, gain in enumerate(entries)]
    assert [p for _, p, _ in writes] == want, "LUT writes differ from the table"
    bursts = [(a, n) for _, a, n, _ in bench.sub.ar_log[job["ar0"]:]]
    assert bursts == expected_bursts(job["addr"], TABLE_BEATS), "AR bursts differ from the splitting rule"
    done = new_pulses(bench, job, "imp_done")
    assert len(done) == 1 and not new_pulses(bench, job, "imp_error"), f"imp_done {done}"
    assert done[0] == writes[-1][0] + 1, f"imp_done in cycle {done[0]}, last write in {writes[-1][0]}"
    assert not bench.sub.ar_queue and bench.sub.r_current is None
    assert len(bench.pulse.writes) == job["pulse0"], "a LUT import wrote a pulse row"


def write_coefs(bench, addr):
    """A random coefficient set in host memory; returns (re, im) per index.

    Coefficient i takes host bytes A + 8i to A + 8i + 7, the real single first, both
    little-endian, which puts entry 2i in bits 63:0 of beat i."""
    coefs = [(bench.rng.getrandbits(32), bench.rng.getrandbits(32)) for _ in range(COEFS)]
    base = addr & ~0xF
    for i, (re, im) in enumerate(coefs):
        for k, byte in enumerate(re.to_bytes(4, "little") + im.to_bytes(4, "little")):
            bench.sub.mem[base + 8 * i + k] = byte
    return coefs


def check_coef_import_ok(bench, job, coefs):
    writes = bench.coef.writes[job["coef0"]:]
    want = [(job["chain"], i, re, im) for i, (re, im) in enumerate(coefs)]
    assert [p for _, p, _ in writes] == want, "coefficient writes differ from the set"
    bursts = [(a, n) for _, a, n, _ in bench.sub.ar_log[job["ar0"]:]]
    assert bursts == expected_bursts(job["addr"], COEF_BEATS), "AR bursts differ from the splitting rule"
    done = new_pulses(bench, job, "imp_done")
    assert len(done) == 1 and not new_pulses(bench, job, "imp_error"), f"imp_done {done}"
    assert done[0] == writes[-1][0] + 1, f"imp_done in cycle {done[0]}, last write in {writes[-1][0]}"
    assert len(bench.lut.writes) == job["lut0"] and len(bench.pulse.writes) == job["pulse0"]


def write_pulse_table(bench, addr):
    """A random pulse table in host memory; returns its 32 rows in order.

    Row j holds taps 8j to 8j + 7, tap i of the row in bits [32i+31:32i], and takes host bytes
    A + 32j to A + 32j + 31, so its low 128 bits are the first beat."""
    rows = [bench.rng.getrandbits(256) for _ in range(PULSE_ROWS)]
    rows[-1] &= (1 << 224) - 1  # tap 255 is zero
    base = addr & ~0xF
    for j, row in enumerate(rows):
        for k, byte in enumerate(row.to_bytes(32, "little")):
            bench.sub.mem[base + 32 * j + k] = byte
    return rows


def check_pulse_import_ok(bench, job, rows):
    writes = bench.pulse.writes[job["pulse0"]:]
    want = [(job["chain"], job["bank"], j, row) for j, row in enumerate(rows)]
    got = [p for _, p, _ in writes]
    assert len(got) == len(want), f"{len(got)} pulse rows written, {len(want)} expected"
    for j, (g, w) in enumerate(zip(got, want)):
        assert g == w, f"pulse row {j}: got chain/bank/row {g[:3]} data {g[3]:#066x}, want {w[:3]} {w[3]:#066x}"
    assert len(bench.lut.writes) == job["lut0"], "a pulse import wrote a LUT entry"
    bursts = [(a, n) for _, a, n, _ in bench.sub.ar_log[job["ar0"]:]]
    assert bursts == expected_bursts(job["addr"], PULSE_BEATS), "AR bursts differ from the splitting rule"
    done = new_pulses(bench, job, "imp_done")
    assert len(done) == 1 and not new_pulses(bench, job, "imp_error"), f"imp_done {done}"
    assert done[0] == writes[-1][0] + 1, f"imp_done in cycle {done[0]}, last row in {writes[-1][0]}"
    assert not bench.sub.ar_queue and bench.sub.r_current is None


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_export_regions(dut):
    """Every region choice at every capture length, with random backpressure."""
    bench = await start(dut, 21, aw_ready=0.7, w_ready=0.8, b_latency=(1, 12))
    await fill_memory(bench)
    cases = {0: [(1, True, False), (3, False, True), (0, True, True)],
             1: [(1, True, True), (0, False, True)],
             2: [(0, True, False), (0, True, True)]}
    for length, exports in cases.items():
        await set_length(bench, length)
        slots = await hold_slots(bench)
        for slot, ref, fb in exports:
            addr = (bench.rng.getrandbits(28) << 8) | bench.rng.choice((0x00, 0x40, 0xF7, 0x3C5))
            job = await start_export(bench, slot, ref, fb, addr)
            await finish_export(bench, job)
            check_export_ok(bench, job)
            dut._log.info(f"N={2048 << length} slot {slot} ref {ref} fb {fb} at {addr:#x}: "
                          f"{2 * len(job['words'])} beats in {bench.cycle - job['cycle']} cycles")
        assert value(dut.slot_free) == 0, "an exported slot left its holder"
        await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_export_outstanding(dut):
    """Long write responses: several bursts go out ahead of their responses, never more than eight."""
    bench = await start(dut, 22, b_latency=(60, 80))
    await fill_memory(bench)
    await set_length(bench, 1)
    slots = await hold_slots(bench)
    job = await start_export(bench, 0, True, True, 0x12_3456_7800)
    await finish_export(bench, job)
    check_export_ok(bench, job)
    most = bench.sub.max_outstanding
    dut._log.info(f"most write bursts outstanding: {most}")
    assert 4 <= most <= MAX_WRITE_OUTSTANDING, f"{most} bursts outstanding"

    # Full rate with the adaptation reader competing and the export budget limited
    dut.arb_cfg.value = arb_cfg(window=1024, budget=(4096, 4096, 4096, 256), weight=(1, 1, 1, 1))
    dut.adapt_load.value = 1
    bench.sub.b_latency = (1, 4)
    job = await start_export(bench, 1, True, False, 0x4000)
    await finish_export(bench, job)
    dut.adapt_load.value = 0
    check_export_ok(bench, job)
    grants = [c for c, _, _ in bench.grants[job["g0"]:]]
    dut._log.info(f"export grants with budget 256: {len(grants)} in {grants[-1] - grants[0] + 1} cycles")
    await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_export_write_error(dut):
    """Error responses in mid-export and on the first burst, each followed by a clean export.

    The adaptation reader competes for the memory and the export budget is small, so export
    requests can be held at the capture port when the error arrives. In the last case the
    subordinate takes an address only with a write response or when no write is open, so the
    next address is due to be loaded in the very cycle of the error response."""
    bench = await start(dut, 23, aw_ready=0.8, w_ready=0.6, b_latency=(2, 20))
    await fill_memory(bench)
    await set_length(bench, 0)
    slots = await hold_slots(bench)
    for slot, burst, resp, tied in ((2, 9, SLVERR, False), (1, 0, DECERR, False),
                                    (3, 5, SLVERR, True)):
        sub = bench.sub
        if tied:
            sub.w_ready_p, sub.b_latency, sub.aw_with_b = 1.0, (1, 2), True
        sub.b_errors = {sub.aw_count + burst: resp}
        dut.arb_cfg.value = arb_cfg(window=256, budget=(4096, 4096, 4096, 24))
        dut.adapt_load.value = 1
        job = await start_export(bench, slot, True, True, 0x8000_0040)
        await finish_export(bench, job)
        dut.arb_cfg.value = arb_cfg()
        dut.adapt_load.value = 0
        sub.b_errors = {}
        error_cycle = next(c for c, r in sub.b_log[job["b0"]:] if r == resp)
        errors = new_pulses(bench, job, "exp_error")
        assert len(errors) == 1 and not new_pulses(bench, job, "exp_done"), "one exp_error, no exp_done"
        assert not new_pulses(bench, job, "exp_refused"), "an aborted export is not a refusal"
        last_b = sub.b_log[-1][0]
        last_grant = bench.grants[-1][0]
        assert last_grant + 3 < errors[0] and last_b < errors[0] <= max(last_b + 1, last_grant + 6), \
            f"exp_error in cycle {errors[0]}, last response in {last_b}, last read granted in {last_grant}"
        assert new_pulses(bench, job, "exp_release_valid") == errors and bench.release_slots[-1] == slot
        late_aw = [a for c, a, n, since in sub.aw_log[job["aw0"]:] if since > error_cycle]
        assert not late_aw, f"new AW after the error response: {late_aw}"
        late_beats = [(c, strb, data) for c, _, strb, data, _, since in sub.w_log[job["w0"]:]
                      if since > error_cycle]
        assert all(strb == 0 and data == 0 for _, strb, data in late_beats), "a beat after the error wrote data"
        late_reads = [c for c, _, since in bench.grants[job["g0"]:] if since > error_cycle]
        assert not late_reads, f"memory reads requested after the error response: {late_reads}"
        held = [c for c, _, since in bench.grants[job["g0"]:] if since <= error_cycle < c]
        taken = [c for c, _, _, _ in sub.aw_log[job["aw0"]:] if c == error_cycle]
        if tied:
            assert held and taken, "the error met no held read or no address handshake"
        dut._log.info(f"{resp=}: {len(sub.aw_log) - job['aw0']} bursts, {len(late_beats)} beats "
                      f"with no strobes, {len(held)} read held over the error, "
                      f"{len(taken)} address taken in the error cycle")
        base = job["addr"] & ~0xF
        image = b"".join(bench.words[a].to_bytes(WORD_BYTES, "little") for a in job["words"])
        for k, byte in sub.mem.items():
            assert base <= k < base + len(image) and image[k - base] == byte, f"wrong byte at {k:#x}"
        assert sub.idle() and sub.outstanding == 0, "a burst was left open"
        assert value(dut.exp_busy) == 0

        job = await start_export(bench, slot, False, True, 0x20_0000)
        await finish_export(bench, job)
        check_export_ok(bench, job)
    await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_export_refused(dut):
    """A slot that is free, does not exist or has no region to export is refused at once."""
    bench = await start(dut, 24)
    await fill_memory(bench)
    await set_length(bench, 0)
    await bench.step(2)
    cases = [(2, True, False, "free slot")]
    for slot, ref, fb, what in cases + [(0, False, False, "no region")]:
        job = await start_export(bench, slot, ref, fb, 0x1000, track=False)
        await bench.step(4)
        for name in ("exp_error", "exp_refused"):
            assert new_pulses(bench, job, name) == [job["cycle"] + 1], f"{what}: {name}"
        assert not new_pulses(bench, job, "exp_done") and not new_pulses(bench, job, "exp_release_valid")
        assert len(bench.sub.aw_log) == job["aw0"] and len(bench.grants) == job["g0"], f"{what}: traffic"
        assert value(dut.slot_free) == 0b1111

    await set_length(bench, 2)
    slots = await hold_slots(bench)
    job = await start_export(bench, 1, True, True, 0x1000, track=False)
    await bench.step(4)
    assert new_pulses(bench, job, "exp_refused") == [job["cycle"] + 1], "slot 1 does not exist at N = 8,192"

    job = await start_export(bench, 0, True, False, 0x1000)
    await finish_export(bench, job)
    check_export_ok(bench, job)
    await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_import_lut(dut):
    """LUT tables into several chains and banks, alone and beside an export."""
    bench = await start(dut, 25, ar_ready=0.6, r_rate=0.7, r_latency=(2, 15), lut_ready=0.5,
                        aw_ready=0.7, w_ready=0.7)
    for chain, bank, addr in ((2, 1, 0x3_0000_0000), (0, 0, 0x7_0000_0F40), (3, 0, 0x5_0000_0008)):
        entries = write_table(bench, addr)
        job = await start_import(bench, TARGET_LUT, chain, bank, addr)
        await finish_import(bench, job)
        check_import_ok(bench, job, entries)
        dut._log.info(f"import to chain {chain} bank {bank}: {bench.cycle - job['cycle']} cycles, "
                      f"{bench.sub.max_ar_outstanding} reads outstanding at most")
    assert 2 <= bench.sub.max_ar_outstanding <= MAX_READ_OUTSTANDING

    # Target 3 does not exist
    job = await start_import(bench, 3, 1, 0, 0x1000)
    await bench.step(4)
    assert new_pulses(bench, job, "imp_error") == [job["cycle"] + 1], "bad target"
    assert len(bench.sub.ar_log) == job["ar0"] and len(bench.lut.writes) == job["lut0"]
    assert len(bench.pulse.writes) == job["pulse0"] and len(bench.coef.writes) == job["coef0"]

    await fill_memory(bench)
    await set_length(bench, 1)
    slots = await hold_slots(bench)
    export = await start_export(bench, 1, True, True, 0x1_0000_0000)
    entries = write_table(bench, 0x9_0000_0000)
    job = await start_import(bench, TARGET_LUT, 1, 1, 0x9_0000_0000)
    await finish_import(bench, job)
    assert value(dut.exp_busy), "the export should still be running"
    check_import_ok(bench, job, entries)
    await finish_export(bench, export)
    check_export_ok(bench, export, ignore=range(0x9_0000_0000, 0x9_0000_0800))
    await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_import_read_error(dut):
    """SLVERR on a beat in mid-table stops the writes and drains the outstanding bursts."""
    bench = await start(dut, 26, r_rate=0.8, r_latency=(2, 30), lut_ready=0.6)
    for burst, beat, resp in ((3, 5, SLVERR), (0, 0, DECERR)):
        sub = bench.sub
        addr = 0x2_0000_0000
        entries = write_table(bench, addr)
        sub.r_errors = {(sub.ar_count + burst, beat): resp}
        job = await start_import(bench, TARGET_LUT, 2, 0, addr)
        await finish_import(bench, job)
        sub.r_errors = {}
        error_cycle = next(c for c, r, _ in sub.r_log[job["r0"]:] if r == resp)
        errors = new_pulses(bench, job, "imp_error")
        assert len(errors) == 1 and not new_pulses(bench, job, "imp_done"), "one imp_error, no imp_done"
        assert errors[0] > sub.r_log[-1][0], "imp_error before the last beat was drained"
        assert sub.idle(), "outstanding read bursts were not drained"
        assert not [a for c, a, n, since in sub.ar_log[job["ar0"]:] if since > error_cycle], "AR after the error"
        writes = bench.lut.writes[job["lut0"]:]
        late = [w for w in writes if w[2] > error_cycle]
        assert not late, f"LUT write offered after the error: {late[:2]}"
        want = [(2, 0, e >> 6, e & 63, gain) for e, gain in enumerate(entries)]
        assert [p for _, p, _ in writes] == want[:len(writes)], "LUT writes before the error are wrong"
        dut._log.info(f"{resp=}: {len(writes)} entries written, "
                      f"{len(sub.ar_log) - job['ar0']} bursts read and drained")

        entries = write_table(bench, addr + 0x800)
        job = await start_import(bench, TARGET_LUT, 2, 0, addr + 0x800)
        await finish_import(bench, job)
        check_import_ok(bench, job, entries)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_reset_mid_transfer(dut):
    """Reset with an export and an import in flight, then starts in the first cycle after it."""
    bench = await start(dut, 27, aw_ready=0.8, w_ready=0.8, r_rate=0.8, lut_ready=0.4)
    await fill_memory(bench)
    await set_length(bench, 2)
    slots = await hold_slots(bench)
    table_addr = 0x6_0000_0000
    export = await start_export(bench, 0, True, True, 0x0100_0000, track=False)
    entries = write_table(bench, table_addr)
    job = await start_import(bench, TARGET_LUT, 3, 1, table_addr)
    await bench.step(700)
    assert value(dut.exp_busy) and value(dut.imp_busy), "both should be mid-transfer"
    assert len(bench.lut.writes) > job["lut0"] and len(bench.sub.w_log) > export["w0"]

    dut.rst_n.value = 0
    bench.in_reset = True
    await bench.step(4)
    bench.sub.reset()
    bench.lut.reset()
    dut.rst_n.value = 1
    bench.in_reset = False
    assert value(dut.slot_free) == 0b1111 and value(dut.eff_len) == 0, "reset frees the slots"

    job = await start_import(bench, TARGET_LUT, 3, 1, table_addr)
    await finish_import(bench, job)
    check_import_ok(bench, job, entries)

    await set_length(bench, 2)
    slots = await hold_slots(bench)
    export = await start_export(bench, 0, True, True, 0x0100_0000)
    await finish_export(bench, export)
    check_export_ok(bench, export)
    await release_slots(bench, slots)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_import_pulse(dut):
    """Pulse tables into several chains and banks, with a slow memory and a slow pulse port."""
    bench = await start(dut, 28, ar_ready=0.6, r_rate=0.7, r_latency=(2, 15), pulse_ready=0.3)
    for chain, bank, addr in ((1, 1, 0x4_0000_0000), (3, 0, 0x8_0000_0F80), (0, 1, 0x2_0000_0044),
                              (2, 0, 0x1_2345_6700)):
        rows = write_pulse_table(bench, addr)
        job = await start_import(bench, TARGET_PULSE, chain, bank, addr)
        await finish_import(bench, job)
        check_pulse_import_ok(bench, job, rows)
        dut._log.info(f"pulse import to chain {chain} bank {bank} at {addr:#x}: "
                      f"{bench.cycle - job['cycle']} cycles")

    # A LUT import straight after a pulse import, and a pulse port that is always ready
    bench.pulse.ready_p = 1.0
    entries = write_table(bench, 0x3000)
    job = await start_import(bench, TARGET_LUT, 1, 0, 0x3000)
    await finish_import(bench, job)
    check_import_ok(bench, job, entries)
    rows = write_pulse_table(bench, 0x5000)
    job = await start_import(bench, TARGET_PULSE, 1, 0, 0x5000)
    await finish_import(bench, job)
    check_pulse_import_ok(bench, job, rows)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_import_pulse_error(dut):
    """A read error in mid-table stops the pulse rows, drains the bursts and leaves no half row."""
    bench = await start(dut, 29, r_rate=0.8, r_latency=(2, 30), pulse_ready=0.5)
    # Burst 1 beat 7 is table beat 23, the high half of row 11; burst 2 beat 0 is a low half.
    for burst, beat, resp in ((1, 7, SLVERR), (2, 0, DECERR), (0, 0, SLVERR)):
        sub = bench.sub
        addr = 0x7_0000_0000
        rows = write_pulse_table(bench, addr)
        sub.r_errors = {(sub.ar_count + burst, beat): resp}
        job = await start_import(bench, TARGET_PULSE, 3, 1, addr)
        await finish_import(bench, job)
        sub.r_errors = {}
        error_cycle = next(c for c, r, _ in sub.r_log[job["r0"]:] if r == resp)
        errors = new_pulses(bench, job, "imp_error")
        assert len(errors) == 1 and not new_pulses(bench, job, "imp_done"), "one imp_error, no imp_done"
        assert errors[0] > sub.r_log[-1][0], "imp_error before the last beat was drained"
        assert sub.idle(), "outstanding read bursts were not drained"
        assert not [a for c, a, n, since in sub.ar_log[job["ar0"]:] if since > error_cycle], "AR after the error"
        writes = bench.pulse.writes[job["pulse0"]:]
        late = [w for w in writes if w[2] > error_cycle]
        assert not late, f"pulse row offered after the error: {late[:1]}"
        want = [(3, 1, j, row) for j, row in enumerate(rows)]
        assert [p for _, p, _ in writes] == want[:len(writes)], "pulse rows before the error are wrong"
        error_beat = 16 * burst + beat
        assert len(writes) <= error_beat // 2, f"{len(writes)} rows written for an error on beat {error_beat}"
        dut._log.info(f"{resp=} on table beat {error_beat}: {len(writes)} rows written")

        rows = write_pulse_table(bench, addr + 0x400)
        job = await start_import(bench, TARGET_PULSE, 3, 1, addr + 0x400)
        await finish_import(bench, job)
        check_pulse_import_ok(bench, job, rows)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def dma_import_coef(dut):
    """Coefficient sets into every chain, with a slow port, a 256-byte crossing and a read error."""
    bench = await start(dut, 29, ar_ready=0.6, r_rate=0.7, r_latency=(2, 15), coef_ready=0.3)
    for chain, addr in ((2, 0x3_0000_0000), (0, 0x7_0000_0F80), (3, 0x5_0000_0048), (1, 0x40)):
        coefs = write_coefs(bench, addr)
        job = await start_import(bench, TARGET_COEF, chain, chain & 1, addr)
        await finish_import(bench, job)
        check_coef_import_ok(bench, job, coefs)
        dut._log.info(f"coefficient import to chain {chain} at {addr:#x}: "
                      f"{bench.cycle - job['cycle']} cycles")

    # A LUT import straight after, then a coefficient import with an always-ready port
    entries = write_table(bench, 0x3000)
    job = await start_import(bench, TARGET_LUT, 1, 0, 0x3000)
    await finish_import(bench, job)
    check_import_ok(bench, job, entries)
    bench.coef.ready_p = 1.0
    coefs = write_coefs(bench, 0x6000)
    job = await start_import(bench, TARGET_COEF, 1, 0, 0x6000)
    await finish_import(bench, job)
    check_coef_import_ok(bench, job, coefs)

    # An error on beat 5 of the set stops the writes and drains the burst
    bench.coef.ready_p = 0.5
    sub = bench.sub
    coefs = write_coefs(bench, 0x8000)
    sub.r_errors = {(sub.ar_count, 5): SLVERR}
    job = await start_import(bench, TARGET_COEF, 2, 0, 0x8000)
    await finish_import(bench, job)
    sub.r_errors = {}
    error_cycle = next(c for c, r, _ in sub.r_log[job["r0"]:] if r == SLVERR)
    assert len(new_pulses(bench, job, "imp_error")) == 1 and not new_pulses(bench, job, "imp_done")
    assert sub.idle(), "the burst was not drained"
    writes = bench.coef.writes[job["coef0"]:]
    assert len(writes) <= 10, f"{len(writes)} coefficients written past an error on beat 5"
    assert not [w for w in writes if w[2] > error_cycle], "coefficient write offered after the error"
    want = [(2, i, re, im) for i, (re, im) in enumerate(coefs)]
    assert [p for _, p, _ in writes] == want[:len(writes)], "writes before the error are wrong"
