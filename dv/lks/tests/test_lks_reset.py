import random

import cocotb
from cocotb.triggers import RisingEdge

from lks.model import lks_model as ref
from lks_case import seed_for, started


@cocotb.test()
@cocotb.parametrize(when=(120, 400, 900))
async def reset_in_mid_traffic(dut, when):
    """Reset with stores and reads in flight. The stores that reached AXI before it are a prefix
    of the program's, and the program then runs again from the boot address to the same result."""
    seed = seed_for(600 + when)
    env = await started(dut, "store_copy", seed=seed, latency=(0, 4), pause_rate=0.2)
    await env.running()
    await env.cycles(when + random.Random(seed).randint(0, 40))
    if env.monitor.idle():
        await env.until(lambda: not env.monitor.idle(), 200, "traffic on AXI")
    before = env.model
    stores_before = list(env.monitor.stores)
    await env.reset(random.Random(seed).randint(1, 4))
    reference = env.isa_reference()
    keys = [store.key() for store in stores_before]
    program = [(store.addr, store.be, store.data & sum(0xFF << 8 * lane for lane in range(4)
                                                       if store.be >> lane & 1)) for store in reference.stores]
    if keys != program[:len(keys)]:
        env.fail(f"{len(keys)} stores before the reset are not a prefix of the program's")
    if keys != before.committed_stores()[:len(keys)]:
        env.fail("stores before the reset are not the committed ones in order")
    await env.running()
    await env.run_to_finish()
    env.check_program(reference)
    await env.check_registers()


@cocotb.test()
async def apb_in_first_cycle_after_reset(dut):
    """An APB read started in the first cycle after reset release is answered normally, and the
    core ports accept nothing before the boot resume."""
    env = await started(dut, "arith", seed=seed_for(610))
    await env.cycles(20)
    pending = env.apb_access(False, ref.REG_ID)
    env.reset_apb = [pending]
    await env.reset(3)
    await pending.done.wait()
    if pending.start != env.release_cycle or pending.rdata != ref.ID_VALUE or pending.slverr:
        env.fail(f"read of ID started in cycle {pending.start} (release {env.release_cycle}): "
                 f"{pending.rdata} slverr {pending.slverr}")
    await env.running()
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()
