import random
from collections import deque
from dataclasses import dataclass, field

from .core import MAX_OUTSTANDING, CoreInputs, CoreModel
from .hart import LISTED_CSRS, MCAUSE, MEPC, MINSTRET, MINSTRETH, MSTATUS, MSTATUS_RESET, MTVAL
from .isa import BOOT_ADDR, FINISHER, IdealMemory, Store, load_program, timing_ranges


@dataclass
class TimedResult:
    core: CoreModel
    memory: object
    stores: list = field(default_factory=list)
    records: list = field(default_factory=list)
    cycles: int = 0
    finished: bool = False
    timing_ranges: list = field(default_factory=list)
    inputs: list = field(default_factory=list)  # CoreInputs of every cycle
    outputs: list = field(default_factory=list)  # CoreOutputs driven in every cycle
    golden: object = None


class PortChecker:
    """Checks one port of the core against the core contract from the outside."""

    def __init__(self, name):
        self.name = name
        self.outstanding = 0
        self.held = None

    def check(self, cycle, valid, payload, ready, responded, restart):
        if restart:
            if valid:
                raise AssertionError(f"cycle {cycle}: {self.name} request during restart")
            self.outstanding = 0
            self.held = None
            return False
        if self.held is not None and (not valid or payload != self.held):
            raise AssertionError(f"cycle {cycle}: {self.name} request changed before acceptance")
        accepted = valid and ready
        self.held = payload if valid and not ready else None
        if accepted:
            self.outstanding += 1
        if self.outstanding > MAX_OUTSTANDING:
            raise AssertionError(f"cycle {cycle}: {self.name} has {self.outstanding} outstanding")
        if responded:
            self.outstanding -= 1
        return accepted


class Golden:
    """The architectural state rebuilt from retirement records alone, by the golden-state rules
    of the interface specification."""

    def __init__(self, boot_addr):
        self.x = [0] * 32
        self.csr = {address: 0 for address in LISTED_CSRS}
        self.csr[MSTATUS] = MSTATUS_RESET
        self.pc = boot_addr

    def retire(self, out):
        self.pc = out.rt_npc
        if out.rt_rd_we:
            self.x[out.rt_rd_idx] = out.rt_rd_val
        if out.rt_csr_we and out.rt_csr_addr in LISTED_CSRS:
            self.csr[out.rt_csr_addr] = out.rt_csr_val
        if not out.rt_trap and not (out.rt_csr_we and out.rt_csr_addr in (MINSTRET, MINSTRETH)):
            count = ((self.csr[MINSTRETH] << 32) | self.csr[MINSTRET]) + 1
            self.csr[MINSTRET] = count & 0xFFFFFFFF
            self.csr[MINSTRETH] = (count >> 32) & 0xFFFFFFFF
        if out.rt_trap:
            self.csr[MEPC] = out.rt_pc
            self.csr[MCAUSE] = out.rt_cause
            self.csr[MTVAL] = out.rt_tval


def boot_sequence(boot_addr, state=None):
    """The restore writes of a boot or rollback, as (csr, addr, data), from state (x, csr)."""
    x, csr = state if state else ([0] * 32, {address: 0 for address in LISTED_CSRS} | {MSTATUS: MSTATUS_RESET})
    writes = [(False, index, x[index]) for index in range(1, 32)]
    writes += [(True, address, csr[address]) for address in LISTED_CSRS]
    return writes


def run_timed(path, seed=None, timing=None, latency=(1, 1), ready_rate=1.0, max_cycles=400000,
              boot_addr=BOOT_ADDR, lines=None, restarts=(), io=None):
    """Runs a program on the cycle model against a simple memory that answers every request in
    order after a latency drawn from latency, with ready drawn at ready_rate. lines(cycle) may
    give the interrupt lines. Every cycle in restarts starts a restart with a restore from the
    state rebuilt from the records. Stores are written when the store retires. io gives the I/O
    window (base, mask) to the core."""
    memory, image = load_program(path)
    ideal = IdealMemory(memory)
    io_base, io_mask = io or (0, 0)
    core = CoreModel(seed=seed, timing=timing, io_base=io_base, io_mask=io_mask, io_enable=io is not None)
    draw = random.Random(f"bench-{seed}")
    result = TimedResult(core=core, memory=memory, timing_ranges=timing_ranges(image.symbols))
    golden = result.golden = Golden(boot_addr)
    ports = {"i": PortChecker("fetch"), "d": PortChecker("data")}
    queues = {"i": deque(), "d": deque()}
    pending_stores = deque()
    restore = deque(boot_sequence(boot_addr))
    restart_left = 2
    resume_pc = boot_addr
    out = core.outputs
    for cycle in range(max_cycles):
        restart = bool(restore) or restart_left > 0
        inputs = CoreInputs(rs_restart=restart)
        if lines:
            inputs.irq_external, inputs.irq_timer, inputs.irq_software = lines(cycle)
        inputs.irq_software = inputs.irq_software or bool(ideal.msip)
        if restart:
            if restart_left:
                restart_left -= 1
            elif restore:
                inputs.rs_wr_valid = True
                inputs.rs_wr_csr, inputs.rs_wr_addr, inputs.rs_wr_data = restore.popleft()
                if not restore:
                    inputs.rs_resume = True
                    inputs.rs_pc = resume_pc
            for queue in queues.values():
                queue.clear()
            pending_stores.clear()
        else:
            inputs.ireq_ready = draw.random() < ready_rate
            inputs.dreq_ready = draw.random() < ready_rate
            for port in ("i", "d"):
                queue = queues[port]
                if queue and queue[0][0] <= cycle:
                    _, data = queue.popleft()
                    if port == "i":
                        inputs.irsp_valid, inputs.irsp_data = True, data
                    else:
                        inputs.drsp_valid, inputs.drsp_data = True, data
        driven = out.gated(restart)
        if driven.rt_valid:
            result.records.append(driven)
            golden.retire(driven)
            if driven.rt_store:
                if not pending_stores:
                    raise AssertionError(f"cycle {cycle}: store record without an accepted store request")
                store = pending_stores.popleft()
                result.stores.append(store)
                ideal.write_word(store.addr, store.be, store.data)
                if store.addr == FINISHER:
                    result.finished = True
                    result.cycles = cycle
                    break
        if ports["i"].check(cycle, driven.ireq_valid, driven.ireq_addr, inputs.ireq_ready,
                            inputs.irsp_valid, restart):
            ready_at = max([cycle + draw.randint(*latency)] + [entry[0] + 1 for entry in queues["i"]])
            queues["i"].append((ready_at, ideal.read_word(driven.ireq_addr)))
        if ports["d"].check(cycle, driven.dreq_valid, (driven.dreq_addr, driven.dreq_we, driven.dreq_be,
                                                        driven.dreq_wdata), inputs.dreq_ready,
                            inputs.drsp_valid, restart):
            ready_at = max([cycle + draw.randint(*latency)] + [entry[0] + 1 for entry in queues["d"]])
            if driven.dreq_we:
                pending_stores.append(Store(driven.dreq_addr, driven.dreq_be, driven.dreq_wdata))
                queues["d"].append((ready_at, 0))
            else:
                queues["d"].append((ready_at, ideal.read_word(driven.dreq_addr)))
        if cycle in restarts and not restart:
            restore = deque(boot_sequence(0, (golden.x, golden.csr)))
            restart_left = 1
            resume_pc = golden.pc
            pending_stores.clear()
        ideal.time = cycle
        result.inputs.append(inputs)
        result.outputs.append(driven)
        out = core.cycle(inputs)
    return result
