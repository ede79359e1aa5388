import random

import cocotb

from lks.model import lks_model as ref
from lks_case import seed_for, stalling, started

FETCH, DATA, RETIRE = ref.SRC_FETCH, ref.SRC_DATA, ref.SRC_RETIRE


async def finish(env):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()


# UPSETS IN ONE CORE

@cocotb.test()
@cocotb.parametrize(side=("main", "shadow"), register=(27, 8, 2))
async def core_register_upset(dut, side, register):
    seed = seed_for(10 + register + (side == "shadow"))
    env = await started(dut, "mem_widths", seed=seed, timing=stalling(seed), latency=(0, 2))
    await env.running()
    await env.cycles(random.Random(seed).randint(100, 400))
    # an upset that no later instruction reads stays in the core and is never compared
    env.latent_upsets = True
    getattr(env, side).core.flip_gpr(register, random.Random(seed).randrange(32))
    await finish(env)
    env.dut._log.info(f"x{register} upset in the {side} core: {len(env.model.rollbacks())} rollbacks")


@cocotb.test()
@cocotb.parametrize(side=("main", "shadow"), bit=(2, 6, 31))
async def core_pc_upset(dut, side, bit):
    seed = seed_for(20 + bit + (side == "shadow"))
    env = await started(dut, "branches", seed=seed, timing=stalling(seed), latency=(0, 3))
    await env.running()
    await env.cycles(random.Random(seed).randint(100, 400))
    env.latent_upsets = True
    getattr(env, side).core.flip_pc(bit)
    await finish(env)
    if not env.model.rollbacks():
        env.fail(f"a pc upset in the {side} core caused no rollback")


# ONE CORE OUTPUT CORRUPTED FOR ONE CYCLE

GROUPS = {
    "fetch": ("ireq_addr", 0x40, lambda o: o.ireq_valid, FETCH),
    "load_address": ("dreq_addr", 0x10, lambda o: o.dreq_valid and not o.dreq_we, DATA),
    "store_data": ("dreq_wdata", 0x100, lambda o: o.dreq_valid and o.dreq_we, DATA),
    "store_strobe": ("dreq_be", 0x1, lambda o: o.dreq_valid and o.dreq_we, DATA),
    "rd_value": ("rt_rd_val", 0x8000, lambda o: o.rt_valid and o.rt_rd_we, RETIRE),
    "npc": ("rt_npc", 0x4, lambda o: o.rt_valid, RETIRE),
    "store_flag": ("rt_store", 1, lambda o: o.rt_valid and o.rt_store, RETIRE),
}


@cocotb.test()
@cocotb.parametrize(side=("main", "shadow"), group=tuple(GROUPS))
async def output_corrupted(dut, side, group):
    name, mask, valid, code = GROUPS[group]
    seed = seed_for(30 + list(GROUPS).index(group) * 2 + (side == "shadow"))
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 2))
    await env.running()
    start = env.cycle + random.Random(seed).randint(50, 300)
    record = env.corrupt(side, name, mask, lambda cycle, outputs, restart: cycle >= start and not restart
                         and valid(outputs))
    await finish(env)
    flags = env.model.flags
    if not flags or flags[0].code != code:
        env.fail(f"{group} corrupted in the {side} core at cycle {record['cycle']}: sources "
                 f"{[(flag.cycle, flag.code) for flag in flags]}, expected code {code} first")
    latency = ref.DELAY + 2 if side == "main" else 2
    if flags[0].cycle != record["cycle"] + latency:
        env.fail(f"{group} corrupted in cycle {record['cycle']} flagged in cycle {flags[0].cycle}, "
                 f"expected {record['cycle'] + latency}")


# FORCED MISMATCH

@cocotb.test()
async def forced_mismatch(dut):
    seed = seed_for(50)
    env = await started(dut, "muldiv", seed=seed, timing=stalling(seed), latency=(0, 1))
    # while the boot restore runs the controller is not running, so this is ignored
    await env.force()
    await env.running()
    await env.cycles(200)
    await env.force()
    await finish(env)
    codes = [flag.code for flag in env.model.flags]
    if codes != [ref.SRC_FORCED]:
        env.fail(f"rollback sources {codes}, expected one forced mismatch")


# A MISMATCH IN EACH RECOVERY STEP

async def forced_rollback(env, latency=None):
    if latency is not None:
        env.ram.set_traffic(latency=latency)
    count = len(env.model.flags)
    await env.force()
    await env.until(lambda: len(env.model.flags) > count, 10, "the forced mismatch")
    return env.model.flags[-1].cycle


def resume_now(env):
    return lambda cycle, outputs, restart: restart and int(env.dut.main_rs_resume_o.value)


@cocotb.test()
@cocotb.parametrize(step=("drain", "restore", "resume"))
async def mismatch_in_recovery(dut, step):
    seed = seed_for(60 + len(step))
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 1))
    await env.running()
    await env.cycles(300)
    if step == "drain":
        flagged = await forced_rollback(env, latency=(30, 30))
        record = env.corrupt("main", "rt_valid", 1, lambda cycle, outputs, restart: cycle >= flagged + 1 and restart)
        await env.until(lambda: record["cycle"] is not None, 5, "the corruption")
        await env.cycles(8)
        if env.monitor.idle():
            env.fail("no read outstanding in the drain when the second mismatch was flagged")
        env.ram.set_traffic(latency=(0, 1))
    elif step == "restore":
        flagged = await forced_rollback(env)
        record = env.corrupt("main", "rt_valid", 1, lambda cycle, outputs, restart: cycle >= flagged + 20 and restart)
    else:
        await forced_rollback(env)
        record = env.corrupt("main", "rt_valid", 1, resume_now(env))
    await finish(env)
    rollbacks = env.model.rollbacks()
    if len(rollbacks) != 2 or rollbacks[1].code != RETIRE:
        env.fail(f"rollbacks {[(flag.cycle, flag.code) for flag in rollbacks]}, expected the forced one and "
                 f"a retirement mismatch from the {step} step")


# RETRY LIMIT

@cocotb.test()
@cocotb.parametrize(limit=(3, 1, 0))
async def retry_limit(dut, limit):
    seed = seed_for(70 + limit)
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 2))
    if limit != ref.RETRY_LIMIT_RESET:
        await env.write(ref.REG_RETRY_LIMIT, limit)
    await env.running()
    await env.cycles(300)
    # the forced mismatch, then a retirement mismatch presented in each resume cycle
    await forced_rollback(env)
    for _ in range(limit):
        record = env.corrupt("main", "rt_valid", 1, resume_now(env))
        await env.until(lambda: record["cycle"] is not None, 200, "the next resume")
    await env.until(lambda: env.model.fatal is not None, 20, "the fatal error")
    await env.cycles(50)
    if env.model.fatal != ref.FATAL_RETRY or len(env.model.rollbacks()) != limit:
        env.fail(f"fatal {env.model.fatal} after {len(env.model.rollbacks())} rollbacks, expected the retry "
                 f"limit after {limit}")
    if not int(dut.fatal_o.value) or not int(dut.main_rs_restart_o.value):
        env.fail("fatal_o or rs_restart_o low after the retry limit")
    env.check_store_prefix()
    await env.check_registers()
