"""Top-level register map and reset tests."""

import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dfe_env import CYCLE0, Dfe, Stream, compare_dac, expect, model_chain, schedule_from
from mtp_model import CarrierConfig, ChainConfig, stimulus
from regmap import writable_mask

TRIGGER_REGISTERS = {"COMMIT", "CAP_START", "SLOT_RELEASE", "EXP_START", "IMP_START"}
DYNAMIC_REGISTERS = {"STROBE_COUNT"}


def mapped_addresses(regs, chains):
    addresses = {}
    for reg in regs.values():
        for chain in range(chains if reg.stride else 1):
            addresses[reg.address(chain)] = (reg, chain)
    return addresses


def unmapped_sample(regs, chains):
    """Unlisted words: gaps in each block, chains past the build, and the top of the space."""
    mapped = mapped_addresses(regs, chains)
    candidates = [0x0002, 0x1001, 0x1053, 0x0024, 0x0028, 0x00FC, 0x0140, 0x0424, 0x043C, 0x1004, 0x1044, 0x108C, 0x10FC,
                  0x2054, 0x2098, 0x3000, 0x8000, 0xFFFC]
    for reg in regs.values():
        if reg.stride:
            candidates.append(reg.address(0) + chains * reg.stride)
    return sorted({a for a in candidates if a not in mapped})


async def reset_value_check(dfe, regs, chains):
    mismatches = []
    for address, (reg, chain) in sorted(mapped_addresses(regs, chains).items()):
        value, error = await dfe.apb.read(address)
        expected = reg.reset
        if reg.name == "ID":
            expected = (reg.reset & ~reg.fields["CHAINS"].mask) | chains
        if error:
            mismatches.append(f"{reg.name}[{chain}] read got pslverr")
        elif reg.name in DYNAMIC_REGISTERS:
            continue
        elif value != expected:
            mismatches.append(f"{reg.name}[{chain}] = {value:#010x}, reset {expected:#010x}")
    return mismatches


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def register_reset_values(dut):
    """Every register of every chain reads its header reset value after reset."""
    dfe = Dfe(dut, seed=21)
    await dfe.start()
    regs = dfe.regs
    chains = regs["ID"].decode(await dfe.read("ID"), "CHAINS")
    expect(chains == dfe.chains, f"ID.CHAINS {chains}, the build has {dfe.chains}")
    count = await dfe.read("STROBE_COUNT")
    later = await dfe.read("STROBE_COUNT")
    expect(0 < later - count <= 4, f"STROBE_COUNT moved from {count} to {later} across one read")
    mismatches = await reset_value_check(dfe, regs, chains)
    expect(not mismatches, "reset values: " + "; ".join(mismatches))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def register_access_types(dut):
    """RW fields hold what is written, byte enables apply, RO writes fail, WO reads zero."""
    dfe = Dfe(dut, seed=22)
    await dfe.start()
    regs = dfe.regs
    rng = random.Random(22)
    problems = []
    for address, (reg, chain) in sorted(mapped_addresses(regs, dfe.chains).items()):
        label = f"{reg.name}[{chain}]"
        accesses = {field.access for field in reg.fields.values()}
        if reg.read_only:
            before, _ = await dfe.apb.read(address)
            error = await dfe.apb.write(address, 0xFFFFFFFF)
            after, _ = await dfe.apb.read(address)
            if not error:
                problems.append(f"{label}: write to a read-only register without pslverr")
            if after != before and reg.name not in DYNAMIC_REGISTERS:
                problems.append(f"{label}: read-only register changed from {before:#x} to {after:#x}")
            continue
        if accesses == {"RW"}:
            mask = writable_mask(reg, dfe.chains)
            for pattern in (0xFFFFFFFF, 0, rng.getrandbits(32)):
                if await dfe.apb.write(address, pattern):
                    problems.append(f"{label}: pslverr on a RW write")
                value, _ = await dfe.apb.read(address)
                if value != pattern & mask:
                    problems.append(f"{label}: wrote {pattern:#x}, read {value:#x} (mask {mask:#x})")
            await dfe.apb.write(address, 0)
            await dfe.apb.write(address, 0xFFFFFFFF, strb=0b0101)
            value, _ = await dfe.apb.read(address)
            if value != 0x00FF00FF & mask:
                problems.append(f"{label}: byte enables 0101 gave {value:#x}")
            await dfe.apb.write(address, reg.reset)
            continue
        if accesses == {"WO"}:
            # A trigger acts only with PSTRB[0] set, so this write must do nothing.
            if await dfe.apb.write(address, 0xFFFFFFFF, strb=0b1110):
                problems.append(f"{label}: pslverr on a write-only register")
            value, _ = await dfe.apb.read(address)
            if value != 0:
                problems.append(f"{label}: write-only register reads {value:#x}")
            continue
        if accesses <= {"WC", "W1C", "RO"}:
            if await dfe.apb.write(address, 0xFFFFFFFF):
                problems.append(f"{label}: pslverr on a clearable register")
            value, _ = await dfe.apb.read(address)
            if value & reg.mask_of("WC", "W1C"):
                problems.append(f"{label}: reads {value:#x} after a clearing write")
            continue
        problems.append(f"{label}: access mix {sorted(accesses)} has no check")
    expect(not problems, "; ".join(problems))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def unmapped_and_read_only_errors(dut):
    """Unmapped addresses and read-only registers answer pslverr and change nothing."""
    dfe = Dfe(dut, seed=23)
    await dfe.start()
    regs = dfe.regs
    problems = []
    for address in unmapped_sample(regs, dfe.chains):
        data, error = await dfe.apb.read(address)
        if not error:
            problems.append(f"read of unmapped {address:#06x} without pslverr")
        if data != 0:
            problems.append(f"read of unmapped {address:#06x} returned {data:#x}")
        if not await dfe.apb.write(address, 0xFFFFFFFF):
            problems.append(f"write to unmapped {address:#06x} without pslverr")
    for name in ("ID", "COMMIT_STATUS", "STROBE_COUNT", "COMMIT_STAMP", "BANK_VALID", "IRQ_RAW", "CAP_STATUS"):
        if not await dfe.apb.write(regs[name].address(), 0):
            problems.append(f"write to read-only {name} without pslverr")
    problems += await reset_value_check(dfe, regs, dfe.chains)
    expect(not problems, "; ".join(problems))


# (d) reset in mid-traffic

async def falling(dut, cycles=1):
    for _ in range(cycles):
        await FallingEdge(dut.clk)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset during traffic, an APB read waiting across the release, then a clean restart."""
    dfe = Dfe(dut, seed=24)
    await dfe.start()
    harness = dfe.harness
    chain = 0
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, stimulus.fcw_for(15e6), 14000), CarrierConfig()))
    first = Stream(0, stimulus.nr_carrier(401, backoff_db=15.0), np.zeros(4448, dtype=np.int64))
    await dfe.load_streams([first])
    await dfe.write_chain(chain, config)
    await dfe.start_streams([first])
    await dfe.commit()
    await harness.wait_cycles(2000)
    expect(int(dut.dac_valid.value) & 1, "chain 0 not running before the reset")

    # Reset mid-cycle, and start an APB read of ID while reset is low
    await Timer(1000, unit="ps")
    dut.rst_n.value = 0
    await falling(dut)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = dfe.regs["ID"].address()
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(6):
        await FallingEdge(dut.clk)
        expect(int(dut.pready.value) == 0, "pready high in reset")
        expect(int(dut.car_tready.value) == 0, "a carrier tready high in reset")
        expect(int(dut.dac_valid.value) == 0, "dac_valid high in reset")
        expect(int(dut.irq.value) == 0, "irq high in reset")
        expect(int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0
               and int(dut.m_axi_arvalid.value) == 0, "an AXI valid high in reset")
        expect(int(dut.pa_en.value) == 0, "pa_en high in reset")

    # Release just after a rising edge and restart the player, so tvalid is high from the
    # first clock out of reset; the carriers are disabled there, so tready must stay low.
    # The player memory keeps its samples through the reset. The interface puts the first
    # clock out of reset at tb_cycle CYCLE0.
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    completed_at = None
    await harness.start_players([0])
    for _ in range(CYCLE0 + 2):
        await FallingEdge(dut.clk)
        cycle = int(dut.tb_cycle.value)
        if int(dut.pready.value):
            completed_at = cycle
            expect(int(dut.pslverr.value) == 0, "pslverr on the read of ID after reset")
            expect(int(dut.prdata.value) == dfe.regs["ID"].reset & ~0xF | dfe.chains,
                   f"ID read {int(dut.prdata.value):#x} after reset")
            break
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    # pready is low in the first clock out of reset, so the waiting read completes in the next one.
    expect(completed_at == CYCLE0 + 1,
           f"the waiting APB read completed at tb_cycle {completed_at}, expected {CYCLE0 + 1}")
    dfe.note_reset()
    for _ in range(12):
        await FallingEdge(dut.clk)
        expect(int(dut.car_tready.value) == 0, "tready high after reset with every carrier disabled")

    # Registers are back at reset, then a fresh commit restarts chain 0 from empty filters
    mismatches = []
    for name in ("CH_CTRL", "CH_CAR0_CTRL", "CH_DPD_CTRL", "EVT_UNDERFLOW0", "IRQ_RAW", "COMMIT_STAMP"):
        value = await dfe.read(name)
        if value != dfe.regs[name].reset:
            mismatches.append(f"{name} = {value:#x}")
    expect(not mismatches, "after reset: " + "; ".join(mismatches))
    await dfe.record([chain], 3 * 3000, on_valid=False)
    await dfe.write_chain(chain, config)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(0) - 3 * k0
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected the first clock out of reset ({CYCLE0})")
    recordings = await dfe.collect([chain])
    model = model_chain([first, None], schedule_from([(k0, config)]), k0 + 3000)
    compared = compare_dac(recordings[chain], model, strobe0, label="after reset")
    dut._log.info(f"after reset: first transfer at strobe {k0}, {compared} pairs bit-exact")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def apb_in_first_cycle_after_reset(dut):
    """An APB write whose setup phase is the first clock out of reset completes without wait."""
    dfe = Dfe(dut, seed=25)
    await dfe.start()
    await dfe.harness.reset(cycles=5, asynchronous=True)
    # Setup phase in the first clock out of reset (tb_cycle CYCLE0), access phase in the
    # next, which must complete with no wait state.
    await dfe.first_clock_out_of_reset()
    error = await dfe.apb.write(dfe.regs["CH_CAR0_NCO"].address(1), 0x12345678)
    after = await dfe.cycle_after()
    expect(not error, "pslverr on the first write after reset")
    expect(after == CYCLE0 + 2,
           f"the first write completed in tb_cycle {after - 1}, expected {CYCLE0 + 1} (no wait state)")
    expect(await dfe.read("CH_CAR0_NCO", 1) == 0x12345678, "first write after reset lost")
