import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import alu, mul, set_vtype

ISSUE_TO_WRITEBACK_LIMIT = 4
MUL_ISSUE_TO_WRITEBACK_LIMIT = 6
DEPENDENT_ADD_GAP_LIMIT = 5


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


@cocotb.test()
async def dependent_add_gap(dut):
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    harness.env.resp_ready_hold = 1
    first = harness.issue_op(alu("vadd", "v", 8, 16, 24))
    second = harness.issue_op(alu("vadd", "v", 0, 8, 16))
    await harness.drain()
    report("dependent_add_gap", second.seen.cycle - first.seen.cycle, DEPENDENT_ADD_GAP_LIMIT)
    await harness.finish()
