"""cocotb tests of the floating-point units against the NumPy reference in ref_fp."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ref_fp

LATENCY = dict(add=4, mul=3, rsqrt=16, i2f=3, f2i=2)
SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x807FFFFF, 0x00400000,  # denormals
    0x00800000, 0x80800000, 0x00800001,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normals
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0x7F800001, 0xFFFFFFFF,  # NaNs
    0x3F800000, 0xBF800000, 0x40000000, 0x3F7FFFFF, 0x3F000000,
]
INT_MIN = -(1 << 47)
INT_MAX = (1 << 47) - 1


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


def random_normal(rng, exp_lo=1, exp_hi=254):
    return (rng.getrandbits(1) << 31) | (rng.randint(exp_lo, exp_hi) << 23) | rng.getrandbits(23)


def random_pair(rng):
    """Operand pairs that reach alignment, cancellation, overflow and flush."""
    a = random_normal(rng)
    kind = rng.random()
    if kind < 0.3:
        exp = min(254, max(1, ((a >> 23) & 0xFF) + rng.randint(-30, 30)))
        b = (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
    elif kind < 0.45:
        b = (a ^ 0x80000000) + rng.randint(-3, 3) if a & 0x7FFFFF > 4 else a ^ 0x80000000
    elif kind < 0.55:
        a = random_normal(rng, 1, 60)
        b = random_normal(rng, 1, 80)
    elif kind < 0.65:
        a = random_normal(rng, 190, 254)
        b = random_normal(rng, 190, 254)
        if rng.random() < 0.4:
            # same sign near the top, so the sum overflows
            a = random_normal(rng, 253, 254)
            b = (a & 0x80000000) | (254 << 23) | rng.getrandbits(23)
    elif kind < 0.75:
        a = f32_bits(rng.uniform(-40000, 40000))
        if rng.random() < 0.5:
            a = f32_bits(rng.randint(-70000, 70000) + 0.5)
        b = random_normal(rng)
    elif kind < 0.85:
        a = rng.choice(SPECIALS)
        b = random_normal(rng) if rng.random() < 0.5 else rng.choice(SPECIALS)
    else:
        b = random_normal(rng)
    return a & 0xFFFFFFFF, b & 0xFFFFFFFF


def random_int(rng):
    kind = rng.random()
    if kind < 0.1:
        return rng.choice([0, 1, -1, INT_MIN, INT_MAX, 1 << 24, (1 << 24) + 1, (1 << 25) + 3])
    if kind < 0.3:
        # exactly halfway between two singles: 25 significant bits ending in one
        halfway = ((rng.getrandbits(23) | (1 << 23)) << 1) | 1
        value = halfway << rng.randint(0, 22)
        return value if rng.random() < 0.5 else -value
    width = rng.randint(1, 48)
    return max(INT_MIN, min(INT_MAX, rng.getrandbits(width) - (1 << (width - 1))))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.issued = {}
        self.resets = []
        self.seen = {name: [] for name in LATENCY}
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        dut.rst_n.value = 0
        self.idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.a.value = 0
        dut.b.value = 0
        dut.sub.value = 0
        dut.int_a.value = 0
        dut.scale.value = 0

    def sample(self):
        dut = self.dut
        outputs = dict(
            add=(dut.add_valid, dut.add_result),
            mul=(dut.mul_valid, dut.mul_result),
            rsqrt=(dut.rsqrt_valid, dut.rsqrt_result),
            i2f=(dut.i2f_valid, dut.i2f_result),
            f2i=(dut.f2i_valid, dut.f2i_result),
        )
        for name, (valid, value) in outputs.items():
            if int(valid.value):
                source = self.cycle - LATENCY[name]
                if source not in self.issued:
                    self.errors.append(f"{name}: result at cycle {self.cycle} without an operation")
                elif any(source < r < self.cycle for r in self.resets):
                    self.errors.append(f"{name}: result at cycle {self.cycle} survived a reset")
                else:
                    raw = value.value.to_signed() if name == "f2i" else int(value.value)
                    self.seen[name].append((self.issued[source], raw))

    async def run(self, vectors, valid_prob=0.8, reset_at=None, reset_len=3):
        """Drive the vectors with random gaps; reset_at is a vector index where reset starts."""
        dut = self.dut
        index = 0
        reset_left = 0
        while index < len(vectors) or any(c + 16 >= self.cycle for c in self.issued):
            await FallingEdge(dut.clk)
            self.sample()
            if reset_at is not None and index == reset_at and reset_left == 0:
                reset_left = reset_len
                reset_at = None
            if reset_left:
                dut.rst_n.value = 0
                self.resets.append(self.cycle)
                reset_left -= 1
                self.drive(vectors[index % len(vectors)], self.rng.random() < 0.5)
            else:
                dut.rst_n.value = 1
                if index < len(vectors) and self.rng.random() < valid_prob:
                    self.drive(vectors[index], True)
                    self.issued[self.cycle] = index
                    index += 1
                else:
                    dut.in_valid.value = 0
            self.cycle += 1
            if index >= len(vectors) and not reset_left and self.cycle - 1 not in self.issued:
                if all(c + 17 < self.cycle for c in self.issued):
                    break

    def drive(self, vector, valid):
        dut = self.dut
        a, b, sub, int_a, scale = vector
        dut.in_valid.value = int(valid)
        dut.a.value = a
        dut.b.value = b
        dut.sub.value = sub
        dut.int_a.value = int_a & ((1 << 48) - 1)
        dut.scale.value = scale

    def check(self, vectors):
        a = np.array([v[0] for v in vectors], dtype=np.uint32)
        b = np.array([v[1] for v in vectors], dtype=np.uint32)
        sub = np.array([v[2] for v in vectors])
        ints = np.array([v[3] for v in vectors], dtype=np.int64)
        scale = np.array([v[4] for v in vectors])
        expected = dict(
            add=ref_fp.fp_add(a, b, sub),
            mul=ref_fp.fp_mul(a, b),
            i2f=ref_fp.fp_i2f(ints, scale),
            f2i=ref_fp.fp_f2i16(a),
        )
        self.count_cases(a, b, sub, ints, scale, expected)
        for name in LATENCY:
            got = dict(self.seen[name])
            want_count = sum(
                1 for c in self.issued
                if not any(c < r < c + LATENCY[name] for r in self.resets)
            )
            if len(got) != want_count:
                self.errors.append(f"{name}: {len(got)} results for {want_count} operations")
            for index, raw in got.items():
                if name == "rsqrt":
                    self.check_rsqrt(int(a[index]), raw)
                elif int(expected[name][index]) != raw:
                    self.errors.append(
                        f"{name}: a={a[index]:08x} b={b[index]:08x} sub={sub[index]} "
                        f"int={ints[index]} scale={scale[index]} expected "
                        f"{int(expected[name][index]):#x} got {raw:#x}"
                    )
        return self.errors

    def count_cases(self, a, b, sub, ints, scale, expected):
        """How many operations overflowed, flushed or were ties, so a test can insist on them."""
        fa, fb = ref_fp.bits_to_f64(a), ref_fp.bits_to_f64(b)
        with np.errstate(all="ignore"):
            finite = np.isfinite(fa) & np.isfinite(fb)
            exact = {"add": fa + np.where(sub.astype(bool), -fb, fb), "mul": fa * fb}
        self.cases = {}
        for name in ("add", "mul"):
            result = expected[name].view(np.float32)
            self.cases[f"{name} overflow"] = int(np.sum(finite & np.isinf(result)))
            self.cases[f"{name} flush"] = int(np.sum(finite & (exact[name] != 0) & (result == 0)))
        magnitude = np.abs(ints)
        odd = magnitude // np.maximum(magnitude & -magnitude, 1)
        self.cases["i2f tie"] = int(np.sum(odd >> 24 == 1))
        rounded = ref_fp.bits_to_f64(a)
        self.cases["f2i tie"] = int(np.sum(np.abs(rounded - np.floor(rounded)) == 0.5))

    def check_rsqrt(self, a, raw):
        special = ref_fp.rsqrt_special(a)
        if special is not None:
            if raw != special:
                self.errors.append(f"rsqrt: a={a:08x} expected {special:#x} got {raw:#x}")
            return
        exact = 1.0 / np.sqrt(ref_fp.bits_to_f64(np.uint32(a)))
        got = float(np.uint32(raw).view(np.float32))
        error = abs(got / exact - 1)
        if not error < 2.0**-22:
            self.errors.append(f"rsqrt: a={a:08x} relative error {error:.3e}")


def make_vectors(rng, count, pair=random_pair):
    vectors = []
    for _ in range(count):
        a, b = pair(rng)
        vectors.append((a, b, rng.getrandbits(1), random_int(rng), rng.randint(0, 63)))
    return vectors


async def run_and_check(dut, seed, vectors, **kwargs):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.run(vectors, **kwargs)
    errors = bench.check(vectors)
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    counts = {name: len(bench.seen[name]) for name in LATENCY}
    dut._log.info(f"checked results per unit: {counts}")
    assert all(count > 0 for count in counts.values())
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random(dut):
    """Random operands of every class on a random valid pattern."""
    rng = random.Random(11)
    bench = await run_and_check(dut, 11, make_vectors(rng, 6000))
    dut._log.info(f"cases met: {bench.cases}")
    assert all(count >= 20 for count in bench.cases.values()), "a case class was not reached"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_special_values(dut):
    """Every pair of special values, added, subtracted and multiplied."""
    rng = random.Random(12)
    vectors = []
    for a in SPECIALS:
        for b in SPECIALS:
            for sub in (0, 1):
                vectors.append((a, b, sub, random_int(rng), rng.randint(0, 63)))
    await run_and_check(dut, 12, vectors, valid_prob=1.0)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_rsqrt_bound(dut):
    """Positive normals over the full exponent range, table edges and powers of two."""
    rng = random.Random(13)
    values = [0x3F800000, 0x40000000, 0x40800000, 0x00800000, 0x7F7FFFFF, 0x7F000000]
    for _ in range(3000):
        exp = rng.randint(1, 254)
        frac = rng.getrandbits(23)
        if rng.random() < 0.3:
            frac = (rng.getrandbits(7) << 16) | rng.choice([0, 0xFFFF, 1, 0x8000])
        values.append((exp << 23) | frac)
    vectors = [(v, 0, 0, 0, 0) for v in values]
    await run_and_check(dut, 13, vectors, valid_prob=0.9)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_f2i_ties(dut):
    """Halfway values, the saturation edges and small magnitudes of the integer conversion."""
    values = [0.5, -0.5, 1.5, -1.5, 2.5, -2.5, 32766.5, 32767.4, 32767.5, -32767.5, -32768.0,
              -32768.4, -32768.5, -32769.0, 65535.0, 1e-20, -1e-20, 0.4999999, 0.5000001]
    rng = random.Random(14)
    values += [rng.randint(-33000, 33000) + 0.5 for _ in range(300)]
    values += [rng.uniform(-4, 4) for _ in range(300)]
    vectors = [(f32_bits(v), 0, 0, random_int(rng), rng.randint(0, 63)) for v in values]
    await run_and_check(dut, 14, vectors)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reset_mid_stream(dut):
    """Reset with every pipeline full; nothing from before it comes out, and the first
    operation after it does."""
    rng = random.Random(15)
    vectors = make_vectors(rng, 600)
    bench = await run_and_check(dut, 15, vectors, valid_prob=1.0, reset_at=300)
    first_after = min(c for c in bench.issued if c > max(bench.resets))
    assert first_after == max(bench.resets) + 1, "no operation in the first cycle after reset"
