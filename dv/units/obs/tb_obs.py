"""Cocotb tests of mtp_obs on the capture memory, against the cycle model in obs_model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from obs_model import FB_MAX, FB_MIN, FB_REGION, Inputs, ObsCfg, ObsModel

CLOCK_PS = 2712
CHAINS = 4
MAX_WRITER_BUDGET = 4096


def read_int(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._name} is not resolvable"
    return int(value)


def u(value, bits):
    return value & ((1 << bits) - 1)


def pack_pair(pair, bits):
    """((I0, Q0), (I1, Q1)) as {Q1, I1, Q0, I0}."""
    value = 0
    for k, (i, q) in enumerate(pair):
        value |= (u(i, bits) | (u(q, bits) << bits)) << (2 * bits * k)
    return value


class Stimulus:
    """Reference and feedback streams, one pair per cycle.

    Each chain's reference is random. The feedback follows the reference of the chain that
    the test says is on the RF switch, divided by four, plus a DC offset and noise, with
    saturated codes, drops, flat runs and markers added at chosen cycles.
    """

    def __init__(self, rng, amplitude=6000, gain_shift=2, dc=(0, 0), noise=40):
        self.rng = rng
        self.amplitude = amplitude
        self.gain_shift = gain_shift
        self.dc = dc
        self.noise = noise
        self.rf_chain = 0
        self.saturate = {}
        self.drops = set()
        self.flat = {}
        self.markers = {}
        self.periodic = None

    def reference(self, t):
        if self.periodic is not None:
            return [self.periodic[t % len(self.periodic)]] * CHAINS
        pairs = []
        for _ in range(CHAINS):
            pairs.append(tuple((self.sample(), self.sample()) for _ in range(2)))
        return pairs

    def sample(self):
        return max(-32768, min(32767, int(self.rng.gauss(0, self.amplitude))))

    def feedback(self, t, ref):
        if t in self.flat:
            return self.flat[t]
        samples = []
        for k in range(2):
            rails = []
            for rail in range(2):
                value = (ref[self.rf_chain][k][rail] >> self.gain_shift) + self.dc[rail]
                if self.noise:
                    value += self.rng.randint(-self.noise, self.noise)
                rails.append(max(FB_MIN, min(FB_MAX, value)))
            code = self.saturate.get((t, k))
            if code is not None:
                rails[code[0]] = code[1]
            samples.append(tuple(rails))
        return tuple(samples)

    def at(self, t):
        ref = self.reference(t)
        fb = self.feedback(t, ref)
        marker = [int(c in self.markers.get(t, ())) for c in range(CHAINS)]
        return ref, marker, fb, int(t not in self.drops)


class Bench:
    def __init__(self, dut, stimulus, cfg=None):
        self.dut = dut
        self.stim = stimulus
        self.cfg = cfg or ObsCfg(ratio_lo=0, ratio_hi=0xFFFF)
        self.writer_budget = MAX_WRITER_BUDGET
        self.model = ObsModel(CHAINS)
        self.t = 0
        self.starts = {}
        self.releases = {}
        self.memory = {}
        self.reads = []
        self.read_inflight = []
        self.read_checked = 0
        self.events = []
        self.pushes = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.t = 0
        self.read_inflight = []

    def idle_inputs(self):
        dut = self.dut
        for name in ("cap_start", "cap_chain", "ref_data", "ref_marker", "fb_data", "fb_valid",
                     "hold_release_valid", "hold_release_slot", "exp_req_valid", "exp_req_addr"):
            getattr(dut, name).value = 0
        self.drive_cfg()

    def drive_cfg(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_settle.value = cfg.settle
        dut.cfg_cap_len.value = cfg.cap_len
        dut.cfg_flat_len.value = cfg.flat_len
        dut.cfg_sat_limit.value = cfg.sat_limit
        dut.cfg_drop_limit.value = cfg.drop_limit
        dut.cfg_ratio_lo.value = cfg.ratio_lo
        dut.cfg_ratio_hi.value = cfg.ratio_hi
        dut.cfg_dc_shift.value = cfg.dc_shift
        dut.cfg_writer_budget.value = self.writer_budget

    async def cycle(self):
        dut, t = self.dut, self.t
        ref, marker, fb, fb_valid = self.stim.at(t)
        start = self.starts.pop(t, None)
        release = self.releases.pop(t, None)
        self.drive_cfg()
        dut.cap_start.value = int(start is not None)
        dut.cap_chain.value = start or 0
        dut.ref_data.value = sum(pack_pair(p, 16) << (64 * c) for c, p in enumerate(ref))
        dut.ref_marker.value = sum(m << c for c, m in enumerate(marker))
        dut.fb_data.value = pack_pair(fb, 14)
        dut.fb_valid.value = fb_valid
        dut.hold_release_valid.value = int(release is not None)
        dut.hold_release_slot.value = release or 0
        read_addr = self.reads[0] if self.reads else None
        dut.exp_req_valid.value = int(read_addr is not None)
        dut.exp_req_addr.value = read_addr or 0
        await Timer(1, unit="ps")

        inp = Inputs(cfg=ObsCfg(**vars(self.cfg)), cap_start=int(start is not None),
                     cap_chain=start or 0, ref=ref, marker=marker, fb=fb, fb_valid=fb_valid,
                     ref_level=read_int(dut.ref_level), fb_level=read_int(dut.fb_level),
                     alloc_ok=read_int(dut.alloc_ok), alloc_slot=read_int(dut.alloc_slot),
                     eff_len=read_int(dut.eff_len))
        out = self.model.step(inp)
        self.compare(out)

        if read_addr is not None and read_int(dut.exp_req_ready):
            self.reads.pop(0)
            self.read_inflight.append((t + 3, read_addr))
        if self.read_inflight and self.read_inflight[0][0] == t:
            _, addr = self.read_inflight.pop(0)
            assert read_int(dut.exp_rsp_valid), f"cycle {t}: no read response for word {addr}"
            assert read_int(dut.exp_rsp_data) == self.memory[addr], \
                f"cycle {t}: capture memory word {addr} differs from the model"
            self.read_checked += 1
        else:
            assert not read_int(dut.exp_rsp_valid), f"cycle {t}: unexpected read response"

        self.t += 1
        await FallingEdge(dut.clk)

    def compare(self, out):
        dut, t = self.dut, self.t
        for name in ("obs_sel", "cap_busy", "alloc_valid", "cap_end_valid", "cap_done", "cap_fail",
                     "cap_discard", "cap_slot", "cap_sat_count", "cap_drop_count", "cap_ref_power",
                     "cap_fb_power", "cap_flat"):
            got = read_int(getattr(dut, name))
            assert got == getattr(out, name), f"cycle {t}: {name} is {got}, model {getattr(out, name)}"
        if out.cap_end_valid:
            assert read_int(dut.cap_end_slot) == out.cap_end_slot, f"cycle {t}: cap_end_slot"
            assert read_int(dut.cap_end_keep) == out.cap_end_keep, f"cycle {t}: cap_end_keep"
        for port, want in (("ref", out.ref_push), ("fb", out.fb_push)):
            valid = read_int(getattr(dut, f"{port}_push_valid"))
            assert valid == int(want is not None), f"cycle {t}: {port}_push_valid is {valid}"
            if want is not None:
                addr = read_int(getattr(dut, f"{port}_push_addr"))
                data = read_int(getattr(dut, f"{port}_push_data"))
                assert addr == want[0], f"cycle {t}: {port} push address {addr}, model {want[0]}"
                assert data == want[1], f"cycle {t}: {port} push word {addr} differs from the model"
                self.memory[addr] = data
                self.pushes += 1
        for name in ("cap_done", "cap_fail", "cap_discard", "alloc_valid"):
            if getattr(out, name):
                self.events.append((t, name, out))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until_idle(self, limit):
        for _ in range(limit):
            await self.cycle()
            if not self.model.captures or self.starts:
                continue
            if self.model.state == "idle":
                return
        raise AssertionError(f"capture not finished within {limit} cycles")

    async def read_back(self, capture):
        """Read both regions of a capture through the export port and compare."""
        words = capture.n // 8
        base = capture.base()
        addresses = [base + w for w in range(words)] + [FB_REGION + base + w for w in range(words)]
        for addr in addresses:
            assert addr in self.memory, f"word {addr} was never pushed"
        before = self.read_checked
        self.reads += addresses
        while self.reads or self.read_inflight:
            await self.cycle()
        assert self.read_checked - before == len(addresses)

    def outcomes(self, name):
        return [e for e in self.events if e[1] == name]


async def start(dut, bench):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await bench.reset()


def final(bench):
    """The last done pulse and its capture."""
    done = bench.outcomes("cap_done")
    assert done, "no capture completed"
    return done[-1][2], bench.model.captures[-1]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_basic(dut):
    """Two captures on chain 0, words in memory, powers and a start while busy."""
    rng = random.Random(1)
    stim = Stimulus(rng, noise=0)
    bench = Bench(dut, stim)
    await start(dut, bench)
    bench.starts[5] = 0
    bench.starts[300] = 1
    await bench.run(10)
    await bench.run_until_idle(2000)
    first = final(bench)
    assert first[0].cap_fail == 0 and first[0].cap_slot == 0
    assert len(bench.model.captures) == 1, "a start while busy must be ignored"
    bench.starts[bench.t + 3] = 0
    await bench.run(5)
    await bench.run_until_idle(2000)
    second = final(bench)
    assert second[0].cap_slot == 1 and second[0].cap_ref_power > 0 and second[0].cap_fb_power > 0
    await bench.read_back(bench.model.captures[0])
    await bench.read_back(bench.model.captures[1])
    assert bench.pushes == 4 * 256


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_dc_marks(dut):
    """Chain switch with settle, DC removal, saturation and drop marks and their limits."""
    rng = random.Random(2)
    stim = Stimulus(rng, dc=(700, -450))
    stim.rf_chain = 2
    cfg = ObsCfg(settle=40, dc_shift=5, sat_limit=0, drop_limit=0)
    bench = Bench(dut, stim, cfg)
    await start(dut, bench)
    # Marks inside the window (72 to 1095) and in the settle time
    for t in (200, 377, 378, 900, 1050):
        stim.saturate[(t, t % 2)] = (t % 2, FB_MAX if t % 3 else FB_MIN)
    stim.drops.update({20, 61, 400, 401, 1000})
    bench.starts[30] = 2
    await bench.run(40)
    assert bench.model.obs_sel == 2
    await bench.run_until_idle(3000)
    out, capture = final(bench)
    alloc = bench.outcomes("alloc_valid")[-1][0]
    assert alloc == 30 + 1 + 40, f"allocation in cycle {alloc}"
    assert (out.cap_sat_count, out.cap_drop_count) == (5, 6), "marks missing from the window"
    assert out.cap_fail == 1, "zero limits must fail a capture with marks"
    await bench.read_back(capture)

    # Limits equal to the counts pass
    bench.cfg.sat_limit = 5
    bench.cfg.drop_limit = 4
    bench.releases[bench.t + 2] = capture.slot
    base = bench.t + 10
    for k, t in enumerate(range(base + 100, base + 500, 97)):
        stim.saturate[(t, k % 2)] = (k % 2, FB_MIN)
    stim.drops.update({base + 250, base + 251})
    bench.starts[base] = 2
    await bench.run(12)
    await bench.run_until_idle(3000)
    out, capture = final(bench)
    assert (out.cap_sat_count, out.cap_drop_count, out.cap_fail) == (5, 4, 0)
    await bench.read_back(capture)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_flatline(dut):
    """Runs of identical feedback at, above and broken below the flatline length."""
    rng = random.Random(3)
    stim = Stimulus(rng)
    cfg = ObsCfg(flat_len=20)
    bench = Bench(dut, stim, cfg)
    await start(dut, bench)
    outcomes = []
    for run_samples, broken in ((20, False), (21, False), (30, True)):
        begin = bench.t + 100
        value = ((1234, -777), (1234, -777))
        # A run starting on sample 1 of a pair spans pairs unevenly
        first = ((50, 50), (1234, -777))
        stim.flat[begin] = first
        pairs = (run_samples - 1) // 2
        for k in range(pairs):
            stim.flat[begin + 1 + k] = value
        if run_samples % 2 == 0:
            stim.flat[begin + 1 + pairs] = ((1234, -777), (99, 99))
        if broken:
            stim.drops.add(begin + 5)
        bench.starts[bench.t + 2] = 0
        await bench.run(3)
        await bench.run_until_idle(2000)
        out, capture = final(bench)
        outcomes.append(out.cap_flat)
        bench.releases[bench.t + 1] = capture.slot
        await bench.run(3)
    assert outcomes == [0, 1, 0], f"flatline flags {outcomes}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_ratio(dut):
    """Power ratio window on an exact ratio of one, at and beyond both bounds.

    The small pattern keeps both products below 2^36, so the comparison is decided in the
    low 32 bits.
    """
    rng = random.Random(4)
    stim = Stimulus(rng, noise=0)
    bench = Bench(dut, stim, ObsCfg())
    await start(dut, bench)
    for limit in (8000, 64):
        stim.periodic = [tuple((rng.randrange(-limit, limit) & ~3, rng.randrange(-limit, limit) & ~3)
                               for _ in range(2)) for _ in range(16)]
        for lo, hi, fail in ((4096, 4096, 0), (4097, 0xFFFF, 1), (0, 4095, 1), (2048, 8192, 0)):
            bench.cfg.ratio_lo, bench.cfg.ratio_hi = lo, hi
            bench.starts[bench.t + 2] = 0
            await bench.run(3)
            await bench.run_until_idle(2000)
            out, capture = final(bench)
            _, _, ref_power, fb_power, _ = capture.results()
            assert fb_power * 4096 == 4096 * ref_power, "stimulus must give a ratio of exactly one"
            if limit == 64:
                assert (4097 * ref_power) >> 32 == (4096 * ref_power) >> 32
            assert out.cap_fail == fail, f"window [{lo}, {hi}] gave fail {out.cap_fail}"
            bench.releases[bench.t + 1] = capture.slot
            await bench.run(3)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_marker(dut):
    """A marker on the selected chain discards and restarts, one on another chain does not."""
    rng = random.Random(5)
    stim = Stimulus(rng)
    stim.rf_chain = 1
    bench = Bench(dut, stim, ObsCfg(settle=8))
    await start(dut, bench)
    bench.starts[4] = 1
    # Window starts at 4 + 1 + 8 + 1 = 14
    stim.markers[14 + 100] = {3}
    stim.markers[14 + 301] = {1, 3}
    await bench.run(10)
    await bench.run_until_idle(3000)
    discards = bench.outcomes("cap_discard")
    assert len(discards) == 1, f"{len(discards)} discards"
    assert discards[0][2].cap_slot == 0
    allocs = bench.outcomes("alloc_valid")
    assert len(allocs) == 2 and allocs[1][0] == discards[0][0] + 1
    out, capture = final(bench)
    assert out.cap_slot == 0 and capture.marker_pair is None
    # A marker on the last window pair
    bench.releases[bench.t + 1] = capture.slot
    bench.starts[bench.t + 3] = 1
    last = bench.t + 3 + 1 + 1024
    stim.markers[last] = {1}
    await bench.run(5)
    await bench.run_until_idle(4000)
    assert len(bench.outcomes("cap_discard")) == 2
    await bench.read_back(bench.model.captures[-1])
    # A marker on the first window pair
    bench.releases[bench.t + 1] = bench.model.captures[-1].slot
    bench.starts[bench.t + 3] = 1
    stim.markers[bench.t + 3 + 2] = {1}
    await bench.run(5)
    await bench.run_until_idle(4000)
    assert len(bench.outcomes("cap_discard")) == 3
    assert bench.model.captures[-2].marker_pair == 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_no_slot(dut):
    """With every slot held a start fails at once without done, and works after a release."""
    rng = random.Random(6)
    stim = Stimulus(rng)
    bench = Bench(dut, stim)
    await start(dut, bench)
    for _ in range(4):
        bench.starts[bench.t + 2] = 3
        await bench.run(3)
        await bench.run_until_idle(2000)
    assert [e[2].cap_slot for e in bench.outcomes("cap_done")] == [0, 1, 2, 3]
    bench.starts[bench.t + 2] = 3
    await bench.run(6)
    fails = bench.outcomes("cap_fail")
    assert fails and not fails[-1][2].cap_done and fails[-1][2].cap_slot == 0
    assert bench.model.state == "idle"
    bench.releases[bench.t] = 2
    bench.starts[bench.t + 2] = 3
    await bench.run(3)
    await bench.run_until_idle(2000)
    out, capture = final(bench)
    assert out.cap_slot == 2
    await bench.read_back(capture)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_reset(dut):
    """Reset in the middle of a capture, then a capture right after the reset."""
    rng = random.Random(7)
    stim = Stimulus(rng, dc=(300, 200))
    bench = Bench(dut, stim, ObsCfg(settle=5, dc_shift=3))
    await start(dut, bench)
    bench.starts[3] = 2
    await bench.run(500)
    assert bench.model.state == "run"
    await bench.reset(2)
    assert read_int(dut.cap_busy) == 0 and read_int(dut.obs_sel) == 0
    assert read_int(dut.slot_free) == 0xF
    bench.starts[0] = 2
    await bench.run(2)
    await bench.run_until_idle(2000)
    out, capture = final(bench)
    assert out.cap_slot == 0
    await bench.read_back(capture)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_long_slow_writers(dut):
    """A 4,096-sample capture with writer budgets of 1, whose tails still leave the FIFOs."""
    rng = random.Random(8)
    stim = Stimulus(rng, dc=(-60, 90))
    bench = Bench(dut, stim, ObsCfg(cap_len=1, dc_shift=8))
    bench.writer_budget = 1
    await start(dut, bench)
    await bench.run(4)
    assert read_int(dut.eff_len) == 1
    bench.starts[bench.t] = 0
    await bench.run_until_idle(6000)
    out, capture = final(bench)
    assert capture.n == 4096 and out.cap_slot == 0
    done_cycle = bench.outcomes("cap_done")[-1][0]
    alloc = bench.outcomes("alloc_valid")[-1][0]
    # A budget of 1 blocks a writer only while it keeps pushing, so the tail words drain at once
    # and the end comes at the earliest cycle the FIFOs allow, never before it.
    assert done_cycle >= alloc + capture.pairs + 16, "the end came before the writer FIFOs emptied"
    bench.writer_budget = MAX_WRITER_BUDGET
    await bench.read_back(capture)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def obs_max_length(dut):
    """An 8,192-sample capture fills both regions of the single slot."""
    rng = random.Random(9)
    stim = Stimulus(rng, dc=(25, -25))
    stim.rf_chain = 3
    bench = Bench(dut, stim, ObsCfg(cap_len=2, dc_shift=12, settle=3))
    await start(dut, bench)
    await bench.run(4)
    assert read_int(dut.eff_len) == 2
    bench.starts[bench.t] = 3
    await bench.run_until_idle(6000)
    out, capture = final(bench)
    assert capture.n == 8192 and out.cap_slot == 0 and out.cap_fail == 0
    await bench.read_back(capture)
    assert len(bench.memory) == 2048
