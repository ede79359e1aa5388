import random

import cocotb

import test_top_radiation as radiation_tests
from tb import gate_access
from tb.radiation import register_contents, report_target
from tb.runner import MismatchError
from tb.streams import mul, set_vtype
from tb.vrf_access import LANES

KIND = "vadd.vv e32 m8"
SEED = 0


@cocotb.test()
async def replay_cost_single_first_case(dut):
    """The first case of replay_cost_single: one data-bit upset in a source word of vadd.vv."""
    gate_access.attach(dut)
    harness = await radiation_tests.new_harness(dut, 1)
    sew, lmul, op = radiation_tests.SINGLE_KINDS[KIND]
    rng = random.Random(f"single {KIND} {radiation_tests.salted(SEED)}")
    lane = SEED % LANES
    bits = radiation_tests.single_bits(rng, SEED)
    role, address = radiation_tests.source_word(rng, op, sew, lmul, lane)
    contents = register_contents(rng)
    cost = await radiation_tests.replay_cost(harness, contents, [set_vtype(sew, lmul)], [op],
                                             radiation_tests.pre_flip(lane, address, bits),
                                             f"{KIND} {role} seed {SEED}")
    assert cost <= radiation_tests.REPLAY_COST_LIMIT, \
        f"replay cost {cost} cycles, limit {radiation_tests.REPLAY_COST_LIMIT}"


# CHAINED PAIR
# The RTL cases deposit when the write port shows the producer's write of v8 EG trigger_eg, a net
# that synthesis does not keep. Here the register-file flops of that EG are watched instead, so the
# upset lands one cycle later, and the netlist loads it at the edge after that.

def chained_flip_on_flops(lane, bits, source, eg, trigger_eg):
    def plan(harness, pendings):
        if pendings is None:
            return None
        consumer = pendings[1]

        def action():
            if consumer.item.accept_cycle < 0 or consumer.seen is not None:
                raise MismatchError(f"seed {harness.seed}: the consumer is not in flight at the upset")
            harness.radiation.flip_word(lane, radiation_tests.group_address(source, eg), bits)
        harness.injector.at(harness.injector.on_change(radiation_tests.group_address(8, trigger_eg)),
                            action, f"flip v{source} EG {eg}")
    return plan


@cocotb.test()
async def replay_cost_chained_cases(dut):
    """Every case of replay_cost_chained, with the same seeds, upset words and bits."""
    gate_access.attach(dut)
    harness = await radiation_tests.new_harness(dut, 2)
    worst = 0
    for seed in radiation_tests.SINGLE_SEEDS:
        rng = random.Random(f"chained {radiation_tests.salted(seed)}")
        lane = seed % LANES
        bits = radiation_tests.single_bits(rng, seed)
        trigger_eg = rng.randrange(3, 22)
        source = rng.choice((16, 24))
        contents = register_contents(rng)
        cost = await radiation_tests.replay_cost(
            harness, contents, [set_vtype(32, 8)], radiation_tests.CHAINED_PAIR,
            chained_flip_on_flops(lane, bits, source, trigger_eg + 6, trigger_eg),
            f"chained pair seed {seed}")
        worst = max(worst, cost)
    report_target("replay_cost_chained_netlist", worst, radiation_tests.REPLAY_COST_LIMIT)


# ACCUMULATE CHAIN

@cocotb.test()
@cocotb.parametrize(seed=(0, 1, 2, 3, 4, 5))
async def vmacc_chain_single_flips(dut, seed):
    """The cases of the RTL test of the same name, triggered from the flops of v8 EGs 6 and 31."""
    gate_access.attach(dut)
    harness = await radiation_tests.new_harness(dut, 300 + seed)
    rng = random.Random(f"vmacc {harness.seed}")
    ops = [mul("vmacc", "v", 8, 24, 16), mul("vmacc", "v", 8, 16, 24), mul("vnmsac", "v", 8, 16, 16)]
    lanes = [(seed + k) % LANES for k in range(3)]
    group_address = radiation_tests.group_address

    def plan(harness, pendings):
        radiation, injector = harness.radiation, harness.injector
        if pendings is None:
            return lambda: radiation.flip_word(lanes[0], group_address(8, rng.randrange(4, 32)),
                                               radiation_tests.single_bits(rng, seed))
        injector.at(injector.on_change(group_address(8, 6)),
                    lambda: radiation.flip_word(lanes[1], group_address(16, 20),
                                                radiation_tests.single_bits(rng, seed + 4)),
                    "flip v16 EG 20")
        injector.at(injector.on_change(group_address(8, 31)),
                    lambda: radiation.flip_word(lanes[2], group_address(8, 10),
                                                radiation_tests.single_bits(rng, seed)),
                    "flip v8 EG 10")
        return None

    contents = register_contents(rng)
    cost = await radiation_tests.replay_cost(harness, contents, [set_vtype(32, 8)], ops, plan,
                                             f"vmacc chain seed {seed}")
    assert cost <= 3 * radiation_tests.REPLAY_COST_LIMIT, f"three replays cost {cost} cycles"
