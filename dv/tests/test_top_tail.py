import random

import cocotb
from cocotb.triggers import RisingEdge

from model.rvv_model import CAUSE_LOAD_FAULT, CAUSE_STORE_FAULT, Response
from tb.radiation import (CAUSE_VRF, RadiationHarness, deposit_now, model_word, register_contents,
                          report_target, tval_of)
from tb.runner import MismatchError, seed_from_environment
from tb.streams import CSR_VSTART, alu, csr_read, set_vtype, vlmax
from tb.vrf_access import EGS_PER_REG, VLENB
from test_top_memory import (RAM_LATENCY, WINDOW, WINDOW_BYTES, active_elements, expect_trap, mask_bytes,
                             memory_harness, memory_op, set_element, set_reg)

LONG_WRITE = (16, 24)          # write responses late enough that every write is sent before the first
SHORT_READ = 3
TRAP_LATENCY_LIMIT = 8
OVERLAP_WRITE_LATENCY = 16


def salted(salt):
    return seed_from_environment() * 7919 + salt


async def tail_harness(dut, salt, read_latency=SHORT_READ, write_latency=LONG_WRITE, pause_rate=0.0,
                       resp_ready_rate=0.8):
    harness = await memory_harness(dut, salted(salt), resp_ready_rate=resp_ready_rate)
    harness.axi.set_traffic(read_latency, pause_rate, write_latency=write_latency)
    return harness


def store_record(harness, pending):
    for record in harness.axi.monitor.records:
        if record.pending is pending:
            return record
    return None


async def wait_store_sent(harness, pending, limit=2000):
    """Waits until the store has sent each of its writes and has at least one unanswered."""
    monitor = harness.axi.monitor
    for _ in range(limit):
        await RisingEdge(harness.dut.clk_i)
        record = store_record(harness, pending)
        if record is not None and record.sent_all is not None and monitor.b_count < monitor.aw_count:
            return
    raise MismatchError(f"seed {harness.seed}: {pending.text} never had every write sent with a "
                        f"response still due")


def store_loose(harness, vd, eew, base, first, vl, vm=1):
    """Bytes a store that trapped at element first may already have written above it, with their data."""
    width = eew // 8
    loose = {}
    for index in active_elements(harness, vl, vm, first):
        value = harness.model.element(vd, index, eew).to_bytes(width, "little")
        for k in range(width):
            loose.setdefault(base + index * width + k, set()).add(value[k])
    return loose


def accept_loose(harness, loose):
    for address in loose:
        harness.axi.reference.write(address, harness.axi.system.read(address, 1))


def younger(harness, ops):
    """Queues instructions behind one that traps; the trap discards them, so they get no response.

    The model does not run them, but the monitor gets the accesses that they make if the older one
    completes, which start at element 0.
    """
    model = harness.model
    for op in ops:
        vstart, model.vstart = model.vstart, 0
        plan = harness.axi.plan(op.insn, op.rs1, op.rs2, op.text)
        model.vstart = vstart
        pending = harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)",
                                           Response())
        if plan is not None:
            harness.axi.announce(plan, pending)


# STORE THEN LOAD

@cocotb.test()
@cocotb.parametrize(target=("same", "adjacent", "disjoint"))
async def store_then_load(dut, target):
    harness = await tail_harness(dut, 10 + ("same", "adjacent", "disjoint").index(target))
    rng = random.Random(harness.seed)
    for eew, lmul, offset in ((32, 1, 0), (32, 2, 2), (8, 1, 5), (16, 4, 0)):
        width = eew // 8
        vl = vlmax(eew, lmul)
        base = WINDOW + 0x800 * rng.randrange(1, 16) + offset
        end = base + vl * width
        if target == "same":
            # from inside the store's bytes into its last block
            load_base = base + width * rng.randrange(1, vl // 2)
        elif target == "adjacent":
            load_base = (end + 15) & ~15
        else:
            load_base = base + 0x8000
        ops = [set_vtype(eew, lmul),
               memory_op(True, "unit", eew, 8, base),
               memory_op(False, "unit", eew, 16, load_base),
               alu("vxor", "v", 24, 16, 8) if lmul <= 4 and eew == 32 else alu("vadd", "i", 16, 16, 1)]
        if target == "adjacent":
            # and bytes that end just below the store's first block
            ops.append(memory_op(True, "unit", eew, 8, base + 0x40))
            ops.append(memory_op(False, "unit", 8, 4, ((base + 0x40) & ~15) - vl))
        await harness.run_ops(ops)
        await harness.drain()
        harness.check_vrf(f"after e{eew} m{lmul} at {base:#x}")
        harness.axi.check(f"after e{eew} m{lmul} at {base:#x}")
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(target=("same", "overlap", "disjoint"))
async def store_then_store(dut, target):
    harness = await tail_harness(dut, 20 + ("same", "overlap", "disjoint").index(target))
    rng = random.Random(harness.seed)
    for eew, lmul, offset in ((32, 1, 0), (32, 2, 3), (8, 2, 0)):
        width = eew // 8
        base = WINDOW + 0x800 * rng.randrange(1, 16) + offset
        second = {"same": base, "overlap": base + width * 5 + 1, "disjoint": base + 0x8000}[target]
        ops = [set_vtype(eew, lmul),
               memory_op(True, "unit", eew, 8, base),
               memory_op(True, "unit", eew, 16, second),
               memory_op(False, "unit", 8, 24, base - 16)]
        await harness.run_ops(ops)
        await harness.drain()
        harness.axi.check(f"after the stores at {base:#x} and {second:#x}")
    await harness.finish()


@cocotb.test()
async def store_then_chained_indexed_load(dut):
    """The index group of the load is written by the instruction just before it, so its index reads
    chain on that write while the store's responses are due."""
    harness = await tail_harness(dut, 30)
    rng = random.Random(harness.seed)
    await harness.run_ops([set_vtype(32, 2)])
    base = WINDOW + 0x1000
    # offsets into the stored bytes, the blocks next to them and far away
    offsets = []
    for _ in range(vlmax(32, 2)):
        offsets.append(rng.choice((rng.randrange(0, 128, 4), rng.randrange(128, 192, 4),
                                   rng.randrange(0x2000, 0x3000, 4))))
    contents = [bytearray(VLENB) for _ in range(2)]
    for index, value in enumerate(offsets):
        set_element(harness, contents, 20, index, 32, value - 1)
    for r in range(2):
        await set_reg(harness, 20 + r, contents[r])
    ops = [memory_op(True, "unit", 32, 8, base),
           alu("vadd", "i", 16, 20, 1),
           memory_op(False, "indexed", 32, 24, base, vs2=16)]
    await harness.run_ops(ops)
    await harness.finish()


# ACCESS FAULTS OF A STORE WHOSE WRITES HAVE ALL BEEN SENT

UNIT_FAULTS = ("last", "middle", "two")
INACTIVE = {"last": (28,), "middle": (17,), "two": (13, 22)}      # masked-off elements in failed beats


@cocotb.test()
@cocotb.parametrize(case=UNIT_FAULTS, active=(True, False), offset=(0, 2))
async def unit_store_error_then_load(dut, case, active, offset):
    harness = await tail_harness(dut, 40 + 4 * UNIT_FAULTS.index(case) + 2 * active + offset,
                                 write_latency=(18, 18))
    rng = random.Random(harness.seed)
    eew, vl = 32, 30
    base = WINDOW + 0x2000 + 0x100 * rng.randrange(8) + offset
    vm = 1
    if not active:
        bits = [True] * vl
        for index in INACTIVE[case]:
            bits[index] = False
        await set_reg(harness, 0, mask_bytes(bits))
        vm = 0
        faults = tuple(base + 4 * index + rng.randrange(4) for index in INACTIVE[case])
        if case == "last":
            # and a tail byte in the last beat
            faults += (base + 4 * vl + 1,)
    elif case == "middle" and offset:
        # an element that starts in the beat before the failed one
        element = [15]
        faults = (base + 4 * 15 + 3,)
    else:
        element = {"last": [vl - 1], "middle": [17], "two": [9, 25]}[case]
        faults = tuple(base + 4 * index + rng.randrange(4) for index in element)
    await harness.run_ops([set_vtype(eew, 2, avl=vl)])
    await harness.drain()
    store = memory_op(True, "unit", eew, 8, base, vm=vm)
    load = memory_op(False, "unit", eew, 16, base + 16)
    harness.model.fault_addresses.update(faults)

    if not active:
        await harness.run_ops([store, load])
        await harness.drain()
        harness.check_vrf("after the clean resolution")
        harness.axi.check("after the clean resolution")
        harness.model.fault_addresses.clear()
        await harness.finish()
        return

    first = min(element)
    pending = harness.issue_op(store)
    want = pending.expected
    assert want.trap and want.cause == 7 and want.vstart == first, \
        f"the test set-up is wrong: the model answers {store.text} with {want}"
    younger(harness, [load, alu("vadd", "v", 24, 16, 16)])
    await pending.done.wait()
    harness.env.withdraw()
    await harness.drain()
    loose = store_loose(harness, 8, eew, base, first, vl)
    harness.axi.check(f"after the store fault at element {first}", loose=loose)
    accept_loose(harness, loose)
    harness.check_vrf(f"after the store fault at element {first}")

    harness.model.fault_addresses.clear()
    await harness.run_ops([store, load, alu("vadd", "v", 24, 16, 16)])
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(mode=("strided", "indexed"))
async def element_store_error_then_load(dut, mode):
    harness = await tail_harness(dut, 50 + (mode == "indexed"), write_latency=(18, 22))
    rng = random.Random(harness.seed)
    vl = 8
    await harness.run_ops([set_vtype(32, 1, avl=vl)])
    base = WINDOW + 0x3000
    if mode == "strided":
        stride = 24
        addresses = [base + stride * index for index in range(vl)]
        store = memory_op(True, "strided", 32, 8, base, stride)
    else:
        order = list(range(vl))
        rng.shuffle(order)
        indexes = bytearray(harness.model.vregs[4])
        for index, slot in enumerate(order):
            indexes[4 * index:4 * index + 4] = (slot * 8).to_bytes(4, "little")
        await set_reg(harness, 4, indexes)
        addresses = [base + slot * 8 for slot in order]
        store = memory_op(True, "indexed", 32, 8, base, vs2=4)
    middle = vl // 2
    harness.model.fault_addresses.add(addresses[middle] + rng.randrange(4))
    load = memory_op(False, "unit", 32, 16, base)

    pending = harness.issue_op(store)
    want = pending.expected
    assert want.trap and want.cause == 7 and want.vstart == middle and want.data == addresses[middle], \
        f"the test set-up is wrong: the model answers {store.text} with {want}"
    younger(harness, [load])
    await pending.done.wait()
    harness.env.withdraw()
    await harness.drain()
    loose = {}
    for index in range(middle + 1, vl):
        value = harness.model.element(8, index, 32).to_bytes(4, "little")
        for k in range(4):
            loose[addresses[index] + k] = {value[k]}
    harness.axi.check("after the store fault", loose=loose)
    accept_loose(harness, loose)
    harness.check_vrf("after the store fault")

    harness.model.fault_addresses.clear()
    await harness.run_ops([store, load])
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(target=("same", "disjoint"))
async def younger_load_error(dut, target):
    """The load behind a store gets the error response while the store's responses are due."""
    harness = await tail_harness(dut, 60 + (target == "same"))
    vl = 32
    await harness.run_ops([set_vtype(32, 2, avl=vl)])
    base = WINDOW + 0x4000
    # the load reads the store's upper blocks and faults above them
    load_base = base + 64 if target == "same" else base + 0x1000
    faulting = 20
    harness.model.fault_addresses.add(load_base + 4 * faulting + 2)
    store = memory_op(True, "unit", 32, 8, base)
    load = memory_op(False, "unit", 32, 16, load_base)
    harness.issue_op(store)
    await expect_trap(harness, load, CAUSE_LOAD_FAULT, faulting)
    await harness.drain()
    harness.check_vrf("after the load fault")
    harness.axi.check("after the load fault")
    harness.model.fault_addresses.clear()
    await harness.run_ops([load, alu("vadd", "v", 24, 16, 16)])
    await harness.finish()


# REGISTER-FILE ERROR WHILE A STORE'S RESPONSES ARE DUE

@cocotb.test()
async def vrf_double_while_store_responses_due(dut):
    """A double-bit error found by a younger instruction while the oldest store waits for its write
    responses: the store commits, and the trap is taken at the next instruction."""
    harness = RadiationHarness(dut, seed=salted(70))
    await harness.start()
    monitor = harness.axi.monitor
    worst = 0
    for run in range(4):
        rng = random.Random(f"tail double {harness.seed} {run}")
        await harness.restart_from(register_contents(rng))
        harness.axi.preload(WINDOW, rng.randbytes(WINDOW_BYTES // 4))
        harness.axi.set_traffic(SHORT_READ, 0.0, write_latency=(24, 28))
        await harness.run_restartable([set_vtype(32, 1)])
        base = WINDOW + 0x100 * rng.randrange(16)
        lane, eg = run % 4, rng.randrange(EGS_PER_REG)
        ops = [memory_op(True, "unit", 32, 8, base), alu("vadd", "v", 24, 16, 12),
               memory_op(False, "unit", 32, 20, base)]
        harness.traps.clear()
        harness.probes.clear()
        harness.probes.need("err_valid_o")
        monitor.trace = []

        harness.index = 0
        store = harness.issue_op(ops[0])
        await wait_store_sent(harness, store)
        await deposit_now(harness, lambda: harness.radiation.flip_word(lane, 4 * 16 + eg, [run, 20 + run]))
        harness.index = 1
        harness.issue_op(ops[1])
        harness.index = 2
        harness.issue_op(ops[2])
        harness.index = None
        await harness.drain()

        if harness.trap_pending is None:
            raise MismatchError(f"seed {harness.seed} run {run}: no trap for the double-bit upset")
        if store.seen is None or store.seen.trap:
            raise MismatchError(f"seed {harness.seed} run {run}: the store answered {store.seen}, "
                                f"expected a response without trap")
        record = await harness.take_trap()
        if record.index != 1:
            raise MismatchError(f"seed {harness.seed} run {run}: trap at {record.text}, expected at "
                                f"{ops[1].text}, the instruction after the store")
        writes = [cycle for cycle, kind, txn in monitor.trace if kind == "b" and txn.record is not None
                  and txn.record.pending is store]
        detection = harness.probes.detection_before(record.response.cycle)
        if detection is None or detection >= writes[-1]:
            raise MismatchError(f"seed {harness.seed} run {run}: detection in cycle {detection}, not "
                                f"before the store's last write response in cycle {writes[-1]}")
        latency = harness.probes.offer_of(record.response.cycle) - max(detection, writes[-1])
        worst = max(worst, latency)
        monitor.trace = None
        harness.axi.check(f"after the trap, run {run}")
        start = await harness.handle_trap(record)
        await harness.run_restartable(ops[start:])
        await harness.finish_radiation()
        harness.axi.check(f"run {run}")
        harness.log.info(f"run {run}: trap {record.response}, {latency} cycles after the later of the "
                         f"detection and the store's last write response")
    report_target("tail_store_trap_latency", worst, TRAP_LATENCY_LIMIT)


# RESET WHILE A STORE'S RESPONSES ARE DUE

@cocotb.test()
async def reset_while_store_responses_due(dut):
    harness = await tail_harness(dut, 80, write_latency=(30, 40))
    monitor = harness.axi.monitor
    base = WINDOW + 0x5000
    await harness.run_ops([set_vtype(32, 2)])
    await harness.drain()
    store = harness.issue_op(memory_op(True, "unit", 32, 8, base))
    harness.issue_op(memory_op(False, "unit", 32, 16, base + 0x400))
    harness.issue_op(alu("vadd", "v", 24, 16, 16))
    await wait_store_sent(harness, store)
    harness.log.info(f"reset at cycle {harness.env.cycle} with {monitor.aw_count - monitor.b_count} "
                     f"writes and {len(monitor.reads)} reads outstanding")

    await harness.reset(wait_ready=False)
    ready = harness.first_high("issue_ready_o")
    first = harness.issue_op(set_vtype(32, 2))
    access = harness.issue_op(memory_op(False, "unit", 32, 16, base))
    await harness.run_ops([memory_op(True, "unit", 32, 16, base + 8), memory_op(False, "unit", 8, 4, base),
                           alu("vadd", "v", 24, 16, 16)])
    await harness.drain()
    assert first.item.accept_cycle == ready[0], \
        f"the first instruction was accepted in cycle {first.item.accept_cycle}, ready rose in {ready[0]}"
    harness.log.info(f"issue_ready_o rose in cycle {ready[0]}, the load was accepted in cycle "
                     f"{access.item.accept_cycle}")
    await harness.finish()


# LOOP OVER BUFFERS

@cocotb.test()
@cocotb.parametrize(overlap=(False, True))
async def load_compute_store_traffic(dut, overlap):
    harness = await tail_harness(dut, 90 + overlap, read_latency=12, write_latency=(0, 24), pause_rate=0.3,
                                 resp_ready_rate=0.6)
    source = WINDOW + 0x6000
    target = source + 32 if overlap else source + 0x4000
    ops = [set_vtype(32, 1, avl=16)]
    for step in range(16):
        ops.append(memory_op(False, "unit", 32, 1, source + 64 * step))
        ops.append(alu("vadd", "i", 2, 1, step + 1))
        ops.append(memory_op(True, "unit", 32, 2, target + 64 * step + 4 * (step % 3)))
    await harness.run_ops(ops)
    await harness.finish()


# A LOAD FAULT WHILE A REGISTER-FILE ERROR IS PENDING
# When a load meets both, the trap names the lower of the faulting element (cause 5) and the first
# unwritten element (cause 24), so the response is either the fault at its element with every element
# below it written, or cause 24 at an element no higher than the faulting one.

class EitherTrapHarness(RadiationHarness):
    """Takes cause 24 also at a load or store that the model expects to fault."""

    def _on_response(self, response):
        pending = self.expected[0] if self.expected else None
        if (response.trap and response.cause == CAUSE_VRF and pending is not None and pending.expected.trap
                and pending.expected.cause in (CAUSE_LOAD_FAULT, CAUSE_STORE_FAULT)):
            self.expected.popleft()
            pending.seen = response
            if response.tag != pending.tag:
                raise MismatchError(f"seed {self.seed} cycle {response.cycle}: trap {response} carries "
                                    f"tag {response.tag}, expected {pending.tag}")
            self.trap_count += 1
            for later in self.expected:
                later.done.set()
            self.expected.clear()
            self.env.withdraw()
            self.trap_pending = pending
            pending.done.set()
            return
        super()._on_response(response)
        # the scalar core withdraws what it offered behind any trap, the access fault included
        if response.trap:
            self.env.withdraw()


async def judge_meeting(harness, pending, faulting, tval, word, where):
    """Checks the trap of a load or store that met an access fault with a register-file error pending,
    takes a held error at the next instruction, and returns the outcome."""
    response = pending.seen
    where = f"{where}: {response}"
    store = pending.expected.cause == CAUSE_STORE_FAULT
    outcome = f"cause {response.cause} vstart {response.vstart}"
    if response.cause == pending.expected.cause:
        if response.vstart != faulting or response.data != tval:
            raise MismatchError(f"{where}, expected the fault at element {faulting} ({tval:#010x})")
        differences = harness.radiation.state_differences(harness.model)
        if differences:
            raise MismatchError(f"{where}: register file differs from the model after the fault:\n  "
                                + "\n  ".join(differences))
        # the error found meanwhile may be held and taken at the next instruction, which then
        # traps with cause 24 and leaves vstart as the fault set it
        harness.index = 0
        read = harness.issue_op(csr_read(CSR_VSTART))
        harness.index = None
        await harness.drain()
        if harness.trap_pending is read:
            held = await harness.take_trap()
            await harness.handle_trap(held)
            outcome += f", then cause 24 at the next instruction with vstart {held.response.vstart}"
        elif read.seen.data != faulting:
            raise MismatchError(f"{where}: vstart reads {read.seen.data} after the fault")
    elif response.cause == CAUSE_VRF:
        if response.data != tval_of(word[1], word[0]):
            raise MismatchError(f"{where}: tval names another word than lane {word[0]} address {word[1]}")
        # every element of a store below its faulting element has been written when it completes
        if response.vstart > faulting or (store and response.vstart != faulting):
            raise MismatchError(f"{where}: vstart is not the lower of the faulting element {faulting} "
                                f"and the first unwritten element")
        record = await harness.take_trap()
        await harness.handle_trap(record)
    else:
        raise MismatchError(f"{where}: neither the access fault nor cause 24")
    return outcome


# ("destination", faulting element) puts the bad word in the old destination word of that element;
# ("younger", cycles) has a younger instruction find it that many cycles after the load was accepted
MEET_CASES = (("destination", 21), ("destination", 22), ("destination", 23)) + tuple(
    ("younger", delay) for delay in range(0, 66, 6))
YOUNGER_FAULT = 27


@cocotb.test()
async def load_fault_with_vrf_error_pending(dut):
    harness = EitherTrapHarness(dut, seed=salted(100))
    await harness.start()
    outcomes = []
    for number, (source, position) in enumerate(MEET_CASES):
        rng = random.Random(f"meet {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        harness.axi.preload(WINDOW, rng.randbytes(WINDOW_BYTES // 4))
        harness.axi.set_traffic(12, 0.0, min_latency=8)
        await harness.run_restartable([set_vtype(32, 2)])
        base = WINDOW + 0x200 * rng.randrange(8)
        if source == "destination":
            # the partial write of the faulting element's group merges this word
            faulting = position
            lane, address = faulting % 4, 4 * 8 + faulting // 4
        else:
            faulting = YOUNGER_FAULT
            lane, address = rng.randrange(4), 4 * 24 + rng.randrange(4)
        tval = base + 4 * faulting
        harness.model.fault_addresses.add(tval + rng.randrange(4))
        load = memory_op(False, "unit", 32, 8, base)
        reader = alu("vxor", "v", 28, 24, 16)
        harness.traps.clear()
        harness.probes.clear()
        harness.trap_pending = None

        harness.index = 0
        if source == "destination":
            await deposit_now(harness, lambda: harness.radiation.flip_word(lane, address, [3, 17]))
            pending = harness.issue_op(load)
            harness.index = None
        else:
            # the reader goes in after the deposit, so that it reads the bad word
            pending = harness.issue_op(load)
            harness.index = None
            while pending.item.accept_cycle < 0:
                await RisingEdge(dut.clk_i)
            for _ in range(position):
                await RisingEdge(dut.clk_i)
            if pending.seen is None:
                await deposit_now(harness, lambda: harness.radiation.flip_word(lane, address, [3, 17]))
                younger(harness, [reader])
        await pending.done.wait()
        await harness.drain()
        outcome = await judge_meeting(harness, pending, faulting, tval, (lane, address),
                                      f"seed {harness.seed} case {source} {position}")
        outcomes.append(f"{source} {position}: {outcome}")

        harness.model.fault_addresses.clear()
        harness.radiation.refresh()
        for key in list(harness.radiation.open):
            harness.radiation.repair(*key, model_word(harness.model, key[0], key[1]))
        await harness.run_restartable([load, reader])
        await harness.finish_radiation()
        harness.axi.check(f"case {source} {position}")
    harness.log.info("outcomes: " + "; ".join(outcomes))


# A STORE'S ACCESS FAULT IN THE WRITE TAIL WITH A REGISTER-FILE ERROR PENDING
# Every element below the faulting one has been written, so it is also the first unwritten element, and
# the trap is cause 7 or cause 24 at it. The younger reader finds the error once every write has been
# sent, once the first error response has come, or once the first retry has been sent.

STORE_MEET_POINTS = ("sent", "error", "retry")
STORE_FAULT = 21


def meet_point_reached(record, point):
    if record is None or record.sent_all is None:
        return False
    if point == "sent":
        return True
    if point == "error":
        return record.first_error is not None
    return any(txn.beat is None for txn in record.transactions)


@cocotb.test()
async def store_fault_with_vrf_error_pending(dut):
    harness = EitherTrapHarness(dut, seed=salted(130))
    await harness.start()
    outcomes = []
    for number in range(2 * len(STORE_MEET_POINTS)):
        point = STORE_MEET_POINTS[number % len(STORE_MEET_POINTS)]
        rng = random.Random(f"store meet {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        harness.axi.preload(WINDOW, rng.randbytes(WINDOW_BYTES // 4))
        harness.axi.set_traffic(SHORT_READ, 0.0, write_latency=(20, 24))
        await harness.run_restartable([set_vtype(32, 2)])
        base = WINDOW + 0x200 * rng.randrange(8) + 4 * (number // len(STORE_MEET_POINTS))
        tval = base + 4 * STORE_FAULT
        harness.model.fault_addresses.add(tval + rng.randrange(4))
        lane, address = rng.randrange(4), 4 * 24 + rng.randrange(8)
        store = memory_op(True, "unit", 32, 8, base)
        reader = alu("vxor", "v", 28, 24, 16)
        harness.traps.clear()
        harness.probes.clear()
        harness.trap_pending = None

        harness.index = 0
        pending = harness.issue_op(store)
        harness.index = None
        while pending.seen is None and not meet_point_reached(store_record(harness, pending), point):
            await RisingEdge(dut.clk_i)
        if pending.seen is None:
            await deposit_now(harness, lambda: harness.radiation.flip_word(lane, address, [5, 30]))
            younger(harness, [reader])
        await pending.done.wait()
        await harness.drain()
        outcome = await judge_meeting(harness, pending, STORE_FAULT, tval, (lane, address),
                                      f"seed {harness.seed} point {point}")
        outcomes.append(f"{point}: {outcome}")
        loose = store_loose(harness, 8, 32, base, STORE_FAULT, vlmax(32, 2))
        harness.axi.check(f"after the trap at point {point}", loose=loose)
        accept_loose(harness, loose)

        harness.model.fault_addresses.clear()
        harness.radiation.refresh()
        for key in list(harness.radiation.open):
            harness.radiation.repair(*key, model_word(harness.model, key[0], key[1]))
        await harness.run_restartable([store, reader])
        await harness.finish_radiation()
        harness.axi.check(f"point {point}")
    harness.log.info("outcomes: " + "; ".join(outcomes))


# OVERLAP OF A STORE'S RESPONSES WITH THE NEXT INSTRUCTION

def handshakes(trace):
    """(cycle, channel, record) for every request and answer, W handshakes paired in order with writes."""
    writes = [txn for _, kind, txn in trace if kind == "w"]
    data_cycles = [cycle for cycle, kind, _ in trace if kind == "wd"]
    events = [(cycle, "wd", txn.record) for cycle, txn in zip(data_cycles, writes)]
    events += [(cycle, kind, txn.record) for cycle, kind, txn in trace if kind in ("ar", "r", "b")]
    return sorted(events, key=lambda event: event[0])


def transfers_per_cycle(trace, start_channels, end_channels):
    """The method of unit_stride_throughput, with answers on both channels counted."""
    starts = [cycle for cycle, channel, _ in trace if channel in start_channels]
    ends = [cycle for cycle, channel, _ in trace if channel in end_channels]
    assert starts and ends, f"no {end_channels} transfers were seen"
    return len(ends) / (ends[-1] - starts[0] + 1)


def store_to_load_gaps(trace):
    """Cycles from each store's last W handshake to the first AR handshake of the next load."""
    events = handshakes(trace)
    gaps = []
    stores = sorted({record.seq for _, kind, record in events if kind == "wd"})
    for seq in stores:
        last_w = max(cycle for cycle, kind, record in events if kind == "wd" and record.seq == seq)
        reads = [cycle for cycle, kind, record in events if kind == "ar" and record is not None
                 and record.seq > seq]
        if reads:
            gaps.append(min(reads) - last_w)
    return gaps


@cocotb.test()
async def tail_overlap_figures(dut):
    """Back-to-back unit-stride pairs with every answer after the same delay; the figures are reported."""
    harness = await memory_harness(dut, salted(110), resp_ready_rate=1.0)
    harness.axi.set_traffic(RAM_LATENCY, 0.0, min_latency=RAM_LATENCY)
    monitor = harness.axi.monitor
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    sequences = {
        "store_load": [(True, 8), (False, 16), (True, 24), (False, 0)],
        "store_store": [(True, 8), (True, 16), (True, 24), (True, 0)],
        "load_load": [(False, 8), (False, 16), (False, 24), (False, 0)],
    }
    for name, steps in sequences.items():
        monitor.trace = []
        await harness.run_ops([memory_op(store, "unit", 32, vd, WINDOW + 0x1000 * k)
                               for k, (store, vd) in enumerate(steps)])
        await harness.drain()
        rate = transfers_per_cycle(monitor.trace, ("aw", "wd", "ar"), ("b", "r"))
        print(f"MEASURE tail_{name}_beats_per_cycle={rate:.3f}", flush=True)
        if name == "store_load":
            gaps = store_to_load_gaps(monitor.trace)
            assert len(gaps) == 2, f"expected two store-to-load gaps, found {gaps}"
            print(f"MEASURE tail_store_last_w_to_load_first_ar={max(gaps)}", flush=True)
    monitor.trace = None
    await harness.finish()


@cocotb.test()
async def load_starts_before_store_responses(dut):
    """With write responses 16 cycles late, the next load's first read comes before the store's last
    write response."""
    harness = await memory_harness(dut, salted(120), resp_ready_rate=1.0)
    harness.axi.set_traffic(RAM_LATENCY, 0.0, min_latency=RAM_LATENCY,
                            write_latency=(OVERLAP_WRITE_LATENCY, OVERLAP_WRITE_LATENCY))
    monitor = harness.axi.monitor
    await harness.run_ops([set_vtype(32, 1)])
    await harness.drain()
    monitor.trace = []
    store = harness.issue_op(memory_op(True, "unit", 32, 8, WINDOW + 0x1000))
    load = harness.issue_op(memory_op(False, "unit", 32, 16, WINDOW + 0x3000))
    await harness.drain()
    last_b = max(cycle for cycle, kind, txn in monitor.trace if kind == "b" and txn.record.pending is store)
    first_ar = min(cycle for cycle, kind, txn in monitor.trace if kind == "ar" and txn.record.pending is load)
    monitor.trace = None
    print(f"MEASURE tail_load_first_ar_minus_store_last_b={first_ar - last_b}", flush=True)
    assert first_ar < last_b, \
        f"the load's first read was accepted in cycle {first_ar}, after the store's last write response " \
        f"in cycle {last_b}"
    await harness.finish()
