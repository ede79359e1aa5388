import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from lks.model import lks_model as ref
from lks.tb.env import BOOT_ADDR, CLOCK_PERIOD_NS as CLOCK_NS, DELAY, OUTPUT_FIELDS

RESET_CYCLES = 5
RUN_CYCLES = 200
RESUME_CYCLE = ref.RESTORE_WRITES + 1   # cycle 0 is the first after release
CORE_CONTROLS = (
    "ireq_ready_o", "irsp_valid_o", "dreq_ready_o", "drsp_valid_o",
    "irq_external_o", "irq_timer_o", "irq_software_o",
    "rs_restart_o", "rs_wr_valid_o", "rs_resume_o", "io_en_o",
)
BLOCK_CONTROLS = (
    "main_rst_no", "shadow_rst_no", "irq_o", "fatal_o",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_apb_pready", "s_apb_pslverr",
)
CONTROLS = BLOCK_CONTROLS + tuple(f"{side}_{name}" for side in ("main", "shadow") for name in CORE_CONTROLS)
RESTORE_PAYLOAD = tuple(f"{side}_{name}" for side in ("main", "shadow")
                        for name in ("rs_wr_csr_o", "rs_wr_addr_o", "rs_wr_data_o", "rs_pc_o"))
INPUTS = {
    "boot_addr_i": BOOT_ADDR, "irq_external_i": 0, "irq_timer_i": 0, "irq_software_i": 0,
    "m_axi_awready": 1, "m_axi_wready": 1, "m_axi_arready": 1,
    "m_axi_bvalid": 0, "m_axi_bid": 0, "m_axi_bresp": 0,
    "m_axi_rvalid": 0, "m_axi_rid": 0, "m_axi_rdata": 0, "m_axi_rresp": 0, "m_axi_rlast": 0,
    "s_apb_psel": 0, "s_apb_penable": 0, "s_apb_pwrite": 0, "s_apb_paddr": 0, "s_apb_pwdata": 0,
    "s_apb_pstrb": 0, "s_apb_pprot": 0,
}
IN_RESET = {name: 0 for name in (
    "main_rst_no", "shadow_rst_no", "irq_o", "fatal_o", "s_apb_pready",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "main_ireq_ready_o", "main_dreq_ready_o", "shadow_ireq_ready_o", "shadow_dreq_ready_o",
    "main_irsp_valid_o", "main_drsp_valid_o", "shadow_irsp_valid_o", "shadow_drsp_valid_o",
    "main_irq_external_o", "main_irq_timer_o", "main_irq_software_o",
    "shadow_irq_external_o", "shadow_irq_timer_o", "shadow_irq_software_o",
    "main_io_en_o", "shadow_io_en_o",
)}


def expected_main(cycle):
    """Main core and block outputs in cycle cycle after release, with nothing driven."""
    restart = cycle <= RESUME_CYCLE
    running = not restart
    return {
        "main_rst_no": 1, "shadow_rst_no": int(cycle >= DELAY), "irq_o": 0, "fatal_o": 0,
        "m_axi_awvalid": 0, "m_axi_wvalid": 0, "m_axi_arvalid": 0, "m_axi_bready": 1, "m_axi_rready": 1,
        "s_apb_pready": int(cycle >= 1),
        "main_ireq_ready_o": int(running), "main_dreq_ready_o": int(running),
        "main_irsp_valid_o": 0, "main_drsp_valid_o": 0,
        "main_irq_external_o": 0, "main_irq_timer_o": 0, "main_irq_software_o": 0,
        "main_rs_restart_o": int(restart), "main_rs_wr_valid_o": int(1 <= cycle <= ref.RESTORE_WRITES),
        "main_rs_resume_o": int(cycle == RESUME_CYCLE), "main_io_en_o": 0,
    }


def sample(dut):
    return {name: getattr(dut, name).value for name in CONTROLS + RESTORE_PAYLOAD}


def check_known(values, when):
    for name in CONTROLS:
        assert values[name].is_resolvable, f"{name} is {values[name]} {when}"
    for side in ("main", "shadow"):
        restart = int(values[f"{side}_rs_restart_o"])
        for name in ("rs_wr_valid_o", "rs_resume_o"):
            assert restart or not int(values[f"{side}_{name}"]), f"{side}_{name} high without restart {when}"


def check_values(values, expected, when):
    for name, want in expected.items():
        assert int(values[name]) == want, f"{name} is {values[name]}, expected {want} {when}"


def restore_step(values, side):
    """A restore write with its CSR flag, address and value, or a resume with its pc."""
    if int(values[f"{side}_rs_wr_valid_o"]):
        csr = int(values[f"{side}_rs_wr_csr_o"])
        addr = int(values[f"{side}_rs_wr_addr_o"])
        return ("write", csr, addr if csr else addr & 31, int(values[f"{side}_rs_wr_data_o"]))
    if int(values[f"{side}_rs_resume_o"]):
        return ("resume", int(values[f"{side}_rs_pc_o"]))
    return None


@cocotb.test()
async def controls_known_after_reset(dut):
    """Every flop starts unknown. Reset alone makes every control output known at its reset
    value, and with nothing driven the boot restore runs and both ports become ready."""
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    for name, value in INPUTS.items():
        getattr(dut, name).value = value
    for side in ("main", "shadow"):
        for name in OUTPUT_FIELDS:
            getattr(dut, f"{side}_{name}_i").value = 0
    await Timer(CLOCK_NS / 4, unit="ns")

    # asynchronous reset, before any edge
    values = sample(dut)
    check_known(values, "in reset before any edge")
    check_values(values, IN_RESET, "in reset before any edge")

    # reset cycles
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for edge in range(1, RESET_CYCLES + 1):
        await RisingEdge(dut.clk_i)
        await Timer(CLOCK_NS / 4, unit="ns")
        values = sample(dut)
        check_known(values, f"at reset edge {edge}")
        check_values(values, IN_RESET, f"at reset edge {edge}")

    # release just after an edge, so the cycle that follows is cycle 0
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ps")
    dut.rst_ni.value = 1
    await Timer(CLOCK_NS / 4, unit="ns")

    writes, resume_pc = ref.LockstepModel(BOOT_ADDR).expected_restore()
    expected_restore = [("write", *write) for write in writes] + [("resume", resume_pc)]
    restore = []
    history = []
    for cycle in range(RUN_CYCLES):
        if cycle:
            await RisingEdge(dut.clk_i)
            await Timer(CLOCK_NS / 4, unit="ns")
        when = f"in cycle {cycle} after reset release"
        values = sample(dut)
        check_known(values, when)
        check_values(values, expected_main(cycle), when)

        # shadow core outputs are the main core's of D cycles before
        history.append(values)
        if cycle >= DELAY:
            earlier = history[cycle - DELAY]
            for name in CORE_CONTROLS:
                assert int(values[f"shadow_{name}"]) == int(earlier[f"main_{name}"]), \
                    f"shadow_{name} is {values[f'shadow_{name}']}, main core had {earlier[f'main_{name}']} {when}"
            shadow, main = restore_step(values, "shadow"), restore_step(earlier, "main")
            assert shadow == main, f"shadow restore step {shadow}, main core had {main} {when}"

        step = restore_step(values, "main")
        if step is not None:
            restore.append(step)
    for index, (seen, want) in enumerate(zip(restore, expected_restore)):
        assert seen == want, f"boot restore step {index} is {seen}, expected {want}"
    assert len(restore) == len(expected_restore), \
        f"boot restore of {len(restore)} steps, expected {len(expected_restore)}"
    dut._log.info(f"controls known from reset on, boot restore of {len(restore)} steps, ports ready "
                  f"from cycle {RESUME_CYCLE + 1}")
