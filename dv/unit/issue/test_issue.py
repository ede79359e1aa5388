"""Unit tests of rgv_issue against the reference decoder in rvv_ref."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import rvv_ref
from issue_env import (IQ_CAPACITY, IssueEnv, ListStimulus, Stimulus, csr_insn, opv, vsetivli,
                       vsetvl, vsetvli, vtype_bits)

CONSTS = rvv_ref.read_defines()
SEED = int(os.environ.get("RGV_SEED", "1"))

INPUTS = ["issue_valid_i", "issue_insn_i", "issue_rs1_i", "issue_rs2_i", "issue_tag_i", "ex_busy_i",
          "rob_tail_i", "rob_full_i", "rob_empty_i", "trap_hold_i", "cpl_valid_i", "cpl_rob_i",
          "cmt_valid_i", "cmt_vxsat_i", "cmt_trap_i", "cmt_trap_vstart_i", "cmt_trap_vtype_i", "cmt_trap_vl_i",
          "cmt_restore_i", "cmt_err_i", "flush_i", "vrf_clear_busy_i"]

VADD_VV = 0b000000
VMSEQ = 0b011000
F3_IVV, F3_IVX, F3_IVI = 0b000, 0b100, 0b011


async def reset(dut):
    """Clock, reset for three cycles with every input low; issue_ready_o must stay low."""
    Clock(dut.clk_i, 10, unit="ns").start()
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.vrf_clear_busy_i.value = 1
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.issue_ready_o.value) == 0, "issue_ready_o high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def report(dut, env, errors):
    dut._log.info("stats %s", env.stats)
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def test_reset_and_bypass(dut):
    """Ready waits for the register-file clear; an instruction accepted into an empty
    queue allocates in the next cycle."""
    await reset(dut)
    rng = random.Random(SEED)
    items = [
        (vsetvli(1, 1, vtype_bits(0, 0)), 40, 0),
        (opv(VADD_VV, 1, 2, 3, F3_IVV, 4), 0, 0),
    ]
    env = IssueEnv(dut, CONSTS, rng, ListStimulus(items), busy_noise=0.0, offer_rate=1.0, clear_cycles=10)
    ready_seen = None
    while not env.idle() and env.cycle < 100:
        s = await env.step()
        if s["issue_ready_o"] and ready_seen is None:
            ready_seen = env.cycle - 1
    assert ready_seen == 10, f"issue_ready_o first high in cycle {ready_seen}, expected 10"
    assert len(env.accept_cycles) == 2 and len(env.alloc_cycles) == 2, env.stats
    for accepted, allocated in zip(env.accept_cycles, env.alloc_cycles):
        assert allocated == accepted + 1, f"accepted in {accepted}, allocated in {allocated}"
    report(dut, env, env.errors)


@cocotb.test()
async def test_vset_and_csr(dut):
    """Configuration and CSR instructions with values worked out by hand from the specification."""
    await reset(dut)
    rng = random.Random(SEED)
    e8m8, e32m1, e16m2 = vtype_bits(0, 3), vtype_bits(2, 0), vtype_bits(1, 1)
    cases = [
        (csr_insn(0b010, rvv_ref.CSR_VTYPE, 0, 5), 0, 0, 0x8000_0000),  # reset vtype is vill
        (csr_insn(0b010, rvv_ref.CSR_VL, 0, 5), 0, 0, 0),
        (csr_insn(0b010, rvv_ref.CSR_VLENB, 0, 5), 0, 0, 64),
        (vsetvli(1, 2, e8m8), 1000, 0, 512),
        (vsetivli(1, 17, e32m1), 0, 0, 16),
        (vsetvli(3, 0, e16m2), 0, 0, 64),  # rs1 = x0, rd != x0: VLMAX
        (vsetvli(0, 0, vtype_bits(0, 0)), 0, 0, 64),  # same SEW/LMUL ratio keeps vl
        (csr_insn(0b010, rvv_ref.CSR_VTYPE, 0, 5), 0, 0, vtype_bits(0, 0)),
        (vsetvli(0, 0, e32m1), 0, 0, 0),  # new ratio with rd = rs1 = x0 sets vill
        (csr_insn(0b010, rvv_ref.CSR_VTYPE, 0, 5), 0, 0, 0x8000_0000),
        (vsetvli(1, 2, 0b101), 7, 0, 0),  # fractional LMUL
        (vsetvli(1, 2, 0b011000), 7, 0, 0),  # SEW 64
        (vsetvl(1, 2, 3), 7, (1 << 8) | e32m1, 0),  # bit 8 set
        (vsetvl(1, 2, 3), 5, 0xC0 | e32m1, 5),
        (csr_insn(0b010, rvv_ref.CSR_VTYPE, 0, 5), 0, 0, 0xC0 | e32m1),
        (csr_insn(0b001, rvv_ref.CSR_VXRM, 1, 5), 3, 0, 0),
        (csr_insn(0b110, rvv_ref.CSR_VCSR, 1, 5), 0, 0, 6),  # csrrsi vcsr, 1
        (csr_insn(0b010, rvv_ref.CSR_VXSAT, 0, 5), 0, 0, 1),
        (csr_insn(0b111, rvv_ref.CSR_VCSR, 0b100, 5), 0, 0, 7),  # csrrci vcsr, 4
        (csr_insn(0b010, rvv_ref.CSR_VCSR, 0, 5), 0, 0, 3),
        (csr_insn(0b001, rvv_ref.CSR_VSTART, 1, 5), 0x3FF, 0, 0),  # vstart keeps 9 bits
        (csr_insn(0b010, rvv_ref.CSR_VSTART, 0, 5), 0, 0, 0x1FF),
        (opv(VADD_VV, 1, 2, 3, F3_IVV, 4), 0, 0, 0),  # zeroes vstart
        (csr_insn(0b010, rvv_ref.CSR_VSTART, 0, 5), 0, 0, 0),
        (csr_insn(0b011, rvv_ref.CSR_VL, 0, 5), 0, 0, 5),  # csrrc with x0 does not write
        (csr_insn(0b011, rvv_ref.CSR_VL, 1, 5), 0, 0, None),  # csrrc with rs1 != x0 writes: illegal
    ]
    items = [(insn, rs1, rs2) for insn, rs1, rs2, _ in cases]
    wanted = [want for _, _, _, want in cases]
    env = IssueEnv(dut, CONSTS, rng, ListStimulus(items), busy_noise=0.0, offer_rate=1.0, clear_cycles=5)
    seen = []
    while not env.idle() and env.cycle < 500:
        s = await env.step()
        if s["alloc_valid_o"]:
            seen.append((s["alloc_trap_o"], s["alloc_data_o"]))
    assert len(seen) == len(cases), f"{len(seen)} allocations for {len(cases)} instructions"
    for (insn, _, _, want), (trap, data) in zip(cases, seen):
        if want is None:
            assert trap == 1 and data == insn, f"{insn:08x} should be illegal"
        else:
            assert trap == 0 and data == want, f"{insn:08x}: data {data:#x}, expected {want:#x}"
    report(dut, env, env.errors)


@cocotb.test()
async def test_queue_full_backpressure(dut):
    """With every unit busy the queue fills, ready falls and stays low, and all instructions
    dispatch in order once the units free up."""
    await reset(dut)
    rng = random.Random(SEED)
    items = [(vsetvli(1, 1, vtype_bits(2, 0)), 16, 0)]
    for i in range(20):
        items.append((opv(VADD_VV, 1, 8 + (i % 8), 16 + (i % 8), F3_IVV, (i % 8)), 0, 0))
    env = IssueEnv(dut, CONSTS, rng, ListStimulus(items), busy_noise=0.0, offer_rate=1.0, clear_cycles=5)
    env.force_busy = 0b11111
    low_at_full = 0
    for _ in range(60):
        s = await env.step()
        if len(env.pending) == IQ_CAPACITY and not s["issue_ready_o"]:
            low_at_full += 1
        assert len(env.pending) <= IQ_CAPACITY
    assert env.stats["max_pending"] == IQ_CAPACITY, env.stats
    assert low_at_full > 30, f"ready low for only {low_at_full} cycles at full"
    assert env.stats["unit"] == 0, "dispatched to a busy unit"
    env.force_busy = None
    env.busy_noise = 0.3
    errors = await env.run(2000)
    assert env.stats["unit"] == 20, env.stats
    report(dut, env, errors)


@cocotb.test()
async def test_illegal_midstream(dut):
    """An illegal instruction in the middle of a stream stops dispatch until its trap;
    instructions accepted behind it are flushed and later ones run."""
    await reset(dut)
    rng = random.Random(SEED)
    items = [(vsetvli(1, 1, vtype_bits(0, 1)), 100, 0)]
    items += [(opv(VADD_VV, 1, 2, 4, F3_IVV, 6 + 2 * i), 0, 0) for i in range(3)]
    items += [(opv(VADD_VV, 1, 2, 4, F3_IVV, 7), 0, 0)]  # misaligned vd under LMUL 2
    items += [(opv(VMSEQ, 0, 2, 4, F3_IVI, 12), 0, 0) for _ in range(6)]
    items += [(csr_insn(0b010, 0x300, 0, 5), 0, 0)]  # not a vector CSR
    items += [(opv(VADD_VV, 1, 2, 4, F3_IVX, 14), 9, 0) for _ in range(6)]
    env = IssueEnv(dut, CONSTS, rng, ListStimulus(items), busy_noise=0.1, offer_rate=1.0,
                   commit_rate=0.3, hold=(2, 5), clear_cycles=5)
    errors = await env.run(3000)
    assert env.stats["trap"] == 2, env.stats
    assert env.stats["flushed"] > 0, "no instruction was flushed behind a trap"
    assert env.stats["unit"] == 15 and env.stats["vset"] == 1, env.stats
    report(dut, env, errors)


async def random_stream(dut, count, seed, **knobs):
    await reset(dut)
    rng = random.Random(seed)
    env = IssueEnv(dut, CONSTS, rng, Stimulus(random.Random(seed + 1000), count), **knobs)
    errors = await env.run(count * 60)
    report(dut, env, errors)
    return env


@cocotb.test()
async def test_random_subset(dut):
    """Random stream over the whole subset with illegal encodings mixed in."""
    env = await random_stream(dut, 2500, SEED)
    assert env.stats["unit"] > 200 and env.stats["illegal"] > 50, env.stats


@cocotb.test()
async def test_random_alu_hazards(dut):
    """ALU-only stream with slow units, so WAR, WAW and steering decisions come up often."""
    await reset(dut)
    rng = random.Random(SEED + 7)
    env = IssueEnv(dut, CONSTS, rng, Stimulus(random.Random(SEED + 8), 2000, alu_only=True),
                   busy_noise=0.1, hold=(2, 12), commit_rate=0.9)
    errors = await env.run(2000 * 60)
    report(dut, env, errors)
    assert env.stats["unit"] > 500, env.stats
    assert env.stats["records"] > 5 and env.stats["per_eg_waw"] > 5, env.stats
    assert env.stats["first_hold"] > 0 and env.stats["alu1_while_alu0_free"] > 0, env.stats


@cocotb.test()
async def test_fault_held_stops_dispatch(dut):
    """No unit instruction dispatches while the commit unit holds an entry that completed with a
    memory fault; configuration instructions are not held."""
    await reset(dut)
    rng = random.Random(SEED + 41)
    env = IssueEnv(dut, CONSTS, rng, Stimulus(random.Random(SEED + 42), 600), busy_noise=0.1,
                   held_rate=0.5)
    errors = await env.run(600 * 60)
    report(dut, env, errors)
    assert env.stats["fault_held_cycles"] > 100 and env.stats["unit"] > 100, env.stats


@cocotb.test()
async def test_restore_on_trap(dut):
    """Traps at unit instructions flush younger ones, including vsets already applied, and
    restore vtype, vl and vstart; every later allocation is checked against the reference."""
    await reset(dut)
    rng = random.Random(SEED + 20)
    env = IssueEnv(dut, CONSTS, rng, Stimulus(random.Random(SEED + 21), 1500), busy_noise=0.1,
                   hold=(2, 10), commit_rate=0.7, fault_rate=0.03)
    errors = await env.run(1500 * 60)
    report(dut, env, errors)
    assert env.stats["fault"] > 30 and env.stats["flushed"] > 30, env.stats


@cocotb.test()
async def test_held_error(dut):
    """A pending internal error stops dispatch behind a non-empty ROB, and into an empty ROB
    the next instruction is allocated without a unit and changes no state."""
    await reset(dut)
    rng = random.Random(SEED + 30)
    env = IssueEnv(dut, CONSTS, rng, Stimulus(random.Random(SEED + 31), 800), busy_noise=0.1,
                   hold=(2, 8), commit_rate=0.8)
    for _ in range(800 * 60):
        if env.idle():
            break
        if not env.err_pending and rng.random() < 0.02:
            env.err_pending = True
        await env.step()
    report(dut, env, env.errors)
    assert env.stats["held"] > 10 and env.stats["fault"] > 20, env.stats


@cocotb.test()
async def test_ready_from_state(dut):
    """issue_ready_o does not follow the trap inputs within a cycle: it is low exactly while
    cmt_restore_i is high, and an offer accepted in a flush cycle is dropped."""
    await reset(dut)
    items = [(vsetvli(1, 1, vtype_bits(0, 0)), 20, 0)]
    env = IssueEnv(dut, CONSTS, random.Random(SEED), ListStimulus(items), busy_noise=0.0, offer_rate=1.0,
                   clear_cycles=3)
    for _ in range(2000):
        if env.idle():
            break
        await env.step()
    assert env.idle(), "the vset did not drain within 2000 cycles"
    for value in (0, 1):
        await FallingEdge(dut.clk_i)
        dut.cmt_trap_i.value = value
        dut.flush_i.value = value
        dut.cmt_err_i.value = value
        dut.cmt_restore_i.value = 0
        await ReadOnly()
        assert int(dut.issue_ready_o.value) == 1, "issue_ready_o follows the trap inputs in the same cycle"
    await FallingEdge(dut.clk_i)
    dut.cmt_trap_i.value = 0
    dut.flush_i.value = 0
    dut.cmt_err_i.value = 0
    dut.cmt_restore_i.value = 1
    await ReadOnly()
    assert int(dut.issue_ready_o.value) == 0, "issue_ready_o high while the undo log is written back"
    # an instruction accepted in a flush cycle does not survive
    await FallingEdge(dut.clk_i)
    dut.cmt_restore_i.value = 0
    dut.cmt_trap_vtype_i.value = 0
    dut.cmt_trap_vl_i.value = 16
    dut.cmt_trap_vstart_i.value = 0
    dut.rob_empty_i.value = 1
    dut.flush_i.value = 1
    dut.cmt_trap_i.value = 1
    dut.issue_valid_i.value = 1
    dut.issue_insn_i.value = opv(VADD_VV, 1, 2, 3, F3_IVV, 4)
    await ReadOnly()
    assert int(dut.issue_ready_o.value) == 1
    await FallingEdge(dut.clk_i)
    dut.issue_valid_i.value = 0
    dut.flush_i.value = 0
    dut.cmt_trap_i.value = 0
    await ReadOnly()
    assert int(dut.iq_busy_o.value) == 0, "the instruction accepted in the flush cycle was kept"
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.alloc_valid_o.value) == 0
