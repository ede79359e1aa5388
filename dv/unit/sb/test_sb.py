"""Scoreboard under random dispatch and write-back traffic."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sb_model import SbModel, Traffic, active, drive, geometry, seeded_rng

CYCLES = 3000


def copies(dut):
    return [dut.g_copy[c].u_copy.entry_q.value.to_unsigned() for c in range(3)]


def check_outputs(dut, model, when):
    got = dut.pend_o.value.to_unsigned()
    assert got == model.pend_vector(), f"{when}: pend_o {got:#x}, expected {model.pend_vector():#x}"


def check_copies(dut, model, when):
    expected = model.encode()
    for c, value in enumerate(copies(dut)):
        assert value == expected, f"{when}: copy {c} holds {value:#x}, expected {expected:#x}"


async def start(dut, model, rng):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    drive(dut, model, None, [None, None], rng)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    check_copies(dut, model, "in reset")
    assert dut.fault_o.value == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def run_cycle(dut, model, traffic, rng, when, flush=False):
    """Drives one cycle, checks the outputs and copies before the edge and steps the model."""
    await FallingEdge(dut.clk_i)
    inc, wbs = traffic.next()
    drive(dut, model, inc, wbs, rng, flush=flush)
    await ReadOnly()
    check_outputs(dut, model, when)
    check_copies(dut, model, when)
    assert dut.fault_o.value == 0, f"{when}: fault without an upset"
    await RisingEdge(dut.clk_i)
    model.step(inc, active(wbs), flush=flush)
    if flush:
        traffic.reset()
    else:
        traffic.commit(inc, wbs)
    return inc, wbs


@cocotb.test()
async def test_reset_state(dut):
    """Every count is 0 and the parity consistent after reset."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("reset")
    await start(dut, model, rng)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        check_copies(dut, model, "idle after reset")
        check_outputs(dut, model, "idle after reset")
        assert dut.fault_o.value == 0


@cocotb.test()
async def test_random_traffic(dut):
    """Counts and all three copies follow the update rules, cycle by cycle."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("traffic")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    hits = {"ds": 0, "wb": 0, "two": 0, "both": 0}
    for cycle in range(CYCLES):
        inc, wbs = await run_cycle(dut, model, traffic, rng, f"cycle {cycle}")
        written = active(wbs)
        hits["ds"] += inc is not None
        hits["wb"] += len(written)
        hits["both"] += inc is not None and any(a in inc for a in written)
        hits["two"] += sum(1 for row in model.pend for c in row if c == 2)
    dut._log.info(f"update events seen: {hits}")
    assert hits["ds"] > 300 and hits["wb"] > 300, "traffic too thin to judge"
    assert hits["two"] > 100, "no EG reached two pending writes"
    assert hits["both"] > 5, "no dispatch and write-back of one EG in one cycle"


@cocotb.test()
async def test_reset_mid_run(dut):
    """An asynchronous reset in the middle of traffic returns every copy to the reset state."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("midreset")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    for cycle in range(1000):
        if cycle >= 200 and model.pend_vector():
            break
        await run_cycle(dut, model, traffic, rng, f"cycle {cycle}")
    assert model.pend_vector(), "no pending write before the reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    model.reset()
    await ReadOnly()
    check_copies(dut, model, "just after reset assertion")
    check_outputs(dut, model, "just after reset assertion")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ReadOnly()
    check_copies(dut, model, "after reset")


@cocotb.test()
async def test_flush(dut):
    """A flush returns every count to 0 with valid parity, whatever else happens in its cycle."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("flush")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    flushes = busy_flushes = 0
    for cycle in range(CYCLES):
        flush = rng.random() < 0.04
        busy = model.pend_vector() != 0
        await run_cycle(dut, model, traffic, rng, f"cycle {cycle}", flush=flush)
        flushes += flush
        busy_flushes += flush and busy
        if flush:
            await ReadOnly()
            check_copies(dut, model, f"cycle {cycle}, after the flush")
            assert dut.pend_o.value.to_unsigned() == 0, f"cycle {cycle}: a count left after the flush"
    dut._log.info(f"{flushes} flushes, {busy_flushes} with pending writes")
    assert busy_flushes > 30, "too few flushes with pending writes"


@cocotb.test()
async def test_same_cycle_updates(dut):
    """A dispatch and a write-back of one EG in one cycle leave the count unchanged, and two writers count to 2."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("same_cycle")
    await start(dut, model, rng)
    reg = 1
    group = set(range(reg * egs, (reg + 1) * egs))
    first = reg * egs
    steps = [
        (group, [None, None]),  # older writer
        (None, [first, None]),  # its write of the first EG
        (group, [None, first + 1]),  # younger writer, with the older's write of the second EG
        (None, [None, None]),
    ]
    for inc, wbs in steps:
        await FallingEdge(dut.clk_i)
        drive(dut, model, inc, wbs, rng)
        await RisingEdge(dut.clk_i)
        model.step(inc, active(wbs))
    await ReadOnly()
    check_outputs(dut, model, "after the second writer")
    check_copies(dut, model, "after the second writer")
    expected = [1, 1] + [2] * (egs - 2)
    got = [(dut.pend_o.value.to_unsigned() >> ((first + e) * 2)) & 3 for e in range(egs)]
    assert got == expected, f"counts {got}, expected {expected}"
