import cocotb

import test_top_smoke
from tb import gate_access


@cocotb.test()
async def smoke(dut):
    gate_access.attach(dut)
    await test_top_smoke.smoke.func(dut)
