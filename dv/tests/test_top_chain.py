import random

import cocotb

from tb.radiation import (CAUSE_CONTROL, CAUSE_VRF, CHECK_BIT_POSITIONS, DATA_BITS, ENTRY_PARITY,
                          ENTRY_TAG_SHIFT, ENTRY_VALID, SB_COPIES, RadiationHarness, deposit_now,
                          register_contents, sweep_ops)
from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import CSR_VSTART, alu, csr_write, memory_op, mul, set_vtype, vlmax
from tb.vrf_access import EG_BYTES, EGS_PER_REG, LANES

WINDOW = 0x0030_0000
WINDOW_BYTES = 0x1_0000
SEWS = (8, 16, 32)
LMULS = (1, 2, 4, 8)


def salted(seed):
    return seed + 4099 * (seed_from_environment() - 1)


def group_address(base, eg):
    """EG address of element group eg of a register group starting at v(base)."""
    return base * EGS_PER_REG + eg


def first_element(eg, sew):
    return eg * EG_BYTES * 8 // sew


async def new_harness(dut, salt, radiation=False, resp_ready_rate=1.0):
    kind = RadiationHarness if radiation else Harness
    harness = kind(dut, seed=salted(salt), resp_ready_rate=resp_ready_rate)
    await harness.start()
    harness.axi.preload(WINDOW, random.Random(harness.seed).randbytes(WINDOW_BYTES))
    return harness


# TWO INSTRUCTIONS ON ONE REGISTER GROUP
# Register numbers are multiples of 8, so every allocation is legal at every LMUL. A masked
# destination never overlaps v0, which may still be a source.

def allocation(case, vm, lmul):
    if case == "renamed":
        return [alu("vadd", "v", 8, 0, 16, vm=vm), alu("vadd", "v", 24, 8, 16, vm=vm)]
    if case == "in_place":
        return [alu("vadd", "v", 8, 8, 16, vm=vm), alu("vadd", "v", 8, 8, 24, vm=vm)]
    if case == "overwrite":
        if vm:
            return [alu("vadd", "v", 8, 0, 16), alu("vadd", "v", 0, 8, 24)]
        return [alu("vadd", "v", 8, 16, 24, vm=0), alu("vadd", "v", 16, 8, 0, vm=0)]
    if lmul == 1:
        return [mul("vmacc", "v", 8, 2, 1, vm=vm), mul("vmacc", "v", 8, 4, 3, vm=vm)]
    return [mul("vmacc", "v", 8, 24, 16, vm=vm), mul("vmacc", "v", 8, 24, 0, vm=vm)]


ALLOCATIONS = ("renamed", "in_place", "overwrite", "vmacc")


@cocotb.test()
@cocotb.parametrize(case=ALLOCATIONS)
async def allocations(dut, case):
    """Each allocation at every SEW and LMUL, masked and unmasked: once with vl below VLMAX and the
    first instruction starting at a nonzero vstart, once over the whole group."""
    harness = await new_harness(dut, ALLOCATIONS.index(case))
    rng = random.Random(f"allocations {case} {harness.seed}")
    for lmul in LMULS:
        for sew in SEWS:
            for vm in (1, 0):
                limit = vlmax(sew, lmul)
                vl = rng.randrange(max(2, limit // 2), limit)
                vstart = rng.randrange(1, vl)
                vta, vma = rng.getrandbits(1), rng.getrandbits(1)
                pair = allocation(case, vm, lmul)
                await harness.run_ops([set_vtype(sew, lmul, avl=vl, vta=vta, vma=vma),
                                       csr_write(CSR_VSTART, vstart)] + pair)
                await harness.run_ops([set_vtype(sew, lmul, vta=vta, vma=vma)] + pair)
                await harness.drain()
                harness.check_vrf(f"after {case} at e{sew} m{lmul} vm {vm}, vl {vl} vstart {vstart}")
    await harness.finish()


# WRITE AFTER WRITE

def waw_ops(case, sew, lmul, vm, rng):
    limit = vlmax(sew, lmul)
    short = rng.randrange(1, limit)
    first, second = {
        "two_alus": (alu("vadd", "v", 8, 16, 24, vm=vm), alu("vsub", "v", 8, 24, 16, vm=vm)),
        "alu_mul": (alu("vadd", "v", 8, 16, 24, vm=vm), mul("vmul", "v", 8, 24, 16, vm=vm)),
        "mul_alu": (mul("vmulh", "v", 8, 16, 24, vm=vm), alu("vxor", "v", 8, 24, 16, vm=vm)),
    }[case]
    return [
        [set_vtype(sew, lmul), first, second],
        [set_vtype(sew, lmul), first, set_vtype(sew, lmul, avl=short), second],
        [set_vtype(sew, lmul, avl=short), first, set_vtype(sew, lmul), second],
    ]


WAW_CASES = ("two_alus", "alu_mul", "mul_alu")
SHAPES = ((32, 8), (16, 4), (8, 2), (32, 1), (8, 8))


@cocotb.test()
@cocotb.parametrize(case=WAW_CASES)
async def write_after_write(dut, case):
    """Two writers of one group, with identical vl and with either one shorter."""
    harness = await new_harness(dut, 10 + WAW_CASES.index(case))
    rng = random.Random(f"waw {case} {harness.seed}")
    for sew, lmul in SHAPES:
        for vm in (1, 0):
            for ops in waw_ops(case, sew, lmul, vm, rng):
                await harness.run_ops(ops)
            await harness.drain()
            harness.check_vrf(f"after {case} at e{sew} m{lmul} vm {vm}")
    await harness.finish()


@cocotb.test()
async def third_writer(dut):
    """A third writer of a group while two are in flight, in each order of the units, then a reader."""
    harness = await new_harness(dut, 20)
    for sew, lmul in SHAPES:
        writers = [alu("vadd", "v", 8, 16, 24), mul("vmul", "v", 8, 24, 16), alu("vsub", "v", 8, 24, 16)]
        for order in ((0, 1, 2), (1, 0, 2), (0, 2, 1)):
            await harness.run_ops([set_vtype(sew, lmul)] + [writers[k] for k in order]
                                  + [alu("vadd", "v", 0, 8, 8)])
        await harness.drain()
        harness.check_vrf(f"after the third writer at e{sew} m{lmul}")
    await harness.finish()


@cocotb.test()
async def reader_between_writers(dut):
    """vadd v8; vadd v4, v8, v8; vadd v8: the reader sees the first writer's group, in every pairing
    of the units."""
    harness = await new_harness(dut, 21)
    for sew, lmul in SHAPES:
        reader_vd = 4 if lmul <= 4 else 0
        writers = (alu("vadd", "v", 8, 16, 24), mul("vmul", "v", 8, 16, 24))
        seconds = (alu("vadd", "v", 8, 24, 16), mul("vmacc", "v", 8, 24, 16))
        for first in writers:
            for second in seconds:
                await harness.run_ops([set_vtype(sew, lmul), first, alu("vadd", "v", reader_vd, 8, 8),
                                       second])
        await harness.drain()
        harness.check_vrf(f"after the reader between writers at e{sew} m{lmul}")
    await harness.finish()


# A SLOW OLDER INSTRUCTION
# The older instruction waits for a load, so a younger one that is free to run reaches the shared
# group first unless the order is kept.

SLOW_CASES = {
    # reads v8 behind the load, while the younger one rewrites v8
    "reader": lambda: [alu("vadd", "v", 24, 16, 8), alu("vadd", "v", 8, 0, 0)],
    "acc": lambda: [mul("vmacc", "v", 8, 16, 24), alu("vxor", "v", 8, 0, 0)],
    # writes v8 behind the load, while the younger one in another unit writes v8 too
    "writer": lambda: [alu("vadd", "v", 8, 16, 24), mul("vmul", "v", 8, 0, 24)],
    "writer_alu": lambda: [alu("vadd", "v", 8, 16, 24), alu("vsub", "v", 8, 0, 24)],
}


@cocotb.test()
@cocotb.parametrize(case=tuple(SLOW_CASES))
async def slow_older(dut, case):
    harness = await new_harness(dut, 30 + len(case))
    harness.axi.set_traffic(24, 0.1, min_latency=16)
    for sew, lmul in ((32, 8), (8, 4), (16, 1)):
        load = memory_op(False, "unit", sew, 16, WINDOW + 0x400)
        await harness.run_ops([set_vtype(sew, lmul), load] + SLOW_CASES[case]())
        await harness.drain()
        harness.check_vrf(f"after the slow {case} at e{sew} m{lmul}")
    await harness.finish()


# RADIATION

class WriterCount:
    """Fires when the given number of different instructions have written a register group, seen
    on the write-port reports in the cycle of the write."""

    def __init__(self, dut, base, regs, writers):
        self.dut = dut
        self.low, self.high = group_address(base, 0), group_address(base + regs, 0)
        self.writers = writers
        self.seen = set()
        self.ports = len(dut.wp_valid.value)

    def __call__(self):
        valid, addresses, robs = (int(self.dut.wp_valid.value), int(self.dut.wp_addr.value),
                                  int(self.dut.wp_rob.value))
        for port in range(self.ports):
            address = (addresses >> (7 * port)) & 0x7F
            if (valid >> port) & 1 and self.low <= address < self.high:
                self.seen.add((robs >> (3 * port)) & 7)
        return len(self.seen) >= self.writers


def either(*triggers):
    """Fires when any trigger does; every trigger is sampled each cycle, since they count."""
    def trigger():
        results = [t() for t in triggers]
        return any(results)
    return trigger


def single_bits(rng, seed):
    if seed % 2 == 0:
        return [rng.randrange(DATA_BITS)]
    return [rng.choice(CHECK_BIT_POSITIONS)]


def double_bits(rng, seed):
    kind = seed % 3
    if kind == 0:
        return rng.sample(range(DATA_BITS), 2)
    if kind == 1:
        return [rng.randrange(DATA_BITS), rng.choice(CHECK_BIT_POSITIONS)]
    return rng.sample(CHECK_BIT_POSITIONS, 2)


# (producer, consumer), the group both write or the consumer overwrites, the number of its writers
# that fires the upset, and the producer's source groups that the upset may land in
CHAINED_UPSET_CASES = {
    "in_place": ([alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24)], 8, 2, (8, 16)),
    "overwrite": ([alu("vadd", "v", 8, 0, 16), alu("vadd", "v", 0, 8, 24)], 0, 1, (0, 16)),
    "vmacc": ([mul("vmacc", "v", 8, 24, 16), mul("vmacc", "v", 8, 24, 0)], 8, 2, (8, 16)),
}


@cocotb.test()
@cocotb.parametrize(case=tuple(CHAINED_UPSET_CASES))
async def single_upset_behind_consumer(dut, case):
    """A single-bit upset in a source word that the producer has still to read, deposited in the
    cycle of the consumer's first write to the shared group: corrected, with no visible effect."""
    ops, group, writers, sources = CHAINED_UPSET_CASES[case]
    harness = await new_harness(dut, 40 + len(case), radiation=True)
    radiation, injector = harness.radiation, harness.injector
    for seed in range(6):
        rng = random.Random(f"single behind {case} {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        lane, source, eg = seed % LANES, rng.choice(sources), rng.randrange(12, 32)
        bits = single_bits(rng, seed)
        harness.traps.clear()
        squashes = len(harness.probes.squash_cycles)
        injector.at(WriterCount(dut, group, 8, writers),
                    lambda: radiation.flip_word(lane, group_address(source, eg), bits),
                    f"flip v{source} EG {eg}")
        await harness.run_restartable(ops)
        if not injector.idle:
            raise MismatchError(f"{case} seed {seed}: the consumer never wrote v{group}")
        replays = len(harness.probes.squash_cycles) - squashes
        harness.log.info(f"{case} seed {seed}: {radiation.history[-1]}, {replays} replay cycles")
        if harness.traps:
            raise MismatchError(f"{case} seed {seed}: trap {harness.traps[0].response} for a single-bit upset")
        # a word that nothing read after the upset is read here
        await harness.run_restartable(sweep_ops())
        await harness.finish_radiation()


# the older writer, the younger writer of the same group, and a group that only the older one reads
TRAPPED_WRITER_CASES = {
    "in_place": ([alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24)], 16),
    "alu_mul": ([alu("vadd", "v", 8, 16, 24), mul("vmul", "v", 8, 24, 0)], 16),
    "vmacc": ([mul("vmacc", "v", 8, 24, 16), mul("vmacc", "v", 8, 24, 0)], 16),
}
TRAP_EG = 20          # EG of the group with the uncorrectable word
PROGRESS_EG = 8       # the older writer's write that fires the upset if the younger has not written


@cocotb.test()
@cocotb.parametrize(case=tuple(TRAPPED_WRITER_CASES))
async def double_upset_traps_older_writer(dut, case):
    """An uncorrectable word in a source of the older writer, deposited once the younger writer of the
    same group has written (or the older one has reached EG 8): the trap is at the older writer with
    vstart at its first element of EG 20, and after the handler's restart a store of the group and
    every register match the model."""
    ops, source = TRAPPED_WRITER_CASES[case]
    harness = await new_harness(dut, 50 + len(case), radiation=True)
    radiation, injector = harness.radiation, harness.injector
    base = WINDOW + 0x2000
    store = memory_op(True, "unit", 32, 8, base)
    for seed in range(4):
        rng = random.Random(f"trapped writer {case} {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        lane, bits = seed % LANES, double_bits(rng, seed)
        younger = WriterCount(dut, 8, 8, 2)
        progress = WriterCount(dut, 8 + PROGRESS_EG // EGS_PER_REG, 1, 1)
        injector.at(either(younger, progress),
                    lambda: radiation.flip_word(lane, group_address(source, TRAP_EG), bits),
                    f"flip v{source} EG {TRAP_EG}")
        harness.traps.clear()
        await harness.run_restartable(ops + [store])
        if not injector.idle:
            raise MismatchError(f"{case} seed {seed}: the upset was never deposited")
        if len(harness.traps) != 1:
            raise MismatchError(f"{case} seed {seed}: {len(harness.traps)} traps for one upset")
        record = harness.traps[0]
        want = first_element(TRAP_EG, 32)
        if record.response.cause != CAUSE_VRF or record.index != 0 or record.response.vstart != want:
            raise MismatchError(f"{case} seed {seed}: trap {record.response} at {record.text}, expected "
                                f"cause {CAUSE_VRF} at {ops[0].text} with vstart {want}")
        harness.log.info(f"{case} seed {seed}: upset deposited after "
                         f"{'the younger writer wrote' if len(younger.seen) >= 2 else 'the older writer reached EG 8'}"
                         f", trap {record.response}")
        await harness.finish_radiation()
        harness.axi.check(f"{case} seed {seed}")


FLUSH_CASES = {
    "mul": [mul("vmul", "v", 8, 16, 20), mul("vmul", "v", 12, 24, 28)],
    "alu": [alu("vadd", "v", 8, 16, 20), alu("vadd", "v", 8, 24, 28)],
}


@cocotb.test()
@cocotb.parametrize(case=tuple(FLUSH_CASES))
async def flush_two_in_one_unit(dut, case):
    """An uncorrectable word in the last source EG of the first of two instructions for one unit: the
    second is flushed, wherever it has got to, and the restart completes both."""
    harness = await new_harness(dut, 60 + len(case), radiation=True)
    radiation = harness.radiation
    store = memory_op(True, "unit", 32, 8, WINDOW + 0x4000)
    for seed in range(4):
        rng = random.Random(f"flush {case} {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 4)])
        last = 4 * EGS_PER_REG - 1
        await deposit_now(harness, lambda: radiation.flip_word(seed % LANES, group_address(20, last),
                                                               double_bits(rng, seed)))
        harness.traps.clear()
        await harness.run_restartable(FLUSH_CASES[case] + [store])
        if len(harness.traps) != 1:
            raise MismatchError(f"{case} seed {seed}: {len(harness.traps)} traps for one upset")
        record = harness.traps[0]
        if record.index != 0 or record.response.vstart != first_element(last, 32):
            raise MismatchError(f"{case} seed {seed}: trap {record.response} at {record.text}, expected "
                                f"at the first instruction with vstart {first_element(last, 32)}")
        await harness.finish_radiation()
        harness.axi.check(f"{case} seed {seed}")


# SCOREBOARD UPSETS

class ScoreboardDeposit:
    """Deposits into the scoreboard copies by field. The layout of an entry, a ready bit per EG below
    the writer tag, then the valid and parity bits, is known here only, so that a change of layout
    is followed in one place."""

    def __init__(self, harness):
        self.harness = harness
        self.radiation = harness.radiation

    @staticmethod
    def bit(field, index=0):
        return {"ready": index, "tag": ENTRY_TAG_SHIFT + index, "valid": ENTRY_VALID,
                "parity": ENTRY_PARITY}[field]

    def value(self, reg, field, index=0):
        return (self.radiation.voted_entry(reg) >> self.bit(field, index)) & 1

    def flip(self, reg, field, index, copies):
        """Flips the field in the given copies in this cycle. Two or more copies are a deliberate
        double upset, which the block checker is told of."""
        if len(copies) > 1:
            self.harness.dut.u_top_chk.sb_double_upset.value = 1
        self.radiation.flip_copies(reg, [(copy, self.bit(field, index)) for copy in copies])

    def check_agree_next_cycle(self, what):
        radiation = self.radiation

        def agree():
            values = radiation.copies()
            if not values[0] == values[1] == values[2]:
                raise MismatchError(f"scoreboard copies still differ one cycle after {what}")
        self.harness.injector.checks.append(agree)


SB_REG = 13           # holds EGs 20 to 23 of the v8 group, unwritten when EG 10 is written
SB_SINGLE_FIELDS = (("ready", 0), ("ready", 3), ("tag", 0), ("tag", 2), ("valid", 0), ("parity", 0))
SB_PAIRS = ((0, 1), (1, 2), (0, 2))
SB_WRITERS = [alu("vadd", "v", 8, 16, 24), mul("vmul", "v", 8, 24, 16), alu("vadd", "v", 0, 8, 8)]


@cocotb.test()
async def scoreboard_single_copy_two_writers(dut):
    """One copy of the entry of a register that two writers are in flight for: outvoted and repaired,
    with no visible effect."""
    harness = await new_harness(dut, 70, radiation=True)
    harness.allowed_causes = ()
    deposit = ScoreboardDeposit(harness)
    for number, (field, index) in enumerate(SB_SINGLE_FIELDS):
        copy = number % SB_COPIES
        rng = random.Random(f"sb single {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        what = f"a flip of copy {copy} {field} {index} of v{SB_REG}"

        def action(field=field, index=index, copy=copy, what=what):
            deposit.flip(SB_REG, field, index, [copy])
            deposit.check_agree_next_cycle(what)
        harness.injector.at(harness.injector.on_write(group_address(8, 10)), action, what)
        await harness.run_restartable(SB_WRITERS)
        if not harness.injector.idle:
            raise MismatchError(f"{what}: never deposited")
        await harness.env.cycles(2)
        await harness.finish_radiation()


@cocotb.test()
@cocotb.parametrize(pair=SB_PAIRS)
async def scoreboard_two_copies_two_writers(dut, pair):
    """A ready bit of an EG that neither writer has written, flipped in two copies: cause 25 at the
    older writer, and the restart matches the model."""
    harness = await new_harness(dut, 80 + 10 * pair[0] + pair[1], radiation=True)
    deposit = ScoreboardDeposit(harness)
    rng = random.Random(f"sb double {harness.seed} {pair}")
    await harness.restart_from(register_contents(rng))
    await harness.run_restartable([set_vtype(32, 8)])
    seen = []

    def action():
        seen.append(deposit.value(SB_REG, "ready", 0))
        if seen[-1] != 0:
            raise MismatchError(f"ready bit of v{SB_REG} EG 0 is already set at the upset")
        deposit.flip(SB_REG, "ready", 0, list(pair))
    harness.injector.at(harness.injector.on_write(group_address(8, 10)), action, f"flip v{SB_REG} ready 0")
    harness.traps.clear()
    await harness.run_restartable(SB_WRITERS)
    assert seen, "the upset was never deposited"
    assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one scoreboard upset"
    record = harness.traps[0]
    assert record.response.cause == CAUSE_CONTROL, f"trap cause {record.response.cause}, expected 25"
    assert record.index == 0, f"trap at {record.text}, expected at the older writer"
    await harness.finish_radiation()
