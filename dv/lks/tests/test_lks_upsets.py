import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from lks.model import lks_model as ref
from lks.tb import access
from lks.tb.env import INPUT_PORTS
from lks_case import seed_for, stalling, started

# words no program here writes after its start: gp, tp, mscratch
QUIET_WORDS = (2, 3, ref.GPR_WORDS + 3)


async def after_edge(env):
    await RisingEdge(env.dut.clk_i)
    await Timer(1, unit="ps")


async def finish(env, skip=()):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers(skip=skip)


async def watch(env, name, limit):
    """Cycle in which the named unit signal of the top is first high."""
    signal = getattr(env.dut, name)
    for _ in range(limit):
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        if int(signal.value):
            return env.cycle + 1
    return None


async def fatal_after(env, cause, detector, limit=400):
    """Waits for the detection signal and the fatal error; returns (detected, raised) cycles,
    the raised cycle being the one before fatal_o rises."""
    env.allowed_fatal.add(cause)
    detected = await watch(env, detector, limit)
    if detected is None:
        env.fail(f"{detector} never rose")
    await env.until(lambda: env.fatal_seen is not None, 40, "fatal_o")
    await env.cycles(20)
    info = await env.read(ref.REG_FATAL_INFO)
    if info.rdata != cause:
        env.fail(f"FATAL_INFO {info.rdata}, expected {cause}")
    return detected, env.fatal_seen - 1


# GOLDEN STATE

@cocotb.test()
@cocotb.parametrize(word=QUIET_WORDS)
async def golden_single_bit(dut, word):
    seed = seed_for(300 + word)
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 2))
    await env.running()
    await env.cycles(200)
    await after_edge(env)
    bit = random.Random(seed).randrange(access.GOLDEN_BITS)
    access.flip(access.golden_word(dut, word), bit)
    await env.cycles(100)
    value, status = access.secded_decode(access.peek(access.golden_word(dut, word)), 32)
    if status != "ok":
        env.fail(f"golden word {word} still {status} 100 cycles after a flip of bit {bit}")
    env.model.corrected()
    await finish(env)


@cocotb.test()
@cocotb.parametrize(word=(0, 9, ref.WORD_NPC))
async def golden_single_bit_restored(dut, word):
    """A flipped golden word read by a restore before the scrub reaches it."""
    seed = seed_for(310 + word)
    env = await started(dut, "muldiv", seed=seed, timing=stalling(seed), latency=(0, 2))
    await env.running()
    await env.cycles(200)
    await env.force()
    await after_edge(env)
    access.flip(access.golden_word(dut, word), random.Random(seed).randrange(access.GOLDEN_BITS))
    await env.run_to_finish()
    env.check_program()
    # the restore read corrects on the way and the scrub may count it later, or not at all
    await env.check_registers(skip=(ref.REG_CNT_CORRECTED, ref.REG_IRQ_STATUS))


@cocotb.test()
@cocotb.parametrize(word=QUIET_WORDS)
async def golden_double_bit(dut, word):
    seed = seed_for(320 + word)
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 2))
    await env.running()
    await env.cycles(150)
    await after_edge(env)
    first, second = random.Random(seed).sample(range(access.GOLDEN_BITS), 2)
    access.flip(access.golden_word(dut, word), first, second)
    detected, raised = await fatal_after(env, ref.FATAL_GOLDEN, "ckpt_ue")
    dut._log.info(f"golden word {word}: double-bit error found in cycle {detected}, fatal error raised "
                  f"{raised - detected} cycles later")
    if raised - detected > 8:
        env.fail(f"fatal error raised {raised - detected} cycles after the double-bit word was found")
    env.check_store_prefix()
    await env.check_registers()


# STORE BUFFER

async def full_buffer(env):
    """Holds AW until every store-buffer entry is in use."""
    env.ram.hold("aw")
    for _ in range(200):
        status = await env.read(ref.REG_STATUS)
        if status.rdata >> 8 & 0xF == 8:
            return
    env.fail("the store buffer never filled with AW held")


@cocotb.test()
@cocotb.parametrize(field=("data", "addr"))
async def stb_single_bit(dut, field):
    seed = seed_for(330 + len(field))
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 1))
    await env.running()
    await env.cycles(60)
    await full_buffer(env)
    await after_edge(env)
    draw = random.Random(seed)
    width = access.STB_DATA_BITS if field == "data" else access.STB_ADDR_BITS
    for entry in range(8):
        handle = access.stb_data(dut, entry) if field == "data" else access.stb_addr(dut, entry)
        access.flip(handle, draw.randrange(width))
    await env.cycles(30)
    env.ram.hold("aw", False)
    # every entry is in use, so each word is corrected exactly once, by the scrub or the send
    env.model.corrected(8)
    await finish(env)


@cocotb.test()
@cocotb.parametrize(field=("data", "addr"))
async def stb_double_bit(dut, field):
    seed = seed_for(340 + len(field))
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 1))
    await env.running()
    await env.cycles(60)
    await full_buffer(env)
    await after_edge(env)
    width = access.STB_DATA_BITS if field == "data" else access.STB_ADDR_BITS
    entry = random.Random(seed).randrange(8)
    handle = access.stb_data(dut, entry) if field == "data" else access.stb_addr(dut, entry)
    access.flip(handle, *random.Random(seed).sample(range(width), 2))
    env.ram.hold("aw", False)
    detected, raised = await fatal_after(env, ref.FATAL_STB, "stb_ue")
    dut._log.info(f"store-buffer {field} word {entry}: double-bit error found in cycle {detected}, fatal "
                  f"error raised {raised - detected} cycles later")
    if raised - detected > 8:
        env.fail(f"fatal error raised {raised - detected} cycles after the double-bit word was found")
    env.check_store_prefix()
    await env.check_registers()


# ONE COPY OF VOTED STATE

@cocotb.test()
@cocotb.parametrize(name=tuple(access.VOTED), copy=(0, 2))
async def voted_copy_upset(dut, name, copy):
    seed = seed_for(350 + len(name) * 3 + copy)
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 3), pause_rate=0.3)
    await env.running()
    draw = random.Random(seed)
    for _ in range(6):
        await env.cycles(draw.randint(40, 200))
        await after_edge(env)
        handle = access.voted_copy(dut, name, copy)
        bit = draw.randrange(len(handle))
        access.flip(handle, bit)
        await after_edge(env)
        copies = [access.peek(access.voted_copy(dut, name, index)) for index in range(3)]
        if len(set(copies)) != 1:
            env.fail(f"cycle {env.cycle}: bit {bit} of copy {copy} of {name} flipped after the previous edge, "
                     f"and the copies still differ after this one: {[hex(value) for value in copies]}")
    await finish(env)
    if env.model.flags:
        env.fail(f"a single upset copy of {name} caused rollback sources {env.model.flags[:3]}")


VOTED_GROUPS = {   # name -> (test-access scope, program, I/O window on)
    "pend": ("u_ckpt.u_pend", "muldiv", False),
    "event": ("u_cmp.u_event", "store_copy", False),
    "io": ("u_regs.u_io", "io_traffic", True),
}
AXI_OUTPUTS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awprot", "awvalid", "wdata", "wstrb", "wlast",
               "wvalid", "bready", "arid", "araddr", "arlen", "arsize", "arburst", "arprot", "arvalid", "rready")


def output_ports(dut):
    names = ["irq_o", "fatal_o", "s_apb_pready", "s_apb_prdata", "s_apb_pslverr"]
    names += [f"m_axi_{name}" for name in AXI_OUTPUTS]
    for prefix in ("main", "shadow"):
        names += [f"{prefix}_{port}" for port in ("rst_no", "io_en_o", "io_base_o", "io_mask_o")]
        names += [f"{prefix}_{port}" for port in INPUT_PORTS.values()]
    return {name: getattr(dut, name) for name in names}


def port_values(ports):
    return {name: str(handle.value) for name, handle in ports.items()}


def group_copy(dut, scope, copy):
    return access._path(dut, f"{scope}.g_copy[{copy}].copy_q")


@cocotb.test()
@cocotb.parametrize(name=tuple(VOTED_GROUPS))
async def voted_group_upset(dut, name):
    """One bit of one copy of the minstret hold count, the compare's output or the I/O window
    registers flipped in the second half of a drawn cycle, eight times through a program: the
    top's outputs do not move when the copy flips, the copies agree again after the next edge,
    and the run ends with no rollback source, the reference's stores and state."""
    scope, program, io = VOTED_GROUPS[name]
    seed = seed_for(380 + list(VOTED_GROUPS).index(name))
    env = await started(dut, program, seed=seed, io=io, timing=stalling(seed), latency=(0, 2), pause_rate=0.2)
    env.golden_every_cycle = True
    await env.running()
    ports = output_ports(dut)
    draw = random.Random(f"group-{seed}")
    upsets = []
    for _ in range(8):
        await env.cycles(draw.randint(10, 90))
        if env.finished is not None:
            break
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        copy = draw.randrange(3)
        handle = group_copy(dut, scope, copy)
        bit = draw.randrange(len(handle))
        before = port_values(ports)
        access.flip(handle, bit)
        await Timer(1, unit="ps")
        after = port_values(ports)
        cycle = env.cycle + 1
        upsets.append((cycle, copy, bit))
        moved = {port: (before[port], after[port]) for port in before if before[port] != after[port]}
        if moved:
            env.fail(f"cycle {cycle}: bit {bit} of copy {copy} of {scope} flipped, and outputs moved "
                     f"(before, after): {moved}")
        await after_edge(env)
        copies = [access.peek(group_copy(dut, scope, index)) for index in range(3)]
        if len(set(copies)) != 1:
            env.fail(f"cycle {cycle}: bit {bit} of copy {copy} of {scope} flipped, and the copies still differ "
                     f"after the next edge: {[hex(value) for value in copies]}")
    dut._log.info(f"{scope}: upsets (cycle, copy, bit) {upsets}")
    if len(upsets) < 6:
        env.fail(f"only {len(upsets)} upsets of {scope} made before the program finished")
    await finish(env)
    if env.model.flags or env.model.fatal is not None:
        env.fail(f"single upset copies of {scope} {upsets} caused rollback sources "
                 f"{[(flag.cycle, flag.code) for flag in env.model.flags]}, fatal {env.model.fatal}")
    if io:
        reference = env.isa_reference()
        if env.ram.io.reads != reference.device.reads:
            env.fail(f"device reads {env.ram.io.reads[:6]}..., the program's {reference.device.reads[:6]}...")


# ONE VOTED REGISTER IN CONSECUTIVE CYCLES

REPEATED = {   # name -> copy handle
    "rec": lambda dut, copy: access.voted_copy(dut, "rec", copy),
    "event": lambda dut, copy: group_copy(dut, VOTED_GROUPS["event"][0], copy),
}
# One row per run of flips in consecutive cycles: how each flip after the first is drawn from
# the one before it (the same copy and bit, the same copy and another bit, another copy).
REPEATED_RUNS = (
    ("same",),
    ("bit",),
    ("copy",),
    ("same", "copy", "bit"),
    ("copy", "bit", "same", "copy"),
    ("bit", "copy"),
)


def following_flip(draw, width, copy, bit, follow):
    if follow == "same":
        return copy, bit
    if follow == "bit":
        return copy, draw.choice([other for other in range(width) if other != bit])
    return draw.choice([other for other in range(3) if other != copy]), draw.randrange(width)


@cocotb.test()
@cocotb.parametrize(name=tuple(REPEATED))
async def voted_upset_in_consecutive_cycles(dut, name):
    """One bit of one copy of the recovery state or the compare's output flipped just after an
    edge, and again after each of the next one to four edges: the copies agree after every edge,
    and the run ends with no rollback source, the reference's stores and state."""
    copy_handle = REPEATED[name]
    seed = seed_for(390 + list(REPEATED).index(name))
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 2), pause_rate=0.2)
    await env.running()
    draw = random.Random(f"consecutive-{seed}")
    width = len(copy_handle(dut, 0))
    runs = []
    for follows in REPEATED_RUNS:
        await env.cycles(draw.randint(30, 250))
        if env.finished is not None:
            break
        await after_edge(env)
        copy, bit = draw.randrange(3), draw.randrange(width)
        run = []

        # The golden words are compared in every cycle only around each run, because comparing
        # them through the whole program makes the test three times as long.
        env.golden_every_cycle = True
        for follow in (None,) + follows:
            if follow is not None:
                copy, bit = following_flip(draw, width, copy, bit, follow)
            cycle = env.cycle + 1
            access.flip(copy_handle(dut, copy), bit)
            run.append((cycle, copy, bit))
            await after_edge(env)
            copies = [access.peek(copy_handle(dut, index)) for index in range(3)]
            if len(set(copies)) != 1:
                env.fail(f"cycle {cycle}: bit {bit} of copy {copy} of {name} flipped after the flips {run[:-1]}, "
                         f"and the copies still differ after the next edge: {[hex(value) for value in copies]}")
        runs.append(run)
        await env.cycles(8)
        env.golden_every_cycle = False
    dut._log.info(f"{name}: runs of upsets (cycle, copy, bit) {runs}")
    if len(runs) < len(REPEATED_RUNS):
        env.fail(f"only {len(runs)} of {len(REPEATED_RUNS)} runs of upsets of {name} made before the program "
                 f"finished")
    await finish(env)
    if env.model.flags or env.model.fatal is not None:
        env.fail(f"upsets of {name} in consecutive cycles {runs} caused rollback sources "
                 f"{[(flag.cycle, flag.code) for flag in env.model.flags]}, fatal {env.model.fatal}")


async def held_with(env, channel, condition, limit=3000):
    env.ram.hold(channel)
    for _ in range(limit):
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        if condition():
            return
        await Timer(1, unit="ps")
        env.ram.hold(channel, False)
        await RisingEdge(env.dut.clk_i)
        env.ram.hold(channel)
    env.fail(f"no {channel.upper()} payload to upset within {limit} cycles")


@cocotb.test()
@cocotb.parametrize(copy=(0, 1, 2))
async def w_payload_upset_under_backpressure(dut, copy):
    """The W data of a committed store upset in one copy while WREADY is low."""
    seed = seed_for(360 + copy)
    env = await started(dut, "store_copy", seed=seed, timing=stalling(seed), latency=(0, 1))
    await env.running()
    await env.cycles(100)
    await held_with(env, "w", lambda: int(env.dut.m_axi_wvalid.value))
    await Timer(1, unit="ps")
    handle = access.voted_copy(dut, "w", copy)
    bits = random.Random(seed).sample(range(len(handle)), 3)
    for bit in bits:
        access.flip(handle, bit)
        await after_edge(env)
    await env.cycles(5)
    env.ram.hold("w", False)
    await finish(env)


@cocotb.test()
@cocotb.parametrize(copy=(0, 2))
async def ar_payload_upset_io_read(dut, copy):
    """The ARADDR of an I/O read upset in one copy while ARREADY is low: the device must see
    each read once, at its own address."""
    seed = seed_for(370 + copy)
    env = await started(dut, "io_traffic", seed=seed, io=True, timing=stalling(seed), latency=(0, 1))
    await env.running()
    await env.cycles(80)
    window = env.ram.window
    await held_with(env, "ar", lambda: int(env.dut.m_axi_arvalid.value)
                    and window.contains(int(env.dut.m_axi_araddr.value)))
    await Timer(1, unit="ps")
    handle = access.voted_copy(dut, "ar", copy)
    for bit in random.Random(seed).sample(range(len(handle)), 3):
        access.flip(handle, bit)
        await after_edge(env)
    env.ram.hold("ar", False)
    await finish(env)
    reference = env.isa_reference()
    if env.ram.io.reads != reference.device.reads:
        env.fail(f"device reads {env.ram.io.reads[:6]}..., the program's {reference.device.reads[:6]}...")
