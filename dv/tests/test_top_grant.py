import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import alu, memory_op, mul, reduction, set_vtype

GRANT_WAIT_LIMIT = 12
UNIT_NAMES = ("ALU 0", "ALU 1", "multiply", "reduction and permute", "load-store")
RDP = 3
STORE_WINDOW = 0x0010_0000

# LMUL 2 groups: a constant source, six rotating sum groups, two product groups, and the
# reduction's own registers, which the stream never writes
CONSTANT = 2
SUMS = (6, 8, 10, 12, 14, 16)
PRODUCTS = (18, 20)
REDUCE_SOURCE, REDUCE_START, REDUCE_RESULT = 24, 28, 30


class GrantWaits:
    """Edge hook that counts, for one unit, the cycles in which its ranked micro-op is refused.

    A cycle counts when the unit requests a micro-op other than a staged first one, is not
    granted, grants are not held (replay, scrub, trap, flush, clear) and, when its write needs an
    undo-log credit, one is left. The count restarts at each grant. The test keeps the unit's
    sources free of writers, so its reads are always ready.
    """

    def __init__(self, dut, unit):
        self.dut = dut
        self.unit = unit
        self.wait = 0
        self.longest = 0
        self.refused = 0
        self.granted = 0
        self.others = [0] * len(UNIT_NAMES)  # grants of each other unit in refused cycles

    def sample(self, cycle):
        dut = self.dut
        bit = 1 << self.unit
        ranked = int(dut.gr_req.value) & bit and not int(dut.gr_first.value) & bit
        grants = int(dut.gr_gnt.value)
        if not ranked:
            self.wait = 0
            return
        if grants & bit:
            self.granted += 1
            self.wait = 0
            return
        arbiter = dut.u_vrf.u_arb
        held = int(dut.u_vrf.gnt_hold.value) or int(dut.vrf_clear_busy.value)
        no_credit = int(arbiter.log_write.value) & bit and not int(arbiter.log_credits.value) & 2
        if held or no_credit:
            return
        self.wait += 1
        self.refused += 1
        self.longest = max(self.longest, self.wait)
        for other in range(len(UNIT_NAMES)):
            self.others[other] += (grants >> other) & 1


def stream(rounds, reduce_every):
    """Chained adds that alternate between the ALUs, each followed by a multiply of its sum and,
    every other round, a store of it. A reduction joins after the add of every reduce_every-th
    round, so it is dispatched at the bottom of the grant order and every later instruction,
    having a producer in flight, is placed above it."""
    ops = []
    for number in range(rounds):
        source, sum_group = SUMS[number % len(SUMS)], SUMS[(number + 1) % len(SUMS)]
        ops.append(alu("vadd", "v", sum_group, source, CONSTANT))
        if number % reduce_every == 1:
            ops.append(reduction("vredsum", REDUCE_RESULT, REDUCE_SOURCE, REDUCE_START))
        ops.append(mul("vmul", "v", PRODUCTS[number % len(PRODUCTS)], sum_group, CONSTANT))
        if number % 2:
            ops.append(memory_op(True, "unit", 32, sum_group, STORE_WINDOW + 0x100 * number))
    return ops


@cocotb.test()
async def reduction_against_stream(dut):
    """The reduction unit's micro-ops are held back by the other four units' chained stream and
    must each be granted within the bound of the grant order."""
    harness = Harness(dut, seed=seed_from_environment() * 7919 + 41, resp_ready_rate=1.0)
    await harness.start()
    await harness.run_ops([set_vtype(32, 2)])
    await harness.drain()

    waits = GrantWaits(dut, RDP)
    harness.env.edge_hooks.append(waits.sample)
    await harness.run_ops(stream(rounds=36, reduce_every=3))
    await harness.drain()
    harness.env.edge_hooks.remove(waits.sample)

    passed = ", ".join(f"{name} {count}"
                       for unit, (name, count) in enumerate(zip(UNIT_NAMES, waits.others)) if unit != RDP)
    dut._log.info(f"{waits.granted} reduction micro-ops granted, refused in {waits.refused} ready "
                  f"cycles; grants of the other units in those cycles: {passed}")
    print(f"TARGET grant_wait_max={waits.longest} limit={GRANT_WAIT_LIMIT}", flush=True)
    assert waits.granted > 0, "the reduction unit was never granted"
    assert waits.refused > 0, "the stream never held back a ready reduction micro-op"
    assert waits.longest <= GRANT_WAIT_LIMIT, \
        f"a ready reduction micro-op was refused in {waits.longest} cycles, over {GRANT_WAIT_LIMIT}"
    await harness.finish()
