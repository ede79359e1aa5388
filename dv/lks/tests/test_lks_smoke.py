import cocotb

from lks_case import run_case, seed_for


@cocotb.test()
async def arith(dut):
    env = await run_case(dut, "arith", seed=seed_for(1))
    if env.model.flags:
        env.fail(f"rollbacks with no upset: {env.model.flags}")
