import os
from pathlib import Path

import pytest

from . import qemu_compare
from .bench import run_timed
from .build_cases import DEFAULT_BUILD, BuildError, build_case, case_sources
from .core import MAX_OUTSTANDING, CoreInputs, CoreModel, CoreOutputs, ProtocolError, Timing
from .hart import Hart
from .isa import CLINT_BASE, run_program

BUILD = Path(os.environ.get("LKS_CASES_BUILD", DEFAULT_BUILD)) / "pytest"
DEVICE_PROGRAMS = {name for name, reason in qemu_compare.NOT_COMPARED.items()
                   if reason == qemu_compare.TESTBENCH_DEVICE}
PROGRAMS = [source.stem for source in case_sources() if source.stem not in DEVICE_PROGRAMS]
SEEDS = [None, 1, 2, 3]


@pytest.fixture(scope="module")
def elves():
    return {source.stem: build_case(source, BUILD) for source in case_sources()
            if source.stem in PROGRAMS}


def _outside(ranges, address):
    return not any(start <= address < end for start, end in ranges)


def assert_same_outcome(timed, reference):
    state = timed.core.arch_state()
    assert timed.finished and reference.finished and reference.exit_code == 0
    assert state.x == reference.x
    assert state.csr == reference.csr
    ranges = reference.timing_ranges
    timed_stores = [(store.addr, store.be, store.data if _outside(ranges, store.addr) else None)
                    for store in timed.stores]
    reference_stores = [(store.addr, store.be, store.data if _outside(ranges, store.addr) else None)
                        for store in reference.stores]
    assert timed_stores == reference_stores
    for page, data in reference.memory.pages.items():
        for offset in range(0, len(data), 4):
            address = (page << 12) + offset
            if _outside(ranges, address):
                assert timed.memory.read(address, 4) == reference.memory.read(address, 4), hex(address)

# PROGRAMS


@pytest.mark.parametrize("name", PROGRAMS)
def test_program_passes_its_own_checks(elves, name):
    reference = run_program(elves[name])
    assert reference.finished and reference.exit_code == 0


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("name", PROGRAMS)
def test_timed_core_matches_instruction_set_run(elves, name, seed):
    reference = run_program(elves[name])
    timed = run_timed(elves[name], seed=seed, latency=(1, 5), ready_rate=0.6 if seed else 1.0)
    assert_same_outcome(timed, reference)


@pytest.mark.parametrize("name", ["store_copy", "traps", "clint_irq", "smc_fence"])
def test_restart_and_restore_from_records_resumes_exactly(elves, name):
    reference = run_program(elves[name])
    timed = run_timed(elves[name], seed=5, latency=(1, 3), ready_rate=0.8,
                      restarts=range(150, 20000, 397))
    assert_same_outcome(timed, reference)


@pytest.mark.parametrize("seed", [None, 7])
def test_delayed_copy_stays_in_step(elves, seed):
    main = run_timed(elves["store_copy"], seed=seed, latency=(1, 4), ready_rate=0.7,
                     restarts=(300, 1500))
    shadow = CoreModel(seed=seed)
    shadow_outputs = [shadow.outputs.gated(main.inputs[0].rs_restart)]
    for cycle, inputs in enumerate(main.inputs[:-1]):
        shadow_outputs.append(shadow.cycle(inputs).gated(main.inputs[cycle + 1].rs_restart))
    assert shadow_outputs == main.outputs


def test_restore_brings_a_parted_copy_back_in_step(elves):
    # the copy draws three extra stalls before the restart, as a core whose stream an upset changed
    timing = Timing(fetch_depth=2, stall_rate=0.3, max_stall=3, load_rate=0.7, max_load_delay=3)
    main = run_timed(elves["store_copy"], seed=7, timing=timing, latency=(1, 4), ready_rate=0.7, restarts=(600,))
    copy = CoreModel(seed=7, timing=timing)
    outputs = [copy.outputs.gated(main.inputs[0].rs_restart)]
    for cycle, inputs in enumerate(main.inputs[:-1]):
        if cycle == 400:
            for _ in range(3):
                copy._draw.random()
        outputs.append(copy.cycle(inputs).gated(main.inputs[cycle + 1].rs_restart))
    resume = next(cycle for cycle, inputs in enumerate(main.inputs) if cycle > 600 and inputs.rs_resume)
    assert outputs[:400] == main.outputs[:400]
    assert outputs[400:resume] != main.outputs[400:resume]
    assert outputs[resume:] == main.outputs[resume:]


def test_seeds_change_the_timing(elves):
    cycles = {run_timed(elves["arith"], seed=seed).cycles for seed in SEEDS}
    assert len(cycles) == len(SEEDS)

# PORT TIMING


def boot(core, pc=0x1000):
    core.cycle(CoreInputs(rs_restart=True))
    return core.cycle(CoreInputs(rs_restart=True, rs_resume=True, rs_pc=pc))


def test_first_fetch_follows_resume():
    core = CoreModel()
    assert not core.outputs.ireq_valid
    out = boot(core, 0x2000)
    assert out.ireq_valid and out.ireq_addr == 0x2000


@pytest.mark.parametrize("depth", [1, 2, 4])
def test_fetches_never_exceed_four_outstanding(depth):
    core = CoreModel(timing=Timing(fetch_depth=depth))
    out = boot(core)
    accepted = 0
    for _ in range(20):
        accepted += out.ireq_valid
        out = core.cycle(CoreInputs(ireq_ready=True, dreq_ready=True))
    assert accepted == min(depth, MAX_OUTSTANDING)


def test_stores_never_exceed_four_outstanding():
    # sw x0, 0(x0) repeated: every store retires, and no store response comes back
    core = CoreModel()
    out = boot(core, 0)
    fetched = []
    stores = 0
    for _ in range(40):
        inputs = CoreInputs(ireq_ready=True, dreq_ready=True)
        if fetched:
            inputs.irsp_valid, inputs.irsp_data = True, fetched.pop(0)
        if out.ireq_valid:
            fetched.append(0x00002023)
        stores += out.dreq_valid and out.dreq_we
        out = core.cycle(inputs)
    assert stores == MAX_OUTSTANDING


def test_request_is_held_until_accepted():
    core = CoreModel()
    out = boot(core, 0x3000)
    for _ in range(5):
        out = core.cycle(CoreInputs())
        assert out.ireq_valid and out.ireq_addr == 0x3000
    out = core.cycle(CoreInputs(ireq_ready=True))
    assert out.ireq_addr == 0x3004


def test_no_valid_output_during_restart(elves):
    timed = run_timed(elves["store_copy"], seed=3, latency=(1, 3), restarts=(200, 900))
    restarting = [cycle for cycle, inputs in enumerate(timed.inputs) if inputs.rs_restart]
    assert len(restarting) > 80
    for cycle in restarting:
        out = timed.outputs[cycle]
        assert not (out.ireq_valid or out.dreq_valid or out.rt_valid), cycle


def test_model_drives_nothing_after_the_first_restart_cycle():
    core = CoreModel()
    out = boot(core)
    out = core.cycle(CoreInputs(ireq_ready=True))
    out = core.cycle(CoreInputs(rs_restart=True))
    assert not (out.ireq_valid or out.dreq_valid or out.rt_valid)


def test_responses_are_taken_in_order():
    # two fetches outstanding; the first word is a nop and the second an addi x1, x0, 5
    core = CoreModel()
    out = boot(core, 0x100)
    out = core.cycle(CoreInputs(ireq_ready=True))
    out = core.cycle(CoreInputs(ireq_ready=True))
    out = core.cycle(CoreInputs(irsp_valid=True, irsp_data=0x00000013))
    assert out.rt_valid and out.rt_pc == 0x100 and out.rt_insn == 0x13
    out = core.cycle(CoreInputs(irsp_valid=True, irsp_data=0x00500093))
    assert out.rt_valid and out.rt_pc == 0x104 and out.rt_rd_val == 5


@pytest.mark.parametrize("inputs", [
    CoreInputs(irsp_valid=True),
    CoreInputs(drsp_valid=True),
    CoreInputs(rs_wr_valid=True),
    CoreInputs(rs_resume=True),
])
def test_contract_breaks_raise(inputs):
    core = CoreModel()
    boot(core)
    with pytest.raises(ProtocolError):
        core.cycle(inputs)


def test_io_requests_only_for_the_next_retirement(elves):
    timed = run_timed(elves["clint_io"], seed=4, latency=(1, 4), ready_rate=0.7, io=(CLINT_BASE, 0xFFFF0000))
    io_requests = 0
    for cycle, out in enumerate(timed.outputs):
        if out.dreq_valid and (out.dreq_addr & 0xFFFF0000) == CLINT_BASE:
            io_requests += 1
            # every older record was presented before, and the next one is the access itself
            assert not out.rt_valid
            following = next(record for record in timed.outputs[cycle + 1:] if record.rt_valid)
            assert not following.rt_trap and following.rt_insn & 0x7F in (0x03, 0x23)
    assert io_requests > 20

# HOOKS


def test_flip_and_state_hooks():
    core = CoreModel()
    boot(core)
    core.flip_gpr(5, 3)
    core.flip_gpr(0, 3)
    core.flip_pc(4)
    state = core.arch_state()
    assert state.x[5] == 8 and state.x[0] == 0 and state.pc == 0x1010


def test_scheduled_flip_lands_at_its_cycle():
    core = CoreModel()
    boot(core)
    core.flip_gpr(7, 0, at_cycle=5)
    while core.cycle_number <= 5:
        assert core.arch_state().x[7] == 0
        core.cycle(CoreInputs())
    assert core.arch_state().x[7] == 1


def test_output_corruption_lasts_one_cycle():
    core = CoreModel()
    boot(core, 0x3000)
    core.corrupt_output("ireq_addr", 0x10, at_cycle=core.cycle_number + 1)
    assert core.cycle(CoreInputs()).ireq_addr == 0x3010
    assert core.cycle(CoreInputs()).ireq_addr == 0x3000

# REFERENCE SIMULATOR COMPARISON


def test_comparison_fails_on_a_model_difference(elves, monkeypatch):
    original = Hart._alu

    def wrong(funct3, alternate, a, b):
        value = original(funct3, alternate, a, b)
        return value ^ 1 if funct3 == 4 else value

    monkeypatch.setattr(Hart, "_alu", staticmethod(wrong))
    result = qemu_compare.compare_case(elves["arith"], BUILD)
    assert not result.passed and "differs" in result.message


def test_comparison_fails_without_the_simulator(elves, monkeypatch):
    monkeypatch.setattr(qemu_compare, "QEMU", "qemu-system-absent")
    result = qemu_compare.compare_case(elves["arith"], BUILD)
    assert not result.passed and "not installed" in result.message


def test_comparison_passes_a_matching_program(elves):
    result = qemu_compare.compare_case(elves["muldiv"], BUILD)
    assert result.passed, result.message
    assert result.instructions > 1000


def test_broken_program_fails_to_build(tmp_path):
    source = Path(tmp_path) / "broken.S"
    source.write_text("  addi x1, x2\n")
    with pytest.raises(BuildError):
        build_case(source, tmp_path)


def test_interrupt_is_taken_at_a_boundary_before_any_request():
    core = CoreModel()
    core.cycle(CoreInputs(rs_restart=True, rs_wr_valid=True, rs_wr_csr=True, rs_wr_addr=0x300, rs_wr_data=0x1808))
    core.cycle(CoreInputs(rs_restart=True, rs_wr_valid=True, rs_wr_csr=True, rs_wr_addr=0x305, rs_wr_data=0x400))
    core.cycle(CoreInputs(rs_restart=True, rs_wr_valid=True, rs_wr_csr=True, rs_wr_addr=0x304, rs_wr_data=0x800))
    out = core.cycle(CoreInputs(rs_restart=True, rs_resume=True, rs_pc=0x200))
    out = core.cycle(CoreInputs(irq_external=True))
    assert out.rt_valid and out.rt_trap and out.rt_cause == 0x8000000B and out.rt_insn == 0
    assert out.rt_pc == 0x200 and out.rt_npc == 0x400 and out.rt_csr_val == 0x1880
    assert not out.dreq_valid


def test_comparison_fails_on_a_memory_difference(elves, monkeypatch):
    from .hart import Access
    original = Access.lane_data

    def wrong(access):
        value = original.fget(access)
        return value ^ 0x1 if access.size == 1 and access.addr & 3 == 0 else value

    monkeypatch.setattr(Access, "lane_data", property(wrong))
    result = qemu_compare.compare_case(elves["store_copy"], BUILD)
    assert not result.passed and "differ" in result.message


def test_handshake_follows_the_driven_outputs():
    core = CoreModel()
    out = boot(core, 0x3000)
    dropped = CoreOutputs()
    out = core.cycle(CoreInputs(ireq_ready=True), driven=dropped)
    assert out.ireq_valid and out.ireq_addr == 0x3000


def outstanding_loads(timed):
    """The largest number of load requests outstanding at once."""
    kinds, largest = [], 0
    for out, inputs in zip(timed.outputs, timed.inputs):
        if inputs.rs_restart:
            kinds.clear()
            continue
        if inputs.drsp_valid:
            kinds.pop(0)
        if out.dreq_valid and inputs.dreq_ready:
            kinds.append(out.dreq_we)
        largest = max(largest, kinds.count(False))
    return largest


def test_loads_reach_four_outstanding(elves):
    timed = run_timed(elves["mem_widths"], latency=(4, 4))
    assert outstanding_loads(timed) == MAX_OUTSTANDING


def test_no_loads_ahead_without_run_ahead(elves):
    timed = run_timed(elves["mem_widths"], timing=Timing(load_ahead=0), latency=(4, 4))
    assert outstanding_loads(timed) == 1


def test_no_speculative_load_into_the_io_window(elves):
    # the same run with the window over the program's data: no load is issued ahead
    from .isa import BOOT_ADDR
    timed = run_timed(elves["mem_widths"], latency=(4, 4), io=(BOOT_ADDR, 0xFFFF0000))
    assert outstanding_loads(timed) == 1


def test_upset_copy_drops_a_stray_response():
    steady = CoreModel()
    boot(steady)
    with pytest.raises(ProtocolError):
        steady.cycle(CoreInputs(drsp_valid=True, drsp_data=1))
    upset = CoreModel()
    boot(upset)
    upset.flip_gpr(5, 0)
    upset.cycle(CoreInputs(drsp_valid=True, drsp_data=1))
    upset.cycle(CoreInputs(irsp_valid=True, irsp_data=0x13))
