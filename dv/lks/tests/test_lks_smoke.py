import cocotb

from lks_case import run_case, seed_for, started


@cocotb.test()
async def arith(dut):
    env = await run_case(dut, "arith", seed=seed_for(1))
    if env.model.flags:
        env.fail(f"rollbacks with no upset: {env.model.flags}")


@cocotb.test()
async def golden_every_cycle(dut):
    """The controller's golden words, decoded, equal the reference model's in every cycle: the
    golden state of cycle c + 1 includes every equal retirement event up to cycle c."""
    env = await started(dut, "arith", seed=seed_for(2))
    env.golden_every_cycle = True
    await env.run_to_finish()
    env.check_program()
