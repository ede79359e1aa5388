import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import alu, mul, set_vtype

ISSUE_TO_WRITEBACK_LIMIT = 4
MUL_ISSUE_TO_WRITEBACK_LIMIT = 6
DEPENDENT_ADD_GAP_LIMIT = 5
BACK_TO_BACK_LIMIT = 1


def report(name, value, limit):
    print(f"TARGET {name}={value} limit={limit}", flush=True)
    assert value <= limit, f"{name} is {value} cycles, over the limit of {limit}"


def watch_writes(dut, writes):
    ports = len(dut.u_vrf.wp_valid_wb.value)

    def hook(cycle):
        valid = int(dut.u_vrf.wp_valid_wb.value)
        if not valid:
            return
        addresses = int(dut.u_vrf.wp_addr_wb.value)
        for port in range(ports):
            if (valid >> port) & 1:
                writes.append((cycle, port, (addresses >> (7 * port)) & 0x7F))
    return hook


async def first_writeback(dut, op, vd=8):
    """Cycles from the accepting edge of op, issued to an idle block, to the write of vd's EG 0."""
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 1)])
    await harness.drain()

    writes = []
    harness.env.edge_hooks.append(watch_writes(dut, writes))
    pending = harness.issue_op(op)
    await harness.drain()
    accept = pending.item.accept_cycle
    target = [cycle for cycle, _, address in writes if address == 4 * vd and cycle >= accept]
    assert target, f"no write of v{vd} EG 0 seen on the write ports after cycle {accept}: {writes}"
    dut._log.info(f"{op.text} accepted in cycle {accept}; writes (cycle, port, EG address): {writes}")
    await harness.finish()
    return target[0] - accept


@cocotb.test()
async def issue_to_writeback(dut):
    cycles = await first_writeback(dut, alu("vadd", "v", 8, 16, 24))
    report("issue_to_writeback", cycles, ISSUE_TO_WRITEBACK_LIMIT)


@cocotb.test()
async def mul_issue_to_writeback(dut):
    cycles = await first_writeback(dut, mul("vmul", "v", 8, 16, 24))
    report("mul_issue_to_writeback", cycles, MUL_ISSUE_TO_WRITEBACK_LIMIT)


class InstructionWrites:
    """Write-port reports by instruction, in dispatch order, from the dispatch bus and the ROB index
    of each report."""

    def __init__(self, dut):
        self.dut = dut
        self.dispatched = []         # (cycle, unit, ROB index)
        self.writes = []             # (cycle, ROB index, EG address)
        self.ports = len(dut.wp_valid.value)

    def __call__(self, cycle):
        dut = self.dut
        valid = int(dut.ds_valid.value)
        if valid:
            self.dispatched.append((cycle, valid.bit_length() - 1, int(dut.ds_rob.value)))
        valid = int(dut.wp_valid.value)
        addresses, robs = int(dut.wp_addr.value), int(dut.wp_rob.value)
        for port in range(self.ports):
            if (valid >> port) & 1:
                self.writes.append((cycle, (robs >> (3 * port)) & 7, (addresses >> (7 * port)) & 0x7F))

    def cycles(self, number):
        """Write cycles of the instruction dispatched number-th since the watch began."""
        assert len(self.dispatched) > number, f"only {len(self.dispatched)} dispatches seen"
        start, _, rob = self.dispatched[number]
        following = [cycle for cycle, _, other in self.dispatched[number + 1:] if other == rob]
        end = following[0] if following else None
        cycles = [cycle for cycle, writer, _ in self.writes
                  if writer == rob and cycle >= start and (end is None or cycle < end)]
        assert cycles, f"instruction {number} (ROB {rob}) made no write"
        return cycles


async def pair_figures(dut, sew, lmul, ops):
    """Runs ops back to back on an idle block with the response port always ready. Returns the
    cycles between the last two responses, the watch of their writes and the harness."""
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(sew, lmul)])
    await harness.drain()

    harness.env.resp_ready_hold = 1
    watch = InstructionWrites(dut)
    harness.env.edge_hooks.append(watch)
    pendings = [harness.issue_op(op) for op in ops]
    await harness.drain()
    harness.env.edge_hooks.remove(watch)
    first, second = pendings[-2], pendings[-1]
    dut._log.info(f"{first.text} then {second.text}: responses in cycles {first.seen.cycle} and "
                  f"{second.seen.cycle}, dispatches (cycle, unit, ROB) {watch.dispatched}")
    return second.seen.cycle - first.seen.cycle, watch, harness


async def completion_gap(dut, name, ops):
    """Cycles between the completions of two dependent instructions, taken as their responses,
    which leave one per cycle with the response port always ready. The gap between their last
    write-backs is logged beside it."""
    gap, watch, harness = await pair_figures(dut, 32, 8, ops)
    writeback_gap = watch.cycles(1)[-1] - watch.cycles(0)[-1]
    dut._log.info(f"{name}: last write-backs {writeback_gap} cycles apart")
    report(name, gap, DEPENDENT_ADD_GAP_LIMIT)
    await harness.finish()


async def back_to_back_gap(dut, name, sew, lmul, ops):
    """Cycles from the first instruction's last write-back to the second's first write-back."""
    _, watch, harness = await pair_figures(dut, sew, lmul, ops)
    first, second = watch.cycles(0), watch.cycles(1)
    dut._log.info(f"{name}: write-backs of the first in cycles {first}, of the second in {second}")
    report(name, second[0] - first[-1], BACK_TO_BACK_LIMIT)
    await harness.finish()


# the consumer's destination is disjoint from the producer's registers
@cocotb.test()
async def dependent_add_gap(dut):
    await completion_gap(dut, "dependent_add_gap", [alu("vadd", "v", 8, 16, 24), alu("vadd", "v", 0, 8, 16)])


# the consumer writes the register group it reads from the producer
@cocotb.test()
async def dependent_add_gap_in_place(dut):
    await completion_gap(dut, "dependent_add_gap_in_place",
                         [alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24)])


# the consumer writes a source group of the producer
@cocotb.test()
async def dependent_add_gap_overwrite(dut):
    await completion_gap(dut, "dependent_add_gap_overwrite",
                         [alu("vadd", "v", 8, 0, 16), alu("vadd", "v", 0, 8, 24)])


@cocotb.test()
async def vmacc_pair_gap(dut):
    await back_to_back_gap(dut, "vmacc_pair_gap", 32, 1, [mul("vmacc", "v", 8, 2, 1), mul("vmacc", "v", 8, 4, 3)])


@cocotb.test()
async def vmul_pair_gap(dut):
    await back_to_back_gap(dut, "vmul_pair_gap", 32, 1, [mul("vmul", "v", 8, 16, 24), mul("vmul", "v", 12, 20, 28)])
