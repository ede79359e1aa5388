import random

import cocotb
from cocotb.triggers import RisingEdge, Timer

from lks.model import lks_model as ref
from lks.tb import access
from lks.tb.env import LksEnv
from lks.tb.stream import StreamCore
from lks_case import seed_for, started, steady

WINDOW = 200


def figure(dut, name, value, target):
    dut._log.info(f"TARGET {name}: {value} (target {target})")


async def stream_env(dut, salt, **stream):
    env = LksEnv(dut, seed=seed_for(salt), latency=(0, 0), stall_cycles=10**6, direct_ram=True,
                 core_factory=lambda: StreamCore(**stream))
    await env.start()
    await env.running()
    return env


def ram_answer(env):
    """Cycles from each AR handshake to its R handshake, as the RAM gave them."""
    gaps = {read.r_cycle - read.cycle for read in env.monitor.reads if read.r_cycle is not None}
    return min(gaps), max(gaps)


# LATENCY OF ONE READ

@cocotb.test()
@cocotb.parametrize(port=("fetch", "load"))
async def read_latency(dut, port):
    env = await stream_env(dut, 800 + len(port), **{port: True})
    tracker = env.track_fetch_port() if port == "fetch" else env.track_data_port()
    await env.cycles(WINDOW)
    reads = [read for read in env.monitor.reads if read.id == (0 if port == "fetch" else 1)]
    done = [access for access in tracker.accesses if access.response is not None]
    ar_after = {read.cycle - access.accepted for read, access in zip(reads, done)}
    rsp_after = {access.response - read.r_cycle for read, access in zip(reads, done)}
    figure(dut, f"{port} AR after acceptance", sorted(ar_after), "1")
    figure(dut, f"{port} response after R", sorted(rsp_after), "1")
    figure(dut, "RAM answer after AR", ram_answer(env), "1")
    if ar_after != {1} or rsp_after != {1}:
        env.fail(f"{port}: AR {sorted(ar_after)} cycles after acceptance, response {sorted(rsp_after)} after R")


@cocotb.test()
async def forwarded_load_latency(dut):
    env = await stream_env(dut, 810, store=True, forward=True)
    tracker = env.track_data_port()
    await env.cycles(WINDOW)
    loads = [access for access in tracker.accesses if not access.store and access.response is not None]
    after = {access.response - access.accepted for access in loads}
    figure(dut, "forwarded load response after acceptance", sorted(after), "2")
    if not loads or after != {2}:
        env.fail(f"forwarded loads answered {sorted(after)} cycles after acceptance")


# THROUGHPUT WITH A RAM ANSWERING IN THE CYCLE AFTER AR

@cocotb.test()
@cocotb.parametrize(streams=("fetch", "load", "fetch+load"))
async def port_throughput(dut, streams):
    kinds = streams.split("+")
    env = await stream_env(dut, 820 + len(streams), **{kind: True for kind in kinds})
    trackers = {kind: env.track_fetch_port() if kind == "fetch" else env.track_data_port() for kind in kinds}
    await env.cycles(50)
    start = env.cycle
    ar_before = len(env.monitor.reads)
    await env.cycles(WINDOW)
    end = env.cycle
    ar_rate = (len(env.monitor.reads) - ar_before) / (end - start)
    for kind, tracker in trackers.items():
        accepted = sum(1 for access in tracker.accesses if start < access.accepted <= end)
        figure(dut, f"{kind} requests a cycle ({streams})", f"{accepted / (end - start):.3f}",
               "1" if len(kinds) == 1 else "-")
        if len(kinds) == 1 and accepted != end - start:
            env.fail(f"{kind} stream alone: {accepted} requests in {end - start} cycles")
    figure(dut, f"AR handshakes a cycle ({streams})", f"{ar_rate:.3f}", "1")
    figure(dut, "RAM answer after AR", ram_answer(env), "1")
    if ar_rate < 1.0:
        env.fail(f"{streams}: AR busy in {ar_rate:.3f} of the cycles")


@cocotb.test()
async def store_acceptance(dut):
    env = await stream_env(dut, 830, store=True)
    tracker = env.track_data_port()
    env.ram.hold("aw")
    await env.cycles(40)
    cycles = sorted(access.accepted for access in tracker.accesses if access.store)
    first = cycles[:8]
    figure(dut, "stores accepted back to back before the buffer is full",
           len(first) if first == list(range(first[0], first[0] + len(first))) else 0, "8")
    if len(cycles) != 8 or first != list(range(first[0], first[0] + 8)):
        env.fail(f"stores accepted in cycles {cycles} with AW held, expected 8 in a row")
    env.ram.hold("aw", False)
    await env.cycles(40)


# DETECTION AND RECOVERY

@cocotb.test()
@cocotb.parametrize(group=("ireq_addr", "dreq_addr", "rt_rd_val"))
async def detection_latency(dut, group):
    seed = seed_for(840 + len(group))
    env = await started(dut, "store_copy", seed=seed, timing=steady(seed), latency=(0, 1))
    await env.running()
    start = env.cycle + 100
    valid = {"ireq_addr": "ireq_valid", "dreq_addr": "dreq_valid", "rt_rd_val": "rt_rd_we"}[group]
    record = env.corrupt("main", group, 0x40, lambda cycle, outputs, restart: cycle >= start and not restart
                         and getattr(outputs, valid) and (group != "rt_rd_val" or outputs.rt_valid))
    await env.until(lambda: record["cycle"] is not None, 2000, "the corruption")
    presented = record["cycle"]
    await env.until(lambda: env.restart_started is not None, 20, "the restart")
    flagged = env.restart_started - 1
    figure(dut, f"detection after the main core's output ({group})", flagged - presented, "D + 2 = 4")
    if flagged - presented != ref.DELAY + 2:
        env.fail(f"{group} presented in cycle {presented}, flagged in cycle {flagged}")
    await env.run_to_finish()
    env.check_program()


@cocotb.test()
async def recovery_time(dut):
    """Rollbacks forced at random points with the RAM answering within 8 cycles, under
    backpressure: from the flagged mismatch to the main core's first fetch after the restore."""
    seed = seed_for(850)
    env = await started(dut, "store_copy", seed=seed, timing=steady(seed), latency=(0, 7), pause_rate=0.2)
    await env.running()
    draw = random.Random(seed)
    spans = []
    for _ in range(8):
        await env.cycles(draw.randint(30, 300))
        count = len(env.model.flags)
        await env.force()
        await env.until(lambda: len(env.model.flags) > count, 10, "the forced mismatch")
        flagged = env.model.flags[-1].cycle
        first = []

        def hook(cycle):
            if not first and env.resumes and env.resumes[-1] > flagged and env.main.driven.ireq_valid:
                first.append(cycle)
        env.edge_hooks.append(hook)
        await env.until(lambda: first, 200, "the first fetch after the restore")
        env.edge_hooks.remove(hook)
        spans.append(first[0] - flagged)
    figure(dut, "mismatch flagged to the first fetch after the restore", f"max {max(spans)} of {sorted(spans)}",
           "at most 64")
    if max(spans) > 64:
        env.fail(f"recovery took {max(spans)} cycles")
    await env.run_to_finish()
    env.check_program()


@cocotb.test()
@cocotb.parametrize(where=("golden", "stb"))
async def double_bit_to_fatal(dut, where):
    seed = seed_for(860 + len(where))
    env = await started(dut, "store_copy", seed=seed, timing=steady(seed), latency=(0, 1))
    await env.running()
    await env.cycles(60)
    if where == "stb":
        env.ram.hold("aw")
        await env.until(lambda: env.model.committed and len(env.model.committed) > len(env.monitor.stores),
                        500, "a committed store waiting for AW")
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ps")
    if where == "golden":
        handle = access.golden_word(dut, 2)
        access.flip(handle, 3, 17)
        env.allowed_fatal.add(ref.FATAL_GOLDEN)
    else:
        for entry in range(8):
            access.flip(access.stb_data(dut, entry), 1, 30)
        env.allowed_fatal.add(ref.FATAL_STB)
        env.ram.hold("aw", False)
    detector = getattr(dut, "ckpt_ue" if where == "golden" else "stb_ue")
    detected = None
    for _ in range(200):
        await RisingEdge(dut.clk_i)
        if detected is None and int(detector.value):
            detected = env.cycle
        if int(dut.fatal_o.value):
            break
    if detected is None or not int(dut.fatal_o.value):
        env.fail(f"double-bit {where} word: detected in {detected}, fatal_o {dut.fatal_o.value}")
    raised = env.cycle - 1
    figure(dut, f"double-bit {where} word found to fatal error", raised - detected, "at most 8")
    if raised - detected > 8:
        env.fail(f"fatal error {raised - detected} cycles after detection")
