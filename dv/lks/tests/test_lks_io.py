import cocotb
from cocotb.triggers import RisingEdge

from lks.model import lks_model as ref
from lks.tb.axi_ram import ID_DATA, IO_BASE, IO_COUNTER, IO_SCRATCH
from lks_case import seed_for, started, steady
from test_lks_findings import (A0, A1, A2, A3, DATA, LATENCY, S0, T1, Program, Step, device_reads_match, directed,
                               no_sources, record, scripted, settle)


async def finish(env):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()


def io_read_order(env):
    """Every I/O read is first offered on AR with the store buffer empty and after its data event."""
    problems = []

    def check(cycle, addr):
        monitor = env.monitor
        if env.model.entries or monitor.unanswered or len(env.model.committed) != len(monitor.stores):
            problems.append(f"cycle {cycle}: I/O read of {addr:#010x} offered with stores in the buffer")
    env.monitor.on_io_read_checks.append(check)
    return problems


@cocotb.test()
@cocotb.parametrize(traffic=("fast", "slow"))
async def io_window_traffic(dut, traffic):
    options = {"latency": (0, 0)} if traffic == "fast" else {"latency": (1, 8), "pause_rate": 0.3}
    env = await started(dut, "io_traffic", seed=seed_for(400 + len(traffic)), io=True, **options)
    problems = io_read_order(env)
    await finish(env)
    if problems:
        env.fail("; ".join(problems[:3]))
    reference = env.isa_reference()
    if env.ram.io.reads != reference.device.reads or env.ram.io.log != reference.device.log:
        env.fail("the device's reads or log differ from the program's")


@cocotb.test()
async def io_read_meets_rollback(dut):
    """A forced mismatch while an I/O read is held on AR: the fatal error, never a second read."""
    seed = seed_for(410)
    env = await started(dut, "io_traffic", seed=seed, io=True, timing=steady(seed), latency=(0, 1))
    await env.running()
    await env.cycles(100)
    env.ram.hold("ar")
    window = env.ram.window
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if int(dut.m_axi_arvalid.value) and window.contains(int(dut.m_axi_araddr.value)):
            break
        env.ram.hold("ar", False)
        await RisingEdge(dut.clk_i)
        env.ram.hold("ar")
    else:
        env.fail("no I/O read reached AR")
    reads = len(env.ram.io.reads)
    await env.force()
    env.ram.hold("ar", False)
    await env.until(lambda: env.model.fatal is not None, 20, "the fatal error")
    await env.cycles(60)
    if env.model.fatal != ref.FATAL_IO_LOST or not int(dut.fatal_o.value):
        env.fail(f"fatal cause {env.model.fatal}, expected I/O read lost")
    if len(env.ram.io.reads) > reads + 1:
        env.fail(f"{len(env.ram.io.reads) - reads} device reads after the held one was offered")
    env.check_store_prefix()
    await env.check_registers()


@cocotb.test()
async def io_load_rolled_back_before_ar(dut):
    """A forced mismatch written while an I/O load waits for its data event: the load is
    discarded before AR and performed once after the restore."""
    seed = seed_for(420)
    env = await started(dut, "io_traffic", seed=seed, io=True, timing=steady(seed), latency=(0, 1))
    await env.running()
    await env.cycles(120)
    fired = []

    def hook(cycle):
        main = env.main
        outputs = main.driven
        if fired or not outputs.dreq_valid or outputs.dreq_we or not main.inputs.dreq_ready:
            return
        if env.ram.window.contains(outputs.dreq_addr):
            fired.append(cycle)
            env.apb.queue.append(env.force_access())
    env.edge_hooks.append(hook)
    await env.until(lambda: fired and env.model.flags, 200, "the forced mismatch after an I/O load")
    env.edge_hooks.remove(hook)
    await finish(env)
    if env.model.fatal is not None or len(env.model.rollbacks()) != 1:
        env.fail(f"rollbacks {env.model.rollbacks()}, fatal {env.model.fatal}")
    reference = env.isa_reference()
    if env.ram.io.reads != reference.device.reads:
        flag = env.model.flags[0]
        io_reads = [(read.cycle, hex(read.addr)) for read in env.monitor.reads if read.io]
        near = io_reads[:14]
        env.fail(f"the device's reads differ from the program's: I/O load accepted in cycle {fired[0]}, source "
                 f"flagged in cycle {flag.cycle}, I/O reads on AR {near}, resumes {env.resumes}; device {env.ram.io.reads[:12]}, "
                 f"program {reference.device.reads[:12]}")


@cocotb.test()
@cocotb.parametrize(traffic=("fast", "slow"))
async def io_byte_and_halfword_loads(dut, traffic):
    """Signed and unsigned byte and halfword loads of the device's scratch register and counter
    among word loads: every I/O read is on AR once, at the address of its lowest byte with
    ARSIZE 0 or 1, the counter advances once per read and the values are the program's."""
    program = Program(f"io_widths_{traffic}")
    program.li(S0, IO_BASE)
    program.li(A0, DATA)
    program.li(T1, 0x8BADF00D)
    program.store("sw", T1, S0, IO_SCRATCH)
    program.nops(6)
    loads = (("lb", IO_SCRATCH + 1, 0), ("lhu", IO_SCRATCH + 2, 1), ("lh", IO_COUNTER + 2, 1),
             ("lbu", IO_COUNTER + 3, 0), ("lw", IO_COUNTER, 2), ("lh", IO_SCRATCH, 1), ("lbu", IO_COUNTER, 0))
    registers = (A1, A2, A3, 14, 15, 16, 17)
    for (kind, offset, _), register in zip(loads, registers):
        program.load(kind, register, S0, offset)
    for index, register in enumerate(registers):
        program.store("sw", register, A0, 4 * index)
    program.finish()
    options = {"latency": (0, 0)} if traffic == "fast" else {"latency": (1, 6), "pause_rate": 0.3}
    env = await directed(dut, program, 430 + len(traffic), io=True, **options)
    await finish(env)
    device_reads_match(env)
    seen = [(read.addr, read.size) for read in env.monitor.reads if read.id == ID_DATA and read.io]
    expected = [(IO_BASE + offset, size) for _, offset, size in loads]
    if seen != expected:
        env.fail(f"I/O reads on AR {[(hex(addr), size) for addr, size in seen]}, expected "
                 f"{[(hex(addr), size) for addr, size in expected]}")


@cocotb.test()
async def io_fetch_after_its_event(dut):
    """A fetch of the I/O device's counter: it goes on AR once, no earlier than the cycle after
    its own fetch event, and the fetched word is the counter's first value."""
    steps = [Step(fetch=IO_BASE + IO_COUNTER), Step(wait=True), Step(record=record(IO_BASE + IO_COUNTER))]
    env = await scripted(dut, steps, 240, io=True, latency=(0, 2))
    await settle(env, 0)
    no_sources(env)
    core = env.main.core
    fetch_cycle = next(cycle for cycle, port, request in core.accepted if port == "i") + env.main.start
    offers = [cycle for cycle, values in env.plan.trace.items()
              if values["arvalid"] and env.ram.window.contains(values["araddr"])]
    if not offers or offers[0] < fetch_cycle + LATENCY + 1:
        env.fail(f"I/O fetch accepted in cycle {fetch_cycle} first offered on AR in {offers[:1]}, expected no "
                 f"earlier than {fetch_cycle + LATENCY + 1}, the cycle after its fetch event")
    if env.ram.io.reads != [(IO_COUNTER, 0)]:
        env.fail(f"device reads {env.ram.io.reads}, expected one read of the counter")
    fetched = [data for cycle, port, data, err in core.responses if port == "i"]
    if fetched != [0]:
        env.fail(f"fetch returned {[hex(data) for data in fetched]}, expected the counter's first value 0")
