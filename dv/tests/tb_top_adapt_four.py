"""Four chains adapting through the one observation path while export saturates the capture memory."""

import cocotb

from dfe_env import DfeTestError, expect
from mtp_model.coef import Cause, End
from tb_top_adapt_env import AdaptBench

HOST_BASE = 0x1_0000_0000
EXPORT_BYTES = 2 * 2048 * 4
EXP_DONE = 1 << 10
EXP_ERROR = 1 << 11
ENDS_WANTED = 5
MAX_CLOCKS = 6_000_000
POLL = 1024


async def export_once(bench, slot, address):
    dfe = bench.dfe
    await dfe.write("IRQ_STATUS", EXP_DONE | EXP_ERROR)
    await dfe.write("EXP_ADDR_LO", address & 0xFFFFFFFF)
    await dfe.write("EXP_ADDR_HI", address >> 32)
    await dfe.write("EXP_START", bench.regs["EXP_START"].encode(slot=slot, ref=1, fb=1))
    for _ in range(4000):
        raw = await dfe.read("IRQ_RAW")
        if raw & (EXP_DONE | EXP_ERROR):
            expect(raw & EXP_DONE and not raw & EXP_ERROR, f"export ended with IRQ_RAW {raw:#x}")
            return
        await bench.harness.wait_cycles(64)
    raise DfeTestError("an export did not end")


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def four_chains_round_robin_under_export(dut):
    """Every chain is served in round robin and no capture is lost while exports run back to back."""
    bench = AdaptBench(dut, seed=60)
    chains = tuple(range(bench.dfe.chains))
    await bench.start(chains=chains, adapt=False, keep_axi=True)
    dfe = bench.dfe
    log = dut._log.info
    harness = bench.harness

    # One software capture of chain 0, held for the exports
    await dfe.write("CAP_START", bench.regs["CAP_START"].encode(chain=0))
    for _ in range(200):
        status = await dfe.read("CAP_STATUS")
        if not bench.field(status, "CAP_STATUS", "BUSY"):
            break
        await harness.wait_cycles(256)
    slot = bench.field(status, "CAP_STATUS", "SLOT")
    expect(bench.field(status, "CAP_STATUS", "DONE") and not bench.field(status, "CAP_STATUS", "FAIL"),
           f"the held capture failed (CAP_STATUS {status:#x})")
    await export_once(bench, slot, HOST_BASE)
    first = harness.axi.read_bytes(HOST_BASE, EXPORT_BYTES)

    # Adaptation on every chain, due at once
    for chain in chains:
        await bench.write_adapt(chain, enable=True, interval=1)
    await dfe.commit()
    order, ends = [], {chain: [] for chain in chains}
    seen = {chain: bench.jobs_seen[chain] for chain in chains}
    exports, waited = 0, 0
    address = HOST_BASE + 0x10_0000
    while len(order) < ENDS_WANTED:
        await export_once(bench, slot, address)
        exports += 1
        got = harness.axi.read_bytes(address, EXPORT_BYTES)
        expect(got == first, f"export {exports} of the held slot differs from the first one")
        for chain in chains:
            jobs = bench.field(await dfe.read("CH_ADAPT_COUNT", chain), "CH_ADAPT_COUNT", "JOBS")
            for _ in range((jobs - seen[chain]) & 0xFFFF):
                order.append(chain)
                status = await bench.status(chain)
                ends[chain].append((End(status["end"]), Cause(status["cause"])))
            seen[chain] = jobs
        waited = harness.cycle()
        if waited > MAX_CLOCKS:
            raise DfeTestError(f"after {waited} clocks the job ends per chain are {ends}")
    log(f"{exports} exports of the held slot, all equal; job order {order}; ends {ends}")
    for chain in chains:
        for end, cause in ends[chain]:
            expect(not (end == End.REJECT and cause in (Cause.CAPTURE, Cause.CONFIDENCE, Cause.DELAY_STEP)),
                   f"chain {chain}: a job failed its capture or alignment under export load ({end.name} {cause.name})")
    for index in range(len(chains), len(order)):
        window = order[index - len(chains) : index]
        expect(sorted(window) == list(chains), f"job order {order} is not round robin")
    await bench.finish()
