"""Harness self-test: stream players, recorders, APB, AXI memory and feedback source."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, First, Timer

from apb import ApbError
from axi_memory import RESP_OKAY, RESP_SLVERR, AxiMemory, AxiProtocolError
from mtp_harness import CLOCK_PS, FeedbackMode, Harness

# Stand-in registers
REG_CONTROL = 0x00
REG_WRITE_LOW = 0x04
REG_WRITE_HIGH = 0x08
REG_READ_LOW = 0x0C
REG_READ_HIGH = 0x10
REG_LENGTH = 0x14
REG_SEED = 0x18
REG_STATUS = 0x1C
REG_FEEDBACK_COUNT = 0x20
REG_FEEDBACK_SUM = 0x24
REG_PROT = 0x28
READ_BUFFER = 0x100
WRITE_GO = 1 << 8
READ_GO = 1 << 9
FAULT_SHIFT = 12

FEEDBACK_MAX = (1 << 13) - 1
FEEDBACK_MIN = -(1 << 13)


def random_samples(rng, count):
    return rng.integers(-32768, 32768, count), rng.integers(-32768, 32768, count)


async def program_address(apb, low_reg, high_reg, addr):
    assert not await apb.write(low_reg, addr & 0xFFFF_FFFF)
    assert not await apb.write(high_reg, addr >> 32)


async def wait_status(harness, mask, max_polls=400):
    for _ in range(max_polls):
        status, error = await harness.apb.read(REG_STATUS)
        assert not error
        if status & mask == mask:
            return status
        await harness.wait_cycles(8)
    raise TimeoutError(f"stand-in status {status:#x} never showed {mask:#x}")


def expected_strobes(samples, gaps):
    """Values seen at the strobes from the first accepted sample on, zero for each gap."""
    values = [samples[0]]
    for k in range(1, len(samples)):
        if gaps[k]:
            values.append(0)
        values.append(samples[k])
    return values


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def streams_round_trip(dut):
    """Every carrier sample, with gaps, comes back at its DAC port in order."""
    harness = Harness(dut, seed=11)
    await harness.start()
    rng = np.random.default_rng(11)
    counts = [300, 257, 411, 120, 333, 64, 500, 280]
    played = {}
    for port in range(harness.ports):
        i, q = random_samples(rng, counts[port])
        gaps = (rng.random(counts[port]) < 0.1).astype(int) if port % 3 else np.zeros(counts[port], int)
        gaps[0] = port == 4
        await harness.load_player(port, i, q, gaps)
        played[port] = (i, q, gaps)

    clocks = 3 * (max(counts) + 80) + 40
    chains = list(range(harness.chains))
    await harness.start_recorders(chains, clocks)
    await harness.start_players(range(harness.ports))
    await harness.wait_players(range(harness.ports), max_cycles=clocks, step=512)
    await harness.wait_recorders(chains, max_cycles=clocks, step=512)

    # All players start together, and a gap before sample 0 costs one strobe
    firsts = [harness.player_status(port)[2] for port in range(harness.ports)]
    assert all(first == firsts[0] + 3 * played[port][2][0] for port, first in enumerate(firsts)), firsts

    for chain in chains:
        record = await harness.dump_recorder(chain)
        assert len(record.valid) == clocks
        assert record.rst_n.all()
        strobes = np.flatnonzero(record.valid)
        assert len(strobes) > 0 and np.all(np.diff(strobes) == 3), f"chain {chain} DAC valid is not every third clock"
        for carrier in range(2):
            port = 2 * chain + carrier
            i, q, gaps = played[port]
            busy, accepted, first = harness.player_status(port)
            assert not busy and accepted == len(i), f"port {port} accepted {accepted} of {len(i)}"
            start = first + 1 - record.first_cycle
            assert start in set(strobes), f"port {port} first transfer at cycle {first} has no DAC word"
            data_i = record.i0 if carrier == 0 else record.i1
            data_q = record.q0 if carrier == 0 else record.q1
            words = (data_i + 1j * data_q)[strobes]
            position = int(np.flatnonzero(strobes == start)[0])
            expected = expected_strobes(i + 1j * q, gaps)
            seen = words[position : position + len(expected)]
            assert len(seen) == len(expected), f"port {port} recording too short"
            mismatches = np.flatnonzero(seen != np.array(expected))
            assert len(mismatches) == 0, f"port {port} differs first at word {mismatches[0]}"
            assert np.all(words[position + len(expected) :] == 0), f"port {port} data after the last sample"
            if gaps[0]:
                assert position > 0 and words[position - 1] == 0
            dut._log.info("port %d: %d samples, %d gaps, first transfer at cycle %d",
                          port, len(i), int(gaps[1:].sum()), first)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def apb_driver(dut):
    """Access in the first clock out of reset, strobes, wait states, errors, timeout and PA pins."""
    harness = Harness(dut, seed=12)
    harness.start_clock()
    harness.axi.start()
    await harness.reset(6)
    assert not await harness.apb.write(REG_WRITE_LOW, 0x1234_5678)
    data, error = await harness.apb.read(REG_WRITE_LOW)
    assert (data, error) == (0x1234_5678, False)

    # Strobes and a register with one wait state
    assert not await harness.apb.write(REG_SEED, 0xAABB_CCDD)
    assert not await harness.apb.write(REG_SEED, 0x1122_3344, strb=0b0101)
    assert await harness.apb.read(REG_SEED) == (0xAA22_CC44, False)
    assert await harness.apb.read(REG_READ_HIGH) == (0, False)

    # pprot reaches the design
    assert not await harness.apb.write(REG_READ_LOW, 3, prot=0b101)
    assert await harness.apb.read(REG_PROT) == (0b101, False)

    # Errors
    assert await harness.apb.write(REG_STATUS, 1)
    assert await harness.apb.write(REG_PROT, 1)
    assert (await harness.apb.read(0x0040))[1]
    assert (await harness.apb.read(0x0002))[1]

    # PA pins follow the fault input and the seed register
    await harness.wait_cycles(2)
    assert int(dut.pa_en.value) == 0xF
    assert all(int(dut.pa_ramp.value) >> (16 * c) & 0xFFFF == 0xCC44 for c in range(4))
    dut.pa_fault.value = 0b0100
    await harness.wait_cycles(2)
    assert int(dut.pa_en.value) == 0b1011
    assert int(dut.pa_ramp.value) >> 32 & 0xFFFF == 0
    dut.pa_fault.value = 0

    # Timeout on pready, with one wait state against a budget of one clock
    harness.apb.timeout = 1
    try:
        await harness.apb.read(REG_WRITE_LOW)
    except ApbError as exc:
        dut._log.info("expected: %s", exc)
    else:
        raise AssertionError("APB driver did not time out")
    harness.apb.timeout = 64

    # A transfer caught by a reset waits and completes after it
    reset = cocotb.start_soon(harness.reset(4, asynchronous=True))
    assert await harness.apb.read(REG_WRITE_LOW) == (0, False)
    assert reset.done() and harness.cycle() >= 1

    # An access in the first clock after a reset
    await harness.reset(3)
    write = cocotb.start_soon(harness.apb.write(REG_WRITE_LOW, 0x0BAD_F00D))
    await FallingEdge(dut.clk)
    assert (harness.cycle(), int(dut.psel.value), int(dut.penable.value)) == (0, 1, 0)
    assert not await write
    assert await harness.apb.read(REG_SEED) == (0, False)
    assert await harness.apb.read(REG_WRITE_LOW) == (0x0BAD_F00D, False)


async def run_bursts(harness, write_addr, write_len, read_addr, read_len, seed):
    apb = harness.apb
    await program_address(apb, REG_WRITE_LOW, REG_WRITE_HIGH, write_addr)
    await program_address(apb, REG_READ_LOW, REG_READ_HIGH, read_addr)
    assert not await apb.write(REG_LENGTH, write_len | read_len << 8)
    assert not await apb.write(REG_SEED, seed)
    assert not await apb.write(REG_CONTROL, WRITE_GO | READ_GO)
    return await wait_status(harness, 0b1001)


def write_pattern(seed, length):
    words = [(seed + n) & 0xFFFF_FFFF for n in range(4 * (length + 1))]
    return np.array(words, dtype="<u4")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def axi_memory_bursts(dut):
    """A write and a read burst under backpressure, SLVERR ranges and a reset in mid-burst."""
    harness = Harness(dut, seed=13)
    await harness.start()
    axi = harness.axi
    rng = np.random.default_rng(13)

    # Clean bursts, the write ending on a 4 KB page end
    write_addr, read_addr = 0x12_3456_7F00, 0x00_8000_0040
    contents = rng.integers(0, 256, 16 * 16, dtype=np.uint8)
    axi.write_array(read_addr, contents)
    status = await run_bursts(harness, write_addr, 15, read_addr, 11, 0x5000_0000)
    assert status & 0b1111_0110 == 0, f"status {status:#x}"
    assert (status >> 8) & 0xFF == 12
    assert np.array_equal(axi.read_array(write_addr, 64, "<u4"), write_pattern(0x5000_0000, 15))
    assert axi.read_array(write_addr + 256, 4, "<u4").tolist() == [0] * 4
    for beat in range(12):
        for lane in range(4):
            value, error = await harness.apb.read(READ_BUFFER + 16 * beat + 4 * lane)
            offset = 16 * beat + 4 * lane
            assert not error and value == int.from_bytes(contents[offset : offset + 4].tobytes(), "little")
    assert [(w["addr"], w["len"], w["resp"]) for w in axi.write_log] == [(write_addr, 15, RESP_OKAY)]
    assert [(r["addr"], r["len"]) for r in axi.read_log] == [(read_addr, 11)]
    assert int(dut.irq.value) == 1
    assert not axi.violations

    # Error ranges answer SLVERR and write nothing
    axi.add_error_range(0x20_0000_0000, 0x20_0000_1000)
    axi.add_error_range(0x30_0000_0020, 0x30_0000_0030)
    status = await run_bursts(harness, 0x20_0000_0F00, 3, 0x30_0000_0000, 3, 7)
    assert (status >> 1) & 3 == RESP_SLVERR and (status >> 4) & 3 == RESP_SLVERR
    assert axi.read_bytes(0x20_0000_0F00, 64) == bytes(64)
    assert axi.write_log[-1]["resp"] == RESP_SLVERR

    # A reset with a read in flight, then the next bursts run normally
    axi.r_latency = 40
    assert not await harness.apb.write(REG_CONTROL, READ_GO)
    await harness.wait_cycles(10)
    assert axi.r_queue, "read burst not outstanding before the reset"
    await harness.reset(5)
    await harness.wait_cycles(2)
    assert not axi.r_queue and not axi.rvalid
    axi.r_latency = 4
    status = await run_bursts(harness, 0x40_0000_0000, 0, read_addr, 0, 99)
    assert status & 0b1111_0110 == 0
    assert axi.read_array(0x40_0000_0000, 4, "<u4").tolist() == [99, 100, 101, 102]
    assert not axi.violations


BAD_BURSTS = [
    ("early wlast", 1, 0x1000, 3, dict(), "wlast on beat"),
    ("size 8 bytes", 2, 0x1000, 3, dict(), "is not 16 bytes"),
    ("FIXED burst", 3, 0x1000, 3, dict(), "is not INCR"),
    ("unstable W payload", 4, 0x1000, 7, dict(w_ready=0.2), "payload changed"),
    ("awvalid dropped", 5, 0x1000, 1, dict(aw_ready=0.0), "fell before"),
    ("len 16", 0, 0x1000, 16, dict(), "above 15"),
    ("4 KB crossing", 0, 0x1FE0, 3, dict(), "crosses a 4 KB boundary"),
]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def axi_protocol_checks(dut):
    """Each deliberately bad write burst from the stand-in makes the memory raise."""
    harness = Harness(dut, seed=14)
    harness.start_clock()
    for name, fault, addr, length, options, keyword in BAD_BURSTS:
        harness.axi.stop()
        harness.axi = AxiMemory(dut, seed=len(name), **options)
        task = harness.axi.start()
        await harness.reset(4)
        await program_address(harness.apb, REG_WRITE_LOW, REG_WRITE_HIGH, addr)
        assert not await harness.apb.write(REG_LENGTH, length)
        assert not await harness.apb.write(REG_CONTROL, WRITE_GO | fault << FAULT_SHIFT)
        await First(task.complete, Timer(400 * CLOCK_PS, unit="ps"))
        assert task.done(), f"{name}: no protocol error raised"
        error = task.exception()
        assert isinstance(error, AxiProtocolError) and keyword in str(error), f"{name}: raised {error!r}"
        dut._log.info("%s: %s", name, error)
    harness.axi.stop()


def loopback_model(dac, feedback_first, cycles, delay, gain_i, gain_q, shift, noise, drops):
    """Expected (valid, i0, q0, i1, q1) per cycle, or None where the source is outside the record."""
    gated = np.where(dac.valid[:, None].astype(bool),
                     np.stack([dac.i0, dac.q0, dac.i1, dac.q1], axis=1), 0)
    stream = {}
    for index in range(len(gated)):
        cycle = dac.first_cycle + index
        stream[2 * cycle] = (int(gated[index, 0]), int(gated[index, 1]))
        stream[2 * cycle + 1] = (int(gated[index, 2]), int(gated[index, 3]))

    def rail(product, additive):
        bias = (1 << (shift - 1)) if shift else 0
        return min(max(((product + bias) >> shift) + additive, FEEDBACK_MIN), FEEDBACK_MAX)

    expected = {}
    for cycle in cycles:
        if cycle < feedback_first:
            continue
        step = cycle - feedback_first
        if drops is not None and drops[step % len(drops)]:
            expected[cycle] = (0, 0, 0, 0, 0)
            continue
        values = []
        for lane in range(2):
            source = stream.get(2 * cycle + lane - delay)
            if source is None:
                break
            x_i, x_q = source
            n_i, n_q = (0, 0) if noise is None else noise[step % len(noise)][2 * lane : 2 * lane + 2]
            values += [rail(x_i * gain_i - x_q * gain_q, n_i), rail(x_i * gain_q + x_q * gain_i, n_q)]
        if len(values) == 4:
            expected[cycle] = (1, *values)
    return expected


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def feedback_loopback(dut):
    """Delay, complex gain, rounding shift, noise, clipping and drops of the loopback."""
    harness = Harness(dut, seed=15)
    await harness.start()
    rng = np.random.default_rng(15)
    chain = 2
    assert not await harness.apb.write(REG_CONTROL, chain)
    for carrier in range(2):
        i, q = random_samples(rng, 500)
        await harness.load_player(2 * chain + carrier, i, q)

    delay, gain, shift = 37, complex(26000, -14000), 16
    noise = rng.integers(-300, 301, (97, 4))
    drops = (rng.random(61) < 0.1).astype(int)
    harness.set_loopback(delay, gain, shift)
    await harness.load_noise(*noise.T)
    await harness.load_drops(drops)

    # Run the loopback a while first, so the restart must rewind the noise and drop masks
    clocks = 1700
    await harness.start_feedback(FeedbackMode.LOOPBACK)
    await harness.wait_cycles(50)
    await harness.start_recorders([chain, harness.feedback_recorder], clocks)
    await harness.start_feedback(FeedbackMode.LOOPBACK)
    await harness.start_players([2 * chain, 2 * chain + 1])
    await harness.wait_recorders([chain, harness.feedback_recorder], max_cycles=2 * clocks, step=512)
    dac = await harness.dump_recorder(chain)
    fb = await harness.dump_recorder(harness.feedback_recorder)
    assert dac.first_cycle == fb.first_cycle

    cycles = range(fb.first_cycle, fb.first_cycle + len(fb.valid))
    expected = loopback_model(dac, harness.feedback_first_cycle(), cycles, delay,
                              int(gain.real), int(gain.imag), shift, noise, drops)
    assert len(expected) > 1500, f"only {len(expected)} clocks can be predicted"
    clipped = dropped = 0
    for cycle, want in expected.items():
        k = cycle - fb.first_cycle
        got = (int(fb.valid[k]), int(fb.i0[k]), int(fb.q0[k]), int(fb.i1[k]), int(fb.q1[k]))
        assert got == want, f"cycle {cycle}: feedback {got}, expected {want}"
        dropped += want[0] == 0
        clipped += sum(v in (FEEDBACK_MAX, FEEDBACK_MIN) for v in want[1:])
    assert dropped > 50 and clipped > 50, f"drops {dropped}, clipped rails {clipped}"
    dut._log.info("loopback matched on %d clocks, %d dropped, %d clipped rails",
                  len(expected), dropped, clipped)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def feedback_file(dut):
    """File words play one per clock, once and in a loop, with their valid bits."""
    harness = Harness(dut, seed=16)
    await harness.start()
    rng = np.random.default_rng(16)
    count = 300
    columns = [rng.integers(-8192, 8192, count) for _ in range(4)]
    valid = (rng.random(count) < 0.9).astype(int)
    await harness.load_feedback_words(*columns, valid)

    for mode in (FeedbackMode.FILE, FeedbackMode.FILE_LOOP):
        clocks = 2 * count + 50
        await harness.start_recorders([harness.feedback_recorder], clocks)
        await harness.start_feedback(mode)
        await harness.wait_recorders([harness.feedback_recorder], max_cycles=2 * clocks, step=256)
        fb = await harness.dump_recorder(harness.feedback_recorder)
        start = harness.feedback_first_cycle() - fb.first_cycle
        assert start >= 0
        assert not fb.valid[:start].any()
        got = np.stack([fb.valid, fb.i0, fb.q0, fb.i1, fb.q1], axis=1)[start:]
        table = np.stack([valid, *columns], axis=1)
        if mode == FeedbackMode.FILE:
            assert np.array_equal(got[:count], table)
            assert not got[count:].any(), "feedback after the end of the file"

            # The stand-in counts and folds what reached its fb pins
            mask = (1 << 14) - 1
            words = [sum((int(c[k]) & mask) << (14 * n) for n, c in enumerate(columns)) for k in range(count)]
            checksum = 0
            for k in np.flatnonzero(valid):
                checksum ^= (words[k] & ((1 << 28) - 1)) ^ (words[k] >> 28)
            assert await harness.apb.read(REG_FEEDBACK_COUNT) == (int(valid.sum()), False)
            assert await harness.apb.read(REG_FEEDBACK_SUM) == (checksum, False)
        else:
            repeats = -(-len(got) // count)
            assert np.array_equal(got, np.tile(table, (repeats, 1))[: len(got)])
    await harness.start_feedback(FeedbackMode.OFF)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_in_traffic(dut):
    """A reset mid-stream stops the players, shows in the record and lets streams restart."""
    harness = Harness(dut, seed=17)
    await harness.start()
    rng = np.random.default_rng(17)
    i, q = random_samples(rng, 400)
    await harness.load_player(0, i, q)
    clocks = 1600
    await harness.start_recorders([0], clocks)
    await harness.start_players([0])
    await harness.wait_cycles(300)
    _, before, _ = harness.player_status(0)
    assert 0 < before < 400
    await harness.reset(5)
    busy, accepted, _ = harness.player_status(0)
    assert not busy and accepted == 0
    assert not await harness.apb.write(REG_SEED, 0x55)
    assert harness.cycle() < 10
    await harness.start_players([0])
    await harness.wait_players([0], max_cycles=2000, step=256)
    _, accepted, restart = harness.player_status(0)
    assert accepted == 400
    await harness.wait_recorders([0], max_cycles=2 * clocks, step=256)
    record = await harness.dump_recorder(0)

    in_reset = np.flatnonzero(record.rst_n == 0)
    assert len(in_reset) == 5 and np.all(np.diff(in_reset) == 1)
    assert not record.valid[in_reset].any()
    strobes = np.flatnonzero(record.valid)
    words = (record.i0 + 1j * record.q0)
    before_reset = strobes[strobes < in_reset[0]]
    after_reset = strobes[strobes > in_reset[-1]]
    first_word = int(np.flatnonzero(words[before_reset] != 0)[0])
    streamed = words[before_reset][first_word:]
    assert before <= len(streamed) < 400
    assert np.array_equal(streamed, (i + 1j * q)[: len(streamed)])

    # Cycle numbers restart at zero after the reset
    restart_index = in_reset[-1] + 1 + restart + 1
    assert restart_index in set(after_reset)
    position = int(np.flatnonzero(after_reset == restart_index)[0])
    assert np.array_equal(words[after_reset][position : position + 400], i + 1j * q)
