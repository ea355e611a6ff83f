"""Seven back-to-back pulses that each fetch their own row 0, switches closer than the stage accepts."""

import cocotb

from tb_cfr_stage import miss_chain


@cocotb.test()
async def miss_chain_7(dut):
    await miss_chain(dut, 7, spacing=255, gap=0)
