import cocotb

from lks.model import lks_model as ref
from lks_case import seed_for, started, steady

PATTERNS = (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5B)


@cocotb.test()
async def every_register(dut):
    """Reset values, then each pattern written to every register and read back, with PSLVERR on
    addresses outside the map and on partial strobes. Expected values come from the model."""
    env = await started(dut, "arith", seed=seed_for(500))
    status = await env.read(ref.REG_STATUS)
    if status.rdata & 3 != ref.STATE_RESTORE:
        env.fail(f"STATUS {status.rdata:#x} during the boot restore, expected state restore")
    await env.running()
    await env.check_registers()
    for addr in sorted(ref.REGISTER_MAP):
        if addr == ref.REG_CTRL:
            continue          # FORCE is tested on its own, IO_EN with the window
        for pattern in PATTERNS:
            await env.write(addr, pattern)
            await env.read_checked(addr)
        await env.write(addr, ref.REGISTER_MAP[addr][2] or 0)
    await env.write(ref.REG_CTRL, 2)
    await env.read_checked(ref.REG_CTRL)
    await env.write(ref.REG_CTRL, 0)
    for addr in (0x04C, 0x050, 0x100, 0xFFC, 0x002):
        await env.write(addr, 0xFFFFFFFF)
        await env.read(addr)
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await env.write(ref.REG_IRQ_ENABLE, 0xF, strobe)
        await env.write(ref.REG_RETRY_LIMIT, 0x7, strobe)
    await env.check_registers()
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()


@cocotb.test()
async def events_and_interrupt(dut):
    """IRQ_STATUS and irq_o: a rollback event with ROLLBACK enabled raises irq_o, a write of 1
    clears the bit, and counters clear on any write."""
    seed = seed_for(510)
    env = await started(dut, "store_copy", seed=seed, timing=steady(seed), latency=(0, 1))
    await env.write(ref.REG_IRQ_ENABLE, 0xF)
    await env.running()
    await env.cycles(100)
    await env.force()
    await env.until(lambda: int(dut.irq_o.value), 10, "irq_o")
    await env.check_registers()
    await env.write(ref.REG_IRQ_STATUS, ref.IRQ_ROLLBACK)
    await env.write(ref.REG_CNT_ROLLBACK, 0x1234)
    await env.cycles(2)
    if int(dut.irq_o.value):
        env.fail("irq_o high after IRQ_STATUS was cleared")
    await env.check_registers()
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()
