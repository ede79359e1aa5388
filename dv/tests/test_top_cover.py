import random

import cocotb

from tb.radiation import Radiation
from tb.runner import Harness, seed_from_environment
from tb.streams import CSR_VSTART, CSR_VXRM, CSR_VXSAT, alu, csr_write, csr_write_imm, set_vtype
from test_top_memory import WINDOW, WINDOW_BYTES, memory_op, set_reg

LANES = 4
ELEMENTS = 16                  # SEW 32, LMUL 1
POSITIONS = {"first": 0, "middle": ELEMENTS // 2, "last": ELEMENTS - 1}
STRIDE = 12
LOAD_CAUSE, STORE_CAUSE = 5, 7


async def memory_harness(dut, salt, max_latency=4, pause_rate=0.2):
    seed = seed_from_environment() * 1009 + salt
    harness = Harness(dut, seed=seed, resp_ready_rate=0.8)
    await harness.start()
    harness.axi.set_traffic(max_latency, pause_rate)
    harness.axi.preload(WINDOW, random.Random(seed).randbytes(WINDOW_BYTES))
    return harness


def address_of(mode, base, index, offsets):
    if mode == "unit":
        return base + 4 * index
    if mode == "strided":
        return base + STRIDE * index
    return base + offsets[index]


# ACCESS FAULT AT EACH ELEMENT POSITION

@cocotb.test()
@cocotb.parametrize(mode=("unit", "strided", "indexed"), store=(False, True),
                    position=tuple(POSITIONS))
async def access_fault_position(dut, mode, store, position):
    salt = 100 * ("unit", "strided", "indexed").index(mode) + 10 * store + list(POSITIONS).index(position)
    harness = await memory_harness(dut, salt)
    rng = random.Random(harness.seed)
    await harness.run_ops([set_vtype(32, 1, avl=ELEMENTS)])

    # indexed accesses use a shuffled set of word offsets in v4
    offsets = [8 * slot for slot in rng.sample(range(4 * ELEMENTS), ELEMENTS)]
    if mode == "indexed":
        indexes = bytearray(harness.model.vregs[4])
        for index, offset in enumerate(offsets):
            indexes[4 * index:4 * index + 4] = offset.to_bytes(4, "little")
        await set_reg(harness, 4, indexes)

    base = WINDOW + 0x4000 + 0x400 * salt % (WINDOW_BYTES // 2)
    faulting = POSITIONS[position]
    address = address_of(mode, base, faulting, offsets)
    harness.model.fault_addresses.add(address + rng.randrange(4))
    op = memory_op(store, mode, 32, 8, base, STRIDE, vs2=4)
    pending = harness.issue_op(op)
    want = pending.expected
    assert want.trap and want.cause == (STORE_CAUSE if store else LOAD_CAUSE) and want.vstart == faulting, \
        f"the test set-up is wrong: the model answers {op.text} with {want}"
    await pending.done.wait()
    assert pending.seen.data == address, \
        f"tval {pending.seen.data:#x}, expected the element's address {address:#x}"
    await harness.drain()

    # a store may already have written the elements above the faulting one
    loose = {}
    if store:
        for index in range(faulting + 1, ELEMENTS):
            value = harness.model.element(8, index, 32).to_bytes(4, "little")
            for k in range(4):
                loose[address_of(mode, base, index, offsets) + k] = {value[k]}
    harness.axi.check(f"after the fault at element {faulting}", loose=loose)
    harness.check_vrf(f"after the fault at element {faulting}")
    await harness.check_csrs()

    harness.model.fault_addresses.clear()
    await harness.run_ops([op])
    await harness.finish()


# SATURATION UNDER EACH ROUNDING MODE

@cocotb.test()
@cocotb.parametrize(vxrm=(0, 1, 2, 3))
async def saturation_per_rounding_mode(dut, vxrm):
    harness = Harness(dut, seed=seed_from_environment() * 31 + vxrm)
    await harness.start()
    ops = [
        csr_write_imm(CSR_VXRM, vxrm),
        csr_write(CSR_VXSAT, 0),
        set_vtype(8, 2),
        alu("vnclip", "i", 2, 8, 3),
        alu("vnclipu", "v", 4, 12, 16),
        set_vtype(16, 4),
        alu("vsmul", "v", 20, 24, 24),
        alu("vsadd", "v", 28, 24, 20),
    ]
    await harness.run_ops(ops)
    await harness.finish()


# SINGLE-BIT UPSETS IN LOAD-STORE READS

def upset_word(radiation, rng, reg, eg):
    """Flips one data bit of one lane of EG eg of register reg."""
    address = 4 * reg + eg
    lane = rng.randrange(LANES)
    radiation.flip_word(lane, address, [rng.randrange(32)])


@cocotb.test()
@cocotb.parametrize(source=("store_data", "index"), eg=(0, 3))
async def load_store_read_upset(dut, source, eg):
    harness = await memory_harness(dut, 700 + 10 * eg + (source == "index"))
    rng = random.Random(harness.seed)
    radiation = Radiation(dut, harness.env, harness.vrf)
    await harness.run_ops([set_vtype(32, 1, avl=ELEMENTS)])
    offsets = [4 * slot for slot in rng.sample(range(2 * ELEMENTS), ELEMENTS)]
    indexes = bytearray(harness.model.vregs[4])
    for index, offset in enumerate(offsets):
        indexes[4 * index:4 * index + 4] = offset.to_bytes(4, "little")
    await set_reg(harness, 4, indexes)
    await harness.drain()

    base = WINDOW + 0x9000
    if source == "store_data":
        upset_word(radiation, rng, 8, eg)
        op = memory_op(True, "unit", 32, 8, base)
    else:
        upset_word(radiation, rng, 4, eg)
        op = memory_op(False, "indexed", 32, 12, base, vs2=4)
    await harness.run_ops([op])
    await harness.drain()
    radiation.refresh()
    assert not radiation.open, f"upset still in the register file after {op.text}"
    await harness.finish()


# SQUASH OF MICRO-OPS IN RD OF EVERY UNIT

@cocotb.test()
@cocotb.parametrize(eg=(1, 6, 13, 22))
async def squash_beside_busy_units(dut, eg):
    harness = await memory_harness(dut, 800 + eg, max_latency=0, pause_rate=0.0)
    rng = random.Random(harness.seed)
    radiation = Radiation(dut, harness.env, harness.vrf)
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    # one upset in the add's source while the multiply and a store stream their own groups
    upset_word(radiation, rng, 8 + eg // 4, eg % 4)
    ops = [
        alu("vadd", "v", 16, 8, 8),
        alu("vmul", "v", 0, 24, 24),
        memory_op(True, "unit", 32, 24, WINDOW + 0xA000),
    ]
    await harness.run_ops(ops)
    await harness.drain()
    radiation.refresh()
    assert not radiation.open, "upset still in the register file"
    await harness.finish()


# MISALIGNED ELEMENTS

@cocotb.test()
@cocotb.parametrize(store=(False, True), mode=("strided", "indexed"))
async def misaligned_element(dut, store, mode):
    harness = await memory_harness(dut, 900 + 2 * store + (mode == "indexed"))
    await harness.run_ops([set_vtype(32, 1, avl=ELEMENTS)])
    faulting = 5
    offsets = [8 * index + (2 if index == faulting else 0) for index in range(ELEMENTS)]
    indexes = bytearray(harness.model.vregs[4])
    for index, offset in enumerate(offsets):
        indexes[4 * index:4 * index + 4] = offset.to_bytes(4, "little")
    await set_reg(harness, 4, indexes)

    # a stride of 6 leaves every odd element on a half-word
    base = WINDOW + 0xB000
    if mode == "strided":
        faulting = 1
        op = memory_op(store, mode, 32, 8, base, 6)
    else:
        op = memory_op(store, mode, 32, 8, base, vs2=4)
    pending = harness.issue_op(op)
    want = pending.expected
    assert want.trap and want.cause == (6 if store else 4) and want.vstart == faulting, \
        f"the test set-up is wrong: the model answers {op.text} with {want}"
    await pending.done.wait()
    await harness.drain()
    harness.axi.check(f"after the misaligned element {faulting}")
    harness.check_vrf(f"after the misaligned element {faulting}")
    await harness.check_csrs()
    await harness.run_ops([csr_write(CSR_VSTART, 0)])
    await harness.finish()
