import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import (CSR_VSTART, CSR_VXRM, CSR_VXSAT, Op, alu, csr_read, csr_write, csr_write_imm, mul,
                        encode_opv, set_vtype, vlmax)


def harness_for(dut, salt, ready_rate=0.7):
    return Harness(dut, seed=seed_from_environment() * 7919 + salt, resp_ready_rate=ready_rate)


# COMPARE INTO v0, THEN USE THE MASK

@cocotb.test()
@cocotb.parametrize(lmul=(1, 8), sew=(8, 32), vma=(0, 1))
async def compare_then_masked_use(dut, lmul, sew, vma):
    harness = harness_for(dut, 100 * lmul + sew + vma)
    await harness.start()
    if lmul == 1:
        add_vd, merge_vd = 4, 5
    else:
        add_vd, merge_vd = 24, 8
    ops = [
        set_vtype(sew, lmul, avl=vlmax(sew, lmul) - 3, vta=vma, vma=vma),
        alu("vmslt", "v", 0, 8, 16),
        alu("vadd", "v", add_vd, 8, 16, vm=0),
        alu("vmerge", "v", merge_vd, 16, add_vd),
        alu("vmsgt", "x", 0, add_vd, 0, vm=0, scalar=0x10),
        alu("vmerge", "i", add_vd, 16, 5),
    ]
    await harness.run_ops(ops)
    await harness.finish()


# MASKED NARROWING AND WIDENING

def narrow_widen_ops(sew, lmul, vma, vxrm):
    """Masked narrowing and widening forms with register groups laid out for the given LMUL."""
    vd, vs2, vs1, wide_vd = (4, 8, 12, 14) if lmul == 1 else (4, 8, 16, 24)
    return [
        set_vtype(sew, lmul, avl=vlmax(sew, lmul) - 2, vta=vma, vma=vma),
        csr_write_imm(CSR_VXRM, vxrm),
        csr_write(CSR_VXSAT, 0),
        alu("vnclip", "v", vd, vs2, vs1, vm=0),
        alu("vnclipu", "v", vd, vs2, vs1, vm=0),
        alu("vnclip", "x", vd, vs2, 0, vm=0, scalar=3),
        alu("vnclipu", "i", vd, vs2, 1, vm=0),
        alu("vnsrl", "v", vd, vs2, vs1, vm=0),
        alu("vnsra", "i", vd, vs2, 7, vm=0),
        alu("vnsrl", "x", vd, vs2, 0, vm=0, scalar=sew + 3),
        csr_read(CSR_VXSAT),
        alu("vwadd", "v", wide_vd, vd, vs1, vm=0),
        alu("vwsubu", "x", wide_vd, vs1, 0, vm=0, scalar=0x9F),
        alu("vwadd.w", "v", wide_vd, vs2, vd, vm=0),
        alu("vwsub.w", "x", wide_vd, vs2, 0, vm=0, scalar=0xFFFF8001),
        alu("vwaddu", "x", vs2, vd, 0, vm=0, scalar=0xFF),
        alu("vnclip", "v", vd, vs2, vs1, vm=0),
        csr_read(CSR_VXSAT),
    ]


@cocotb.test()
@cocotb.parametrize(sew=(8, 16), lmul=(1, 4), vma=(0, 1), vxrm=(0, 3))
async def masked_narrow_widen(dut, sew, lmul, vma, vxrm):
    harness = harness_for(dut, 1000 + 100 * sew + 10 * lmul + 2 * vma + vxrm)
    await harness.start()
    await harness.run_ops(narrow_widen_ops(sew, lmul, vma, vxrm))
    await harness.finish()


# VSTART BEFORE AN ADD

@cocotb.test()
@cocotb.parametrize(case=((32, 1, 5), (32, 8, 37), (8, 2, 70), (16, 4, 0)))
async def vstart_then_add(dut, case):
    sew, lmul, vstart = case
    harness = harness_for(dut, 2000 + sew + lmul + vstart)
    await harness.start()
    vd = 8
    old = [bytes(harness.model.vregs[vd + i]) for i in range(lmul)]
    await harness.run_ops([set_vtype(sew, lmul), csr_write(CSR_VSTART, vstart)])
    harness.issue_op(alu("vadd", "v", vd, 16, 24))
    read = harness.issue_op(csr_read(CSR_VSTART))
    await harness.drain()
    assert read.seen.data == 0, f"vstart reads {read.seen.data} after the vadd, expected 0"

    # prestart elements by hand, apart from the model
    seen = b"".join(bytes(harness.vrf.peek_reg(vd + i)) for i in range(lmul))
    prestart = vstart * sew // 8
    assert seen[:prestart] == b"".join(old)[:prestart], \
        f"elements below vstart {vstart} of v{vd} were disturbed"
    await harness.finish()


# WRITE AFTER WRITE ON ONE GROUP

@cocotb.test()
@cocotb.parametrize(lmul=(1, 8), ready_rate=(1.0, 0.4))
async def same_destination_twice(dut, lmul, ready_rate):
    harness = harness_for(dut, 3000 + lmul, ready_rate)
    await harness.start()
    ops = [
        set_vtype(32, lmul),
        alu("vadd", "v", 8, 16, 24),
        alu("vadd", "v", 8, 8, 16),
        alu("vadd", "v", 8, 8, 8),
        alu("vsub", "v", 24, 8, 16),
    ]
    await harness.run_ops(ops)
    await harness.finish()


# TRAP DISCARDS YOUNGER INSTRUCTIONS

@cocotb.test()
async def trap_discards_younger(dut):
    harness = harness_for(dut, 4000)
    await harness.start()
    env = harness.env
    await harness.run_ops([set_vtype(32, 1)])
    await harness.drain()

    # responses are held back so that younger instructions meet the trap in flight
    env.resp_ready_hold = 0
    illegal = Op(encode_opv(0b010000, 0, 16, 24, 0, 8), text="vadc.vvm v8, v16, v24, v0")
    trap = harness.issue_op(illegal)
    assert trap.expected.trap, "model does not trap vadc.vvm"
    younger = [env.submit(alu("vadd", "v", 8, 16, 24).insn, tag=5),
               env.submit(alu("vxor", "i", 16, 16, 7).insn, tag=6),
               env.submit(alu("vadd", "v", 24, 24, 24).insn, tag=7)]
    for _ in range(60):
        await env.cycles(1)
        if int(dut.resp_valid_o.value) and int(dut.resp_trap_o.value):
            break
    assert int(dut.resp_valid_o.value) and int(dut.resp_trap_o.value), "no trap response offered"

    # While the trap response waits the issue port is closed, so the scalar core can
    # withdraw what was not accepted. Accepted younger instructions must get no
    # response (the environment fails on one), and the final register check shows
    # that none of them left an effect.
    accepted = [item for item in younger if item.accept_cycle >= 0]
    assert accepted, "no younger instruction was accepted before the trap, so nothing was discarded"
    env.withdraw()
    env.resp_ready_hold = None
    await trap.done.wait()
    await harness.finish()


# MASK WRITTEN JUST BEFORE A MASKED INSTRUCTION

MASK_PRODUCERS = {
    "one_compare": (16, 2, [alu("vmsgt", "i", 0, 28, -16)]),
    "two_compares": (16, 2, [alu("vmsne", "v", 0, 4, 28), alu("vmsgt", "i", 0, 28, -16)]),
    "narrowing": (16, 4, [alu("vnsrl", "i", 0, 8, 1)]),
    "compare_then_narrowing": (16, 4, [alu("vmseq", "i", 0, 28, -2), alu("vnsrl", "i", 0, 8, 1)]),
    "plain_add": (32, 1, [alu("vadd", "v", 0, 8, 16)]),
}


@cocotb.test()
@cocotb.parametrize(producer=tuple(MASK_PRODUCERS), ready_rate=(1.0, 0.5))
async def mask_producer_then_masked_use(dut, producer, ready_rate):
    sew, lmul, producers = MASK_PRODUCERS[producer]
    harness = harness_for(dut, 5000 + len(producer), ready_rate)
    await harness.start()
    await harness.run_ops([set_vtype(sew, lmul)])
    await harness.drain()
    consumer = 20 if lmul <= 4 else 24
    await harness.run_ops(producers + [alu("vmaxu", "x", consumer, 8, 0, vm=0, scalar=2),
                                       alu("vaaddu", "v", consumer, 4 * (lmul <= 2) + 12, 8, vm=0)])
    await harness.finish()


# SOURCE GROUP REACHING PAST THE DESTINATION
# The register of the source group outside the destination has an older writer
# in another unit, which is slow because it waits for a load.

@cocotb.test()
@cocotb.parametrize(latency=(0, 8))
async def narrow_source_beyond_destination(dut, latency):
    from test_top_memory import WINDOW, memory_harness, memory_op
    harness = await memory_harness(dut, 77 + latency, max_latency=latency, resp_ready_rate=1.0)
    ops = [
        set_vtype(8, 1),
        memory_op(False, "unit", 8, 1, WINDOW),
        mul("vmul", "v", 9, 1, 2),
        alu("vnsrl", "v", 8, 8, 3),
    ]
    await harness.run_ops(ops)
    await harness.finish()


@cocotb.test()
async def compare_source_beyond_destination(dut):
    from test_top_memory import WINDOW, memory_harness, memory_op
    harness = await memory_harness(dut, 78, resp_ready_rate=1.0)
    ops = [
        set_vtype(8, 1),
        memory_op(False, "unit", 8, 1, WINDOW),
        mul("vmul", "v", 9, 1, 2),
        set_vtype(8, 2),
        alu("vmseq", "v", 8, 8, 4),
    ]
    await harness.run_ops(ops)
    await harness.finish()
