import cocotb

from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import (alu, move_from_scalar, move_to_scalar, mul, reduction, set_vtype, slide,
                        vlmax)
from tb.vrf_access import EGS_PER_REG


def harness_for(dut, salt, ready_rate=1.0):
    return Harness(dut, seed=seed_from_environment() * 7919 + salt, resp_ready_rate=ready_rate)


def record_writes(dut, writes):
    """Edge hook that appends (cycle, EG address) for every register-file write of an instruction."""
    ports = len(dut.u_vrf.wp_valid_wb.value)

    def hook(cycle):
        valid = int(dut.u_vrf.wp_valid_wb.value)
        if not valid:
            return
        addresses = int(dut.u_vrf.wp_addr_wb.value)
        for port in range(ports):
            if (valid >> port) & 1:
                writes.append((cycle, (addresses >> (7 * port)) & 0x7F))
    return hook


def group_addresses(base, size):
    return range(EGS_PER_REG * base, EGS_PER_REG * (base + size))


def write_cycles(writes, base, size, after=0):
    addresses = set(group_addresses(base, size))
    return [cycle for cycle, address in writes if address in addresses and cycle >= after]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# MULTIPLY AND ADD OVERLAP

@cocotb.test()
async def mul_and_add_overlap(dut):
    harness = harness_for(dut, 10)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    writes = []
    harness.env.edge_hooks.append(record_writes(dut, writes))
    product = harness.issue_op(mul("vmul", "v", 8, 16, 24))
    total = harness.issue_op(alu("vadd", "v", 0, 16, 24))
    await harness.drain()

    after = product.item.accept_cycle
    mul_writes = write_cycles(writes, 8, 8, after)
    add_writes = write_cycles(writes, 0, 8, after)
    dut._log.info(f"vmul accepted in cycle {after}, vadd in {total.item.accept_cycle}; vmul writes "
                  f"{mul_writes[:1]}..{mul_writes[-1:]}, vadd writes {add_writes[:1]}..{add_writes[-1:]}")
    assert len(mul_writes) >= 32 and len(add_writes) >= 32, \
        f"{len(mul_writes)} vmul and {len(add_writes)} vadd write-backs seen, 32 each expected"
    assert add_writes[0] < mul_writes[-1], \
        (f"no overlap: the vadd's first write-back (cycle {add_writes[0]}) is not before the vmul's "
         f"last (cycle {mul_writes[-1]})")
    await harness.finish()


# MULTIPLY, ACCUMULATE, THEN A DEPENDENT ADD

@cocotb.test()
@cocotb.parametrize(lmul=(1, 8), ready_rate=(1.0, 0.5))
async def mul_macc_add(dut, lmul, ready_rate):
    harness = harness_for(dut, 20 + lmul, ready_rate)
    await harness.start()
    sources = [(harness.model.element(16, i, 32), harness.model.element(24, i, 32))
               for i in range(vlmax(32, lmul))]
    ops = [
        set_vtype(32, lmul),
        mul("vmul", "v", 8, 16, 24),
        mul("vmacc", "v", 8, 16, 24),
        alu("vadd", "v", 0, 8, 16),
    ]
    await harness.run_ops(ops)
    await harness.finish()

    # v0 = 2 * v16 * v24 + v16, worked out here apart from the model
    for index, (a, b) in enumerate(sources):
        expected = (2 * a * b + a) & 0xFFFFFFFF
        seen = harness.model.element(0, index, 32, harness.vrf.peek_all())
        if seen != expected:
            raise MismatchError(f"v0 element {index} is {seen:#010x}, expected {expected:#010x}: the "
                                f"vadd did not see the vmacc's result")


# ACCUMULATE CHAIN

@cocotb.test()
@cocotb.parametrize(lmul=(1, 8))
async def vmacc_chain(dut, lmul):
    harness = harness_for(dut, 30 + lmul)
    await harness.start()
    await harness.run_ops([set_vtype(32, lmul)])
    await harness.drain()

    writes = []
    harness.env.edge_hooks.append(record_writes(dut, writes))
    chain = [harness.issue_op(mul("vmacc", "v", 8, 16, 24)) for _ in range(8)]
    await harness.drain()

    cycles = write_cycles(writes, 8, lmul, chain[0].item.accept_cycle)
    expected = 8 * lmul * EGS_PER_REG
    assert len(cycles) >= expected, f"{len(cycles)} write-backs to v8 seen, {expected} expected"
    per_eg = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
    dut._log.info(f"LMUL {lmul}: {len(cycles)} write-backs from cycle {cycles[0]} to {cycles[-1]}")
    print(f"MEASURE vmacc_chain_cycles_per_eg={per_eg:.2f} lmul={lmul}", flush=True)
    await harness.finish()


# REDUCTIONS AFTER A CHAINED PRODUCER

def producer_op(name, vd, vs2, vs1):
    if name == "vadd":
        return alu("vadd", "v", vd, vs2, vs1)
    if name == "vslidedown":
        return slide("vslidedown", "x", vd, vs2, 3)
    if name == "vmulhsu":
        return mul("vmulhsu", "x", vd, vs2, 0, scalar=0xFFFFFF85)
    return mul(name, "v", vd, vs2, vs1)


@cocotb.test()
@cocotb.parametrize(producer=("vmul", "vmacc", "vnmsac", "vmulhsu", "vadd", "vslidedown"),
                    shape=((8, 1), (16, 4), (32, 8)))
async def reduction_after_producer(dut, producer, shape):
    sew, lmul = shape
    harness = harness_for(dut, 40 + sew + lmul + len(producer), ready_rate=0.7)
    await harness.start()
    vd, vs2, vs1 = 8, 16, 24
    ops = [
        set_vtype(sew, lmul, avl=vlmax(sew, lmul) - 1),
        alu("vmslt", "v", 0, vs2, vs1),
        move_from_scalar(1, 0x80000001),
        producer_op(producer, vd, vs2, vs1),
        reduction("vredsum", 2, vd, 1),
        reduction("vredmax", 3, vd, 1, vm=0),
        reduction("vredminu", 4, vd, 2),
        reduction("vredmaxu", 5, vd, 3, vm=0),
        reduction("vredmin", 6, vd, 4),
        move_to_scalar(10, 6),
    ]
    if sew < 32:
        ops += [reduction("vwredsum", 7, vd, 1), reduction("vwredsumu", 0, vd, 7, vm=0),
                move_to_scalar(11, 0)]
    await harness.run_ops(ops)
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(ready_rate=(1.0, 0.4))
async def widening_product_then_reduction(dut, ready_rate):
    harness = harness_for(dut, 50, ready_rate)
    await harness.start()
    ops = [
        set_vtype(16, 4),
        mul("vwmul", "v", 8, 16, 20),
        set_vtype(32, 8),
        reduction("vredsum", 1, 8, 2),
        reduction("vredmax", 2, 8, 1),
        move_to_scalar(5, 2),
        set_vtype(8, 2),
        mul("vwmulsu", "x", 24, 16, 0, scalar=0x85),
        set_vtype(16, 4),
        reduction("vwredsum", 3, 24, 1),
        reduction("vwredsumu", 4, 24, 3),
        move_to_scalar(6, 4),
    ]
    await harness.run_ops(ops)
    await harness.finish()


# vmv.x.s RESULTS IN THE RESPONSE

@cocotb.test()
@cocotb.parametrize(sew=(8, 16, 32), ready_rate=(1.0, 0.3))
async def move_to_scalar_response(dut, sew, ready_rate):
    harness = harness_for(dut, 60 + sew, ready_rate)
    await harness.start()
    mask = (1 << sew) - 1
    factor = 0xFFFFFFFD
    lmul = 2
    await harness.run_ops([set_vtype(sew, lmul)])
    source = harness.model.element(16, 0, sew)

    harness.issue_op(mul("vmul", "x", 8, 16, 0, scalar=factor))
    product = harness.issue_op(move_to_scalar(5, 8))
    harness.issue_op(move_from_scalar(10, 0xFFFFFF80))
    written = harness.issue_op(move_to_scalar(6, 10))
    harness.issue_op(mul("vmacc", "x", 8, 16, 0, scalar=1))
    macc = harness.issue_op(move_to_scalar(7, 8))
    await harness.run_ops([set_vtype(sew, lmul, avl=0)])
    empty = harness.issue_op(move_to_scalar(8, 8))
    await harness.drain()

    # expected values worked out here apart from the model
    first = (source * factor) & mask
    expected = {
        "vmul": (product, signed(first, sew)),
        "vmv.s.x": (written, signed(0xFFFFFF80, sew)),
        "vmacc": (macc, signed(first + source, sew)),
        "vl 0": (empty, signed(first + source, sew)),
    }
    for name, (pending, value) in expected.items():
        if pending.seen.data != value & 0xFFFFFFFF:
            raise MismatchError(f"vmv.x.s after {name} returned {pending.seen.data:#010x}, expected "
                                f"{value & 0xFFFFFFFF:#010x}")
    await harness.finish()


# SLIDES OF A SOURCE STILL BEING WRITTEN

@cocotb.test()
@cocotb.parametrize(lmul=(1, 8), producer=("vmul", "vmacc", "vadd"), ready_rate=(1.0, 0.6))
async def slide_of_chained_source(dut, lmul, producer, ready_rate):
    harness = harness_for(dut, 70 + lmul + len(producer), ready_rate)
    await harness.start()
    sew = 16
    limit = vlmax(sew, lmul)
    if lmul == 8:
        source, up, down, other = 8, 16, 24, 24
    else:
        source, up, down, other = 8, 9, 10, 11
    ops = [set_vtype(sew, lmul, avl=limit - 2), alu("vmsne", "i", 0, other, 0)]
    offsets = (0, 1, 5, limit - 1, limit, limit + 3, 0xFFFFFFFF)
    for index, offset in enumerate(offsets):
        vm = index & 1
        ops += [
            producer_op(producer, source, other, up),
            slide("vslideup", "x", up, source, offset, vm=vm),
            producer_op(producer, source, down, other),
            slide("vslidedown", "x", down, source, offset, vm=vm),
        ]
    ops += [
        producer_op(producer, source, other, up),
        slide("vslideup", "i", up, source, 31),
        slide("vslidedown", "i", down, source, 7, vm=0),
        producer_op(producer, source, other, down),
        slide("vslidedown", "i", source, source, 1),
        mul("vmul", "v", other, source, up),
    ]
    await harness.run_ops(ops)
    await harness.finish()
