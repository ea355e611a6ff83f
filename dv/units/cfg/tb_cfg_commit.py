"""Directed cocotb tests of the commit path of mtp_cfg with the LUT bank write-back and the
bank check of a chain that starts to adapt. Expected values follow the configuration unit
specification (sections Commit and Coefficient manager and LUT banks)."""

import cocotb

from cfg_model import CfgModel
from tb_cfg_sched import Env

COMMIT_LUT = 3
MARKER_CLOCKS = 1500


def lut_bank_mask(env, chain):
    """Bit of the chain's dpd.lut_bank in the packed cfg."""
    model = CfgModel(env.regs, env.chains)
    snap = model.snapshot()
    flipped = dict(snap)
    flipped[model.offset("CH_DPD_CTRL", chain)] ^= env.regs["CH_DPD_CTRL"]["fields"]["LUT_BANK"]["mask"]
    return model.cfg_value(snap) ^ model.cfg_value(flipped)


def committed_bank(env, chain):
    return int(bool(int(env.dut.cfg.value) & lut_bank_mask(env, chain)))


async def import_lut(env, chain, bank):
    word = env.encode("IMP_START", target=1, chain=chain, bank=bank)
    assert await env.write("IMP_START", word) == 0, f"LUT import into bank {bank} refused"
    env.pulse(imp_done=1)
    await env.cycles(2)


async def commit_status(env):
    word = await env.read("COMMIT_STATUS")
    return (env.decode("COMMIT_STATUS", word, "REASON"), env.decode("COMMIT_STATUS", word, "CHAIN"),
            env.decode("COMMIT_STATUS", word, "PENDING"))


async def wait_marker(env):
    await env.wait_for(lambda: int(env.dut.marker.value) == 1, MARKER_CLOCKS, "marker")
    await env.cycles(1)


async def wait_idle(env):
    await env.wait_for(lambda: int(env.dut.marker.value) == 1, MARKER_CLOCKS, "marker")
    while True:
        word = await env.read("COMMIT_STATUS")
        if not env.decode("COMMIT_STATUS", word, "PENDING") and not env.decode("COMMIT_STATUS", word, "BUSY"):
            return
        await env.cycles(16)


async def commit_with_writeback(env, chain, bank, offset):
    """A commit write with a write-back of the bank at offset clocks from its access cycle;
    returns the access cycle."""
    await env.wait_for(lambda: env.apb is None, 10, "idle bus")
    req = {"write": 1, "addr": env.addr("COMMIT"), "data": 1, "phase": "setup", "done": False}
    env.apb = req
    writeback_cycle = None
    for index in range(4):
        if offset is not None and index == offset + 1:
            env.pulse(lut_bank_sel=bank << chain, lut_bank_writeback=1 << chain)
            writeback_cycle = env.cycle
        await env.tick()
    assert req["done"] and req["error"] == 0, f"commit refused (done {req['done']})"
    if offset is not None:
        assert writeback_cycle - req["cycle"] == offset, (
            f"write-back in cycle {writeback_cycle}, access cycle {req['cycle']}")
    return req["cycle"]


# Write-back in the clocks around a commit access


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def writeback_around_commit_access(dut):
    """A commit held behind a marker, with the manager's write-back of bank 0 one clock before,
    in and one clock after its access cycle: shadow, pending struct and cfg all end on bank 0.
    Without the write-back the commit keeps the shadow's bank 1."""
    env = Env(dut)
    await env.start()
    chain = env.chains - 1
    await import_lut(env, chain, 1)
    assert await env.write("CH_CTRL", 1, chain) == 0
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=0, lut_bank=1), chain) == 0
    assert await env.write("COMMIT", 1) == 0
    await wait_idle(env)
    assert committed_bank(env, chain) == 1

    for offset in (-1, 0, 1, None):
        # Software's shadow names bank 1, and commit A puts a marker in flight
        assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=0, lut_bank=1), chain) == 0
        assert await env.write("CH_OUT_GAIN", 0x4000 + (offset or 0) + 8, chain) == 0
        assert await env.write("COMMIT", 1) == 0
        await wait_marker(env)
        env.pulse(lut_bank_sel=1 << chain)

        # Commit B waits for the marker, with the write-back around its access cycle
        access = await commit_with_writeback(env, chain, 0, offset)
        assert (await commit_status(env))[2] == 1, "commit B is not pending"
        await wait_idle(env)
        want = 1 if offset is None else 0
        shadow = env.decode("CH_DPD_CTRL", await env.read("CH_DPD_CTRL", chain), "LUT_BANK")
        label = f"write-back at offset {offset} from the access cycle {access}"
        assert shadow == want, f"{label}: shadow LUT_BANK {shadow}, expected {want}"
        assert committed_bank(env, chain) == want, (
            f"{label}: cfg LUT bank {committed_bank(env, chain)} after commit B, expected {want}")
        dut._log.info(f"{label}: shadow and cfg on bank {want}")


# Bank check of a chain that starts to adapt


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def adaptation_start_needs_valid_bank(dut):
    """A commit that starts adaptation of a chain is refused with REASON 3 while its LUT_BANK is
    invalid, with the predistorter bypassed or not. A chain that already adapts ignores its
    LUT_BANK, so only the bypass-clear check applies there."""
    env = Env(dut)
    await env.start()
    chain = env.chains - 1
    adapt_on = env.encode("CH_ADAPT_CTRL", enable=1, mu=64)

    async def refused(label):
        assert await env.write("COMMIT", 1) == 1, f"{label}: commit accepted"
        status = await commit_status(env)
        assert status == (COMMIT_LUT, chain, 0), f"{label}: COMMIT_STATUS {status}"

    async def accepted(label):
        assert await env.write("COMMIT", 1) == 0, f"{label}: commit refused"
        await wait_idle(env)

    def adapting():
        return int(dut.adapt_enable.value) >> chain & 1

    # The bench made bank 0 valid, and bank 1 was never imported
    valid = env.decode("BANK_VALID", await env.read("BANK_VALID"), "LUT") >> (2 * chain) & 3
    assert valid == 1, f"BANK_VALID.LUT of chain {chain} is {valid:#x}"

    assert await env.write("CH_CTRL", 1, chain) == 0
    assert await env.write("CH_ADAPT_CTRL", adapt_on, chain) == 0
    for bypass in (1, 0):
        assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=bypass, lut_bank=1), chain) == 0
        await refused(f"adaptation started on invalid bank 1 with bypass {bypass}")
    assert not adapting()

    # A disabled chain does not adapt, and enabling it starts adaptation
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=1, lut_bank=1), chain) == 0
    assert await env.write("CH_CTRL", 0, chain) == 0
    await accepted("adaptation enable on a disabled chain")
    assert not adapting()
    assert await env.write("CH_CTRL", 1, chain) == 0
    await refused("chain enabled with adaptation on and invalid bank 1")

    # Valid bank 0 starts adaptation
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=1, lut_bank=0), chain) == 0
    await accepted("adaptation started on valid bank 0")
    assert adapting()

    # While it adapts, the field is ignored in bypass, and bypass clear still needs a valid bank
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=1, lut_bank=1), chain) == 0
    await accepted("adapting chain naming invalid bank 1 in bypass")
    assert adapting()
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=0, lut_bank=1), chain) == 0
    await refused("adapting chain with bypass clear on invalid bank 1")

    # Stopped and started again, the chain is checked again
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=1, lut_bank=0), chain) == 0
    assert await env.write("CH_ADAPT_CTRL", 0, chain) == 0
    await accepted("adaptation disabled")
    assert not adapting()
    assert await env.write("CH_DPD_CTRL", env.encode("CH_DPD_CTRL", bypass=1, lut_bank=1), chain) == 0
    assert await env.write("CH_ADAPT_CTRL", adapt_on, chain) == 0
    await refused("adaptation started again on invalid bank 1")
    await import_lut(env, chain, 1)
    await accepted("adaptation started again once bank 1 is imported")
    assert adapting()
