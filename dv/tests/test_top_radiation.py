import random

import cocotb

from tb.radiation import (CAUSE_CONTROL, CAUSE_VRF, CHECK_BIT_POSITIONS, DATA_BITS, ENTRY_BITS,
                          ENTRY_PARITY, SB_COPIES, MidCycleFlips, Radiation, RadiationHarness,
                          RandomCopyFlips, RandomUpsets, deposit_now, model_word, operand_groups,
                          register_contents, report_target, sweep_ops)
from tb.runner import MismatchError, seed_from_environment
from tb.streams import (CSR_VSTART, CSR_VXSAT, Op, StreamGenerator, alu, csr_write, mul, reduction,
                        set_vtype, vlmax)
from tb.vrf_access import EGS_PER_REG, LANES, REGS, VLENB, is_codeword

REPLAY_COST_LIMIT = 14
TRAP_LATENCY_LIMIT = 8
POSITION_SPREAD = 1           # cycles the replay cost may vary with the position of the upset

SINGLE_SEEDS = tuple(range(8))    # lane = seed mod 4, data bits for 0 to 3, check bits for 4 to 7
DOUBLE_SEEDS = tuple(range(6))    # lane = seed mod 4, two data, data and check, two check bits


def salted(seed):
    return seed + 7919 * (seed_from_environment() - 1)


def single_bits(rng, seed):
    if (seed // LANES) % 2 == 0:
        return [rng.randrange(DATA_BITS)]
    return [rng.choice(CHECK_BIT_POSITIONS)]


def double_bits(rng, seed):
    kind = seed % 3
    if kind == 0:
        return rng.sample(range(DATA_BITS), 2)
    if kind == 1:
        return [rng.randrange(DATA_BITS), rng.choice(CHECK_BIT_POSITIONS)]
    return rng.sample(CHECK_BIT_POSITIONS, 2)


def group_address(base, eg):
    """EG address of element group eg of a register group starting at v(base)."""
    return base * EGS_PER_REG + eg


def radiation_stream(seed, length):
    return StreamGenerator(seed, illegal_rate=0.01, wild_rate=0.0, mixed=True).stream(length)


async def new_harness(dut, salt, ready_rate=1.0):
    harness = RadiationHarness(dut, seed=salted(salt), resp_ready_rate=ready_rate)
    await harness.start()
    return harness


# TIMED RUNS

async def timed_run(harness, contents, setup, ops, plan=None):
    """Runs ops from reset with the given contents; plan(harness, pendings) schedules upsets.
    Returns the cycles from the first acceptance to the last response, and the pendings."""
    harness.env.resp_ready_hold = 1
    await harness.restart_from(contents)
    for op in setup:
        harness.issue_op(op)
    await harness.drain()
    pre = plan(harness, None) if plan is not None else None
    if pre is not None:
        await deposit_now(harness, pre)
    harness.probes.clear()
    pendings = [harness.issue_op(op) for op in ops]
    if plan is not None:
        plan(harness, pendings)
    await harness.drain()
    if not harness.injector.idle:
        raise MismatchError(f"seed {harness.seed}: an upset was never deposited, its trigger did not fire")
    return pendings[-1].seen.cycle - pendings[0].item.accept_cycle, pendings


async def replay_cost(harness, contents, setup, ops, plan, what):
    clean, _ = await timed_run(harness, contents, setup, ops)
    await harness.finish_radiation()
    flipped, pendings = await timed_run(harness, contents, setup, ops, plan)
    upsets = list(harness.radiation.history)
    harness.probes.need("rp_squash_o")
    if not harness.probes.squash_cycles:
        raise MismatchError(f"seed {harness.seed} {what}: no replay seen on u_vrf.rp_squash_o for "
                            + "; ".join(str(u) for u in upsets))
    await harness.finish_radiation()
    for upset in upsets:
        raw = harness.radiation.raw(upset.lane, upset.address)
        want = model_word(harness.model, upset.lane, upset.address)
        assert raw & 0xFFFFFFFF == want, f"{what}: {upset} holds data {raw & 0xFFFFFFFF:#x}, expected {want:#x}"
    harness.radiation.history.clear()
    cost = flipped - clean
    harness.log.info(f"seed {harness.seed} {what}: {clean} cycles clean, {flipped} with "
                     f"{'; '.join(str(u) for u in upsets)}: cost {cost}")
    return cost


def pre_flip(lane, address, bits):
    """Plan that deposits one upset before the instructions are sent."""
    def plan(harness, pendings):
        if pendings is None:
            return lambda: harness.radiation.flip_word(lane, address, bits)
        return None
    return plan


# SINGLE-BIT UPSETS ON ONE INSTRUCTION

SINGLE_KINDS = {
    "vadd.vv e32 m8": (32, 8, alu("vadd", "v", 8, 16, 24)),
    "vsadd.vx e16 m4": (16, 4, alu("vsadd", "x", 8, 16, 0, scalar=0x7FF0)),
    "vnclip.wv e8 m4": (8, 4, alu("vnclip", "v", 4, 8, 16)),
    "vmul.vv e16 m4": (16, 4, mul("vmul", "v", 8, 16, 24)),
    "vmacc.vv e32 m2": (32, 2, mul("vmacc", "v", 8, 16, 24)),
    "vwmul.vv e8 m2": (8, 2, mul("vwmul", "v", 8, 16, 24)),
    "vredsum.vs e8 m8": (8, 8, reduction("vredsum", 4, 16, 2)),
    "vmslt.vv e16 m8": (16, 8, alu("vmslt", "v", 4, 16, 24)),
}


def source_word(rng, op, sew, lmul, lane):
    """A word that the instruction reads as a source (the accumulator counts). The scalar operand of
    a reduction is left out, because only its element 0 is read."""
    reducing = op.text.startswith("vred")
    groups = [g for g in operand_groups(op.insn, sew, lmul)
              if g.role == "vs2" or (g.role == "vs1" and not reducing)
              or (g.role == "vd" and op.text.startswith("vmacc"))]
    group = rng.choice(groups)
    return group.role, rng.choice(group.addresses())


@cocotb.test()
async def replay_cost_single(dut):
    """Single-bit upsets in a source word of one instruction: invisible, corrected, cost measured."""
    harness = await new_harness(dut, 1)
    worst = 0
    for name, (sew, lmul, op) in SINGLE_KINDS.items():
        for seed in SINGLE_SEEDS:
            rng = random.Random(f"single {name} {salted(seed)}")
            lane = seed % LANES
            bits = single_bits(rng, seed)
            role, address = source_word(rng, op, sew, lmul, lane)
            contents = register_contents(rng)
            cost = await replay_cost(harness, contents, [set_vtype(sew, lmul)], [op],
                                     pre_flip(lane, address, bits), f"{name} {role} seed {seed}")
            worst = max(worst, cost)
    report_target("replay_cost_single", worst, REPLAY_COST_LIMIT)


# SINGLE-BIT UPSET ON A CHAINED PAIR

CHAINED_PAIR = [alu("vadd", "v", 8, 16, 24), alu("vadd", "v", 0, 8, 16)]


def chained_flip(lane, bits, source, eg, trigger_eg):
    """Flips the producer's source EG when the producer writes v8 EG trigger_eg, with the consumer in flight."""
    def plan(harness, pendings):
        if pendings is None:
            return None
        consumer = pendings[1]

        def action():
            if consumer.item.accept_cycle < 0 or consumer.seen is not None:
                raise MismatchError(f"seed {harness.seed}: the consumer is not in flight at the upset")
            harness.radiation.flip_word(lane, group_address(source, eg), bits)
        harness.injector.at(harness.injector.on_write(group_address(8, trigger_eg)), action,
                            f"flip v{source} EG {eg}")
    return plan


@cocotb.test()
async def replay_cost_chained(dut):
    harness = await new_harness(dut, 2)
    worst = 0
    for seed in SINGLE_SEEDS:
        rng = random.Random(f"chained {salted(seed)}")
        lane = seed % LANES
        bits = single_bits(rng, seed)
        trigger_eg = rng.randrange(3, 22)
        source = rng.choice((16, 24))
        contents = register_contents(rng)
        cost = await replay_cost(harness, contents, [set_vtype(32, 8)], CHAINED_PAIR,
                                 chained_flip(lane, bits, source, trigger_eg + 6, trigger_eg),
                                 f"chained pair seed {seed}")
        worst = max(worst, cost)
    report_target("replay_cost_chained", worst, REPLAY_COST_LIMIT)


# ACCUMULATE CHAIN

@cocotb.test()
@cocotb.parametrize(seed=(0, 1, 2, 3, 4, 5))
async def vmacc_chain_single_flips(dut, seed):
    """Upsets in the accumulator and a multiplicand of a vmacc chain: no product is added twice."""
    harness = await new_harness(dut, 300 + seed)
    rng = random.Random(f"vmacc {harness.seed}")
    ops = [mul("vmacc", "v", 8, 24, 16), mul("vmacc", "v", 8, 16, 24), mul("vnmsac", "v", 8, 16, 16)]
    lanes = [(seed + k) % LANES for k in range(3)]

    def plan(harness, pendings):
        radiation, injector = harness.radiation, harness.injector
        if pendings is None:
            return lambda: radiation.flip_word(lanes[0], group_address(8, rng.randrange(4, 32)),
                                               single_bits(rng, seed))
        injector.at(injector.on_write(group_address(8, 6)),
                    lambda: radiation.flip_word(lanes[1], group_address(16, 20), single_bits(rng, seed + 4)),
                    "flip v16 EG 20")
        # the second vmacc starts once the first has written its last EG
        injector.at(injector.on_write(group_address(8, 31)),
                    lambda: radiation.flip_word(lanes[2], group_address(8, 10), single_bits(rng, seed)),
                    "flip v8 EG 10")
        return None

    contents = register_contents(rng)
    cost = await replay_cost(harness, contents, [set_vtype(32, 8)], ops, plan, f"vmacc chain seed {seed}")
    assert cost <= 3 * REPLAY_COST_LIMIT, f"three replays cost {cost} cycles"


# POSITION OF THE UPSET IN A COLLECTING INSTRUCTION

POSITION_KINDS = {
    "vmslt.vv e8 m8": (8, 8, alu("vmslt", "v", 4, 16, 24), 24),
    "vmseq.vx e32 m8": (32, 8, alu("vmseq", "x", 0, 16, 0, scalar=5), 16),
    "vredsum.vs e32 m8": (32, 8, reduction("vredsum", 4, 16, 2), 16),
    "vredmaxu.vs e8 m8": (8, 8, reduction("vredmaxu", 5, 24, 3), 24),
    "vwredsum.vs e16 m8": (16, 8, reduction("vwredsum", 6, 16, 7), 16),
}


@cocotb.test()
@cocotb.parametrize(kind=tuple(POSITION_KINDS))
async def collect_cost_by_position(dut, kind):
    """Compares and reductions at LMUL 8: the replay cost does not depend on the source EG."""
    sew, lmul, op, source = POSITION_KINDS[kind]
    harness = await new_harness(dut, 400 + len(kind))
    costs = {}
    for seed in (0, 5):
        rng = random.Random(f"position {kind} {harness.seed} {seed}")
        contents = register_contents(rng)
        for eg in (0, 1, 16, 31):
            bits = single_bits(rng, seed)
            costs[(seed, eg)] = await replay_cost(harness, contents, [set_vtype(sew, lmul)], [op],
                                                  pre_flip(seed % LANES, group_address(source, eg), bits),
                                                  f"{kind} EG {eg} seed {seed}")
    harness.log.info(f"{kind}: cost by (seed, source EG): {costs}")
    worst, best = max(costs.values()), min(costs.values())
    assert worst <= REPLAY_COST_LIMIT, f"{kind}: replay cost {worst} over the limit of {REPLAY_COST_LIMIT}"
    assert worst - best <= POSITION_SPREAD, f"{kind}: replay cost varies from {best} to {worst} with the position"


# UNCORRECTABLE UPSETS IN A SOURCE WORD

async def double_flip_case(harness, case, seed):
    """Runs one case; returns the trap record after the restart has completed."""
    rng = random.Random(f"double {case} {harness.seed} {seed}")
    lane = seed % LANES
    bits = double_bits(rng, seed)
    radiation, injector = harness.radiation, harness.injector
    await harness.restart_from(register_contents(rng))
    harness.env.resp_ready_hold = 1

    if case in ("chained_producer", "chained_consumer"):
        trigger_eg = 12 if case == "chained_producer" else 31
        setup, ops = [set_vtype(32, 8)], CHAINED_PAIR
        expected_index = 0 if case == "chained_producer" else 1
        injector.at(injector.on_write(group_address(8, trigger_eg)),
                    lambda: radiation.flip_word(lane, group_address(16, trigger_eg), bits),
                    f"flip v16 EG {trigger_eg}")
        pre = None
    elif case == "behind_long_older":
        # one read each, so that the two ALUs share the three read ports and run side by side
        setup = [set_vtype(8, 8)]
        ops = [alu("vadd", "i", 8, 16, 3), alu("vxor", "i", 24, 0, 7)]
        expected_index = 0
        pre = (lane, group_address(0, 3), bits)
    elif case == "finished_reduction":
        setup = [set_vtype(32, 8)]
        ops = [reduction("vredsum", 8, 16, 8), alu("vadd", "v", 0, 8, 24)]
        expected_index = 1
        pre = (lane, group_address(24, 0), bits)
    elif case == "empty_pipeline":
        # element 5 at SEW 32 is lane 1 of EG 1
        setup = [set_vtype(32, 1), csr_write(CSR_VSTART, 5)]
        ops = [alu("vadd", "v", 8, 16, 24)]
        expected_index = 0
        pre = (1, group_address(16, 1), bits)
    else:
        raise ValueError(case)

    await harness.run_restartable(setup)
    if pre is not None:
        await deposit_now(harness, lambda: radiation.flip_word(*pre))
    harness.traps.clear()
    await harness.run_restartable(ops)
    if not harness.traps:
        raise MismatchError(f"seed {harness.seed} {case}: no trap for {radiation.history[-1]}")
    record = harness.traps[0]
    if record.response.cause != CAUSE_VRF:
        raise MismatchError(f"{case}: trap cause {record.response.cause}, expected {CAUSE_VRF}")
    if record.index != expected_index:
        raise MismatchError(f"seed {harness.seed} {case}: trap at {record.text}, expected at "
                            f"{ops[expected_index].text}")
    if case == "empty_pipeline" and record.response.vstart != 5:
        raise MismatchError(f"{case}: vstart {record.response.vstart}, expected 5")
    if case == "behind_long_older" and record.response.vstart == 0:
        raise MismatchError(f"{case}: the older instruction reported vstart 0 with EGs written")
    if len(harness.traps) != 1:
        raise MismatchError(f"{case}: {len(harness.traps)} traps for one upset")
    await harness.finish_radiation()
    return record


DOUBLE_CASES = ("chained_producer", "chained_consumer", "behind_long_older", "finished_reduction",
                "empty_pipeline")


@cocotb.test()
@cocotb.parametrize(case=DOUBLE_CASES)
async def uncorrectable_source(dut, case):
    harness = await new_harness(dut, 500 + DOUBLE_CASES.index(case))
    latencies = []
    for seed in DOUBLE_SEEDS:
        record = await double_flip_case(harness, case, seed)
        latencies.append(record.latency)
    harness.log.info(f"{case}: detection to trap response by seed {latencies}")


# DEPOSITS AROUND AN UNDO-LOG RESTORE

def rewritten_by_next_edge(harness, lane, address, what):
    """A check for the next falling edge: the word holds a codeword again, so the design rewrote it."""
    def check():
        if not is_codeword(harness.radiation.raw(lane, address)):
            raise MismatchError(f"seed {harness.seed}: the upset {what} was not overwritten at the next edge")
    harness.injector.checks.append(check)


@cocotb.test()
async def restore_deposit_orders(dut):
    """Single-bit upsets on the consumer's destination words in every order against its write and
    the undo-log write-back, while a double-bit upset traps the producer: the restore check must
    pass in each order, with only the bit deposited after the write-back left in the array."""
    harness = await new_harness(dut, 550)
    radiation, injector = harness.radiation, harness.injector
    for seed in DOUBLE_SEEDS[:4]:
        rng = random.Random(f"orders {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        harness.env.resp_ready_hold = 1
        await harness.run_restartable([set_vtype(32, 8)])
        bit = rng.randrange(DATA_BITS)

        # the consumer writes v0 EGs 0 to 11 before the producer traps on v16 EG 12, and the
        # write-back then goes two EGs a cycle, newest first
        await deposit_now(harness, lambda: radiation.flip_word(1, group_address(0, 2), [bit]))
        injector.at(injector.on_write(group_address(8, 12)),
                    lambda: radiation.flip_word(seed % LANES, group_address(16, 12), double_bits(rng, seed)),
                    "double upset in v16 EG 12")

        def in_write_cycle():
            radiation.flip_word(2, group_address(0, 5), [bit])
            rewritten_by_next_edge(harness, 2, group_address(0, 5), "in the write cycle")
        injector.at(injector.on_write(group_address(0, 5)), in_write_cycle, "v0 EG 5 in its write cycle")
        injector.at(injector.on_write(group_address(0, 8)),
                    lambda: radiation.flip_word(3, group_address(0, 6), [rng.choice(CHECK_BIT_POSITIONS)]),
                    "v0 EG 6 after its write")

        def in_restore_cycle():
            radiation.flip_word(1, group_address(0, 9), [bit])
            rewritten_by_next_edge(harness, 1, group_address(0, 9), "in the write-back cycle")
        injector.at(injector.on_return(group_address(0, 11)), in_restore_cycle,
                    "v0 EG 9 in its write-back cycle")
        injector.at(injector.on_return(group_address(0, 0)),
                    lambda: radiation.flip_word(0, group_address(0, 10), [bit]),
                    "v0 EG 10 after the write-back")

        harness.traps.clear()
        await harness.run_restartable(CHAINED_PAIR)
        if not injector.idle:
            raise MismatchError(f"seed {harness.seed}: never deposited: "
                                + ", ".join(label for _, _, label in injector.actions))
        if len(harness.traps) != 1 or harness.traps[0].index != 0:
            raise MismatchError(f"seed {harness.seed}: expected one trap at the producer, "
                                f"got {[record.text for record in harness.traps]}")
        await harness.finish_radiation()


@cocotb.test()
async def trap_latency(dut):
    harness = await new_harness(dut, 600)
    worst = 0
    for case in DOUBLE_CASES:
        for seed in DOUBLE_SEEDS[:4]:
            record = await double_flip_case(harness, case, seed)
            worst = max(worst, record.latency)
    report_target("trap_latency", worst, TRAP_LATENCY_LIMIT)


# UNCORRECTABLE OLD DESTINATION UNDER A MASK

OLD_DESTINATION_KINDS = {
    "vadd.vv e16 m8 masked": (16, 8, alu("vadd", "v", 16, 8, 24, vm=0)),
    "vmulh.vv e16 m8 masked": (16, 8, mul("vmulh", "v", 16, 8, 24, vm=0)),
    "vmacc.vv e32 m4 masked": (32, 4, mul("vmacc", "v", 16, 8, 24, vm=0)),
}


@cocotb.test()
@cocotb.parametrize(kind=tuple(OLD_DESTINATION_KINDS))
async def uncorrectable_old_destination(dut, kind):
    """The write port finds the word it merges into uncorrectable: the write is suppressed, the
    trap is precise and the restart completes the instruction."""
    sew, lmul, op = OLD_DESTINATION_KINDS[kind]
    harness = await new_harness(dut, 1200 + len(kind))
    for seed in DOUBLE_SEEDS[:4]:
        rng = random.Random(f"old destination {kind} {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(sew, lmul)])
        eg = rng.randrange(4, 4 * lmul - 2)
        await deposit_now(harness, lambda: harness.radiation.flip_word(
            seed % LANES, group_address(16, eg), double_bits(rng, seed)))
        harness.traps.clear()
        await harness.run_restartable([op])
        assert len(harness.traps) == 1, f"{kind}: {len(harness.traps)} traps for one upset"
        await harness.finish_radiation()


# SCOREBOARD

@cocotb.test()
@cocotb.parametrize(direction=("0to1", "1to0"), pair=((0, 1), (1, 2), (0, 2)))
async def scoreboard_two_copies_chained(dut, direction, pair):
    """Two copies of a chained source entry flipped in one cycle: cause 25, precise, restartable."""
    harness = await new_harness(dut, 700 + 10 * pair[0] + pair[1] + (direction == "1to0") * 100)
    radiation, injector = harness.radiation, harness.injector
    await harness.run_restartable([set_vtype(32, 8)])
    # v13 holds EGs 20 to 23 of the producer's group, still unwritten when v8 EG 10 is written, so
    # the count of its EG 0 is 1: clearing bit 0 lets a read through, setting bit 1 holds it
    reg = 13
    bit = 1 if direction == "0to1" else 0
    want = 0 if direction == "0to1" else 1
    seen = []

    def action():
        voted = radiation.voted_entry(reg)
        seen.append(voted)
        if (voted >> bit) & 1 != want:
            raise MismatchError(f"scoreboard entry of v{reg} is {voted:#05x} at the upset, bit {bit} is "
                                f"not {want}")
        radiation.flip_copies(reg, [(pair[0], bit), (pair[1], bit)])
    injector.at(injector.on_write(group_address(8, 10)), action, f"flip v{reg} entry bit {bit}")
    harness.traps.clear()
    await harness.run_restartable(CHAINED_PAIR)
    assert seen, "the upset was never deposited"
    assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one scoreboard upset"
    record = harness.traps[0]
    assert record.response.cause == CAUSE_CONTROL, f"trap cause {record.response.cause}, expected 25"
    assert record.index == 0, f"trap at {record.text}, expected at the producer, the oldest unfinished"
    await harness.finish_radiation()


@cocotb.test()
@cocotb.parametrize(field=("count", "parity"))
async def scoreboard_two_copies_idle(dut, field):
    """Two copies flipped with nothing in flight: the trap is taken at the next instruction."""
    harness = await new_harness(dut, 800 + (field == "parity"))
    radiation = harness.radiation
    await harness.run_restartable([set_vtype(16, 2), csr_write(CSR_VSTART, 9)])
    reg = 20
    # every count of an idle entry is 0, and so is its parity
    bit = 2 if field == "count" else ENTRY_PARITY

    def action():
        voted = radiation.voted_entry(reg)
        if voted != 0:
            raise MismatchError(f"idle entry of v{reg} is {voted:#05x}")
        radiation.flip_copies(reg, [(0, bit), (2, bit)])
    await deposit_now(harness, action)
    await harness.env.cycles(5)
    harness.traps.clear()
    await harness.run_restartable([alu("vadd", "v", 4, 20, 22)])
    assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one scoreboard upset"
    record = harness.traps[0]
    assert record.response.cause == CAUSE_CONTROL
    assert record.response.vstart == 9, f"vstart {record.response.vstart}, expected the instruction's own 9"
    await harness.finish_radiation()


@cocotb.test()
@cocotb.parametrize(seed=(1, 2, 3, 4, 5, 6, 7, 8))
async def scoreboard_single_copy_random(dut, seed):
    """One copy flipped at random cycles: no visible effect, copies agree one cycle later."""
    harness = await new_harness(dut, 900 + seed, ready_rate=0.7)
    harness.allowed_causes = ()
    flips = RandomCopyFlips(harness, harness.seed, rate=0.25)
    harness.injector.sources.append(flips)
    await harness.run_ops(radiation_stream(harness.seed, 200))
    await harness.drain()
    harness.injector.sources.clear()
    await harness.env.cycles(2)
    await harness.finish_radiation()
    assert flips.flips > 100, f"only {flips.flips} flips deposited"
    harness.log.info(f"seed {harness.seed}: {flips.flips} single-copy flips")


# FLIPS BETWEEN EDGES
MID_CYCLE_SEEDS = (1, 2, 3, 4, 5, 6)
COUNT_MASK = (1 << ENTRY_PARITY) - 1


class MidCycleCopyFlips(MidCycleFlips):
    """Scoreboard copies, three flips in four on a register with pending writes."""

    def __init__(self, harness, seed):
        self.radiation = harness.radiation
        super().__init__(harness, seed, rate=0.2)

    def copies(self):
        return self.radiation.copies()

    def live(self):
        a, b, c = self.copies()
        voted = (a & b) | (a & c) | (b & c)
        return [reg for reg in range(REGS) if Radiation.entry(voted, reg) & COUNT_MASK]

    def first(self, live):
        return self.rng.choice(live) if self.rng.random() < 0.75 else self.rng.randrange(REGS)

    def others(self, previous, live):
        return [reg for reg in range(REGS) if reg != previous]

    def deposit(self, reg):
        copy, bit = self.rng.randrange(SB_COPIES), self.rng.randrange(ENTRY_BITS)
        self.radiation.flip_copies(reg, [(copy, bit)])
        return copy, 1 << (ENTRY_BITS * reg + bit), f"copy {copy} bit {bit} of v{reg}"

    def check_repaired(self, what):
        values = self.copies()
        if not values[0] == values[1] == values[2]:
            differing = [reg for reg in range(REGS) if len({Radiation.entry(v, reg) for v in values}) > 1]
            self.fail(f"scoreboard copies differ on registers {differing} after the rising edge that "
                      f"follows the flip of {what}")


@cocotb.test()
@cocotb.parametrize(seed=MID_CYCLE_SEEDS)
async def scoreboard_single_copy_mid_cycle(dut, seed):
    """One copy flipped between a rising edge and the falling edge after it, during a dependency-dense
    stream, sometimes twice in a row: no trap, the copies agree after the next rising edge, and every
    result matches the model."""
    harness = await new_harness(dut, 950 + seed, ready_rate=0.7)
    harness.allowed_causes = ()
    flips = MidCycleCopyFlips(harness, harness.seed)
    stream = StreamGenerator(harness.seed, illegal_rate=0.01, wild_rate=0.0, mixed=True,
                             dense=True).stream(200)
    await harness.run_ops(stream)
    await harness.drain()
    await flips.stop()
    await harness.env.cycles(2)
    await harness.finish_radiation()
    flips.check_counts(50, "on a register with pending writes")


# SATURATION BELOW VSTART

def saturating_contents(rng, saturating_egs):
    """vsadd.vv v8, v16, v24 at SEW 8 saturates exactly in the given EGs of the group."""
    def fill(reg):
        if not 16 <= reg < 32:
            return None
        data = bytearray(VLENB)
        for offset in range(VLENB):
            eg = ((reg % 8) * VLENB + offset) // 16
            if eg in saturating_egs:
                data[offset] = rng.randrange(0x60, 0x80)
            else:
                data[offset] = rng.randrange(0, 0x20)
        return data
    return register_contents(rng, fill)


@cocotb.test()
@cocotb.parametrize(variant=("early", "late"))
async def vxsat_below_vstart(dut, variant):
    harness = await new_harness(dut, 1000 + (variant == "late"))
    for seed in DOUBLE_SEEDS[:4]:
        rng = random.Random(f"vxsat {variant} {harness.seed} {seed}")
        saturating, flip_eg, expected = (range(0, 4), 24, 1) if variant == "early" else (range(28, 32), 20, 0)
        await harness.restart_from(saturating_contents(rng, set(saturating)))
        await harness.run_restartable([set_vtype(8, 8), csr_write(CSR_VXSAT, 0)])
        await deposit_now(harness, lambda: harness.radiation.flip_word(
            seed % LANES, group_address(16 if seed % 2 else 24, flip_eg), double_bits(rng, seed)))
        harness.traps.clear()
        vxsat_at_trap = []
        await harness.run_restartable([alu("vsadd", "v", 8, 16, 24)],
                                      on_trap=lambda record: vxsat_at_trap.append(harness.model.vxsat))
        assert len(harness.traps) == 1, f"{len(harness.traps)} traps for one upset"
        assert vxsat_at_trap == [expected], \
            f"vxsat {vxsat_at_trap} at the trap (vstart {harness.traps[0].response.vstart}) by the model, " \
            f"the case needs {expected}"
        assert harness.model.vxsat == 1
        await harness.finish_radiation()


# RESTART FROM A NONZERO VSTART

FORM_CLASSES = {
    "single_width": (32, 8, alu("vadd", "v", 8, 16, 24), 24, 27),
    "widening": (8, 4, alu("vwadd", "v", 8, 16, 20), 16, 13),
    "narrowing": (8, 4, alu("vnclip", "v", 4, 8, 16), 8, 27),
    "compare": (8, 8, alu("vmslt", "v", 4, 16, 24), 24, 29),
    "merge": (16, 8, alu("vmerge", "v", 8, 16, 24), 16, 26),
    "masked_single_width": (16, 8, alu("vsub", "v", 8, 16, 24, vm=0), 24, 22),
}


@cocotb.test()
@cocotb.parametrize(form=tuple(FORM_CLASSES))
async def restart_nonzero_vstart(dut, form):
    sew, lmul, op, source, eg = FORM_CLASSES[form]
    harness = await new_harness(dut, 1100 + len(form))
    for seed in DOUBLE_SEEDS[:4]:
        rng = random.Random(f"restart {form} {harness.seed} {seed}")
        await harness.restart_from(register_contents(rng))
        await harness.run_restartable([set_vtype(sew, lmul, avl=vlmax(sew, lmul) - seed)])
        await deposit_now(harness, lambda: harness.radiation.flip_word(
            seed % LANES, group_address(source, eg), double_bits(rng, seed)))
        harness.traps.clear()
        await harness.run_restartable([op])
        assert len(harness.traps) == 1, f"{form}: {len(harness.traps)} traps for one upset"
        vstart = harness.traps[0].response.vstart
        assert vstart > 0, f"{form}: trap with vstart 0, though the EGs before EG {eg} were written"
        harness.log.info(f"{form} seed {seed}: restarted from vstart {vstart}")
        await harness.finish_radiation()


# RANDOM REGRESSION

REGRESSION_SEEDS = (11, 12, 13, 14, 15, 16, 17, 18)


@cocotb.test()
@cocotb.parametrize(seed=REGRESSION_SEEDS)
async def random_radiation(dut, seed):
    harness = await new_harness(dut, seed, ready_rate=0.8)
    upsets = RandomUpsets(harness, harness.seed, rate=0.06, double_rate=0.2)
    harness.injector.sources.append(upsets)
    await harness.run_restartable(radiation_stream(harness.seed, 150))
    harness.injector.sources.clear()
    await harness.run_restartable(sweep_ops())
    await harness.finish_radiation()
    harness.log.info(f"seed {harness.seed}: {upsets.singles} single and {upsets.doubles} double upsets, "
                     f"kinds {upsets.by_kind}, roles {upsets.by_role}, lanes {upsets.by_lane}, "
                     f"{len(harness.traps)} traps, {len(harness.radiation.resolved)} words corrected or "
                     f"overwritten")
    assert upsets.singles >= 10, f"only {upsets.singles} single upsets deposited"
    doubles_seen = sum(1 for u in harness.radiation.history if u.double)
    assert len(harness.traps) <= doubles_seen, "more traps than uncorrectable upsets"


# LOADS AND STORES

MEMORY_WINDOW = 0x0020_0000
MEMORY_BYTES = 0x1_0000


def memory_op(store, mode, eew, vd, base, vs2=0, vm=1):
    """vle/vse and vluxei/vsuxei with rs1 = x10 (eew is the index EEW for indexed forms)."""
    width_code = {8: 0, 16: 5, 32: 6}[eew]
    mop = {"unit": 0, "indexed": 1}[mode]
    insn = ((mop << 26) | (vm << 25) | ((vs2 if mode == "indexed" else 0) << 20) | (10 << 15)
            | (width_code << 12) | (vd << 7) | (0x27 if store else 0x07))
    name = {"unit": "e", "indexed": "uxei"}[mode]
    text = f"v{'s' if store else 'l'}{name}{eew}.v v{vd}, ({base:#x})" + (f", v{vs2}" if mode == "indexed" else "")
    return Op(insn, rs1=base, rs2=0, text=text)


def index_contents(rng, reg_count, count, eew, width):
    """Distinct, aligned byte offsets below 4 KiB, so that stores never write one address twice."""
    offsets = rng.sample(range(0, 0x1000 // width), count)
    data = bytearray(reg_count * VLENB)
    for i, offset in enumerate(offsets):
        data[i * eew // 8:(i + 1) * eew // 8] = (offset * width).to_bytes(eew // 8, "little")
    return [bytes(data[r * VLENB:(r + 1) * VLENB]) for r in range(reg_count)]


# kind: (ops, register group the upset lands in, first EG of that group to pick from)
MEMORY_KINDS = ("store_data", "index_load", "index_store", "load_old_destination")


def memory_case(kind, rng):
    base = MEMORY_WINDOW + 0x100 * rng.randrange(16)
    if kind == "store_data":
        return [set_vtype(32, 8)], [memory_op(True, "unit", 32, 8, base)], 8, 32
    if kind == "index_load":
        return [set_vtype(32, 4)], [memory_op(False, "indexed", 32, 8, base, vs2=16)], 16, 16
    if kind == "index_store":
        return [set_vtype(32, 4)], [memory_op(True, "indexed", 32, 8, base, vs2=16)], 16, 16
    return [set_vtype(32, 8)], [memory_op(False, "unit", 32, 8, base, vm=0)], 8, 32


async def memory_upset_run(harness, kind, seed, double):
    rng = random.Random(f"memory {kind} {harness.seed} {seed} {double}")
    setup, ops, reg, egs = memory_case(kind, rng)
    lane, eg = seed % LANES, rng.randrange(egs)
    indexes = index_contents(rng, 4, 64, 32, 4)
    contents = register_contents(rng, lambda r: indexes[r - 16] if 16 <= r < 20 else None)
    if kind == "load_old_destination":
        # the element of the upset word is masked off, so the write port needs the old word
        mask = bytearray(contents[0])
        element = 4 * eg + lane
        mask[element // 8] &= ~(1 << (element % 8))
        contents[0] = bytes(mask)
    await harness.restart_from(contents)
    harness.axi.preload(MEMORY_WINDOW, rng.randbytes(MEMORY_BYTES))
    harness.axi.set_traffic(6, 0.2)
    await harness.run_restartable(setup)
    bits = double_bits(rng, seed) if double else single_bits(rng, seed)
    await deposit_now(harness, lambda: harness.radiation.flip_word(lane, group_address(reg, eg), bits))
    harness.traps.clear()
    harness.probes.clear()
    await harness.run_restartable(ops + [alu("vadd", "v", 24, 24, 24)])
    await harness.drain()
    if double:
        if len(harness.traps) != 1 or harness.traps[0].response.cause != CAUSE_VRF:
            raise MismatchError(f"seed {harness.seed} {kind}: {len(harness.traps)} traps for "
                                f"{harness.radiation.history[-1]}, expected one with cause 24")
    elif harness.traps:
        raise MismatchError(f"seed {harness.seed} {kind}: trap {harness.traps[0].response} for a single-bit upset")
    await harness.finish_radiation()
    harness.axi.check(f"{kind} seed {seed}")
    return harness.traps[0] if harness.traps else None


@cocotb.test()
@cocotb.parametrize(kind=MEMORY_KINDS)
async def memory_upsets(dut, kind):
    """Upsets on store data, on the index reads of indexed loads and stores, and on the old words read
    by load write-backs: a single bit is corrected and the result is exact, two bits trap precisely."""
    harness = await new_harness(dut, 1300 + MEMORY_KINDS.index(kind))
    for seed in SINGLE_SEEDS:
        await memory_upset_run(harness, kind, seed, double=False)
    for seed in DOUBLE_SEEDS:
        record = await memory_upset_run(harness, kind, seed, double=True)
        harness.log.info(f"{kind} seed {seed}: trap at vstart {record.response.vstart}")


def last_write_response(trace, before):
    cycles = [cycle for cycle, kind, _ in trace if kind == "b" and cycle <= before]
    return cycles[-1] if cycles else None


@cocotb.test()
async def store_data_double_with_writes_outstanding(dut):
    """Design-review finding 10 without an access fault: vstart is the first element of the bad
    element group and the trap response comes within 8 cycles of the last write response."""
    await finding_10(dut, slverr=False)


@cocotb.test()
async def store_data_double_with_slverr_on_beat_2(dut):
    """Design-review finding 10 with SLVERR on beat 2: the access fault at element 9 must win."""
    await finding_10(dut, slverr=True)


async def finding_10(dut, slverr):
    """Design-review finding 10: a double-bit error in store data while earlier writes of the same store
    are unacknowledged, with and without SLVERR on beat 2. The earlier access fault wins, the trap
    response comes within 8 cycles of the last write response, vstart is exact and no younger write
    is visible (the AXI monitor refuses a younger store's write before the trapping store answers)."""
    harness = await new_harness(dut, 1400 + int(slverr))
    monitor = harness.axi.monitor
    worst = 0
    for seed in DOUBLE_SEEDS[:4]:
        rng = random.Random(f"finding 10 {harness.seed} {seed} {slverr}")
        await harness.restart_from(register_contents(rng))
        harness.axi.preload(MEMORY_WINDOW, rng.randbytes(MEMORY_BYTES))
        # write answers come 12 to 20 cycles late, so beats are unacknowledged when EG 10 is read
        harness.axi.set_traffic(20, 0.2, min_latency=12)
        await harness.run_restartable([set_vtype(32, 8)])
        base = MEMORY_WINDOW + 0x400
        lane, bad_eg = seed % LANES, 10
        await deposit_now(harness, lambda: harness.radiation.flip_word(
            lane, group_address(8, bad_eg), double_bits(rng, seed)))
        store = memory_op(True, "unit", 32, 8, base)
        younger = [alu("vadd", "v", 24, 16, 16), memory_op(True, "unit", 32, 24, base + 0x1000)]
        harness.traps.clear()
        harness.probes.clear()
        harness.probes.need("err_valid_o")
        monitor.trace = []
        if slverr:
            faulting = 9                      # element 9 lies in beat 2
            harness.model.fault_addresses.add(base + 4 * faulting + 1)
            harness.index = 0
            pending = harness.issue_op(store)
            assert pending.expected.trap and pending.expected.vstart == faulting
            await pending.done.wait()
            harness.index = None
            response = pending.seen
            if response.cause != 7 or response.vstart != faulting:
                raise MismatchError(f"seed {harness.seed}: {response}, expected the access fault at "
                                    f"element {faulting}, which is earlier than the bad data")
            await harness.drain()
            last_b = last_write_response(monitor.trace, response.cycle)
            latency = harness.probes.offer_of(response.cycle) - last_b
            loose = {}
            for index in range(faulting, vlmax(32, 8)):
                value = harness.model.element(8, index, 32).to_bytes(4, "little")
                for k in range(4):
                    loose[base + 4 * index + k] = {value[k]}
            harness.axi.check(f"after the access fault, seed {seed}", loose=loose)
            for a in loose:
                harness.axi.reference.write(a, harness.axi.system.read(a, 1))
            harness.model.fault_addresses.clear()
            # the handler restarts at the faulting element; the bad word then traps (or was held)
            await harness.run_restartable([csr_write(CSR_VSTART, faulting), store] + younger)
        else:
            await harness.run_restartable([store] + younger)
            if len(harness.traps) != 1 or harness.traps[0].response.cause != CAUSE_VRF:
                raise MismatchError(f"seed {harness.seed}: {len(harness.traps)} traps, expected one "
                                    f"with cause 24")
            record = harness.traps[0]
            response = record.response
            if response.vstart != 4 * bad_eg:
                raise MismatchError(f"seed {harness.seed}: vstart {response.vstart}, expected "
                                    f"{4 * bad_eg}, the first element of the bad element group")
            last_b = last_write_response(monitor.trace, response.cycle)
            detection = harness.probes.detection_before(response.cycle)
            latency = harness.probes.offer_of(response.cycle) - max(last_b or 0, detection)
        monitor.trace = None
        worst = max(worst, latency)
        harness.log.info(f"seed {seed}: trap {response}, {latency} cycles after the last write response")
        await harness.finish_radiation()
        harness.axi.check(f"finding 10 seed {seed}")
    report_target(f"store_trap_latency_{'slverr' if slverr else 'clean'}", worst, TRAP_LATENCY_LIMIT)
