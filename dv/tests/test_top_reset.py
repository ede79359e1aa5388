import cocotb
from cocotb.triggers import RisingEdge

from tb.env import CLEAR_CYCLES
from tb.runner import CSR_RESET_VALUES, Harness, seed_from_environment
from tb.streams import CSR_NAMES, StreamGenerator, alu, csr_read, set_vtype
from tb.vrf_access import EGS_PER_REG, LANES, REGS

# the first edge that may sample issue_ready_o high is the one after the 64 clear cycles
READY_EDGE_MIN = CLEAR_CYCLES + 1
READY_EDGE_MAX = CLEAR_CYCLES + 4


async def released_until_ready(harness, first_offer=None):
    """Resets, checks the ports through the clear and returns the edge count at which ready is seen."""
    dut = harness.dut
    await harness.reset(wait_ready=False)
    if first_offer is not None:
        first_offer = harness.issue_op(first_offer)
    for edge in range(1, READY_EDGE_MAX + 1):
        await RisingEdge(dut.clk_i)
        ready = int(dut.issue_ready_o.value)
        if ready:
            assert edge >= READY_EDGE_MIN, f"issue_ready_o high {edge} edges after reset release, " \
                                           f"before the {CLEAR_CYCLES}-cycle clear could finish"
            return edge, first_offer
        for name in ("resp_valid_o", "busy_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high during the register-file clear"
    raise AssertionError(f"issue_ready_o still low {READY_EDGE_MAX} edges after reset release")


def check_vrf_clear(harness):
    for lane in range(LANES):
        for address in range(REGS * EGS_PER_REG):
            word = harness.vrf.peek_word(lane, address)
            assert word == 0, f"register-file word lane {lane} address {address} is {word:#012x} " \
                              f"after the clear"


async def check_csr_reset_values(harness):
    reads = {csr: harness.issue_op(csr_read(csr)) for csr in CSR_RESET_VALUES}
    await harness.drain()
    for csr, pending in reads.items():
        assert pending.seen.data == CSR_RESET_VALUES[csr], \
            f"{CSR_NAMES[csr]} reads {pending.seen.data:#x} after reset, expected {CSR_RESET_VALUES[csr]:#x}"


@cocotb.test()
async def reset_clear_and_first_offer(dut):
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=0.8)
    await harness.start()
    await harness.run_ops(StreamGenerator(harness.seed).stream(40))
    await harness.drain()

    # nothing offered: the CSRs read their reset values
    edge, _ = await released_until_ready(harness)
    dut._log.info(f"issue_ready_o seen high {edge} edges after reset release")
    check_vrf_clear(harness)
    await check_csr_reset_values(harness)

    # an instruction offered through the clear is taken in the first cycle that ready is high
    edge, first = await released_until_ready(harness, first_offer=set_vtype(16, 2, avl=19))
    await harness.drain()
    assert first.seen.data == 19
    check_vrf_clear(harness)
    await harness.finish()


@cocotb.test()
@cocotb.parametrize(delay=(1, 4, 9, 23))
async def reset_in_traffic(dut, delay):
    harness = Harness(dut, seed=seed_from_environment() * 31 + delay, resp_ready_rate=0.5)
    await harness.start()
    await harness.run_ops([set_vtype(32, 8)])
    await harness.drain()

    # long instructions with the responses held back, then reset
    harness.env.resp_ready_hold = 0
    for index in range(6):
        harness.issue_op(alu("vadd", "v", 8 * (index % 4), 8 * ((index + 1) % 4), 8 * ((index + 2) % 4)))
    await harness.env.cycles(delay)
    responses_before = harness.env.response_count
    harness.env.resp_ready_hold = None

    edge, _ = await released_until_ready(harness)
    assert harness.env.response_count == responses_before, "a response came out for a discarded instruction"
    check_vrf_clear(harness)
    await check_csr_reset_values(harness)

    # the block works after the reset; no response for the discarded ones may turn up
    await harness.env.cycles(20)
    harness.randomize_vrf()
    await harness.run_ops(StreamGenerator(harness.seed).stream(60))
    await harness.finish()
