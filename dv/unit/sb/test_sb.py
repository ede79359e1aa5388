"""Scoreboard under random dispatch, write-back and completion traffic."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sb_model import SbModel, Traffic, active, drive, geometry, seeded_rng

CYCLES = 3000


def copies(dut):
    return [dut.g_copy[c].u_copy.entry_q.value.to_unsigned() for c in range(3)]


def check_outputs(dut, model, when):
    assert dut.ready_o.value.to_unsigned() == model.ready_vector(), f"{when}: ready_o"
    assert dut.busy_o.value.to_unsigned() == model.busy_vector(), f"{when}: busy_o"
    assert dut.tag_o.value.to_unsigned() == model.tag_vector(), f"{when}: tag_o"


def check_copies(dut, model, when):
    expected = model.encode()
    for c, value in enumerate(copies(dut)):
        assert value == expected, f"{when}: copy {c} holds {value:#x}, expected {expected:#x}"


async def start(dut, model, rng):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    drive(dut, model, None, [None, None], [None] * 5, rng)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    check_copies(dut, model, "in reset")
    assert dut.fault_o.value == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def test_reset_state(dut):
    """Every copy is invalid, all ready and parity consistent after reset."""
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
    """Outputs and all three copies follow the update rules, cycle by cycle."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("traffic")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    hits = {"ds": 0, "wb": 0, "cpl": 0, "ds_over": 0}
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        ds, wbs, cpls = traffic.next()
        drive(dut, model, ds, wbs, cpls, rng)
        await ReadOnly()
        check_outputs(dut, model, f"cycle {cycle}")
        check_copies(dut, model, f"cycle {cycle}")
        assert dut.fault_o.value == 0, f"cycle {cycle}: fault without an upset"
        wb_list, cpl_list = active(wbs, cpls)
        hits["ds"] += ds is not None
        hits["wb"] += sum(1 for a, rob in wb_list if model.valid[a // egs] and model.tag[a // egs] == rob)
        hits["cpl"] += sum(1 for r in range(nreg) if model.valid[r] and model.tag[r] in cpl_list)
        if ds is not None:
            hits["ds_over"] += sum(
                1 for r in ds[0] if model.valid[r] and (model.tag[r] in cpl_list or any(a // egs == r for a, _ in wb_list))
            )
        await RisingEdge(dut.clk_i)
        model.step(ds, wb_list, cpl_list)
    dut._log.info(f"update events seen: {hits}")
    assert hits["wb"] > 100 and hits["cpl"] > 100 and hits["ds_over"] > 20, "traffic too thin to judge"


@cocotb.test()
async def test_reset_mid_run(dut):
    """An asynchronous reset in the middle of traffic returns every copy to the reset state."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("midreset")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    for cycle in range(1000):
        if cycle >= 200 and any(model.valid):
            break
        await FallingEdge(dut.clk_i)
        ds, wbs, cpls = traffic.next()
        drive(dut, model, ds, wbs, cpls, rng)
        await RisingEdge(dut.clk_i)
        model.step(ds, *active(wbs, cpls))
    assert any(model.valid), "no register in flight before the reset"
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
    """A flush returns every copy to idle with valid parity, whatever else happens in its cycle."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("flush")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    flushes = busy_flushes = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        ds, wbs, cpls = traffic.next()
        flush = rng.random() < 0.04
        drive(dut, model, ds, wbs, cpls, rng, flush=flush)
        await ReadOnly()
        check_outputs(dut, model, f"cycle {cycle}")
        check_copies(dut, model, f"cycle {cycle}")
        assert dut.fault_o.value == 0, f"cycle {cycle}: fault without an upset"
        flushes += flush
        busy_flushes += flush and any(model.valid)
        await RisingEdge(dut.clk_i)
        model.step(ds, *active(wbs, cpls), flush=flush)
        if flush:
            await ReadOnly()
            check_copies(dut, model, f"cycle {cycle}, after the flush")
            assert dut.busy_o.value.to_unsigned() == 0, f"cycle {cycle}: a register still valid after the flush"
            ready = dut.ready_o.value.to_unsigned()
            assert ready == (1 << (nreg * egs)) - 1, f"cycle {cycle}: ready bits clear after the flush"
    dut._log.info(f"{flushes} flushes, {busy_flushes} with registers in flight")
    assert busy_flushes > 30, "too few flushes with registers in flight"


@cocotb.test()
async def test_dispatch_wins(dut):
    """An older writer's last write-back in the cycle a new writer tags the register sets no ready bit."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    rng = seeded_rng("dispatch_wins")
    await start(dut, model, rng)
    reg = 1
    egs_of_reg = set(range(reg * egs, (reg + 1) * egs))
    steps = [
        (({reg}, egs_of_reg, 1), [None, None], []),  # older writer, ROB 1
        (None, [(reg * egs, 1), None], []),  # its first write-back
        (({reg}, egs_of_reg, 3), [None, (reg * egs + 1, 1)], [1]),  # new writer, ROB 3, with the last write and completion
    ]
    for ds, wbs, done in steps:
        await FallingEdge(dut.clk_i)
        cpls = done + [None] * (5 - len(done))
        drive(dut, model, ds, wbs, cpls, rng)
        await RisingEdge(dut.clk_i)
        model.step(ds, *active(wbs, cpls))
    await ReadOnly()
    check_outputs(dut, model, "after the dispatch")
    check_copies(dut, model, "after the dispatch")
    ready = dut.ready_o.value.to_unsigned()
    assert (ready >> (reg * egs)) & ((1 << egs) - 1) == 0, "a stale write-back set a ready bit"
    assert (dut.busy_o.value.to_unsigned() >> reg) & 1 == 1
    assert (dut.tag_o.value.to_unsigned() >> (reg * 3)) & 7 == 3
