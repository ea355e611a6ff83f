"""cocotb tests of the NMSE task against the float64 model of the engine."""

import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mtp_model import engine

ABORT_BOUND = 200


def to_float(bits):
    return float(np.uint32(int(bits)).view(np.float32))


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


def capture_sums(rng, count, gain, snr_db, amplitude=12000):
    """Exact alignment sums of a random capture y = G u + noise, and the noise power."""
    u = rng.normal(0, amplitude / 3, (count, 2)).clip(-32768, 32767).round().astype(np.int64)
    noise_sd = amplitude / 3 * abs(gain) * 10 ** (-snr_db / 20) / math.sqrt(2)
    uc = u[:, 0] + 1j * u[:, 1]
    yc = gain * uc + rng.normal(0, noise_sd, count) + 1j * rng.normal(0, noise_sd, count)
    y = np.stack([yc.real, yc.imag], 1).clip(-32768, 32767).round().astype(np.int64)
    syu_re = int(np.sum(y[:, 0] * u[:, 0] + y[:, 1] * u[:, 1]))
    syu_im = int(np.sum(y[:, 1] * u[:, 0] - y[:, 0] * u[:, 1]))
    suu = int(np.sum(u * u))
    syy = int(np.sum(y * y))
    return dict(syu_re=syu_re, syu_im=syu_im, suu=suu, syy=syy, count=count,
                noise=f32_bits(2 * noise_sd**2))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.accepted = []
        self.done = []
        self.cycle = 0
        self.aborts = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        dut.rst_n.value = 0
        dut.req_valid.value = 0
        dut.abort_in.value = 0
        self.load(dict(syu_re=0, syu_im=0, suu=0, syy=0, count=0, noise=0))
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.req_ready.value) == 0, "ready high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def load(self, req):
        dut = self.dut
        dut.syu_re.value = req["syu_re"] & ((1 << 48) - 1)
        dut.syu_im.value = req["syu_im"] & ((1 << 48) - 1)
        dut.suu.value = req["suu"]
        dut.syy.value = req["syy"]
        dut.count.value = req["count"]
        dut.noise_power.value = req["noise"]
        dut.filler.value = self.rng.getrandbits(32)

    async def step(self):
        """One clock; records the done pulse and the accepted request of this cycle."""
        dut = self.dut
        await ReadOnly()
        accepted = int(dut.req_valid.value) and int(dut.req_ready.value) and int(dut.rst_n.value)
        if int(dut.done.value) and int(dut.rst_n.value):
            self.done.append(dict(cycle=self.cycle, aborted=int(dut.aborted.value),
                                  nmse=to_float(dut.nmse.value), sigma=to_float(dut.sigma.value),
                                  gain=complex(to_float(dut.gain_re.value),
                                               to_float(dut.gain_im.value))))
        await FallingEdge(dut.clk)
        self.cycle += 1
        return accepted

    async def send(self, req, abort_after=None, max_wait=2000):
        """Offer one request with random delay, optionally abort it; wait for its done."""
        dut = self.dut
        for _ in range(self.rng.randint(0, 3)):
            dut.req_valid.value = 0
            await self.step()
        self.load(req)
        dut.req_valid.value = 1
        while not await self.step():
            pass
        self.accepted.append(req)
        dut.req_valid.value = 0
        start = self.cycle
        done_before = len(self.done)
        while len(self.done) == done_before:
            dut.abort_in.value = int(abort_after is not None and self.cycle - start == abort_after)
            if dut.abort_in.value:
                self.aborts.append(self.cycle)
            await self.step()
            assert self.cycle - start < max_wait, "no done pulse"
        dut.abort_in.value = 0
        return self.done[-1], self.cycle - start


def check_result(seen, req):
    expected = engine.nmse_task(req["syu_re"], req["syu_im"], req["suu"], req["syy"],
                                req["count"], to_float(req["noise"]))
    errors = []
    if np.isfinite(expected.nmse):
        if not engine.within_nmse_bound(seen["nmse"], expected.nmse):
            errors.append(f"nmse {seen['nmse']!r} expected {expected.nmse!r}")
    elif np.isfinite(seen["nmse"]):
        errors.append(f"nmse {seen['nmse']!r} finite, expected {expected.nmse!r}")
    if np.isfinite(expected.sigma):
        if not engine.within_nmse_bound(seen["sigma"], expected.sigma):
            errors.append(f"sigma {seen['sigma']!r} expected {expected.sigma!r}")
    elif np.isfinite(seen["sigma"]):
        errors.append(f"sigma {seen['sigma']!r} finite, expected {expected.sigma!r}")
    if np.isfinite(expected.gain.real) and np.isfinite(expected.gain.imag):
        if not engine.within_gain_bound(seen["gain"], expected.gain):
            errors.append(f"gain {seen['gain']!r} expected {expected.gain!r}")
    if seen["aborted"]:
        errors.append("aborted without an abort")
    return errors


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_captures(dut):
    """Random gains, SNRs and lengths, with random request delays."""
    bench = Bench(dut, 21)
    await bench.start()
    rng = np.random.default_rng(21)
    errors = []
    cycles = []
    for k in range(40):
        gain = rng.uniform(0.3, 2.0) * np.exp(1j * rng.uniform(-np.pi, np.pi))
        req = capture_sums(rng, int(rng.choice([64, 512, 2048, 8191])), gain,
                           rng.uniform(10, 60), amplitude=rng.uniform(200, 30000))
        seen, clocks = await bench.send(req)
        cycles.append(clocks)
        errors += [f"request {k}: {e}" for e in check_result(seen, req)]
    for line in errors[:10]:
        dut._log.error(line)
    dut._log.info(f"clocks from accept to done: {min(cycles)} to {max(cycles)}")
    assert not errors
    assert len(bench.done) == 40


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_directed(dut):
    """A perfect copy, a silent capture, a full-scale sum near 2^44 and a zero count."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = np.random.default_rng(22)
    perfect = capture_sums(rng, 1024, 1.0, 400)
    perfect.update(noise=0)
    silent = dict(syu_re=0, syu_im=0, suu=0, syy=0, count=2048, noise=f32_bits(1.0))
    big = dict(syu_re=(1 << 43) - 12345, syu_im=-(1 << 40), suu=(1 << 44) - 1,
               syy=(1 << 44) - 77, count=8191, noise=f32_bits(1e5))
    zero_count = dict(perfect, count=0)
    infinite_noise = dict(capture_sums(rng, 512, 0.7 + 0.1j, 30), noise=f32_bits(np.inf))
    errors = []
    for name, req in (("perfect", perfect), ("silent", silent), ("big", big),
                      ("zero count", zero_count), ("infinite noise", infinite_noise)):
        seen, _ = await bench.send(req)
        errors += [f"{name}: {e}" for e in check_result(seen, req)]
    assert bench.done[0]["nmse"] == 0.0 or bench.done[0]["nmse"] < 2.0**-20
    assert math.isnan(bench.done[1]["nmse"]), "silent capture must give a non-finite NMSE"
    assert not math.isfinite(bench.done[4]["nmse"]), "infinite noise must give a non-finite NMSE"
    for line in errors:
        dut._log.error(line)
    assert not errors


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_abort(dut):
    """An abort at each point of the program ends the task with aborted set, and the next
    task after it is correct."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = np.random.default_rng(23)
    req = capture_sums(rng, 512, 0.8 - 0.4j, 30)
    errors = []
    for when in list(range(0, 45, 3)) + [0]:
        seen, clocks = await bench.send(req, abort_after=when)
        if when < 40 and not seen["aborted"]:
            errors.append(f"abort at {when}: done without aborted")
        if seen["aborted"] and clocks > ABORT_BOUND:
            errors.append(f"abort at {when}: done after {clocks} clocks")
        seen, _ = await bench.send(req)
        errors += [f"after abort at {when}: {e}" for e in check_result(seen, req)]
    assert len(bench.done) == len(bench.accepted), "one done per accepted request"
    for line in errors:
        dut._log.error(line)
    assert not errors


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reset_mid_task(dut):
    """Reset in mid-task gives no done; a request held from the first cycle after reset
    completes correctly."""
    bench = Bench(dut, 24)
    await bench.start()
    rng = np.random.default_rng(24)
    req = capture_sums(rng, 700, 1.3 + 0.2j, 40)
    dut.req_valid.value = 1
    bench.load(req)
    while not await bench.step():
        pass
    dut.req_valid.value = 0
    for _ in range(12):
        await bench.step()
    dut.rst_n.value = 0
    for _ in range(3):
        await bench.step()
        assert int(dut.req_ready.value) == 0
    dut.rst_n.value = 1
    dut.req_valid.value = 1
    waited = 0
    while not await bench.step():
        waited += 1
    dut.req_valid.value = 0
    for _ in range(200):
        await bench.step()
    assert len(bench.done) == 1, f"{len(bench.done)} done pulses after one accepted request"
    errors = check_result(bench.done[0], req)
    for line in errors:
        dut._log.error(line)
    assert not errors
    dut._log.info(f"request after reset accepted after {waited} waiting clocks")
