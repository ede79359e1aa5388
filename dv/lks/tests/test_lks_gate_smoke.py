import cocotb

import test_lks_smoke
from lks.tb import gate_access


@cocotb.test()
async def arith(dut):
    gate_access.attach(dut)
    await test_lks_smoke.arith.func(dut)
