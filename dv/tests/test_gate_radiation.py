import random

import cocotb

import test_top_radiation as radiation_tests
from tb import gate_access
from tb.radiation import register_contents
from tb.streams import set_vtype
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
