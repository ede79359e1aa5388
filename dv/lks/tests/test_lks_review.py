import random

import cocotb

from lks.model import lks_model as ref
from lks_case import seed_for, started, steady


async def finish(env):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()


def one_source(env, code):
    codes = [flag.code for flag in env.model.flags]
    if codes != [code]:
        env.fail(f"rollback sources {[(flag.cycle, flag.code) for flag in env.model.flags]}, expected one "
                 f"of code {code}; the old outputs still in the compare pipeline must raise no more")


# OLD OUTPUTS STILL IN THE COMPARE PIPELINE AFTER A MISMATCH

@cocotb.test()
@cocotb.parametrize(side=("main", "shadow"))
async def store_address_alone_differs(dut, side):
    """A store whose address alone differs: its entry is discarded, and its retirement, which
    compares equal a cycle later, must neither commit it nor move the golden state past it."""
    seed = seed_for(700 + (side == "shadow"))
    env = await started(dut, "store_copy", seed=seed, timing=steady(seed), latency=(0, 1))
    await env.running()
    start = env.cycle + random.Random(seed).randint(50, 250)
    record = env.corrupt(side, "dreq_addr", 0x40, lambda cycle, outputs, restart: cycle >= start
                         and not restart and outputs.dreq_valid and outputs.dreq_we)
    await finish(env)
    one_source(env, ref.SRC_DATA)
    dut._log.info(f"store address corrupted in cycle {record['cycle']}, flagged in {env.model.flags[0].cycle}")


@cocotb.test()
@cocotb.parametrize(side=("main", "shadow"))
async def wrong_rd_then_equal_retirement(dut, side):
    """A wrong rd value followed by equal retirements: the golden next pc stays before the bad
    write, which the restore and resume checks of every rollback confirm."""
    seed = seed_for(710 + (side == "shadow"))
    env = await started(dut, "arith", seed=seed, timing=steady(seed), latency=(0, 0))
    await env.running()
    start = env.cycle + random.Random(seed).randint(50, 250)
    env.corrupt(side, "rt_rd_val", 0x10, lambda cycle, outputs, restart: cycle >= start and not restart
                and outputs.rt_valid and outputs.rt_rd_we)
    await finish(env)
    one_source(env, ref.SRC_RETIRE)


# A PROGRAM READING MCYCLE RUNS WITH NO ROLLBACK

@cocotb.test()
@cocotb.parametrize(latency=(0, 3))
async def mcycle_reads_without_rollback(dut, latency):
    env = await started(dut, "frame_loop", seed=seed_for(720 + latency), latency=(0, latency))
    await finish(env)
    if env.model.flags:
        env.fail(f"rollback sources with no upset: {env.model.flags[:3]}")


# FORWARDING, PARTIAL OVERLAP AND FETCH AFTER STORE

@cocotb.test()
@cocotb.parametrize(name=("store_copy", "mem_widths", "smc_fence"))
async def forwarding_and_overlap(dut, name):
    """Loads that forward from the store buffer, narrow stores that partially overlap a later
    load, and code fetched after its store and FENCE.I. Slow B responses keep sent stores in
    the buffer. The counts are logged; store_copy must forward and read again, and smc_fence
    must fetch a word while its store is still in the buffer."""
    env = await started(dut, name, seed=seed_for(730 + len(name)), latency=(2, 6), write_latency=(10, 20))
    data = env.track_data_port()
    fetch = env.track_fetch_port()
    await finish(env)
    if env.model.flags:
        env.fail(f"rollback sources with no upset: {env.model.flags[:3]}")
    forwarded = sum(1 for load in data.loads if load.response == load.accepted + 2)
    # fetches that went on AR while a store to their word was still in the buffer
    stores = [access for access in data.accesses if access.store]
    fetched = 0
    for read in env.monitor.reads:
        if read.id != 0:
            continue
        for access, sent in zip(stores, env.monitor.stores):
            if access.addr == read.addr and access.accepted < read.cycle \
                    and (sent.b_cycle is None or sent.b_cycle >= read.cycle):
                fetched += 1
                break
    rereads = len([read for read in env.monitor.reads if read.id == 1]) - len(data.loads)
    dut._log.info(f"{name}: {len(data.loads)} loads, {forwarded} forwarded in two cycles, {rereads} reads "
                  f"sent again after a partial overlap, {fetched} fetches of a word with a store in the buffer")
    if name == "store_copy" and (not forwarded or rereads <= 0):
        env.fail(f"store_copy: {forwarded} loads forwarded and {rereads} read again, expected both")
    if name == "smc_fence" and not fetched:
        env.fail("no fetch went on AR while a store to its word was in the buffer")
