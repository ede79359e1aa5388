import random

import cocotb

from model.rvv_model import Response
from tb.radiation import (ALIGNED_UNITS, CAUSE_CONTROL, CAUSE_VRF, CHECK_BIT_POSITIONS, DATA_BITS,
                          ENTRY_PARITY, RECORD_BITS, RECORD_CONTEXTS, SB_COPIES, MidCycleFlips,
                          Radiation, RadiationHarness, WarRecords, deposit_now, register_contents,
                          sweep_ops)
from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import CSR_VSTART, alu, csr_write, memory_op, mul, set_vtype, vlmax
from tb.vrf_access import EG_BYTES, EGS_PER_REG, LANES, REGS, VrfAccess
from test_top_targets import (DEPENDENT_ADD_GAP_LIMIT, ISSUE_TO_WRITEBACK_LIMIT, InstructionWrites,
                              report, watch_writes)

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
    """Deposits into the scoreboard copies by field. The layout of an entry, a 2-bit pending-write
    count per EG from EG 0 up, then the parity bit, is known here only, so that a change of layout
    is followed in one place."""

    def __init__(self, harness):
        self.harness = harness
        self.radiation = harness.radiation

    @staticmethod
    def bit(field, index=0):
        return {"low": 2 * index, "high": 2 * index + 1, "parity": ENTRY_PARITY}[field]

    def value(self, reg, field, index=0):
        return (self.radiation.voted_entry(reg) >> self.bit(field, index)) & 1

    def count(self, reg, eg):
        return (self.radiation.voted_entry(reg) >> (2 * eg)) & 3

    def flip(self, reg, field, index, copies):
        """Flips the field in the given copies in this cycle."""
        self.radiation.flip_copies(reg, [(copy, self.bit(field, index)) for copy in copies])

    def check_agree_next_cycle(self, what):
        radiation = self.radiation

        def agree():
            values = radiation.copies()
            if not values[0] == values[1] == values[2]:
                raise MismatchError(f"scoreboard copies still differ one cycle after {what}")
        self.harness.injector.checks.append(agree)


SB_REG = 13           # holds EGs 20 to 23 of the v8 group, unwritten when EG 10 is written
SB_SINGLE_FIELDS = (("low", 0), ("high", 0), ("low", 3), ("high", 3), ("high", 1), ("parity", 0))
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
    """The count of an EG that neither writer has written (2) flipped to 0 in two copies, so it looks
    written by both: cause 25 at the older writer, and the restart matches the model."""
    harness = await new_harness(dut, 80 + 10 * pair[0] + pair[1], radiation=True)
    deposit = ScoreboardDeposit(harness)
    rng = random.Random(f"sb double {harness.seed} {pair}")
    await harness.restart_from(register_contents(rng))
    await harness.run_restartable([set_vtype(32, 8)])
    seen = []

    def action():
        seen.append(deposit.count(SB_REG, 0))
        if seen[-1] != 2:
            raise MismatchError(f"pending count of v{SB_REG} EG 0 is {seen[-1]} at the upset, expected 2")
        deposit.flip(SB_REG, "high", 0, list(pair))
    harness.injector.at(harness.injector.on_write(group_address(8, 10)), action, f"flip v{SB_REG} count 0")
    harness.traps.clear()
    await harness.run_restartable(SB_WRITERS)
    assert seen, "the upset was never deposited"
    assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one scoreboard upset"
    record = harness.traps[0]
    assert record.response.cause == CAUSE_CONTROL, f"trap cause {record.response.cause}, expected 25"
    assert record.index == 0, f"trap at {record.text}, expected at the older writer"
    await harness.finish_radiation()


# GENERATION-TABLE UPSETS

class Dispatches:
    """ROB index of every dispatch, in order, from the dispatch bus."""

    def __init__(self, dut):
        self.dut = dut
        self.robs = []
        self.cycles = []

    def __call__(self, cycle):
        if int(self.dut.ds_valid.value):
            self.robs.append(int(self.dut.ds_rob.value))
            self.cycles.append(cycle)


class GenerationTable:
    """Deposits into the generation table and its parity bits. The field of (ROB index, register)
    is taken at bits 2 * (32 * rob + reg) and its parity bit at 32 * rob + reg, and check_layout
    holds that against the values the dispatches must have left before anything is flipped."""

    def __init__(self, dut):
        hazard = dut.u_issue.u_hazard
        self.fields = hazard.own_q
        self.parities = hazard.own_par_q
        self.checker = hazard.u_hazard_chk
        self.block_checker = dut.u_top_chk

    def own(self, rob, reg):
        return (int(self.fields.value) >> (2 * (REGS * rob + reg))) & 3

    def parity(self, rob, reg):
        return (int(self.parities.value) >> (REGS * rob + reg)) & 1

    def check_layout(self, older, younger):
        """The pair at LMUL 8 writes v8 to v15: the younger holds 1 there, the older 2, and the
        younger 0 for v16. Fields 01 and 10 have the same parity, and 00 the other."""
        problems = []
        for reg in range(8, 16):
            if self.own(younger, reg) != 1 or self.own(older, reg) != 2:
                problems.append(f"v{reg}: own {self.own(older, reg)} for ROB {older} and "
                                f"{self.own(younger, reg)} for ROB {younger}, expected 2 and 1")
        if self.own(younger, 16) != 0:
            problems.append(f"v16: own {self.own(younger, 16)} for ROB {younger}, expected 0")
        if self.parity(younger, 8) == self.parity(younger, 16):
            problems.append("the parity bits of fields 01 and 00 are equal")
        if self.parity(older, 8) != self.parity(younger, 8):
            problems.append("the parity bits of fields 10 and 01 differ")
        if problems:
            raise MismatchError("generation table before the upset: " + "; ".join(problems))

    def flip(self, rob, reg, kind):
        """The table check is off until the flush. A field of 3 can pass a read of the register
        before the older write, as a two-copy scoreboard upset can, so the block checker is told of
        that kind too."""
        self.checker.table_upset.value = 1
        if kind == "high":
            self.block_checker.sb_double_upset.value = 1
        if kind == "parity":
            position = REGS * rob + reg
            self.parities.value = int(self.parities.value) ^ (1 << position)
        else:
            position = 2 * (REGS * rob + reg) + (1 if kind == "high" else 0)
            self.fields.value = int(self.fields.value) ^ (1 << position)


class RobWrites:
    """(cycle, ROB index, EG address) of every write-port report."""

    def __init__(self, dut):
        self.dut = dut
        self.writes = []
        self.ports = len(dut.wp_valid.value)

    def __call__(self, cycle):
        valid = int(self.dut.wp_valid.value)
        addresses, robs = int(self.dut.wp_addr.value), int(self.dut.wp_rob.value)
        for port in range(self.ports):
            if (valid >> port) & 1:
                self.writes.append((cycle, (robs >> (3 * port)) & 7, (addresses >> (7 * port)) & 0x7F))


class FaultAfterFlush:
    """Fails when an instruction is accepted after a flush while iss_fault has stayed high since,
    because the flush empties the generation table and a fault left standing traps that instruction.
    The check waits for the acceptance so that the precise state at the trap is judged first."""

    def __init__(self, dut):
        self.dut = dut
        self.flush = None

    def __call__(self, cycle):
        dut = self.dut
        if int(dut.flush.value):
            self.flush = cycle
        elif not int(dut.iss_fault.value):
            self.flush = None
        elif self.flush is not None and int(dut.issue_valid_i.value) and int(dut.issue_ready_o.value):
            raise MismatchError(f"cycle {cycle}: an instruction is accepted with iss_fault high since the "
                                f"flush in cycle {self.flush}")


GENERATION_PAIR = [alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24)]
# high: own 1 to 3, which lets the younger read v8 early; low: own 1 to 0, which holds it
GENERATION_FLIPS = ("high", "low", "parity")
GENERATION_MOMENTS = ("younger_wrote", "younger_dispatched")


@cocotb.test()
@cocotb.parametrize(kind=GENERATION_FLIPS)
async def generation_table_upset(dut, kind):
    """One bit of the younger in-place add's v8 field, or its parity bit, flipped while the pair is in
    flight: cause 25 at the older add with vstart at its first unwritten element, nothing younger
    visible at the trap, and the restart matches the model."""
    harness = await new_harness(dut, 90 + GENERATION_FLIPS.index(kind), radiation=True)
    harness.allowed_causes = (CAUSE_CONTROL,)
    table = GenerationTable(dut)
    for moment in GENERATION_MOMENTS:
        rng = random.Random(f"generation {kind} {moment} {harness.seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        dispatches, writes, cleared = Dispatches(dut), RobWrites(dut), FaultAfterFlush(dut)
        harness.env.edge_hooks += [dispatches, writes, cleared]
        younger_wrote = WriterCount(dut, 8, 8, 2)
        seen = []

        def trigger(moment=moment, younger_wrote=younger_wrote, dispatches=dispatches):
            wrote = younger_wrote()
            return wrote if moment == "younger_wrote" else len(dispatches.robs) >= 2

        def action(dispatches=dispatches):
            older, younger = dispatches.robs[:2]
            table.check_layout(older, younger)
            table.flip(younger, 8, kind)
            seen.append((harness.env.cycle, older, younger))
        harness.injector.at(trigger, action, f"flip {kind} of the younger add's v8 field")
        harness.traps.clear()
        await harness.run_restartable(GENERATION_PAIR)
        for hook in (dispatches, writes, cleared):
            harness.env.edge_hooks.remove(hook)
        what = f"{kind} flip at the {moment.replace('_', ' ')}"
        if not seen:
            raise MismatchError(f"{what}: never deposited")
        cycle, older, younger = seen[0]
        if len(harness.traps) != 1:
            raise MismatchError(f"{what} in cycle {cycle}: {len(harness.traps)} traps for one upset")
        record = harness.traps[0]
        if record.response.cause != CAUSE_CONTROL or record.index != 0:
            raise MismatchError(f"{what} in cycle {cycle}: trap {record.response} at {record.text}, "
                                f"expected cause {CAUSE_CONTROL} at {GENERATION_PAIR[0].text}")
        written = sorted({address - group_address(8, 0) for at, rob, address in writes.writes
                          if rob == older and at < record.response.cycle})
        if written != list(range(len(written))):
            raise MismatchError(f"{what}: the older add wrote EGs {written} before the trap")
        want = first_element(len(written), 32)
        if record.response.vstart != want:
            raise MismatchError(f"{what} in cycle {cycle}: vstart {record.response.vstart}, the older add "
                                f"had written EGs 0 to {len(written) - 1}, so expected {want}")
        harness.log.info(f"{what} in cycle {cycle} (ROBs {older}, {younger}): trap {record.response}")
        await harness.finish_radiation()


# WAR-RECORD AND IN-FLIGHT-TABLE UPSETS
# Dependency-dense streams at SEW 32 and LMUL 8 on v0, v8, v16 and v24: in-place adds, vmacc
# chains and sources overwritten by their consumer, mixed over both ALUs and the multiply unit so
# that writers carry WAR records of readers in other units.

DENSE_POOL = (
    alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24), alu("vsub", "v", 8, 8, 0),
    alu("vadd", "v", 8, 0, 16), alu("vadd", "v", 0, 8, 24), alu("vxor", "v", 16, 8, 0),
    mul("vmacc", "v", 8, 24, 16), mul("vmacc", "v", 8, 24, 0), mul("vmul", "v", 16, 8, 24),
    mul("vmacc", "v", 0, 8, 16), alu("vadd", "v", 24, 0, 8), alu("vsub", "v", 16, 16, 8),
)
DENSE_LENGTH = 10
ROB_BITS = 3


def dense_stream(rng):
    return [set_vtype(32, 8)] + [rng.choice(DENSE_POOL) for _ in range(DENSE_LENGTH)]


WAR_RECORD_SEEDS = 8


@cocotb.test()
@cocotb.parametrize(unit=ALIGNED_UNITS)
async def war_record_single_copy(dut, unit):
    """One bit of one copy of the unit's WAR records flipped at a random cycle of a dependency-dense
    stream, on a live record when there is one: outvoted with no trap, the copies agree again one
    cycle later, and every committed value matches the model."""
    harness = await new_harness(dut, 100 + ALIGNED_UNITS.index(unit), radiation=True)
    harness.allowed_causes = ()
    records = WarRecords(dut, unit)
    live_hits = 0
    for number in range(WAR_RECORD_SEEDS):
        rng = random.Random(f"war record {unit} {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        start, delay = harness.env.cycle, rng.randrange(4, 80)
        seen = []

        def trigger(start=start, delay=delay):
            waited = harness.env.cycle - start
            return waited >= delay and (records.live() or waited >= delay + 40)

        def action(rng=rng, seen=seen):
            live = records.live()
            record = rng.choice(live) if live else rng.randrange(RECORD_CONTEXTS * len(ALIGNED_UNITS))
            copy, bit = rng.randrange(SB_COPIES), rng.choice([None] + list(range(RECORD_BITS)))
            records.flip(copy, record, bit)
            seen.append((harness.env.cycle, copy, record, bit, bool(live)))

            def agree():
                if not records.agree():
                    raise MismatchError(f"{unit}: WAR record copies still differ one cycle after the flip "
                                        f"of copy {copy} record {record} in cycle {seen[0][0]}")
            harness.injector.checks.append(agree)
        harness.injector.at(trigger, action, f"flip a WAR record copy of {unit}")
        await harness.run_restartable(dense_stream(rng))
        if not seen:
            raise MismatchError(f"{unit} seed {number}: the upset was never deposited")
        cycle, copy, record, bit, live = seen[0]
        live_hits += live
        what = "valid bit" if bit is None else f"ROB bit {bit}"
        harness.log.info(f"{unit} seed {number}: copy {copy} record {record} {what} flipped in cycle "
                         f"{cycle}, {'live' if live else 'no live'} record")
        await harness.env.cycles(2)
        await harness.finish_radiation()
    assert live_hits >= WAR_RECORD_SEEDS // 2, \
        f"only {live_hits} of {WAR_RECORD_SEEDS} flips met a live record, so the streams miss the records"


# FLIPS BETWEEN EDGES
MID_CYCLE_STREAMS = 3
MID_CYCLE_LENGTH = 30
RECORDS = RECORD_CONTEXTS * len(ALIGNED_UNITS)


class MidCycleWarFlips(MidCycleFlips):
    """Copies of the unit's WAR records, each first flip on a live record. The copies of every
    aligned unit must agree after the next edge."""

    def __init__(self, harness, unit, seed):
        self.unit = unit
        self.records = WarRecords(harness.dut, unit)
        self.every_unit = [WarRecords(harness.dut, name) for name in ALIGNED_UNITS]
        self.valid_bits = len(self.records.copies[0].rec_valid_q)
        super().__init__(harness, seed, rate=0.3)

    def copies(self):
        return [valid | rob << self.valid_bits for valid, rob in self.records.values()]

    def live(self):
        return self.records.live()

    def first(self, live):
        return self.rng.choice(live)

    def others(self, previous, live):
        return [k for k in live if k != previous] or [k for k in range(RECORDS) if k != previous]

    def deposit(self, record):
        copy, bit = self.rng.randrange(SB_COPIES), self.rng.choice([None] + list(range(RECORD_BITS)))
        self.records.flip(copy, record, bit)
        if bit is None:
            return copy, 1 << record, f"copy {copy} record {record} valid bit of {self.unit}"
        mask = 1 << (self.valid_bits + RECORD_BITS * record + bit)
        return copy, mask, f"copy {copy} record {record} ROB bit {bit} of {self.unit}"

    def check_repaired(self, what):
        for name, records in zip(ALIGNED_UNITS, self.every_unit):
            if not records.agree():
                self.fail(f"WAR record copies of {name} differ ({records.values()}) after the rising "
                          f"edge that follows the flip of {what}")


@cocotb.test()
@cocotb.parametrize(unit=ALIGNED_UNITS)
async def war_record_single_copy_mid_cycle(dut, unit):
    """One copy of a live WAR record of the unit flipped between a rising edge and the falling edge
    after it, during dependency-dense streams, sometimes twice in a row: no trap, the copies agree
    after the next rising edge, and every committed value matches the model."""
    harness = await new_harness(dut, 140 + ALIGNED_UNITS.index(unit), radiation=True)
    harness.allowed_causes = ()
    flips = MidCycleWarFlips(harness, unit, harness.seed)
    for number in range(MID_CYCLE_STREAMS):
        rng = random.Random(f"war record mid cycle {unit} {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)]
                                      + [rng.choice(DENSE_POOL) for _ in range(MID_CYCLE_LENGTH)])
        await harness.env.cycles(2)
        await harness.finish_radiation()
    await flips.stop()
    flips.check_counts(20, f"on a live record of {unit}")


class InFlightTable:
    """Deposits into the issue unit's in-flight table and last-instruction registers. The table
    check is off from the deposit until the flush. So is the scoreboard's count bound after an
    in-flight entry upset, which can let a third writer of a group in before its trap."""

    FIELDS = (("valid_q", 1), ("valid_chk_q", 1), ("unit_q", 3), ("unit_par_q", 1), ("par_q", 1),
              ("dst_q", 32), ("src_q", 32), ("aligned_q", 1), ("emul_q", 2), ("mask_q", 1),
              ("body_q", 1), ("first_q", 5), ("last_q", 5))

    def __init__(self, dut):
        self.hazard = dut.u_issue.u_hazard
        self.slots = [VrfAccess._child(self.hazard, "g_fly", e) for e in range(8)]
        self.checker = self.hazard.u_hazard_chk
        self.count_checker = dut.u_sb.u_sb_chk

    def valid(self):
        return [e for e, slot in enumerate(self.slots) if int(slot.valid_q.value)]

    def flip(self, slot, field, bit):
        self.checker.table_upset.value = 1
        self.count_checker.count_upset.value = 1
        handle = getattr(self.slots[slot], field)
        handle.value = int(handle.value) ^ (1 << bit)

    def flip_last(self, unit, bit):
        """bit 3 is the unit's parity bit."""
        self.checker.table_upset.value = 1
        if bit == ROB_BITS:
            self.hazard.last_par_q.value = int(self.hazard.last_par_q.value) ^ (1 << unit)
        else:
            self.hazard.last_rob_q.value = int(self.hazard.last_rob_q.value) ^ (1 << (ROB_BITS * unit + bit))


IN_FLIGHT_TARGETS = tuple(name for name, _ in InFlightTable.FIELDS) + ("last_rob",)
IN_FLIGHT_SEEDS = 4


@cocotb.test()
@cocotb.parametrize(field=IN_FLIGHT_TARGETS)
async def in_flight_upset(dut, field):
    """One bit of the field in an entry of an in-flight instruction, or of a unit's last-instruction
    register, flipped at a random cycle of a dependency-dense stream: one cause 25 trap with tval 0,
    the register file at the trap is that of the older instructions and the trapping one's elements
    below vstart, and after the handler's restart every committed value matches the model."""
    harness = await new_harness(dut, 120 + IN_FLIGHT_TARGETS.index(field), radiation=True)
    harness.allowed_causes = (CAUSE_CONTROL,)
    table = InFlightTable(dut)
    widths = dict(InFlightTable.FIELDS)
    for number in range(IN_FLIGHT_SEEDS):
        rng = random.Random(f"in flight {field} {harness.seed} {number}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(32, 8)])
        start, delay = harness.env.cycle, rng.randrange(4, 60)
        seen = []

        # a younger instruction waits to take a fault that its older one no longer can
        def trigger(start=start, delay=delay):
            return (harness.env.cycle - start >= delay and table.valid()
                    and len(harness.expected) >= 2)

        def action(rng=rng, seen=seen, number=number):
            if field == "last_rob":
                unit, bit = rng.randrange(5), rng.randrange(ROB_BITS + 1)
                table.flip_last(unit, bit)
                seen.append((harness.env.cycle, f"last-instruction register of unit {unit} bit {bit}"))
                return
            # the valid bit and its copy are also flipped in a free entry, every other seed
            valid = table.valid()
            free = [e for e in range(len(table.slots)) if e not in valid]
            pool = free if field in ("valid_q", "valid_chk_q") and number % 2 and free else valid
            slot, bit = rng.choice(pool), rng.randrange(widths[field])
            table.flip(slot, field, bit)
            seen.append((harness.env.cycle, f"{field} bit {bit} of {'valid' if slot in valid else 'free'} "
                                            f"entry {slot}"))
        harness.injector.at(trigger, action, f"flip {field}")
        harness.traps.clear()
        await harness.run_restartable(dense_stream(rng) + [set_vtype(32, 8)])
        if not seen:
            raise MismatchError(f"{field} seed {number}: the upset was never deposited")
        cycle, what = seen[0]
        if len(harness.traps) != 1:
            raise MismatchError(f"{what} in cycle {cycle}: {len(harness.traps)} traps for one upset")
        record = harness.traps[0]
        harness.log.info(f"{what} in cycle {cycle}: trap {record.response} at {record.text}")
        await harness.finish_radiation()


# A LOAD FAULT AHEAD OF WRITERS OF ITS DESTINATION

class CountWatch:
    """The largest voted pending-write count of every cycle, from the scoreboard copies."""

    def __init__(self, dut, env, vrf):
        self.radiation = Radiation(dut, env, vrf)
        self.highest = 0
        self.full = []

    def __call__(self, cycle):
        values = self.radiation.copies()
        for reg in range(REGS):
            a, b, c = (Radiation.entry(v, reg) for v in values)
            entry = (a & b) | (a & c) | (b & c)
            for eg in range(EGS_PER_REG):
                count = (entry >> (2 * eg)) & 3
                self.highest = max(self.highest, count)
                if count == 3:
                    self.full.append((cycle, reg, eg))


class RisingWatch:
    """Cycles in which a one-bit signal is high."""

    def __init__(self, signal):
        self.signal = signal
        self.cycles = []

    def __call__(self, cycle):
        if int(self.signal.value):
            self.cycles.append(cycle)


FAULT_WRITERS = {
    "in_place": [alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24)],
    "renamed": [alu("vadd", "v", 8, 16, 24), alu("vsub", "v", 8, 24, 16)],
}
LOAD_CAUSE = 5


@cocotb.test()
@cocotb.parametrize(case=tuple(FAULT_WRITERS))
async def load_fault_then_writers(dut, case):
    """vle32.v v8 at LMUL 8 with an error on one element, then two writers of v8 at once: both are
    accepted before the load completes, dispatch stops behind the faulted load, the trap is at the
    load with the element's cause and vstart, nothing younger is visible, no count reaches 3, and
    after the restart everything matches the model."""
    harness = await new_harness(dut, 95 + len(case))
    harness.axi.set_traffic(6, 0.2)
    rng = random.Random(f"load fault {case} {harness.seed}")
    if not hasattr(dut, "cmt_fault_held"):
        raise MismatchError("cmt_fault_held is not in the design, so the dispatch stop cannot be seen")
    writers = FAULT_WRITERS[case]
    base = WINDOW + 0x800
    load = memory_op(False, "unit", 32, 8, base)
    for number in range(3):
        await harness.run_ops([set_vtype(32, 8)])
        await harness.drain()
        faulting = rng.randrange(4, vlmax(32, 8) - 4)
        harness.model.fault_addresses.add(base + 4 * faulting + rng.randrange(4))
        counts = CountWatch(dut, harness.env, harness.vrf)
        dispatches, held = Dispatches(dut), RisingWatch(dut.cmt_fault_held)
        harness.env.edge_hooks += [counts, dispatches, held]

        pending = harness.issue_op(load)
        assert pending.expected.trap and pending.expected.cause == LOAD_CAUSE \
            and pending.expected.vstart == faulting, f"the model answers {pending.expected}"
        younger = [harness.issue_unmodelled(op.insn, op.rs1, op.rs2, op.text + " (younger than the trap)",
                                            Response()) for op in writers]
        await pending.done.wait()
        harness.env.withdraw()
        await harness.drain()
        trap = pending.seen.cycle
        what = f"case {number}, error at element {faulting}"
        harness.check_vrf(f"the trap of {what}")
        harness.axi.check(f"the trap of {what}")
        await harness.check_csrs()
        for hook in (counts, dispatches, held):
            harness.env.edge_hooks.remove(hook)

        second = younger[1].item.accept_cycle
        assert 0 <= second < trap, f"{what}: the second writer was not accepted before the trap in cycle {trap}"
        assert held.cycles and held.cycles[0] < trap, f"{what}: cmt_fault_held never rose before the trap"
        assert second < held.cycles[0], \
            f"{what}: the second writer was accepted in cycle {second}, after the fault was held"
        # both writers wait at dispatch until the load completes, because a load and an
        # arithmetic writer of one group are no per-EG pair; from the faulted completion on,
        # dispatch must stay stopped
        before = [cycle for cycle in dispatches.cycles if cycle < trap]
        assert len(before) == 1, (f"{what}: {len(before)} dispatches before the trap in cycle {trap} "
                                  f"(cycles {before}), expected the load's alone")
        assert not counts.full, f"{what}: pending-write counts of 3 (cycle, register, EG): {counts.full[:4]}"
        harness.log.info(f"{what}: second writer accepted in cycle {second}, fault held from "
                         f"{held.cycles[0]}, trap in {trap}, highest count {counts.highest}")

        harness.model.fault_addresses.clear()
        await harness.run_ops([load] + writers)
        await harness.drain()
        harness.check_vrf(f"the restart of {what}")
    await harness.finish()


# TIMING OF THE CHAINING FIXES

async def idle_harness(dut):
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()
    return harness


@cocotb.test()
async def dependent_add_gap_in_place_with_third(dut):
    """The in-place pair, then vadd.vv v0, v16, v24, which enters the older add's unit before the
    older add completes: the pair's completions stay within the dependent-add gap."""
    harness = await idle_harness(dut)
    harness.env.resp_ready_hold = 1
    watch = InstructionWrites(dut)
    harness.env.edge_hooks.append(watch)
    ops = [alu("vadd", "v", 8, 8, 16), alu("vadd", "v", 8, 8, 24), alu("vadd", "v", 0, 16, 24)]
    pendings = [harness.issue_op(op) for op in ops]
    await harness.drain()
    harness.env.edge_hooks.remove(watch)
    dut._log.info(f"responses in cycles {[p.seen.cycle for p in pendings]}, dispatches (cycle, unit, ROB) "
                  f"{watch.dispatched}")
    assert len(watch.dispatched) == 3, f"{len(watch.dispatched)} dispatches seen"
    (_, older_unit, _), _, (third_cycle, third_unit, _) = watch.dispatched
    assert third_unit == older_unit, f"the third add went to unit {third_unit}, the older add ran in {older_unit}"
    assert third_cycle < pendings[0].seen.cycle, \
        f"the third add dispatched in cycle {third_cycle}, after the older add's response"
    report("dependent_add_gap_in_place_with_third", pendings[1].seen.cycle - pendings[0].seen.cycle,
           DEPENDENT_ADD_GAP_LIMIT)
    await harness.finish()


@cocotb.test()
async def issue_to_writeback_behind_reader(dut):
    """vadd.vv v16, v8, v24, then vadd.vi v8, v0, 3 accepted in the next cycle with the queue empty:
    the WAR record of the writer already passes for its first EG, so its first micro-op is granted
    in its dispatch cycle and keeps the issue-to-write-back figure. The writer reads one register
    group, because a second .vv instruction would also wait for read ports, which the reader takes
    two of in every cycle (three ports)."""
    harness = await idle_harness(dut)
    writes = []
    harness.env.edge_hooks.append(watch_writes(dut, writes))
    reader = harness.issue_op(alu("vadd", "v", 16, 8, 24))
    writer = harness.issue_op(alu("vadd", "i", 8, 0, 3))
    await harness.drain()
    accept = writer.item.accept_cycle
    assert accept == reader.item.accept_cycle + 1, \
        f"the writer was accepted in cycle {accept}, the reader in {reader.item.accept_cycle}"
    target = [cycle for cycle, _, address in writes if address == group_address(8, 0) and cycle >= accept]
    assert target, f"no write of v8 EG 0 after cycle {accept}: {writes}"
    dut._log.info(f"reader accepted in cycle {reader.item.accept_cycle}, writer in {accept}; writes "
                  f"(cycle, port, EG address): {writes}")
    report("issue_to_writeback_behind_reader", target[0] - accept, ISSUE_TO_WRITEBACK_LIMIT)
    await harness.finish()
