import random

import cocotb

from lks.model import lks_model as ref
from lks_case import seed_for, stalling, started

PROGRAMS = ("arith", "branches", "mem_widths", "muldiv", "store_copy", "smc_fence", "csr_ops", "io_traffic")
KINDS = ("gpr", "pc", "output", "forced")
OUTPUTS = (("ireq_addr", "ireq_valid", 0x40), ("dreq_addr", "dreq_valid", 0x20), ("dreq_wdata", "dreq_we", 0x1),
           ("rt_rd_val", "rt_rd_we", 0x80), ("rt_npc", "rt_valid", 0x8), ("rt_csr_val", "rt_csr_we", 0x2))


@cocotb.test()
@cocotb.parametrize(run=tuple(range(8)))
async def random_upsets(dut, run):
    """A program drawn from the seed under drawn latency and backpressure, with up to four upsets
    of drawn kind, core and cycle. Every run ends with the full program checks."""
    seed = seed_for(900 + run)
    draw = random.Random(f"random-{seed}")
    name = draw.choice(PROGRAMS)
    low = draw.choice((0, 1, 3))
    env = await started(dut, name, seed=seed, io=True, timing=stalling(seed), latency=(low, low + draw.randint(0, 6)),
                        pause_rate=draw.choice((0.0, 0.1, 0.3)))
    await env.running()
    events = []
    for _ in range(draw.randint(1, 4)):
        await env.cycles(draw.randint(30, 400))
        if env.finished is not None:
            break
        kind = draw.choice(KINDS)
        side = draw.choice(("main", "shadow"))
        if kind == "gpr":
            env.latent_upsets = True
            register = draw.randint(1, 31)
            getattr(env, side).core.flip_gpr(register, draw.randrange(32))
            events.append(f"{env.cycle}: x{register} of the {side} core")
        elif kind == "pc":
            env.latent_upsets = True
            getattr(env, side).core.flip_pc(draw.randrange(2, 32))
            events.append(f"{env.cycle}: pc of the {side} core")
        elif kind == "output":
            name_, valid, mask = draw.choice(OUTPUTS)
            start = env.cycle
            env.corrupt(side, name_, mask, lambda cycle, outputs, restart, start=start, valid=valid, name_=name_:
                        cycle > start and not restart and getattr(outputs, valid)
                        and (name_.startswith(("ireq", "dreq")) or outputs.rt_valid))
            events.append(f"{env.cycle}: {name_} of the {side} core")
        else:
            await env.force()
            events.append(f"{env.cycle}: forced mismatch")
    dut._log.info(f"run {run}: {name}, upsets {events}")
    await env.until(lambda: env.finished is not None or env.model.fatal is not None, 100_000,
                    "the finisher store or the fatal error")
    if env.model.fatal is not None:
        # an upset during an open I/O read ends in the fatal error by design
        if env.model.fatal != ref.FATAL_IO_LOST:
            env.fail(f"fatal cause {env.model.fatal} after {events}")
        await env.cycles(50)
        env.check_store_prefix()
        return
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()
