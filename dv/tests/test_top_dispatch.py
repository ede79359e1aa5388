import random

import cocotb

from model.rvv_model import Response
from tb.radiation import (CAUSE_VRF, RadiationHarness, deposit_now, register_contents)
from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import CSR_VSTART, Op, alu, csr_write, encode_opv, mul, reduction, set_vtype
from tb.vrf_access import LANES, VLENB

ISSUE_TO_WRITEBACK_LIMIT = 4
MUL_ISSUE_TO_WRITEBACK_LIMIT = 6
NU = 5
UNIT_MUL = 2
MEMORY_WINDOW = 0x0010_0000

# vadc.vvm is outside the subset, so it traps as illegal
ILLEGAL = Op(encode_opv(0b010000, 0, 16, 24, 0, 8), text="vadc.vvm v8, v16, v24, v0")


def salted(salt):
    return seed_from_environment() * 7919 + salt


# TRACE OF THE DISPATCH STAGE, THE UNITS AND THE WRITE PORTS

class Trace:
    """Per cycle, with the cycle numbering of the issue port: allocations, dispatches, flushes,
    squashes, completions and register-file writes."""

    def __init__(self, harness):
        self.dut = harness.dut
        self.allocs = []  # (cycle, ROB index)
        self.dispatches = []  # (cycle, one-hot unit)
        self.writes = []  # (cycle, EG address)
        self.completions = []  # (cycle, unit, ROB index)
        self.flush_waiting = []  # cycles of a flush with an instruction in the dispatch stage
        self.squash_dispatch = []  # cycles of a squash in which an instruction dispatched
        self.full_waiting = []  # cycles of a full ROB with an instruction in the dispatch stage
        self.full_allocs = []  # allocations into a full ROB
        harness.env.edge_hooks.append(self.sample)

    def sample(self, cycle):
        dut = self.dut
        issue = dut.u_issue
        held = int(issue.ds_valid_q.value)
        dispatch = int(issue.ds_valid_o.value)
        alloc = int(issue.alloc_valid_o.value)
        if alloc:
            self.allocs.append((cycle, int(issue.rob_tail_i.value)))
            if int(issue.rob_full_i.value):
                self.full_allocs.append(cycle)
        if dispatch:
            self.dispatches.append((cycle, dispatch))
        if int(issue.flush_i.value) and held:
            self.flush_waiting.append(cycle)
        if int(dut.rp_squash.value) and dispatch:
            self.squash_dispatch.append(cycle)
        if int(issue.rob_full_i.value) and held:
            self.full_waiting.append(cycle)
        valid = int(dut.cpl_valid.value)
        robs = int(dut.cpl_rob.value)
        for unit in range(NU):
            if (valid >> unit) & 1:
                self.completions.append((cycle, unit, (robs >> (3 * unit)) & 7))
        ports = int(dut.u_vrf.wp_valid_wb.value)
        addresses = int(dut.u_vrf.wp_addr_wb.value)
        for port in range(len(dut.u_vrf.wp_valid_wb.value)):
            if (ports >> port) & 1:
                self.writes.append((cycle, (addresses >> (7 * port)) & 0x7F))

    def alloc_after(self, start):
        """Allocations from cycle start on, in order."""
        return [entry for entry in self.allocs if entry[0] >= start]

    def completion_of(self, rob, after):
        return next(cycle for cycle, _, index in self.completions if index == rob and cycle >= after)

    def writes_to(self, first_eg, count, after=0):
        return [cycle for cycle, address in self.writes if first_eg <= address < first_eg + count and cycle >= after]


async def wait_accepted(harness, pending):
    while pending.item.accept_cycle < 0:
        await harness.env.cycles(1)


def group_egs(reg, lmul):
    return 4 * reg, 4 * lmul


# VSET FOLLOWED AT ONCE BY A DEPENDENT INSTRUCTION

@cocotb.test()
async def vset_then_dependent_queued(dut):
    """Both ALUs are busy and a third add waits in the dispatch stage, so the vset and the multiply
    that depends on its vtype wait in the queue. The multiply dispatches in the cycle after the vset."""
    harness = Harness(dut, seed=salted(1), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 4)])
    await harness.drain()
    trace = Trace(harness)
    start = harness.env.cycle
    ops = [alu("vadd", "v", 8, 16, 24), alu("vadd", "v", 12, 16, 24), alu("vadd", "v", 20, 16, 24),
           set_vtype(16, 1), mul("vmul", "v", 1, 2, 3)]
    pendings = [harness.issue_op(op) for op in ops]
    await harness.drain()
    allocs = trace.alloc_after(start)
    assert len(allocs) == len(ops), f"{len(allocs)} allocations for {len(ops)} instructions"
    vset_cycle, mul_cycle = allocs[3][0], allocs[4][0]
    assert pendings[4].item.accept_cycle < vset_cycle, \
        f"the multiply was accepted in cycle {pendings[4].item.accept_cycle}, after the vset dispatched " \
        f"in {vset_cycle}, so it did not wait in the queue"
    assert mul_cycle == vset_cycle + 1, f"vset dispatched in cycle {vset_cycle}, the multiply in {mul_cycle}"
    await harness.finish()


@cocotb.test()
async def vset_then_add_empty_queue(dut):
    """A vset meets an empty queue and an add follows it on the next cycle: the add still writes
    its first element group four cycles after it was accepted."""
    harness = Harness(dut, seed=salted(2), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(8, 2)])
    await harness.drain()
    trace = Trace(harness)
    vset = harness.issue_op(set_vtype(32, 1))
    add = harness.issue_op(alu("vadd", "v", 8, 16, 24))
    await harness.drain()
    accept = add.item.accept_cycle
    assert accept == vset.item.accept_cycle + 1, \
        f"vset accepted in cycle {vset.item.accept_cycle}, the add in {accept}"
    first = trace.writes_to(4 * 8, 1, after=accept)
    assert first, "no write of v8 EG 0 after the add was accepted"
    cycles = first[0] - accept
    print(f"TARGET vset_then_issue_to_writeback={cycles} limit={ISSUE_TO_WRITEBACK_LIMIT}", flush=True)
    assert cycles <= ISSUE_TO_WRITEBACK_LIMIT, f"issue to first write-back {cycles} cycles behind a vset"
    await harness.finish()


# FIRST MICRO-OP READING ITS OWN DESTINATION

@cocotb.test()
async def macc_reads_own_destination(dut):
    """vmacc.vv v8, v1, v2 meets an empty queue. Its first micro-op reads v8 in the dispatch cycle,
    before the tag is written, and must not fail the guard vote when the dispatch clears the ready
    bits, so the first write-back comes six cycles after issue and no replay is seen."""
    harness = Harness(dut, seed=salted(12), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 1)])
    await harness.drain()
    trace = Trace(harness)
    squashes = []
    harness.env.edge_hooks.append(lambda cycle: squashes.append(cycle) if int(dut.rp_squash.value) else None)
    macc = harness.issue_op(mul("vmacc", "v", 8, 2, 1))
    await harness.drain()
    accept = macc.item.accept_cycle
    first = trace.writes_to(4 * 8, 1, after=accept)
    assert first, "no write of v8 EG 0 after the multiply-add was accepted"
    cycles = first[0] - accept
    print(f"TARGET macc_issue_to_writeback={cycles} limit={MUL_ISSUE_TO_WRITEBACK_LIMIT}", flush=True)
    assert not squashes, f"replay squash in cycles {squashes} without an upset"
    assert cycles <= MUL_ISSUE_TO_WRITEBACK_LIMIT, f"issue to first write-back {cycles} cycles"
    await harness.finish()


# First micro-ops whose source group overlaps the destination group, with the vtype they run at
OWN_DESTINATION_CASES = {
    "narrow": ((16, 1), alu("vnsrl", "v", 8, 8, 3)),
    "compare": ((32, 2), alu("vmseq", "v", 8, 8, 4)),
    "compare_into_mask": ((32, 2), alu("vmseq", "v", 0, 8, 4, vm=0)),
    "widen": ((8, 2), alu("vwadd", "v", 8, 10, 12)),
}


@cocotb.test()
@cocotb.parametrize(case=tuple(OWN_DESTINATION_CASES))
async def own_destination_no_replay(dut, case):
    """A first micro-op that reads a register of its own destination in the dispatch cycle is not
    replayed when no upset was deposited."""
    vtype, op = OWN_DESTINATION_CASES[case]
    harness = Harness(dut, seed=salted(13), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(*vtype)])
    await harness.drain()
    squashes = []
    harness.env.edge_hooks.append(lambda cycle: squashes.append(cycle) if int(dut.rp_squash.value) else None)
    await harness.run_ops([op])
    await harness.drain()
    assert not squashes, f"{op.text}: replay squash in cycles {squashes} without an upset"
    await harness.finish()


# DISPATCH REFUSED BY A HAZARD

HAZARDS = ("war", "waw_other_unit", "busy_unit", "rob_full")
MUL_LATENCY = 5  # grant to write-back


@cocotb.test()
@cocotb.parametrize(hazard=HAZARDS)
async def dispatch_refused(dut, hazard):
    """The waiting instruction's unit is idle, so its staged first request would win a grant, but
    the hazard keeps it in the dispatch stage until the rule of the hazard is met."""
    harness = Harness(dut, seed=salted(10 + HAZARDS.index(hazard)), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    trace = Trace(harness)
    start = harness.env.cycle

    if hazard == "rob_full":
        # responses are held, so nothing commits and the ninth instruction finds the ROB full
        harness.env.resp_ready_hold = 0
        await harness.run_ops([set_vtype(32, 1)])
        ops = [alu("vadd", "v", 1 + index, 20, 24) for index in range(10)]
        for op in ops:
            harness.issue_op(op)
        for _ in range(40):
            await harness.env.cycles(1)
        assert trace.full_waiting, "no instruction waited in the dispatch stage behind a full ROB"
        assert not trace.full_allocs, f"allocation into a full ROB in cycles {trace.full_allocs}"
        harness.env.resp_ready_hold = None
        await harness.finish()
        return

    # Pairs that keep the whole-instruction hold (microarchitecture, Hazards per element group):
    # a reader outside the aligned class in another unit, and a second writer in another unit
    # whose EGs differ from the first's.
    if hazard == "war":
        older, newer = reduction("vredsum", 1, 16, 2), alu("vxor", "v", 16, 0, 0)
    elif hazard == "waw_other_unit":
        older, newer = reduction("vredsum", 8, 16, 24), alu("vadd", "v", 8, 0, 0)
    else:
        older, newer = mul("vmul", "v", 8, 16, 24), mul("vmul", "v", 0, 16, 24)
    first = harness.issue_op(older)
    second = harness.issue_op(newer)
    await harness.drain()
    allocs = trace.alloc_after(start)
    (first_cycle, first_rob), (second_cycle, _) = allocs[0], allocs[1]
    assert second.item.accept_cycle <= first_cycle + 1, "the second instruction did not arrive in time"
    if hazard == "busy_unit":
        # the unit takes a new instruction only once the previous one has been granted its last
        # micro-op, which writes back five cycles after its grant
        last_write = max(trace.writes_to(*group_egs(8, 8), after=first_cycle))
        assert second_cycle > last_write - MUL_LATENCY, \
            f"second multiply dispatched in cycle {second_cycle}, the first wrote its last EG in {last_write}"
    else:
        # the in-flight table sees a completion one cycle later
        done = trace.completion_of(first_rob, first_cycle)
        assert second_cycle > done, \
            f"{newer.text} dispatched in cycle {second_cycle}, {older.text} completed in {done}"
    dest = 16 if hazard == "war" else 8 if hazard == "waw_other_unit" else 0
    early = [cycle for cycle in trace.writes_to(*group_egs(dest, 8), after=start)
             if cycle <= second_cycle and hazard != "waw_other_unit"]
    assert not early, f"{newer.text} wrote before its dispatch in cycles {early}"
    await harness.finish()


# CHAINED CONSUMER DISPATCHED AS ITS PRODUCER WRITES EG 0

@cocotb.test()
async def chained_consumer_at_first_write(dut):
    harness = Harness(dut, seed=salted(20), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    trace = Trace(harness)
    hits = []
    for delay in range(7):
        start = harness.env.cycle
        producer = harness.issue_op(alu("vadd", "v", 8, 16, 24))
        await wait_accepted(harness, producer)
        await harness.env.cycles(delay)
        harness.issue_op(alu("vadd", "v", 0, 8, 24))
        await harness.drain()
        harness.check_vrf(f"after the pair with delay {delay}")
        allocs = trace.alloc_after(start)
        first_write = trace.writes_to(4 * 8, 1, after=allocs[0][0])[0]
        if allocs[1][0] == first_write:
            hits.append(delay)
    assert hits, "the consumer never dispatched in the cycle its producer wrote EG 0"
    harness.log.info(f"consumer dispatched with the producer's first write for delays {hits}")
    await harness.finish()


# TRAP AND FLUSH WHILE AN INSTRUCTION WAITS TO DISPATCH

def younger_same_unit(dest=24):
    """Two adds to one destination: the second waits in the dispatch stage for the first's ALU."""
    return [alu("vadd", "v", dest, 12, 4), alu("vsub", "v", dest, 4, 12), alu("vxor", "v", 28, 12, 4)]


@cocotb.test()
async def trap_in_dispatch_cycle_illegal(dut):
    harness = Harness(dut, seed=salted(30), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 4)])
    await harness.drain()
    trace = Trace(harness)
    harness.issue_op(alu("vadd", "v", 8, 12, 16))
    trap = harness.issue_op(ILLEGAL)
    assert trap.expected.trap, "the model does not trap the illegal instruction"
    for op in younger_same_unit():
        harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)", Response())
    await trap.done.wait()
    harness.env.withdraw()
    await harness.drain()
    assert trace.flush_waiting, "the flush never met an instruction in the dispatch stage"
    await harness.finish()


@cocotb.test()
async def trap_in_dispatch_cycle_memory_fault(dut):
    harness = Harness(dut, seed=salted(31), resp_ready_rate=1.0)
    await harness.start()
    harness.axi.set_traffic(4, 0.0)
    harness.axi.preload(MEMORY_WINDOW, random.Random(harness.seed).randbytes(0x1000))
    await harness.run_ops([set_vtype(8, 1)])
    await harness.drain()
    trace = Trace(harness)
    base, faulting = MEMORY_WINDOW + 0x100, 6
    harness.model.fault_addresses.add(base + faulting)
    # vle8.v v8, (x10)
    load = Op((1 << 25) | (10 << 15) | (8 << 7) | 0x07, rs1=base, text=f"vle8.v v8, ({base:#x})")
    pending = harness.issue_op(load)
    assert pending.expected.trap and pending.expected.vstart == faulting, \
        f"the model answers {load.text} with {pending.expected}"
    # the first younger add waits for the load to complete (WAW with another unit)
    for op in younger_same_unit(8):
        harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)", Response())
    await pending.done.wait()
    harness.env.withdraw()
    await harness.drain()
    assert trace.flush_waiting, "the flush never met an instruction in the dispatch stage"
    harness.check_vrf("after the load fault")
    harness.model.fault_addresses.clear()
    await harness.run_ops([csr_write(CSR_VSTART, 0), load] + younger_same_unit(8))
    await harness.finish()


@cocotb.test()
async def trap_in_dispatch_cycle_double_bit(dut):
    harness = RadiationHarness(dut, seed=salted(32))
    await harness.start()
    trace = Trace(harness)
    rng = random.Random(harness.seed)
    await harness.restart_from(register_contents(rng))
    await harness.run_restartable([set_vtype(32, 4)])
    # lane 1 of v16 EG 5, two data bits
    await deposit_now(harness, lambda: harness.radiation.flip_word(1, 4 * 16 + 5, [3, 17]))
    harness.traps.clear()
    await harness.run_restartable([alu("vadd", "v", 24, 16, 8)] + younger_same_unit())
    assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one uncorrectable word"
    assert harness.traps[0].response.cause == CAUSE_VRF
    assert trace.flush_waiting, "the flush never met an instruction in the dispatch stage"
    await harness.finish_radiation()


# REPLAY SQUASH IN THE DISPATCH CYCLE

@cocotb.test()
async def replay_squash_in_dispatch_cycle(dut):
    """A corrected single-bit upset in the add's source squashes RD in the cycle the multiply
    dispatches; the multiply's first request is not granted then and is presented again."""
    harness = RadiationHarness(dut, seed=salted(40))
    await harness.start()
    trace = Trace(harness)
    rng = random.Random(harness.seed)
    contents = register_contents(rng)
    hits = []
    for eg in range(1, 9):
        await harness.restart_from(contents)
        await harness.run_restartable([set_vtype(32, 8)])
        await harness.drain()
        await deposit_now(harness, lambda: harness.radiation.flip_word(eg % LANES, 4 * 16 + eg, [eg]))
        before = len(trace.squash_dispatch)
        add = harness.issue_op(alu("vadd", "v", 8, 16, 24))
        await wait_accepted(harness, add)
        await harness.env.cycles(2)
        harness.issue_op(mul("vmul", "v", 0, 24, 24))
        await harness.drain()
        if len(trace.squash_dispatch) > before:
            hits.append(eg)
        if harness.traps:
            raise MismatchError(f"a single-bit upset trapped: {harness.traps[0].response}")
        await harness.finish_radiation()
    assert hits, "no squash fell in a dispatch cycle"
    harness.log.info(f"squash in the dispatch cycle for upsets in v16 EG {hits}")


# ILLEGAL INSTRUCTION WITH A NONZERO VSTART

@cocotb.test()
async def illegal_keeps_vstart(dut):
    """The illegal instruction enters the dispatch stage as the vstart write dispatches, so it is
    decoded again. Its trap carries vstart 5, vstart stays 5 and the next add starts there."""
    harness = Harness(dut, seed=salted(50), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 1)])
    await harness.drain()
    harness.issue_op(csr_write(CSR_VSTART, 5))
    trap = harness.issue_op(ILLEGAL)
    assert trap.expected.trap and trap.expected.vstart == 5, f"the model answers {trap.expected}"
    younger = alu("vadd", "v", 8, 16, 24)
    harness.issue_unmodelled(younger.insn, younger.rs1, younger.rs2, younger.text + " (younger than the trap)",
                             Response())
    await trap.done.wait()
    harness.env.withdraw()
    await harness.drain()
    await harness.check_csrs()
    await harness.run_ops([alu("vadd", "v", 8, 16, 24)])
    await harness.finish()


# SUPPRESSED LAST WRITE-BACK WHILE THE NEXT INSTRUCTION WAITS FOR THE UNIT

SUPPRESSED_UNITS = {
    "alu": (alu("vadd", "v", 16, 8, 24, vm=0), alu("vadd", "v", 16, 4, 5)),
    "mul": (mul("vmul", "v", 16, 8, 24, vm=0), mul("vmul", "v", 16, 4, 5)),
}


@cocotb.test()
@cocotb.parametrize(unit=tuple(SUPPRESSED_UNITS))
async def suppressed_last_writeback(dut, unit):
    """The masked instruction's last EG (v16 EG 3) merges into an uncorrectable old word. The write
    is suppressed and the trap is taken at that instruction with vstart at the start of EG 3, while
    the next instruction to the same destination waits for the same unit."""
    first, second = SUPPRESSED_UNITS[unit]
    harness = RadiationHarness(dut, seed=salted(60 + len(unit)))
    await harness.start()
    for lane in range(LANES):
        rng = random.Random(harness.seed * 4 + lane)
        element = 12 + lane  # SEW 32: element 12 + lane of v16 lies in EG 3, lane `lane`

        def fill(reg, element=element):
            if reg != 0:
                return None
            mask = bytearray(b"\xff" * VLENB)
            mask[element // 8] &= ~(1 << (element % 8)) & 0xFF
            return mask

        await harness.restart_from(register_contents(rng, fill))
        await harness.run_restartable([set_vtype(32, 1)])
        await deposit_now(harness, lambda lane=lane: harness.radiation.flip_word(lane, 4 * 16 + 3, [1, 20]))
        harness.traps.clear()
        await harness.run_restartable([first, second])
        assert len(harness.traps) == 1, f"{unit} lane {lane}: {len(harness.traps)} traps for one upset"
        record = harness.traps[0]
        assert record.index == 0, f"{unit} lane {lane}: trap at {record.text}, expected at {first.text}"
        assert record.response.cause == CAUSE_VRF
        assert record.response.vstart == 12, \
            f"{unit} lane {lane}: vstart {record.response.vstart}, expected 12, the first element of EG 3"
        await harness.finish_radiation()
