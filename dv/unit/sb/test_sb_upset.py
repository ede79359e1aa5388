"""Scoreboard with bit flips deposited into the copies under random traffic.

Run with the plusarg +rgv_upsets, which turns off the checker's parity and
count checks for the whole run.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.flip_record import record_flips
from sb_model import SbModel, Traffic, active, drive, geometry, seeded_rng
from test_sb import check_copies, check_outputs, copies, start

CYCLES = 2000


def majority(a, b, c):
    return (a & b) | (a & c) | (b & c)


def deposit(dut, values):
    for c, (value, held) in enumerate(zip(values, copies(dut))):
        record_flips(dut.u_sb_chk.u_copies, c, value ^ held)
        dut.g_copy[c].u_copy.entry_q.value = value


@cocotb.test()
async def test_single_copy_flips(dut):
    """A flip in one copy is outvoted on the read and repaired at the next edge."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    entry_w = model.entry_w
    rng = seeded_rng("single")
    await start(dut, model, rng)
    traffic = Traffic(model, rng)
    flips = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        inc, wbs = traffic.next()
        drive(dut, model, inc, wbs, rng)
        flipped = None
        if rng.random() < 0.3:
            # one copy per register, up to three registers at once
            values = copies(dut)
            for r in rng.sample(range(nreg), rng.choice([1, 1, 1, 2, 3])):
                c = rng.randrange(3)
                values[c] ^= 1 << (r * entry_w + rng.randrange(entry_w))
                flips += 1
            deposit(dut, values)
            flipped = values
        await ReadOnly()
        if flipped is not None:
            assert copies(dut) == flipped, f"cycle {cycle}: deposit did not land"
        check_outputs(dut, model, f"cycle {cycle}, read with a flipped copy")
        assert dut.fault_o.value == 0, f"cycle {cycle}: fault raised by single-copy flips"
        await RisingEdge(dut.clk_i)
        model.step(inc, active(wbs))
        traffic.commit(inc, wbs)
        await ReadOnly()
        check_copies(dut, model, f"cycle {cycle}, after repair")
    dut._log.info(f"{flips} single-copy flips deposited")


@cocotb.test()
async def test_two_copy_flips(dut):
    """Two copies failing parity on one register raise the fault report for one cycle."""
    nreg, egs = geometry(dut)
    model = SbModel(nreg, egs)
    entry_w = model.entry_w
    rng = seeded_rng("double")
    await start(dut, model, rng)
    # Stray updates take counts to 0 and 3 beside the upsets, which a voted
    # upset can reach as well.
    traffic = Traffic(model, rng, stray_rate=0.05)
    events = same_bit = saturated = 0
    quiet = 0
    expect_fault = False
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        inc, wbs = traffic.next()
        drive(dut, model, inc, wbs, rng)
        flipped = None
        if quiet >= 3 and rng.random() < 0.15:
            values = copies(dut)
            r = rng.randrange(nreg)
            first, second = rng.sample(range(3), 2)
            bit_one = rng.randrange(entry_w)
            bit_two = bit_one if rng.random() < 0.5 else rng.randrange(entry_w)
            same_bit += bit_one == bit_two
            values[first] ^= 1 << (r * entry_w + bit_one)
            values[second] ^= 1 << (r * entry_w + bit_two)
            deposit(dut, values)
            flipped = values
            # the read now sees the vote, which a same-bit double flip has changed
            mask = (1 << entry_w) - 1
            voted = majority(*[(v >> (r * entry_w)) & mask for v in values])
            model.decode_reg(r, voted)
            events += 1
            quiet = 0
        else:
            quiet += 1
        await ReadOnly()
        if flipped is not None:
            assert copies(dut) == flipped, f"cycle {cycle}: deposit did not land"
        check_outputs(dut, model, f"cycle {cycle}")
        assert dut.fault_o.value == int(expect_fault), f"cycle {cycle}: fault_o {dut.fault_o.value}, expected {int(expect_fault)}"
        expect_fault = flipped is not None
        await RisingEdge(dut.clk_i)
        model.step(inc, active(wbs))
        traffic.commit(inc, wbs)
        saturated += sum(1 for row in model.pend for c in row if c == 3)
        await ReadOnly()
        check_copies(dut, model, f"cycle {cycle}, after the edge")
    dut._log.info(f"{events} two-copy flips deposited, {same_bit} on the same bit, {saturated} counts at 3")
    assert events > 50 and 0 < same_bit < events
    assert saturated > 0, "no count reached the saturation value"

