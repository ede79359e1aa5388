import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb.env import CLEAR_CYCLES, CLOCK_PERIOD_NS as CLOCK_NS


RESET_CYCLES = 5
CONTROL_OUTPUTS = (
    "issue_ready_o", "resp_valid_o", "busy_o",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
)
INPUTS = {
    "issue_valid_i": 0, "issue_insn_i": 0, "issue_rs1_i": 0, "issue_rs2_i": 0, "issue_tag_i": 0,
    "resp_ready_i": 1, "m_axi_awready": 1, "m_axi_wready": 1, "m_axi_arready": 1,
    "m_axi_bvalid": 0, "m_axi_bid": 0, "m_axi_bresp": 0,
    "m_axi_rvalid": 0, "m_axi_rid": 0, "m_axi_rdata": 0, "m_axi_rresp": 0, "m_axi_rlast": 0,
}


def control_values(dut):
    return {name: getattr(dut, name).value for name in CONTROL_OUTPUTS}


@cocotb.test()
async def controls_known_after_reset(dut):
    """Every flop starts unknown; a reset alone must make the control outputs known and low."""
    for name, value in INPUTS.items():
        getattr(dut, name).value = value
    dut.rst_ni.value = 0
    await Timer(CLOCK_NS / 4, unit="ns")

    # the reset is asynchronous, so the controls are low before the first edge
    for name, value in control_values(dut).items():
        assert value.is_resolvable and int(value) == 0, f"{name} is {value} in reset before any edge"

    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # known on every edge through the register-file clear and well past it
    ready_edge = None
    for edge in range(1, 2 * CLEAR_CYCLES + 1):
        await RisingEdge(dut.clk_i)
        await Timer(CLOCK_NS / 4, unit="ns")
        for name, value in control_values(dut).items():
            assert value.is_resolvable, f"{name} is {value} {edge} edges after reset release"
        if ready_edge is None and int(dut.issue_ready_o.value):
            ready_edge = edge
        for name in ("resp_valid_o", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high {edge} edges after reset with nothing issued"
    assert ready_edge is not None, f"issue_ready_o still low {2 * CLEAR_CYCLES} edges after reset release"
    dut._log.info(f"controls known from reset on; issue_ready_o high {ready_edge} edges after release")
