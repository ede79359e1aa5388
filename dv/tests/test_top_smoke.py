import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import CSR_VL, alu, csr_read, set_vtype


@cocotb.test()
async def smoke(dut):
    harness = Harness(dut, seed=seed_from_environment(), resp_ready_rate=1.0)
    await harness.start()
    sources = [bytes(harness.model.vregs[16]), bytes(harness.model.vregs[24])]

    configure = harness.issue_op(set_vtype(32, 1, avl=10))
    add = harness.issue_op(alu("vadd", "v", 8, 16, 24))
    read_vl = harness.issue_op(csr_read(CSR_VL))
    await harness.drain()

    assert configure.seen.data == 10, f"vsetvli returned vl {configure.seen.data}"
    assert read_vl.seen.data == 10, f"csrr vl returned {read_vl.seen.data}"
    assert not add.seen.trap, f"vadd.vv trapped: {add.seen}"

    # a few sums by hand, apart from the model
    result = harness.vrf.peek_reg(8)
    for index in (0, 5, 9):
        a = int.from_bytes(sources[0][4 * index:4 * index + 4], "little")
        b = int.from_bytes(sources[1][4 * index:4 * index + 4], "little")
        seen = int.from_bytes(result[4 * index:4 * index + 4], "little")
        assert seen == (a + b) & 0xFFFFFFFF, f"v8[{index}] = {seen:#x}, expected {(a + b) & 0xFFFFFFFF:#x}"

    await harness.finish()
