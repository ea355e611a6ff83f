"""Top-level directed tests of the job scheduler and the adaptation registers.

The captures here fail screening on purpose (the reset flatline length of 0 fails every
capture), so each scheduled job reaches the coefficient manager with cap_fail set and ends
as a reject with the capture cause, which keeps the jobs short. Expected values follow the
adaptation and configuration unit specifications."""

import cocotb

from dfe_env import Dfe, expect
from mtp_model import identity_lut

ONE = 0x3F800000
END_REJECT = 1
CAUSE_CAPTURE = 1
TARGET_LUT = 1
TARGET_COEF = 2
REASON_SELECTED = 2
# Capture of 2,048 samples plus its end, the manager's reject and the slot release
JOB_BOUND = 4000
POLL = 64


async def field(dfe, name, field_name, chain=0):
    return dfe.regs[name].decode(await dfe.read(name, chain), field_name)


async def wait_jobs(dfe, count, limit, chain=0):
    """Poll CH_ADAPT_COUNT.JOBS until it reaches count, with a watchdog in clocks."""
    waited = 0
    while True:
        jobs = await field(dfe, "CH_ADAPT_COUNT", "JOBS", chain)
        if jobs >= count:
            return jobs
        expect(waited < limit, f"{jobs} jobs of chain {chain} after {waited} clocks, waiting for {count}")
        await dfe.harness.wait_cycles(POLL)
        waited += POLL


async def enable_adaptation(dfe, chain=0, interval=0, enable=1):
    regs = dfe.regs
    # Adaptation starts only on a valid LUT bank, and bank 0 is selected from reset, so the
    # chain names an imported bank 1 in bypass
    if not regs["BANK_VALID"].decode(await dfe.read("BANK_VALID"), "LUT") >> (2 * chain + 1) & 1:
        await dfe.import_lut(chain, 1, identity_lut()[1])
    await dfe.write("CH_DPD_CTRL", regs["CH_DPD_CTRL"].encode(bypass=1, lut_bank=1), chain)
    await dfe.write("CH_ADAPT_ORDER", 1, chain)
    await dfe.write("CH_ADAPT_INTERVAL", interval, chain)
    await dfe.write("CH_ADAPT_CTRL", regs["CH_ADAPT_CTRL"].encode(enable=enable, mu=64), chain)
    await dfe.write("CH_CTRL", regs["CH_CTRL"].encode(enable=1), chain)
    await dfe.commit()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def adaptation_reset_state(dut):
    """After reset the adaptation registers read 0 and the last good sets are the identity."""
    dfe = Dfe(dut, seed=41)
    await dfe.start()
    regs = dfe.regs
    for name in ("ADAPT_STATUS", "ADAPT_CYCLES", "ALIGN_LAG", "ALIGN_PHASE", "ALIGN_CONF",
                 "ALIGN_GAIN_RE", "ALIGN_GAIN_IM"):
        expect(await dfe.read(name) == 0, f"{name} is not 0 after reset")
    for chain in range(dfe.chains):
        for name in ("CH_ADAPT_STATUS", "CH_ADAPT_COUNT", "CH_ADAPT_REJECTS"):
            expect(await dfe.read(name, chain) == 0, f"{name}[{chain}] is not 0 after reset")
        for index in range(24):
            sel = regs["ADAPT_COEF_SEL"].encode(index=index, set=0, chain=chain)
            await dfe.write("ADAPT_COEF_SEL", sel)
            re = await dfe.read("ADAPT_COEF_RE")
            im = await dfe.read("ADAPT_COEF_IM")
            want = ONE if index == 0 else 0
            expect((re, im) == (want, 0), f"last good coefficient {index} of chain {chain}: {re:#x} {im:#x}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def rejects_freeze_and_unfreeze(dut):
    """Scheduled failing captures give three rejects, a freeze, no more jobs, then resume."""
    dfe = Dfe(dut, seed=42)
    await dfe.start()
    regs = dfe.regs
    await dfe.write("IRQ_ENABLE", 0xFFFFFF)
    await enable_adaptation(dfe)

    await wait_jobs(dfe, 3, 3 * JOB_BOUND)
    await dfe.harness.wait_cycles(JOB_BOUND)
    status = await dfe.read("CH_ADAPT_STATUS")
    decode = regs["CH_ADAPT_STATUS"].decode
    expect(decode(status, "FROZEN") == 1, f"not frozen after three rejects, status {status:#x}")
    expect(decode(status, "END") == END_REJECT, f"last end {decode(status, 'END')}")
    expect(decode(status, "CAUSE") == CAUSE_CAPTURE, f"last cause {decode(status, 'CAUSE')}")
    expect(await field(dfe, "CH_ADAPT_COUNT", "JOBS") == 3, "jobs after the freeze")
    expect(await field(dfe, "CH_ADAPT_REJECTS", "REJECTS") == 3, "reject count")
    raw = await dfe.read("IRQ_RAW")
    expect(regs["IRQ_RAW"].decode(raw, "FREEZE") == 1, f"FREEZE interrupt, IRQ_RAW {raw:#x}")
    expect(regs["IRQ_RAW"].decode(raw, "JOB_DONE") == 1, "JOB_DONE interrupt")
    expect(regs["IRQ_RAW"].decode(raw, "JOB_REJECT") == 1, "JOB_REJECT interrupt")
    expect(int(dut.irq.value) == 1, "irq low with enabled sources set")
    expect(await field(dfe, "CAP_STATUS", "SLOT_FREE") == 0xF, "a job left its slot held")
    expect(await field(dfe, "ADAPT_STATUS", "BUSY") == 0, "busy while frozen")
    cycles = await dfe.read("ADAPT_CYCLES")
    expect(1024 < cycles < JOB_BOUND, f"ADAPT_CYCLES {cycles} outside 1024 .. {JOB_BOUND}")

    # Frozen chains take no job, not even one software asks for
    await dfe.write("ADAPT_JOB", 0)
    await dfe.harness.wait_cycles(2 * JOB_BOUND)
    expect(await field(dfe, "CH_ADAPT_COUNT", "JOBS") == 3, "a frozen chain took a job")

    # Imports into the adapting chain are refused with REASON 2
    for target in (TARGET_LUT, TARGET_COEF):
        start = regs["IMP_START"].encode(target=target, chain=0, bank=1)
        await dfe.write("IMP_START", start, expect_error=True)
        reason = await field(dfe, "IMP_STATUS", "REASON")
        expect(reason == REASON_SELECTED, f"import target {target} refused with reason {reason}")

    # Unfreeze clears the count, and jobs resume
    await dfe.write("IRQ_STATUS", 0xFFFFFF)
    await dfe.write("ADAPT_UNFREEZE", 1)
    status = await dfe.read("CH_ADAPT_STATUS")
    expect(decode(status, "FROZEN") == 0 and decode(status, "REJECTS") == 0,
           f"status after unfreeze {status:#x}")
    await wait_jobs(dfe, 4, 2 * JOB_BOUND)

    # Adaptation off: the good bank is written back into the shadow select
    await dfe.write("CH_ADAPT_CTRL", 0)
    await dfe.commit()
    await dfe.harness.wait_cycles(2 * JOB_BOUND)
    good = decode(await dfe.read("CH_ADAPT_STATUS"), "GOOD_BANK")
    bank = regs["CH_DPD_CTRL"].decode(await dfe.read("CH_DPD_CTRL"), "LUT_BANK")
    expect(bank == good, f"CH_DPD_CTRL.LUT_BANK {bank}, last good bank {good}")
    jobs = await field(dfe, "CH_ADAPT_COUNT", "JOBS")
    await dfe.harness.wait_cycles(2 * JOB_BOUND)
    expect(await field(dfe, "CH_ADAPT_COUNT", "JOBS") == jobs, "a job after adaptation was disabled")
    expect(await field(dfe, "CAP_STATUS", "SLOT_FREE") == 0xF, "slots held after the last job")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def capture_length_gate(dut):
    """No scheduled capture while a software-held slot keeps the old length in force."""
    dfe = Dfe(dut, seed=43)
    await dfe.start()
    regs = dfe.regs

    # Software capture, slot kept and held
    await dfe.write("CAP_START", 0)
    waited = 0
    while not await field(dfe, "CAP_STATUS", "DONE"):
        expect(waited < JOB_BOUND, "software capture did not end")
        await dfe.harness.wait_cycles(POLL)
        waited += POLL
    slot = await field(dfe, "CAP_STATUS", "SLOT")
    expect(await field(dfe, "CAP_STATUS", "SLOT_FREE") == 0xF & ~(1 << slot), "software slot not held")

    # A new length waits for the held slot, and the scheduler starts nothing meanwhile
    await dfe.write("OBS_CAP_LEN", 1)
    await enable_adaptation(dfe)
    await dfe.harness.wait_cycles(3 * JOB_BOUND)
    expect(await field(dfe, "CH_ADAPT_COUNT", "JOBS") == 0, "a job ran with a new length waiting")
    expect(await field(dfe, "CAP_STATUS", "SLOT_FREE") == 0xF & ~(1 << slot), "slot use changed")

    # Once software releases its slot the new length takes effect and jobs run
    await dfe.write("SLOT_RELEASE", slot)
    await wait_jobs(dfe, 1, 3 * JOB_BOUND)
    await dfe.harness.wait_cycles(JOB_BOUND)
    free = await field(dfe, "CAP_STATUS", "SLOT_FREE")
    expect(free in (0b0011, 0b0001, 0b0010), f"slot map {free:#06b} after the length change")
    expect(regs["CH_ADAPT_STATUS"].decode(await dfe.read("CH_ADAPT_STATUS"), "CAUSE") == CAUSE_CAPTURE,
           "job did not end with the capture cause")
