import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from model.rvv_model import Response
from tb.axi_mem import BEAT_BYTES, SIZE_OF_WIDTH
from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import CSR_VSTART, Op, alu, csr_write, reduction, set_vtype, vlmax
from tb.vrf_access import VLENB

WINDOW = 0x0010_0000
WINDOW_BYTES = 0x4_0000
MIDDLE = WINDOW + WINDOW_BYTES // 2
RS1, STRIDE_REG = 10, 11
WIDTH_CODE = {8: 0, 16: 5, 32: 6}
CASES = int(os.environ.get("RGV_MEMORY_CASES", 40))
RAM_LATENCY = 5  # cycles of delay in the RAM model: each answer is taken 7 cycles after its request


# ENCODERS

def memory_op(store, mode, eew, vd, base, stride=0, vs2=0, vm=1, stride_reg=STRIDE_REG):
    """vle/vse, vlse/vsse (stride_reg 0 is x0) and vluxei/vsuxei (eew is the index EEW)."""
    mop = {"unit": 0, "indexed": 1, "strided": 2}[mode]
    field = {"unit": 0, "indexed": vs2, "strided": stride_reg}[mode]
    insn = ((mop << 26) | (vm << 25) | ((field & 31) << 20) | (RS1 << 15) | (WIDTH_CODE[eew] << 12)
            | ((vd & 31) << 7) | (0x27 if store else 0x07))
    name = {"unit": "e", "strided": "se", "indexed": "uxei"}[mode]
    text = f"v{'s' if store else 'l'}{name}{eew}.v v{vd}, ({base:#x})"
    if mode == "strided":
        text += f", x{stride_reg}({stride})" if stride_reg else ", x0"
    if mode == "indexed":
        text += f", v{vs2}"
    if not vm:
        text += ", v0.t"
    rs2 = stride & 0xFFFFFFFF if mode == "strided" and stride_reg else 0
    return Op(insn, rs1=base & 0xFFFFFFFF, rs2=rs2, text=text)


# SETUP

async def memory_harness(dut, seed, max_latency=0, pause_rate=0.0, resp_ready_rate=0.8):
    harness = Harness(dut, seed=seed, resp_ready_rate=resp_ready_rate)
    await harness.start()
    harness.axi.set_traffic(max_latency, pause_rate)
    harness.axi.preload(WINDOW, random.Random(seed).randbytes(WINDOW_BYTES))
    return harness


async def set_reg(harness, reg, contents):
    await harness.drain()
    harness.model.vregs[reg][:] = contents
    harness.vrf.poke_reg(reg, bytes(contents))


def set_element(harness, contents, base, index, eew, value):
    """Writes one element into a copy of a register group (a list of bytearrays)."""
    size = eew // 8
    offset = index * size
    contents[offset // VLENB][offset % VLENB:offset % VLENB + size] = \
        (value & ((1 << eew) - 1)).to_bytes(size, "little")


def active_elements(harness, vl, vm, vstart=0):
    return [i for i in range(vstart, vl) if vm or harness.model.mask_bit(0, i)]


def mask_bytes(bits):
    out = bytearray(VLENB)
    for index, bit in enumerate(bits):
        if bit:
            out[index >> 3] |= 1 << (index & 7)
    return out


async def expect_trap(harness, op, cause, vstart):
    pending = harness.issue_op(op)
    want = pending.expected
    assert want.trap and want.cause == cause and want.vstart == vstart, \
        f"the test set-up is wrong: the model answers {op.text} with {want}"
    await pending.done.wait()
    return pending


# RANDOM ADDRESSING MODES

def pick_group(rng, size, avoid):
    choices = [r for r in range(0, 32, size) if not any(r <= a < r + size for a in avoid)]
    return rng.choice(choices)


async def random_case(harness, rng, number):
    sew = rng.choice((8, 16, 32))
    lmul = rng.choice((1, 2, 4, 8))
    mode = rng.choice(("unit", "unit", "strided", "indexed"))
    store = rng.random() < 0.5
    masked = rng.random() < 0.5
    eew = rng.choice((8, 16, 32))
    if mode == "indexed":
        data_eew, index_emul = sew, eew * lmul / sew
        if index_emul > 8:
            return False
        index_regs = max(1, int(index_emul))
    else:
        data_eew, emul = eew, eew * lmul / sew
        if emul > 8:
            return False
        index_regs = 0
    data_regs = max(1, int(data_eew * lmul / sew)) if mode != "indexed" else lmul
    width = data_eew // 8
    maximum = vlmax(sew, lmul)

    vl = rng.choice((0, 1, maximum, maximum - 1, rng.randint(1, maximum), rng.randint(1, maximum)))
    vstart = 0
    roll = rng.random()
    if roll < 0.1:
        vstart = vl
    elif roll < 0.15:
        vstart = min(maximum - 1, vl + rng.randint(0, 4))
    elif roll < 0.35 and vl > 1:
        vstart = rng.choice((vl - 1, rng.randint(1, vl - 1)))

    # registers: v0 the mask, vs2 the index, vd the data
    avoid = [0] if masked else []
    vs2 = pick_group(rng, index_regs, avoid) if mode == "indexed" else 0
    if mode == "indexed":
        avoid += list(range(vs2, vs2 + index_regs))
    vd = pick_group(rng, data_regs, avoid)
    if masked:
        style = rng.random()
        bits = [1] * maximum if style < 0.1 else [0] * maximum if style < 0.15 else \
            [rng.random() < 0.6 for _ in range(maximum)]
        await set_reg(harness, 0, mask_bytes(bits))

    # addresses
    misaligned = width > 1 and rng.random() < 0.05
    span = WINDOW_BYTES // 4
    stride = 0
    stride_reg = STRIDE_REG
    if mode == "unit":
        base = MIDDLE + rng.randrange(-span, span - maximum * width, width)
    elif mode == "strided":
        kind = rng.choice(("positive", "negative", "zero", "x0"))
        limit = max(1, span // (max(vl, 1) * width))
        stride = rng.randint(1, limit) * width
        if kind == "negative":
            stride = -stride
        elif kind == "zero":
            stride = 0
        elif kind == "x0":
            stride, stride_reg = 0, 0
        if misaligned and kind in ("positive", "negative"):
            stride += 1 if stride > 0 else -1
        base = MIDDLE + rng.randrange(-64, 64, width)
    else:
        base = MIDDLE + rng.randrange(-span, 0, width)
        reach = min(1 << eew, span) // width
        indexes = list(range(reach))
        rng.shuffle(indexes)
        values = [indexes[i % reach] * width for i in range(maximum)] if store else \
            [rng.randrange(reach) * width for _ in range(maximum)]
        if misaligned:
            values[rng.randrange(maximum)] += 1
        contents = [bytearray(harness.model.vregs[vs2 + r]) for r in range(index_regs)]
        for index, value in enumerate(values):
            set_element(harness, contents, vs2, index, eew, value)
        for r in range(index_regs):
            await set_reg(harness, vs2 + r, contents[r])
        if store:
            # colliding indexes carry the same data, because an unordered store may write them in any order
            first = {}
            data = [bytearray(harness.model.vregs[vd + r]) for r in range(data_regs)]
            for index, value in enumerate(values):
                if value in first:
                    earlier = harness.model.element(vd, first[value], data_eew)
                    set_element(harness, data, vd, index, data_eew, earlier)
                else:
                    first[value] = index
            for r in range(data_regs):
                await set_reg(harness, vd + r, data[r])
    if misaligned and mode == "unit":
        base += 1

    op = memory_op(store, mode, eew, vd, base, stride, vs2, vm=0 if masked else 1, stride_reg=stride_reg)
    ops = [set_vtype(sew, lmul, avl=vl)]
    if vstart:
        ops.append(csr_write(CSR_VSTART, vstart))
    ops.append(op)

    # a follower right behind: a load that reads what a store wrote, or arithmetic on a load
    if store and mode == "unit" and rng.random() < 0.5:
        ops.append(set_vtype(8, 1, avl=64))
        ops.append(memory_op(False, "unit", 8, pick_group(rng, 1, [0, vd]), base - rng.randrange(0, 32)))
    elif not store and data_eew == sew and data_regs == lmul and rng.random() < 0.5:
        target = pick_group(rng, lmul, [vd] + ([0] if masked else []))
        ops.append(alu("vadd", "v", target, vd, vd))
    # every element of a store with stride zero writes one address, in an order of the block's choosing
    loose = {}
    if store and mode == "strided" and stride == 0:
        for index in active_elements(harness, vl, 0 if masked else 1, vstart):
            value = harness.model.element(vd, index, data_eew).to_bytes(width, "little")
            for k in range(width):
                loose.setdefault(base + k, set()).add(value[k])

    harness.log.info(f"case {number}: e{sew} m{lmul} vl {vl} vstart {vstart}: {op.text}")
    await harness.run_ops(ops)
    await harness.drain()
    harness.check_vrf(f"case {number} ({op.text})")
    harness.axi.check(f"case {number} ({op.text})", loose=loose)
    for address in loose:
        harness.axi.reference.write(address, harness.axi.system.read(address, 1))
    return True


@cocotb.test()
@cocotb.parametrize(traffic=((0, 0.0), (6, 0.3), (24, 0.6)))
async def addressing_modes(dut, traffic):
    max_latency, pause_rate = traffic
    seed = seed_from_environment() * 97 + max_latency
    harness = await memory_harness(dut, seed, max_latency, pause_rate)
    rng = random.Random(seed)
    done = 0
    while done < CASES:
        if await random_case(harness, rng, done):
            done += 1
    await harness.finish()


# ACCESS FAULTS

@cocotb.test()
async def strided_load_fault_restart(dut):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 1, 6, 0.2)
    rng = random.Random(harness.seed)
    bits = [rng.random() < 0.5 for _ in range(32)]
    for index in (3, 9, 14, 20, 27):
        bits[index] = True
    await set_reg(harness, 0, mask_bytes(bits))
    await harness.run_ops([set_vtype(32, 2, avl=32)])
    active = active_elements(harness, 32, 0)
    faulting = active[4]
    base, stride = WINDOW + 0x100, 12
    harness.model.fault_addresses.add(base + faulting * stride + 2)

    load = memory_op(False, "strided", 32, 8, base, stride, vm=0)
    younger = [alu("vadd", "v", 16, 24, 24), memory_op(True, "unit", 32, 20, WINDOW + 0x8000)]
    pending = harness.issue_op(load)
    assert pending.expected.trap and pending.expected.cause == 5 and pending.expected.vstart == faulting
    for op in younger:
        harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)", Response())
    await pending.done.wait()
    harness.env.withdraw()
    await harness.drain()
    harness.check_vrf("after the load fault")
    harness.axi.check("after the load fault")
    await harness.check_csrs()

    harness.model.fault_addresses.clear()
    await harness.run_ops([load] + younger)
    await harness.finish()


@cocotb.test()
async def indexed_store_fault_restart(dut):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 2, 8, 0.3)
    rng = random.Random(harness.seed)
    await harness.run_ops([set_vtype(32, 1, avl=16)])
    order = list(range(16))
    rng.shuffle(order)
    indexes = bytearray(harness.model.vregs[4])
    for index, slot in enumerate(order):
        indexes[4 * index:4 * index + 4] = (slot * 8).to_bytes(4, "little")
    await set_reg(harness, 4, indexes)
    base = WINDOW + 0x1000
    middle = 8
    address = base + order[middle] * 8
    harness.model.fault_addresses.add(address)

    store = memory_op(True, "indexed", 32, 8, base, vs2=4)
    pending = await expect_trap(harness, store, 7, middle)
    assert pending.seen.data == address
    await harness.drain()

    # later elements may have been written with their data
    loose = {}
    for index in range(middle + 1, 16):
        value = harness.model.element(8, index, 32).to_bytes(4, "little")
        for k in range(4):
            loose[base + order[index] * 8 + k] = {value[k]}
    harness.axi.check("after the store fault", loose=loose)
    harness.check_vrf("after the store fault")

    harness.model.fault_addresses.clear()
    await harness.run_ops([store])
    await harness.finish()


@cocotb.test()
async def unit_stride_masked_beat_faults(dut):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 3, 4, 0.3)
    rng = random.Random(harness.seed)
    bits = [rng.random() < 0.7 for _ in range(64)]
    for index in range(16, 32):
        bits[index] = False
    bits[2] = bits[5] = bits[7] = True
    await set_reg(harness, 0, mask_bytes(bits))
    await harness.run_ops([set_vtype(8, 1, avl=64)])
    load_base, store_base = WINDOW + 0x2000, WINDOW + 0x3000
    load = memory_op(False, "unit", 8, 8, load_base, vm=0)
    store = memory_op(True, "unit", 8, 9, store_base, vm=0)

    # an error on a beat of masked-off elements only: no trap
    harness.model.fault_addresses.update({load_base + 16 + 5, store_base + 16 + 9})
    await harness.run_ops([load, store])
    await harness.drain()
    harness.check_vrf("after the faults on masked-off beats")
    harness.axi.check("after the faults on masked-off beats")
    harness.model.fault_addresses.clear()

    # an error on the third active element
    third = active_elements(harness, 64, 0)[2]
    harness.model.fault_addresses.add(load_base + third)
    await expect_trap(harness, load, 5, third)
    await harness.drain()
    harness.check_vrf("after the load fault")
    harness.model.fault_addresses.clear()
    await harness.run_ops([load])

    harness.model.fault_addresses.add(store_base + third)
    await expect_trap(harness, store, 7, third)
    await harness.drain()
    loose = {}
    for index in active_elements(harness, 64, 0, third + 1):
        loose[store_base + index] = {harness.model.element(9, index, 8)}
    harness.axi.check("after the store fault", loose=loose)
    harness.model.fault_addresses.clear()
    await harness.run_ops([store])
    await harness.finish()


@cocotb.test()
async def unit_stride_unaligned_retry(dut):
    """Element spanning two beats at an unaligned base: retried byte by byte in the failed beat only,
    an error on a neighbour's byte is charged to the neighbour, and a clean retry sends no beat again."""
    harness = await memory_harness(dut, seed_from_environment() * 5 + 9, 6, 0.3)
    rng = random.Random(harness.seed)
    for eew in (32, 16):
        width = eew // 8
        await harness.run_ops([set_vtype(eew, 2, avl=40)])
        for store in (False, True):
            base = WINDOW + (0x5000 if store else 0x5800) + 16 * rng.randrange(4) + (2 if eew == 32 else 1)
            vd = 8 if store else 12
            # the element that spans the first beat boundary, and the one after it
            spanning = (16 - base % 16) // width
            after = spanning + 1
            cases = ((base + width * spanning + width - 1, spanning),         # its byte in beat 2
                     (base + width * after + (width - 1 if width > 2 else 0), after))  # a neighbour's byte
            for address, element in cases:
                harness.model.fault_addresses.add(address)
                op = memory_op(store, "unit", eew, vd, base)
                await expect_trap(harness, op, 7 if store else 5, element)
                await harness.drain()
                if store:
                    loose = {}
                    for index in range(element, 40):
                        value = harness.model.element(vd, index, eew).to_bytes(width, "little")
                        for k in range(width):
                            loose.setdefault(base + index * width + k, set()).add(value[k])
                    harness.axi.check(f"after the store fault at element {element}", loose=loose)
                    for a in loose:
                        harness.axi.reference.write(a, harness.axi.system.read(a, 1))
                harness.check_vrf(f"after the fault at element {element}")
                harness.model.fault_addresses.clear()
                await harness.run_ops([op])
                await harness.drain()
            # an error on a masked-off element only: the retry finds no fault, the access goes on and
            # no beat answered OKAY is sent again (the monitor checks it)
            bits = [rng.random() < 0.8 for _ in range(40)]
            bits[spanning + 2] = False
            await set_reg(harness, 0, mask_bytes(bits))
            harness.model.fault_addresses.add(base + width * (spanning + 2) + 1)
            await harness.run_ops([memory_op(store, "unit", eew, vd, base, vm=0)])
            await harness.drain()
            harness.model.fault_addresses.clear()
            harness.check_vrf("after the clean retry")
            harness.axi.check("after the clean retry")
    await harness.finish()


# Unit-stride stores at LMUL 8 whose failed beats fail again when they are sent after a clean retry:
# base offset from a 16-byte boundary, and the beats (counted from the first) that hold a faulting
# byte of a masked-off element.
AGAIN_CASES = {
    "pair": (0, (4, 7)),
    "neighbours": (4, (3, 4)),
    "chain": (0, (2, 5, 12)),
}
AGAIN_WRITE_LATENCY = 20


def far_okay_beats(trace, distance):
    """Beats answered OKAY that were on the bus when a beat answered with an error for the second
    time, more than distance beats after it, as (failed beat, beat) pairs."""
    failed, on_bus, pairs = set(), [], []
    for _, channel, txn in trace:
        if channel == "w":
            on_bus.append(txn)
        elif channel == "b":
            on_bus = [t for t in on_bus if t is not txn]
            if txn.beat is not None and txn.resp:
                if txn.beat in failed:
                    pairs += [(txn.beat, t.beat) for t in on_bus
                              if t.beat is not None and t.resp == 0 and t.beat - txn.beat > 16 * distance]
                failed.add(txn.beat)
    return pairs


@cocotb.test()
@cocotb.parametrize(case=tuple(AGAIN_CASES))
async def unit_stride_store_beat_fails_again(dut, case):
    """A beat that failed on the bus behind an earlier failed beat fails again when it is sent after
    that beat's clean retry, with OKAY beats more than 8 beats after it on the bus: every failed beat
    resolves to no element, and no beat answered OKAY is written again (the monitor checks it)."""
    offset, failing = AGAIN_CASES[case]
    harness = await memory_harness(dut, seed_from_environment() * 5 + 10 + len(failing) + offset)
    # answers late enough that 8 writes are on the bus whenever an error comes back
    harness.axi.set_traffic(2, 0.0, write_latency=(AGAIN_WRITE_LATENCY, AGAIN_WRITE_LATENCY))
    monitor = harness.axi.monitor
    vl = vlmax(32, 8)
    base = WINDOW + 0x6000 + offset
    masked_off = [4 * beat for beat in failing]
    await set_reg(harness, 0, mask_bytes([index not in masked_off for index in range(vl)]))
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    harness.model.fault_addresses.update(base + 4 * index + 1 for index in masked_off)

    monitor.trace = []
    store = memory_op(True, "unit", 32, 8, base, vm=0)
    pending = harness.issue_op(store)
    assert not pending.expected.trap, f"the test set-up is wrong: the model answers {store.text} with a trap"
    await pending.done.wait()
    await harness.drain()
    trace, monitor.trace = monitor.trace, None
    harness.model.fault_addresses.clear()
    harness.axi.check(f"after {store.text}")
    assert far_okay_beats(trace, 8), \
        f"the test set-up is wrong: no beat answered OKAY lay more than 8 beats after a second failed beat"
    await harness.finish()


# ERROR ANSWER MEETING THE NEXT LOAD
# A unit-stride load whose beat is answered with an error while the unit takes the next unit-stride
# load. The cycle of the meeting is the block's own, so each case moves the faulty byte by a few beats
# either side of its place in the table (shift 0, run first), with every read answered 7 cycles after
# its request. Each run checks the retries on AR, the response and the register file against the model.

@dataclass
class Meeting:
    sew: int
    lmul: int
    avl: int                       # None for VLMAX
    eew: int
    first: int                     # base of the load that meets the error
    second: int                    # base of the next load
    fault: int                     # faulty byte at shift 0


MEETING_CASES = {
    "unaligned": Meeting(16, 4, 79, 32, 0x8000_07EA, 0x8000_10B4, 0x8000_08AC),
    "aligned": Meeting(16, 4, 79, 32, 0x8000_07E8, 0x8000_10B4, 0x8000_08AC),
    "bytes": Meeting(8, 8, None, 8, 0x8000_0B63, 0x8000_0DA6, 0x8000_0CEF),
}
MEETING_SHIFTS = (0, -1, 1, -2, 2, -3, 3)   # beats
MEETING_REGION = (0x8000_0000, 0x2000)
FIRST_VD, SECOND_VD = 16, 8


def independent_adds(lmul):
    """Four adds that touch neither load's registers nor each other's results."""
    loads = set(range(FIRST_VD, FIRST_VD + 8)) | set(range(SECOND_VD, SECOND_VD + 8))
    free = [r for r in range(0, 32, lmul) if r not in loads]
    half = max(1, len(free) // 2)
    sources, targets = free[:half], free[half:]
    pairs = [(vs2, vs1) for vs2 in sources for vs1 in sources]
    return [alu("vadd", "v", targets[k % len(targets)], *pairs[k % len(pairs)]) for k in range(4)]


def load_beats(plan):
    low, high = plan.body
    return low & ~(BEAT_BYTES - 1), (high - 1) & ~(BEAT_BYTES - 1)


def error_resolution_problems(trace, plan, answered, vstart=None):
    """Reads on AR against the resolution of the plan's failed beats: every read narrower than a beat
    is a retry of an active element inside a failed beat, of the element's width at its address (one
    byte for an element at an unaligned address), in increasing element order, and covers every
    element below vstart over its bytes in that beat. Nothing of the load is read after its response."""
    first_beat, last_beat = load_beats(plan)
    unaligned = plan.width > 1 and plan.body[0] % plan.width
    failed, retried, problems = {}, {}, []
    for cycle, channel, txn in trace:
        beat = txn.address & ~(BEAT_BYTES - 1)
        if channel == "r" and txn.resp and txn.size == 4 and first_beat <= beat <= last_beat:
            failed.setdefault(beat, cycle)
        if channel != "ar":
            continue
        if cycle > answered and first_beat <= beat <= last_beat:
            problems.append(f"cycle {cycle}: {txn.describe()} reads the load after its response in "
                            f"cycle {answered}")
        if txn.size == 4:
            continue
        if failed.get(beat, cycle) >= cycle:
            problems.append(f"cycle {cycle}: {txn.describe()} lies in no beat of the load answered with "
                            f"an error ({', '.join(f'{b:#010x}' for b in failed) or 'none yet'})")
            continue
        low, count = txn.span
        owners = [e for e in plan.elements if txn.address in e.byte_addresses()]
        reach = {(low + k) & 0xFFFFFFFF for k in range(count)}
        if not owners or not reach <= set(owners[0].byte_addresses()):
            problems.append(f"cycle {cycle}: {txn.describe()} reaches outside every active element")
            continue
        element = owners[0]
        size = 0 if unaligned else SIZE_OF_WIDTH[plan.width]
        if txn.size != size or (not unaligned and txn.address != element.address):
            problems.append(f"cycle {cycle}: {txn.describe()} retries element {element.index} at "
                            f"{element.address:#010x}, expected size {size}"
                            + (" per byte" if unaligned else " at the element's address"))
            continue
        order = retried.setdefault(beat, [])
        if order and element.index < order[-1][0]:
            problems.append(f"cycle {cycle}: element {element.index} retried after element {order[-1][0]}")
        order.append((element.index, txn.address))
    if not failed:
        problems.append("no beat of the load was answered with an error")
    for beat in failed:
        done = {address for _, address in retried.get(beat, [])}
        for element in plan.beat_elements(beat):
            if vstart is not None and element.index >= vstart:
                continue
            wanted = {beat + lane for lane, _ in element.bytes_in(beat)} if unaligned else {element.address}
            if not wanted <= done:
                problems.append(f"element {element.index} at {element.address:#010x} was not retried "
                                f"over its bytes in the failed beat {beat:#010x}")
    return problems, failed


def meeting_mask(rng, vl, setup, fault):
    """Random mask with the element of the faulty byte off and every other element of its beat on."""
    width = setup.eew // 8
    beat = fault & ~(BEAT_BYTES - 1)
    bits = [rng.random() < 0.7 for _ in range(vl)]
    for index in range(vl):
        address = setup.first + index * width
        if address <= fault < address + width:
            bits[index] = False
        elif address < beat + BEAT_BYTES and beat < address + width:
            bits[index] = True
    return mask_bytes(bits)


@cocotb.test()
@cocotb.parametrize(case=tuple(MEETING_CASES), masked=(False, True))
async def unit_stride_error_meets_next_load(dut, case, masked):
    """An error answer on a beat of a unit-stride load in or near the cycle in which the unit takes the
    next unit-stride load: the retries stay inside the failed beat and the faulting load's own elements,
    the trap names the faulting element, and the next load and the adds leave no effect before it. With
    masked set, v0 masks off the element of the faulty byte, so the load continues without a trap."""
    setup = MEETING_CASES[case]
    harness = await memory_harness(dut, seed_from_environment() * 5 + 11 + len(case) + masked,
                                   resp_ready_rate=1.0)
    harness.axi.set_traffic(RAM_LATENCY, 0.0, min_latency=RAM_LATENCY)
    rng = random.Random(harness.seed)
    harness.axi.preload(MEETING_REGION[0], rng.randbytes(MEETING_REGION[1]))
    monitor = harness.axi.monitor
    width = setup.eew // 8
    first = memory_op(False, "unit", setup.eew, FIRST_VD, setup.first, vm=0 if masked else 1)
    second = memory_op(False, "unit", setup.eew, SECOND_VD, setup.second)
    adds = independent_adds(setup.lmul)

    for shift in MEETING_SHIFTS:
        fault = setup.fault + BEAT_BYTES * shift
        where = f"{case}{' masked' if masked else ''} shift {shift} (faulty byte {fault:#010x})"
        await harness.run_ops([set_vtype(setup.sew, setup.lmul, avl=setup.avl)])
        vl = harness.model.vl
        if masked:
            await set_reg(harness, 0, meeting_mask(rng, vl, setup, fault))
        await harness.drain()
        harness.model.fault_addresses.add(fault)
        faulting = (fault - setup.first) // width
        assert setup.first + vl * width <= setup.second and setup.first <= fault < setup.first + vl * width, \
            f"the test set-up is wrong: {where} puts the loads or the faulty byte out of place"

        # the next load is planned from the state before the trap, and a trap discards it and the adds
        later = harness.axi.plan(second.insn, second.rs1, second.rs2, second.text)
        monitor.trace = []
        pending = harness.issue_op(first)
        record = monitor.records[-1]
        trap = pending.expected.trap
        assert record.pending is pending and trap != masked, \
            f"the test set-up is wrong: the model answers {first.text} at {where} with {pending.expected}"
        if trap:
            assert pending.expected.cause == 5 and pending.expected.vstart == faulting \
                and pending.expected.data == setup.first + faulting * width, \
                f"the test set-up is wrong: the model answers {first.text} at {where} with {pending.expected}"
            follower = harness.issue_unmodelled(second.insn, second.rs1, second.rs2,
                                                second.text + " (younger than the trap)", Response())
            harness.axi.announce(later, follower)
            for op in adds:
                harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)",
                                         Response())
            await pending.done.wait()
            harness.env.withdraw()
        else:
            for op in [second] + adds:
                harness.issue_op(op)
        await harness.drain()
        trace, monitor.trace = monitor.trace, None

        problems, failed = error_resolution_problems(trace, record.plan, pending.seen.cycle,
                                                     pending.expected.vstart if trap else None)
        start = pending.item.accept_cycle
        answers = ", ".join(f"{beat:#010x} in cycle {cycle - start}" for beat, cycle in failed.items())
        harness.log.info(f"{where}: error answers {answers or 'none'}, response in cycle "
                         f"{pending.seen.cycle - start}, from the first load's acceptance")
        if problems:
            raise MismatchError(f"seed {harness.seed}: {first.text} at {where}, accepted in cycle "
                                f"{start}:\n  " + "\n  ".join(problems))
        harness.check_vrf(f"{where}, after {'the trap' if trap else 'the loads and adds'}")
        harness.axi.check(where)
        harness.model.fault_addresses.clear()

        # the restart from vstart, then the next load and the adds
        if trap:
            await harness.run_ops([first, second] + adds)
            await harness.drain()
            harness.check_vrf(f"{where}, after the restart")
    await harness.finish()


# CHAINING

class WriteBackWatch:
    """First cycle in which a write port writes an element group of the given registers."""

    def __init__(self, harness, first_reg, count):
        self.dut = harness.dut
        self.low, self.high = 4 * first_reg, 4 * (first_reg + count)
        self.cycle = None
        harness.env.edge_hooks.append(self.sample)

    def sample(self, cycle):
        if self.cycle is not None:
            return
        valid = self.dut.u_vrf.wp_valid_wb.value
        address = self.dut.u_vrf.wp_addr_wb.value
        if not valid.is_resolvable or not address.is_resolvable:
            return
        for port in range(2):
            if int(valid) >> port & 1 and self.low <= (int(address) >> (7 * port)) & 0x7F < self.high:
                self.cycle = cycle
                return


@cocotb.test()
async def add_to_store_chain(dut):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 4, resp_ready_rate=1.0)
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    watch = WriteBackWatch(harness, 8, 8)
    harness.axi.monitor.trace = []
    await harness.run_ops([alu("vadd", "v", 8, 16, 24), memory_op(True, "unit", 32, 8, WINDOW + 0x4000)])
    await harness.drain()
    data_beats = [cycle for cycle, channel, _ in harness.axi.monitor.trace if channel == "wd"]
    assert watch.cycle is not None, "no write-back of the add was seen"
    assert data_beats, "the store sent no write data"
    print(f"MEASURE add_to_store_chain={data_beats[0] - watch.cycle}", flush=True)
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(overlap=(False, True))
async def load_compute_store_loop(dut, overlap):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 5 + overlap, 5, 0.25)
    source = WINDOW + 0x6000
    target = source + 32 if overlap else source + 0x4000
    ops = [set_vtype(32, 1, avl=16)]
    for step in range(12):
        ops.append(memory_op(False, "unit", 32, 1, source + 64 * step))
        ops.append(alu("vadd", "i", 2, 1, step + 1))
        ops.append(memory_op(True, "unit", 32, 2, target + 64 * step))
    await harness.run_ops(ops)
    await harness.finish()


# INDEX GROUP BEYOND THE DATA GROUP
# vluxei32.v v8 at SEW 8 and LMUL 1 has the index group v8 to v11, which overlaps its
# destination in its lowest register. v9 is written by an older vmulhu that waits for a
# reduction over eight registers, so the load must not read v9 as an index before that
# write. The variant with v4 as destination has no overlap.

@cocotb.test()
@cocotb.parametrize(vd=(8, 4))
async def index_group_beyond_data_group(dut, vd):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 9 + vd, resp_ready_rate=1.0)
    rng = random.Random(harness.seed)
    for reg in (8, 9, 10, 11, 21):
        offsets = bytearray()
        for _ in range(VLENB // 4):
            offsets += rng.randrange(0x1000).to_bytes(4, "little")
        await set_reg(harness, reg, offsets)
    for reg in [20] + list(range(24, 32)):
        await set_reg(harness, reg, bytearray(rng.randbytes(VLENB)))
    ops = [
        set_vtype(32, 8),
        reduction("vredsum", 20, 24, 20),
        set_vtype(32, 1),
        alu("vmulhu", "v", 9, 20, 21),
        set_vtype(8, 1),
        memory_op(False, "indexed", 32, vd, WINDOW, vs2=8),
    ]
    await harness.run_ops(ops)
    await harness.finish()


# RESET IN TRAFFIC

@cocotb.test()
@cocotb.parametrize(channel=("write", "read"))
async def reset_with_transactions_outstanding(dut, channel):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 6, 25, 0.0)
    monitor = harness.axi.monitor
    await harness.run_ops([set_vtype(32, 8)])

    # each case puts one channel's transactions on the bus, reads or writes
    if channel == "write":
        harness.issue_op(memory_op(True, "unit", 32, 8, WINDOW + 0x8000))
    else:
        harness.issue_op(memory_op(False, "unit", 32, 16, WINDOW + 0xA000))
        harness.issue_op(memory_op(False, "unit", 32, 24, WINDOW + 0xC000))
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if (monitor.reads if channel == "read" else monitor.aw_count > monitor.b_count):
            break
    else:
        raise MismatchError(f"no {channel} was ever outstanding")
    harness.log.info(f"reset at cycle {harness.env.cycle} with {len(monitor.reads)} reads and "
                     f"{monitor.aw_count - monitor.b_count} writes outstanding")

    await harness.reset(wait_ready=False)
    ready = harness.first_high("issue_ready_o")
    first = harness.issue_op(set_vtype(32, 4))
    await harness.run_ops([memory_op(False, "unit", 32, 8, WINDOW + 0xA000), alu("vadd", "v", 16, 8, 8),
                           alu("vxor", "v", 20, 16, 12), memory_op(True, "unit", 32, 20, WINDOW + 0xE000)])
    await harness.drain()
    assert first.item.accept_cycle == ready[0], \
        f"the first instruction was accepted in cycle {first.item.accept_cycle}, ready rose in {ready[0]}"
    await harness.finish()


# THROUGHPUT

def beats_per_cycle(trace, start_channels, end_channel):
    starts = [cycle for cycle, channel, _ in trace if channel in start_channels]
    ends = [cycle for cycle, channel, _ in trace if channel == end_channel]
    assert starts and ends, f"no {end_channel} beats were seen"
    return len(ends) / (ends[-1] - starts[0] + 1)


@cocotb.test()
async def unit_stride_throughput(dut):
    harness = await memory_harness(dut, seed_from_environment() * 5 + 7, resp_ready_rate=1.0)
    monitor = harness.axi.monitor
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    monitor.trace = []
    await harness.run_ops([memory_op(False, "unit", 32, vd, WINDOW + 0x200 * k)
                           for k, vd in enumerate((8, 16, 24, 8))])
    await harness.drain()
    loads = beats_per_cycle(monitor.trace, ("ar",), "r")

    monitor.trace = []
    await harness.run_ops([memory_op(True, "unit", 32, vd, WINDOW + 0x10000 + 0x200 * k)
                           for k, vd in enumerate((8, 16, 24, 8))])
    await harness.drain()
    stores = beats_per_cycle(monitor.trace, ("aw", "wd"), "b")
    monitor.trace = None
    print(f"MEASURE unit_stride_load_beats_per_cycle={loads:.3f}", flush=True)
    print(f"MEASURE unit_stride_store_beats_per_cycle={stores:.3f}", flush=True)
    await harness.finish()


def report_target(name, value, limit):
    print(f"TARGET {name}={value:.3f} limit={limit}", flush=True)
    return value <= limit + 1e-9


def steady_cycles_per_beat(trace, channel):
    """Cycles per transfer on one channel between its first and its last transfer."""
    cycles = [cycle for cycle, kind, _ in trace if kind == channel]
    assert len(cycles) > 1, f"fewer than two {channel} transfers were seen"
    return (cycles[-1] - cycles[0]) / (len(cycles) - 1)


def round_trips(trace, start, end):
    starts = [cycle for cycle, kind, _ in trace if kind == start]
    ends = [cycle for cycle, kind, _ in trace if kind == end]
    return max(e - s for s, e in zip(starts, ends))


@cocotb.test()
async def throughput_targets(dut):
    """Unit-stride at one beat per cycle, strided and indexed at one element per cycle, RAM within 8 cycles."""
    harness = await memory_harness(dut, seed_from_environment() * 5 + 8, resp_ready_rate=1.0)
    # every answer after the same delay, so gaps on the answer channels are the unit's own
    harness.axi.set_traffic(RAM_LATENCY, 0.0, min_latency=RAM_LATENCY)
    monitor = harness.axi.monitor
    ok = True
    await harness.run_ops([set_vtype(32, 8)])
    # indexes 0, 4, 8, ... for the indexed accesses
    contents = [bytearray(VLENB) for _ in range(8)]
    for index in range(vlmax(32, 8)):
        set_element(harness, contents, 0, index, 32, 4 * index)
    for r in range(8):
        await set_reg(harness, 24 + r, contents[r])
    await harness.drain()
    cases = (("unit_stride_load", memory_op(False, "unit", 32, 8, WINDOW + 0x200), "ar", "r"),
             ("unit_stride_store", memory_op(True, "unit", 32, 8, WINDOW + 0x10000), "aw", "b"),
             ("strided_load", memory_op(False, "strided", 32, 8, WINDOW + 0x400, 8), "ar", "r"),
             ("strided_store", memory_op(True, "strided", 32, 8, WINDOW + 0x11000, 8), "aw", "b"),
             ("indexed_load", memory_op(False, "indexed", 32, 8, WINDOW + 0x800, vs2=24), "ar", "r"),
             ("indexed_store", memory_op(True, "indexed", 32, 8, WINDOW + 0x12000, vs2=24), "aw", "b"))
    for name, op, issue, answer in cases:
        monitor.trace = []
        await harness.run_ops([op])
        await harness.drain()
        trip = round_trips(monitor.trace, issue, answer)
        assert trip <= 8, f"{name}: the RAM answered after {trip} cycles, the target holds within 8"
        for channel in (issue, answer):
            ok &= report_target(f"{name}_{channel}_cycles_per_transfer",
                                steady_cycles_per_beat(monitor.trace, channel), 1.0)
        harness.log.info(f"{name}: longest round trip {trip} cycles")
    monitor.trace = None
    await harness.finish()
    assert ok, "a throughput target was missed"


BACK_TO_BACK_LOAD_FLOOR = 0.95  # read beats per cycle, at least


@cocotb.test()
async def back_to_back_loads(dut):
    """Unit-stride loads at LMUL 8 one after another, each answer 7 cycles after its request: the read
    data channel stays busy across the boundaries between loads."""
    harness = await memory_harness(dut, seed_from_environment() * 5 + 9, resp_ready_rate=1.0)
    harness.axi.set_traffic(RAM_LATENCY, 0.0, min_latency=RAM_LATENCY)
    monitor = harness.axi.monitor
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    monitor.trace = []
    await harness.run_ops([memory_op(False, "unit", 32, vd, WINDOW + 0x1000 * k)
                           for k, vd in enumerate((8, 16, 24, 0))])
    await harness.drain()
    trip = round_trips(monitor.trace, "ar", "r")
    answers = [cycle for cycle, kind, _ in monitor.trace if kind == "r"]
    monitor.trace = None
    assert trip <= 7, f"the RAM answered after {trip} cycles, the figure holds for 7"
    rate = len(answers) / (answers[-1] - answers[0] + 1)
    print(f"TARGET back_to_back_load_beats_per_cycle={rate:.3f} limit={BACK_TO_BACK_LOAD_FLOOR}",
          flush=True)
    harness.log.info(f"{len(answers)} read beats from cycle {answers[0]} to {answers[-1]}")
    await harness.finish()
    assert rate >= BACK_TO_BACK_LOAD_FLOOR, \
        f"{rate:.3f} read beats per cycle across back-to-back loads, below {BACK_TO_BACK_LOAD_FLOOR}"
