"""Top-level tests that only the one-chain build (NumChains = 1) needs."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dfe_env import CYCLE0, Dfe, Stream, compare_dac, expect, model_chain, schedule_from
from mtp_model import CarrierConfig, ChainConfig, identity_lut, stimulus
from mtp_model import capture as capmodel
from mtp_model import export as expmodel
from mtp_model.observation import ObsConfig
from tb_capture import (
    HOST_BASE,
    PERMISSIVE,
    CaptureBench,
    CaptureRun,
    Loopback,
    capture_and_check,
    simple_capture_setup,
    small_noise,
)
from tb_control import reset_value_check

MAX_CHAINS = 4
BUILD_CHAINS = 1
UNDERFLOW_BITS = 0xFF
BACKOFF_DB = 15.0
LUT_TARGET = 1
REASON_BAD_CHAIN = 3


def absent_addresses(regs):
    """Every address that a per-chain register has for chains 1 to 3."""
    return [
        (reg, chain, reg.address(chain))
        for reg in regs.values()
        if reg.stride
        for chain in range(BUILD_CHAINS, MAX_CHAINS)
    ]


async def setup(dut, seed):
    dfe = Dfe(dut, seed=seed)
    await dfe.start()
    expect(dfe.chains == BUILD_CHAINS, f"the harness has {dfe.chains} DAC ports, not the one-chain build")
    return dfe


# Register map

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def absent_chains_unmapped(dut):
    """ID.CHAINS reads 1, and every register of chains 1 to 3 is unmapped and has no effect."""
    dfe = await setup(dut, seed=41)
    regs = dfe.regs
    ident = regs["ID"]
    expected_id = (ident.reset & ~ident.fields["CHAINS"].mask) | BUILD_CHAINS
    value = await dfe.read("ID")
    expect(value == expected_id, f"ID reads {value:#010x}, expected {expected_id:#010x}")

    # Chain 0 holds values that differ from reset, so a chain-n alias would show them.
    marked = {"CH_CAR0_NCO": 0x13579BDF, "CH_CAR1_GAIN": 0x2345, "CH_OUT_GAIN": 0x3456, "CH_CFR_CLIP": 0x1111}
    for name, word in marked.items():
        await dfe.write(name, word & regs[name].mask, 0)

    problems = []
    for reg, chain, address in absent_addresses(regs):
        data, error = await dfe.apb.read(address)
        if not error:
            problems.append(f"read of {reg.name}[{chain}] ({address:#06x}) without pslverr")
        if data != 0:
            problems.append(f"read of {reg.name}[{chain}] ({address:#06x}) returned {data:#x}")
        if not await dfe.apb.write(address, 0xFFFFFFFF):
            problems.append(f"write to {reg.name}[{chain}] ({address:#06x}) without pslverr")
    expect(not problems, f"{len(problems)} problems: " + "; ".join(problems[:12]))

    for name, word in marked.items():
        value = await dfe.read(name, 0)
        expect(value == word & regs[name].mask, f"{name}[0] reads {value:#x} after writes to chains 1 to 3")
        await dfe.write(name, regs[name].reset, 0)
    mismatches = await reset_value_check(dfe, regs, BUILD_CHAINS)
    expect(not mismatches, "after writes to chains 1 to 3: " + "; ".join(mismatches))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def absent_chain_underflow_bits(dut):
    """Only the underflow bits of chain 0 ever set, and the count is exact per strobe."""
    dfe = await setup(dut, seed=42)
    regs = dfe.regs
    await dfe.write("IRQ_ENABLE", regs["IRQ_ENABLE"].mask)
    await dfe.harness.wait_cycles(8)
    raw = await dfe.read("IRQ_RAW")
    expect(raw == 0 and int(dut.irq.value) == 0, f"IRQ_RAW {raw:#x}, irq {int(dut.irq.value)} with nothing fired")

    # Carrier 0 plays, and carrier 1 is enabled with no player, so it misses every strobe.
    samples = stimulus.nr_carrier(43, bw_class=3, backoff_db=BACKOFF_DB)
    stream = Stream(0, samples, np.zeros(len(samples), dtype=np.int64))
    carriers = (
        CarrierConfig(True, 3, stimulus.fcw_for(-30e6), 12000),
        CarrierConfig(True, 1, stimulus.fcw_for(40e6), 12000),
    )
    config = ChainConfig(enable=True, carriers=carriers)
    await dfe.load_streams([stream])
    await dfe.write_chain(0, config)
    await dfe.start_streams([stream])
    start = await dfe.commit()
    await dfe.harness.wait_cycles(600)

    underflow = regs["IRQ_RAW"].decode(await dfe.read("IRQ_RAW"), "UNDERFLOW")
    expect(underflow == 0b10, f"IRQ_RAW.UNDERFLOW {underflow:#04x} with only carrier 1 of chain 0 missing samples")
    status = regs["IRQ_STATUS"].decode(await dfe.read("IRQ_STATUS"), "UNDERFLOW")
    expect(status == 0b10, f"IRQ_STATUS.UNDERFLOW {status:#04x}, expected 0x02")
    expect(int(dut.irq.value) == 1, "irq low with an enabled underflow pending")

    # Clear while carrier 1 still misses strobes
    await dfe.write("IRQ_STATUS", UNDERFLOW_BITS)
    await dfe.harness.wait_cycles(6)
    underflow = regs["IRQ_RAW"].decode(await dfe.read("IRQ_RAW"), "UNDERFLOW")
    expect(underflow == 0b10, f"IRQ_RAW.UNDERFLOW {underflow:#04x} after a clear with carrier 1 still missing")

    # Stop carrier 1, so its counter must equal the strobes it was active for
    stopped = ChainConfig(enable=True, carriers=(carriers[0], CarrierConfig()))
    await dfe.write_chain(0, stopped)
    end = await dfe.commit()
    await dfe.harness.wait_cycles(6)
    counts = [await dfe.read(f"EVT_UNDERFLOW{carrier}", 0) & 0xFFFF for carrier in range(2)]
    expect(counts == [0, end - start],
           f"EVT_UNDERFLOW0/1 of chain 0 read {counts}, expected [0, {end - start}] (strobes {start} to {end - 1})")
    await dfe.write("IRQ_STATUS", UNDERFLOW_BITS)
    await dfe.harness.wait_cycles(6)
    raw = await dfe.read("IRQ_RAW")
    expect(raw == 0, f"IRQ_RAW {raw:#x} after the last underflow was cleared")
    expect(int(dut.irq.value) == 0, "irq high with every source clear and all enables set")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def absent_chain_import_refused(dut):
    """An import into a chain at or above NumChains is refused with reason 3 and no traffic."""
    dfe = await setup(dut, seed=44)
    regs = dfe.regs
    axi = dfe.harness.axi
    await dfe.write("IMP_ADDR_LO", 0x10000)
    for chain in range(BUILD_CHAINS, MAX_CHAINS):
        for bank in range(2):
            word = regs["IMP_START"].encode(target=LUT_TARGET, chain=chain, bank=bank)
            error = await dfe.apb.write(regs["IMP_START"].address(), word)
            status = await dfe.read("IMP_STATUS")
            reason = regs["IMP_STATUS"].decode(status, "REASON")
            expect(error, f"LUT import into chain {chain} bank {bank} accepted")
            expect(reason == REASON_BAD_CHAIN and regs["IMP_STATUS"].decode(status, "REFUSED"),
                   f"IMP_STATUS {status:#x} after an import into chain {chain}, expected REFUSED with reason 3")
            expect(not regs["IMP_STATUS"].decode(status, "BUSY"), f"IMP_STATUS {status:#x} busy after a refusal")
    await dfe.harness.wait_cycles(64)
    expect(not axi.read_log, f"{len(axi.read_log)} AR bursts after refused imports")
    expect(await dfe.read("BANK_VALID") == 0, "BANK_VALID changed by refused imports")
    expect(await dfe.read("IRQ_RAW") == 0, "an interrupt source fired on refused imports")

    # The chain that exists still imports, and only its own bit turns valid
    await dfe.write("IMP_STATUS", regs["IMP_STATUS"].mask_of("W1C"))
    await dfe.import_lut(0, 1, identity_lut()[1])
    valid = await dfe.read("BANK_VALID")
    expect(valid == 1 << (8 + 1), f"BANK_VALID {valid:#x} after an import into LUT bank 1 of chain 0")


# Reset

async def check_idle_in_reset(dut, cycles):
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        expect(int(dut.pready.value) == 0, "pready high in reset")
        expect(int(dut.car_tready.value) == 0, "a carrier tready high in reset")
        expect(int(dut.dac_valid.value) == 0, "dac_valid high in reset")
        expect(int(dut.irq.value) == 0, "irq high in reset")
        expect(int(dut.pa_en.value) == 0, "pa_en high in reset")
        expect(int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0
               and int(dut.m_axi_arvalid.value) == 0, "an AXI valid high in reset")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_traffic_then_first_cycle_write(dut):
    """Reset while chain 0 transmits, a shadow write in the first clock out, then a clean restart."""
    dfe = await setup(dut, seed=45)
    regs = dfe.regs
    harness = dfe.harness
    carrier = CarrierConfig(True, 3, stimulus.fcw_for(-12e6), 14000)
    config = ChainConfig(enable=True, carriers=(carrier, CarrierConfig()))
    stream = Stream(0, stimulus.nr_carrier(402, backoff_db=BACKOFF_DB), np.zeros(4448, dtype=np.int64))
    await dfe.load_streams([stream])
    await dfe.write_chain(0, config)
    await dfe.start_streams([stream])
    await dfe.commit()
    await harness.wait_cycles(1500)
    expect(int(dut.dac_valid.value) == 1, "chain 0 not running before the reset")

    # Assert mid-cycle, hold five clocks and release just after a rising edge
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    await check_idle_in_reset(dut, 5)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dfe.note_reset()

    # The write of the NCO word has its setup phase in the first clock out of reset
    # (tb_cycle CYCLE0) and must complete in the next one with no wait state.
    await dfe.first_clock_out_of_reset()
    nco = stimulus.fcw_for(21e6) & 0xFFFFFFFF
    error = await dfe.apb.write(regs["CH_CAR0_NCO"].address(0), nco)
    after = await dfe.cycle_after()
    expect(not error, "pslverr on the first write after reset")
    expect(after == CYCLE0 + 2, f"the first write completed in tb_cycle {after - 1}, expected {CYCLE0 + 1}")
    value = await dfe.read("CH_CAR0_NCO", 0)
    expect(value == nco, f"CH_CAR0_NCO reads {value:#x} after the first write, expected {nco:#x}")
    data, error = await dfe.apb.read(regs["CH_CAR0_NCO"].address(1))
    expect(error and data == 0, f"CH_CAR0_NCO[1] right after reset: pslverr {int(error)}, data {data:#x}")

    for _ in range(6):
        await FallingEdge(dut.clk)
        expect(int(dut.car_tready.value) == 0, "tready high after reset with every carrier disabled")
        expect(int(dut.dac_valid.value) == 0, "dac_valid high after reset with the chain disabled")
    mismatches = []
    for name in ("CH_CTRL", "CH_CAR0_CTRL", "CH_DPD_CTRL", "EVT_UNDERFLOW0", "IRQ_RAW", "COMMIT_STAMP", "BANK_VALID"):
        value = await dfe.read(name)
        if value != regs[name].reset:
            mismatches.append(f"{name} = {value:#x}")
    expect(not mismatches, "after reset: " + "; ".join(mismatches))

    # Restart with the NCO word of the first write and every other field written again
    carrier = CarrierConfig(True, 3, stimulus.fcw_for(21e6), 14000)
    restart = ChainConfig(enable=True, carriers=(carrier, CarrierConfig()))
    await harness.start_players([0])
    await dfe.record([0], 3 * 3000, on_valid=True)
    for name, word in (
        ("CH_CTRL", regs["CH_CTRL"].encode(enable=1)),
        ("CH_CAR0_CTRL", regs["CH_CAR0_CTRL"].encode(enable=1, bw_class=3)),
        ("CH_CAR0_GAIN", 14000),
    ):
        await dfe.write(name, word, 0)
    k0 = await dfe.commit()
    strobe0 = dfe.first_accept(0) - 3 * k0
    expect(strobe0 == CYCLE0, f"strobe 0 at tb_cycle {strobe0}, expected the first clock out of reset ({CYCLE0})")
    recordings = await dfe.collect([0])
    model = model_chain([stream, None], schedule_from([(k0, restart)]), k0 + 3000)
    compared = compare_dac(recordings[0], model, strobe0, label="restart after reset")
    dut._log.info(f"restart: first transfer at strobe {k0}, {compared} pairs bit-exact")


# Capture

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def capture_loopback_export(dut):
    """Captures of chain 0 in loopback, exported over AXI and compared word by word with the model."""
    bench = CaptureBench(dut, seed=46)
    obs = ObsConfig(**dict(PERMISSIVE, settle=100, flat_len=16, ratio_lo=2048, ratio_hi=8192))
    loop = Loopback(delay=29, gain=complex(15500, -1800), shift=16, noise=small_noise(bench.rng, 1000))
    await simple_capture_setup(bench, obs=obs, chain=0, loop=loop)
    expect(bench.chains == BUILD_CHAINS, f"the harness has {bench.chains} chains")

    bench.monitor.clear()
    run, expected, slot = await capture_and_check(bench, 0, 0, "chain 0 capture")
    expect(not run.switch, "a capture of chain 0 counted as a chain switch")
    expect(not expected.screening.fail, "the model fails this capture, so the test does not check a pass")
    expect(expected.ref_words.any() and expected.fb_words.any(), "the model capture holds no signal")
    expect(slot == 0, f"first capture took slot {slot}, expected 0")
    expect(int(dut.obs_sel.value) == 0, f"obs_sel {int(dut.obs_sel.value)} after a capture of chain 0")
    bench.check_bursts(bench.monitor.aw, HOST_BASE, expmodel.export_beats(0, True, True), "export")
    await bench.release(slot)

    # CAP_START with chain 1 selects chain 0. We read the chain as unchanged, so there is
    # no settle time, and the capture must equal a capture of chain 0.
    word = bench.regs["CAP_START"].encode(chain=1)
    error = await bench.apb.write(bench.regs["CAP_START"].address(), word)
    start = await bench.cycle_after()
    expect(not error, "CAP_START with chain 1 got pslverr")
    alias = CaptureRun(chain=0, start=start, allocation=start + 1, cap_len=bench.obs.cap_len, obs=bench.obs,
                       switch=False)
    await bench.wait_capture(alias)
    expect(int(dut.obs_sel.value) == 0, f"obs_sel {int(dut.obs_sel.value)} after a capture start for chain 1")
    model = bench.transmit_model(alias.allocation + capmodel.length(alias.cap_len))
    expected = bench.expected_capture(alias, model)
    expect(expected.ref_words.any() and expected.fb_words.any(), "the model capture holds no signal")
    slot = await bench.check_outcome(alias, expected, "capture started for chain 1")
    address = HOST_BASE + 0x10_0000
    await bench.export(slot, address)
    bench.check_host(expected, alias.cap_len, address, label="capture started for chain 1")
