import random

import cocotb

from model.rvv_model import CAUSE_ILLEGAL
from tb.runner import Harness, MismatchError, Pending, seed_from_environment
from tb.streams import (CSR_VL, CSR_VLENB, CSR_VSTART, CSR_VTYPE, CSRRS, CSRRW, CSRRWI, OPCFG, OPFVV,
                        OPIVI, OPIVV, OPMVV, OPMVX, Op, StreamGenerator, alu, csr_insn, csr_read,
                        csr_write, csr_write_imm, encode_opv, move_from_scalar, move_to_scalar,
                        reduction, set_vtype, slide, vsetvli)

OPC_LOAD_FP = 0x07
OPC_STORE_FP = 0x27

# seed, instructions, illegal instructions placed in the stream, resp_ready_i rate
STREAMS = (
    (11, 300, 14, 1.0),
    (12, 300, 14, 0.6),
    (13, 400, 18, 0.8),
    (14, 400, 18, 0.3),
)


def mem_word(store, nf, mew, mop, vm, vs2, rs1, width, vd):
    opcode = OPC_STORE_FP if store else OPC_LOAD_FP
    return ((nf << 29) | (mew << 28) | (mop << 26) | (vm << 25) | (vs2 << 20) | (rs1 << 15)
            | (width << 12) | (vd << 7) | opcode)


# ILLEGAL INSTRUCTIONS
# Each entry gives the instructions to send, the last of which must trap with cause 2
# whatever the vector state. Older set-up instructions run normally.

def illegal_cases(rng):
    odd = rng.choice((1, 3, 5, 7, 9, 11))
    return [
        [Op(encode_opv(0b000001, 1, 4, 8, OPIVV, 12), text="OPIVV funct6 000001")],
        [Op(encode_opv(0b000000, 1, 4, 8, OPFVV, 12), text="vfadd.vv (no float)")],
        [Op(encode_opv(0b100000, 1, 4, 8, OPMVV, 12), text="vdivu.vv (outside the subset)")],
        [Op(encode_opv(0b010111, 1, 4, 8, OPIVV, 12), text="vmv.v.v with vs2 not zero")],
        [Op(encode_opv(0b000000, 0, 4, 8, OPIVV, 0), text="vadd.vv v0, v4, v8, v0.t")],
        [Op(encode_opv(0b010000, 0, 4, 0, OPMVV, 5), text="vmv.x.s masked")],
        [Op(encode_opv(0b010000, 1, 4, 0, OPMVX, 6), rs1=3, text="vmv.s.x with vs2 not zero")],
        [Op(encode_opv(0b110001, 1, 4, 8, OPMVV, odd), text=f"vwadd.vv v{odd} (odd wide destination)")],
        [Op(encode_opv(0b001110, 1, 6, 3, OPIVI, 6), text="vslideup.vi v6, v6, 3 (destination is source)")],
        [Op(csr_insn(CSRRW, 5, CSR_VL, 6), rs1=4, text="csrrw x5, vl, x6 (read-only)")],
        [Op(csr_insn(CSRRS, 5, CSR_VTYPE, 6), rs1=0, text="csrrs x5, vtype, x6 (writes a read-only CSR)")],
        [Op(csr_insn(CSRRWI, 0, CSR_VLENB, 0), text="csrrwi x0, vlenb, 0 (read-only)")],
        [Op(csr_insn(CSRRS, 5, 0x300, 0), text="csrr x5, 0x300 (not a vector CSR)")],
        [Op(csr_insn(CSRRS, 5, 0xC23, 0), text="csrr x5, 0xc23 (not a vector CSR)")],
        [Op(csr_insn(4, 5, CSR_VSTART, 0), text="SYSTEM funct3 4 on vstart")],
        [Op(mem_word(0, 1, 0, 0, 1, 0, 10, 0b110, 8), rs1=0x1000, text="vlseg2e32 (segment)")],
        [Op(mem_word(1, 0, 1, 0, 1, 0, 10, 0b000, 8), rs1=0x1000, text="store with mew set")],
        [Op(mem_word(0, 0, 0, 0, 1, 0, 10, 0b111, 8), rs1=0x1000, text="vle64 (EEW 64)")],
        [Op(mem_word(0, 0, 0, 0, 1, 0b01000, 10, 0b000, 8), rs1=0x1000, text="vl1re8 (whole register)")],
        [Op(mem_word(0, 0, 0, 3, 1, 4, 10, 0b000, 8), rs1=0x1000, text="load mop 3")],
        [Op((0b1000011 << 25) | (7 << 20) | (6 << 15) | (OPCFG << 12) | (5 << 7) | 0x57, rs1=4,
            text="reserved vset encoding")],
        [csr_write_imm(CSR_VSTART, 1), reduction("vredsum", 2, 8, 4)],
        [Op(vsetvli(5, 6, 0b000_101), rs1=9, text="vsetvli to a fractional LMUL (vill)"),
         Op(encode_opv(0b000000, 1, 4, 8, OPIVV, 12), text="vadd.vv under vill")],
    ]


def younger_ops(gen, count):
    """Instructions placed behind a trap. They are sent to the block but not to the model."""
    return [op for op in gen.stream(count + 1)[1:count + 1]]


class PrecisionRun:
    """Wraps the harness to act as the scalar core around a trap. At the edge at which the
    trap response is taken, the younger instructions not yet on the port are dropped. The
    one on the port stays offered, so it becomes the first one sent again, and the rest
    follow it."""

    def __init__(self, harness):
        self.harness = harness
        self.younger = []
        self.kept = None
        original = harness.env.on_response

        def on_response(response):
            original(response)
            if response.trap:
                self.kept = harness.env.offered
                harness.env.pending.clear()

        harness.env.on_response = on_response

    def submit_younger(self, ops):
        env = self.harness.env
        self.younger = []
        self.kept = None
        for op in ops:
            item = env.submit(op.insn, op.rs1, op.rs2, self.harness.next_tag)
            self.harness.next_tag = (self.harness.next_tag + 1) & 7
            self.younger.append((op, item))

    def resend_order(self):
        """Expects the kept offer on the model, and returns the instructions to send again."""
        harness = self.harness
        left = [op for op, item in self.younger if item is not self.kept]
        if self.kept is not None:
            op = next(op for op, item in self.younger if item is self.kept)
            pending = Pending(harness.issued, op.insn & 0xFFFFFFFF, op.rs1 & 0xFFFFFFFF, op.rs2 & 0xFFFFFFFF,
                              op.text, self.kept.tag, harness.model.execute(op.insn, op.rs1, op.rs2))
            pending.item = self.kept
            harness.issued += 1
            harness.expected.append(pending)
            index = next(i for i, (_, item) in enumerate(self.younger) if item is self.kept)
            left = [o for o, _ in self.younger[index + 1:]]
        return left


async def run_stream(dut, stream):
    seed, length, traps, ready_rate = stream
    seed += 1000 * (seed_from_environment() - 1)
    rng = random.Random(seed)
    harness = Harness(dut, seed=seed, resp_ready_rate=ready_rate)
    run = PrecisionRun(harness)
    await harness.start()
    ops = StreamGenerator(seed, illegal_rate=0.0, mixed=True).stream(length)
    younger_gen = StreamGenerator(seed + 500, illegal_rate=0.0, mixed=True)
    places = sorted(rng.sample(range(5, length), traps))
    position = 0
    discarded = resent = 0
    for place in places:
        for op in ops[position:place]:
            await harness.run_op(op)
        position = place
        case = rng.choice(illegal_cases(rng))
        for op in case[:-1]:
            await harness.run_op(op)

        # the illegal instruction, with younger ones right behind it on the port
        trap = harness.issue_op(case[-1])
        if not (trap.expected.trap and trap.expected.cause == CAUSE_ILLEGAL):
            raise MismatchError(f"seed {seed}: {case[-1].text} is legal in the model; the test "
                                f"needs an illegal instruction there")
        behind = younger_ops(younger_gen, rng.randrange(1, 7))
        run.submit_younger(behind)
        await trap.done.wait()
        accepted = sum(1 for _, item in run.younger if item.accept_cycle >= 0)
        discarded += accepted
        again = run.resend_order()

        # nothing younger may have left a trace, and the CSRs are as before the trap
        await harness.drain()
        harness.check_vrf(f"after the trap of {case[-1].text}")
        await harness.check_csrs()

        # the scalar core sends the discarded instructions again
        for op in again:
            await harness.run_op(op)
            resent += 1
    for op in ops[position:]:
        await harness.run_op(op)
    await harness.finish()
    if harness.trap_count < traps:
        raise MismatchError(f"seed {seed}: {harness.trap_count} traps for {traps} illegal instructions")
    dut._log.info(f"seed {seed}: {len(ops)} instructions, {traps} illegal ones, {discarded} younger "
                  f"instructions accepted and discarded, {resent} sent again")
    return discarded


@cocotb.test()
@cocotb.parametrize(stream=STREAMS)
async def illegal_in_stream(dut, stream):
    """Illegal instructions between legal ones trap precisely, and the stream continues."""
    await run_stream(dut, stream)


# NO BODY ELEMENT
# vl = 0, and vstart at or above vl, for one instruction of every kind of each executing
# unit. The response comes, no register changes, and vstart reads back as zero.

def unit_ops(vstart_zero_only):
    ops = [
        alu("vadd", "v", 8, 16, 24),
        alu("vsadd", "x", 8, 16, 0, scalar=0x7F),
        alu("vmseq", "i", 1, 16, 3),
        alu("vmerge", "v", 8, 16, 24, vm=0),
        alu("vmv.v", "x", 8, 0, 0, scalar=5),
        alu("vwadd", "v", 8, 16, 24),
        alu("vnsrl", "i", 8, 16, 2),
        alu("vmul", "v", 8, 16, 24),
        alu("vmacc", "x", 8, 16, 0, scalar=3),
        alu("vwmulu", "v", 8, 16, 24),
        alu("vsmul", "v", 8, 16, 24),
        slide("vslideup", "i", 8, 16, 1),
        slide("vslidedown", "x", 8, 16, 2),
        move_from_scalar(8, 0x1234),
        move_to_scalar(5, 16),
    ]
    if vstart_zero_only:
        ops += [reduction("vredsum", 8, 16, 24), reduction("vwredsum", 8, 16, 24)]
    return ops


@cocotb.test()
async def no_body_element(dut):
    seed = seed_from_environment()
    harness = Harness(dut, seed=seed, resp_ready_rate=0.7)
    await harness.start()
    for op in unit_ops(True):
        await harness.run_op(set_vtype(8, 1, avl=0))
        await harness.run_op(op)
        await harness.run_op(csr_read(CSR_VSTART))
    for op in unit_ops(False):
        for avl, vstart in ((4, 4), (4, 9), (1, 500)):
            await harness.run_op(set_vtype(8, 1, avl=avl))
            await harness.run_op(csr_write(CSR_VSTART, vstart))
            await harness.run_op(op)
            pending = harness.issue_op(csr_read(CSR_VSTART))
            await harness.drain()
            if pending.seen.data != 0:
                raise MismatchError(f"{op.text}: vstart reads {pending.seen.data} after vstart {vstart}, vl {avl}")
    await harness.finish()
