import random
from collections import defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dv.model.memory import SparseMemory
from lks.model import CoreModel, CoreOutputs, Hart, IsaResult, Timing
from lks.model import lks_model as ref
from lks.model.hart import LISTED_CSRS, sext
from lks.model.isa import FINISH_PASS
from lks.tb import access
from lks.tb.axi_ram import ID_DATA, IO_BASE, IO_FIFO, IoDevice
from lks.tb.env import BOOT_ADDR, FINISHER
from lks.tb.reference import DeviceMemory, step as isa_step
from lks_case import seed_for, started

MASK32 = 0xFFFFFFFF
DATA = 0x80002000
HANDLER = 0x80000400
IO_WINDOW = (0x02000000, 0xFF000000)
FIFO = IO_BASE + IO_FIFO
LATENCY = ref.COMPARE_LATENCY
RESTORE_FIRST, RESTORE_LAST, RESUME_EARLIEST = 2, 41, 42

T0, T1, T2, A0, A1, A2, A3, S0, S1 = 5, 6, 7, 10, 11, 12, 13, 8, 9
CSR_MTVEC, CSR_MINSTRET, CSR_MINSTRETH = 0x305, 0xB02, 0xB82


# DIRECTED PROGRAMS

class Program:
    """A hand-assembled RV32I program, loaded into the RAM and run on the instruction-set model."""

    LOADS = {"lb": 0, "lh": 1, "lw": 2, "lbu": 4, "lhu": 5}
    STORES = {"sb": 0, "sh": 1, "sw": 2}

    def __init__(self, name, base=BOOT_ADDR):
        self.name = name
        self.words = {}
        self.pc = base
        self.labels = {}

    def emit(self, word):
        self.words[self.pc] = word & MASK32
        self.pc += 4
        return self.pc - 4

    def label(self, name):
        self.labels[name] = self.pc
        return self.pc

    def at(self, addr):
        self.pc = addr
        return self

    def addi(self, rd, rs1, imm):
        return self.emit((imm & 0xFFF) << 20 | rs1 << 15 | rd << 7 | 0x13)

    def nops(self, count):
        for _ in range(count):
            self.addi(0, 0, 0)

    def li(self, rd, value):
        value &= MASK32
        low = sext(value & 0xFFF, 12)
        high = (value - low) & MASK32
        if high:
            first = self.emit(high | rd << 7 | 0x37)
            if low:
                self.addi(rd, rd, low)
            return first
        return self.addi(rd, 0, low)

    def load(self, kind, rd, rs1, offset=0):
        return self.emit((offset & 0xFFF) << 20 | rs1 << 15 | self.LOADS[kind] << 12 | rd << 7 | 0x03)

    def store(self, kind, rs2, rs1, offset=0):
        offset &= 0xFFF
        return self.emit((offset >> 5) << 25 | rs2 << 20 | rs1 << 15 | self.STORES[kind] << 12
                         | (offset & 31) << 7 | 0x23)

    def csrw(self, csr, rs1):
        return self.emit(csr << 20 | rs1 << 15 | 1 << 12 | 0x73)

    def csrr(self, rd, csr):
        return self.emit(csr << 20 | 2 << 12 | rd << 7 | 0x73)

    def bne(self, rs1, rs2, target):
        offset = (target - self.pc) & 0x1FFF
        return self.emit((offset >> 12 & 1) << 31 | (offset >> 5 & 0x3F) << 25 | rs2 << 20 | rs1 << 15 | 1 << 12
                         | (offset >> 1 & 0xF) << 8 | (offset >> 11 & 1) << 7 | 0x63)

    def jal(self, rd, target):
        offset = (target - self.pc) & 0x1FFFFF
        return self.emit((offset >> 20 & 1) << 31 | (offset >> 1 & 0x3FF) << 21 | (offset >> 11 & 1) << 20
                         | (offset >> 12 & 0xFF) << 12 | rd << 7 | 0x6F)

    def finish(self):
        """The finisher store of a passing program, then a loop on itself."""
        self.li(T0, FINISHER)
        self.li(T1, FINISH_PASS)
        self.store("sw", T1, T0)
        self.jal(0, self.pc)

    def load_into(self, env):
        for addr, word in self.words.items():
            env.ram.memory.write_word(addr, word)
        env.program = f"{self.name} (directed)"
        env.initial = env.ram.memory.copy()
        env.isa_reference = lambda: self.reference(errors=env.ram.slverr | env.ram.decerr)

    def reference(self, errors=(), limit=20000):
        memory = SparseMemory()
        for addr, word in self.words.items():
            memory.write(addr, word.to_bytes(4, "little"))
        device = IoDevice()
        ideal = DeviceMemory(memory, device)
        hart = Hart(BOOT_ADDR)
        result = IsaResult(x=hart.x, csr=hart.csr, pc=hart.pc, memory=memory)
        for count in range(limit):
            ideal.time = count
            hart.mcycle = count
            hart.set_lines(device.irq, False, ideal.msip)
            result.records.append(isa_step(hart, ideal, result.stores, set(errors)))
            if ideal.finish is not None:
                result.finished = True
                result.exit_code = 0 if ideal.finish & 0xFFFF == FINISH_PASS else ideal.finish >> 16
                break
        result.x = list(hart.x)
        result.csr = {address: hart.csr[address] for address in LISTED_CSRS}
        result.pc = hart.pc
        result.device = device
        return result


def straight_line(name, registers, before=24, after=12):
    """Warm-up, one addi per listed register in a row, then their values stored and the finisher."""
    program = Program(name)
    program.li(A0, DATA)
    program.nops(before)
    pcs = {}
    for register in registers:
        pcs[register] = program.addi(register, 0, register * 3 + 1)
    program.nops(after)
    for offset, register in enumerate(registers):
        program.store("sw", register, A0, 4 * offset)
    program.finish()
    return program, pcs


def compare_golden_between_events(env):
    """The golden minstret takes each increment a cycle after its event, so the golden words are
    compared in a cycle that follows no retirement event."""
    original = env._compare_golden

    def compare(cycle):
        if env.model.retired and env.model.retired[-1][0] == cycle - 1:
            env.check_golden_at = cycle + 1
            return
        original(cycle)
    env._compare_golden = compare


def attach(env):
    env.plan = Plan(env)
    compare_golden_between_events(env)


async def directed(dut, program, salt, io=False, timing=None, **options):
    """The program on the core model, with a Plan attached before reset as env.plan."""
    def prepare(env):
        program.load_into(env)
        attach(env)
    return await started(dut, None, seed=seed_for(salt), io=io, prepare=prepare,
                         timing=timing or Timing(load_ahead=0), **options)


async def finish(env, skip=()):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers(skip=skip)


def device_reads_match(env):
    reference = env.isa_reference()
    if env.ram.io.reads != reference.device.reads:
        env.fail(f"device reads {env.ram.io.reads}, the program's {reference.device.reads}")


# CYCLE PLANNING AND OBSERVATION

class Plan:
    """Actions run just after the edge that starts a given cycle, so a deposit holds for that
    whole cycle, and a trace of the main core's ports and the top's outputs."""

    def __init__(self, env):
        self.env = env
        self.actions = defaultdict(list)
        self.trace = {}
        self.popped = None
        env.drive_hooks.append(self._drive)
        env.edge_hooks.append(self._edge)

    def at(self, cycle, action):
        """Runs action in the second half of cycle."""
        if cycle <= self.env.cycle:
            self.env.fail(f"cycle {self.env.cycle}: an action planned for cycle {cycle} is already past")
        if cycle == self.popped:
            cocotb.start_soon(self._late([action]))
            return
        self.actions[cycle].append(action)

    def apb_write_ending(self, cycle, addr, data):
        """An APB write whose access phase is cycle, so a write of CTRL.FORCE is flagged in cycle + 1."""
        record = self.env.apb_access(True, addr, data)

        def queue():
            if self.env.apb.current is not None or self.env.apb.queue:
                self.env.fail(f"cycle {self.env.cycle}: APB busy when a timed write was due")
            self.env.apb.queue.append(record)
        self.at(cycle - 2, queue)
        return record

    def _drive(self, cycle):
        self.popped = cycle + 1
        actions = self.actions.pop(cycle + 1, [])
        if actions:
            cocotb.start_soon(self._late(actions))

    async def _late(self, actions):
        # in the second half of the cycle, because the checkers sample the voted copies at the falling edge
        await FallingEdge(self.env.dut.clk_i)
        await Timer(1, unit="ps")
        for action in actions:
            action()

    def _edge(self, cycle):
        dut = self.env.dut
        main = self.env.main
        self.trace[cycle] = {
            "inputs": main.inputs, "driven": main.driven,
            "arvalid": int(dut.m_axi_arvalid.value), "araddr": int(dut.m_axi_araddr.value),
            "arready": int(dut.m_axi_arready.value), "arsize": int(dut.m_axi_arsize.value),
            "awvalid": int(dut.m_axi_awvalid.value), "wvalid": int(dut.m_axi_wvalid.value),
            "wstrb": int(dut.m_axi_wstrb.value), "awready": int(dut.m_axi_awready.value),
            "wready": int(dut.m_axi_wready.value), "fatal": int(dut.fatal_o.value),
        }

    def cycles(self, predicate, start=None, end=None):
        return [cycle for cycle, values in sorted(self.trace.items())
                if (start is None or cycle >= start) and (end is None or cycle <= end) and predicate(values)]

    def restore_of(self, flag_cycle):
        """Restore write cycles and the resume cycle that follow a rollback source."""
        writes = self.cycles(lambda v: v["inputs"].rs_wr_valid, start=flag_cycle + 1)
        resumes = self.cycles(lambda v: v["inputs"].rs_resume, start=flag_cycle + 1)
        resume = resumes[0] if resumes else None
        return [cycle for cycle in writes if resume is None or cycle < resume], resume


def check_restore_timing(env, plan, flag_cycle):
    """Restore writes in m + 2 to m + 41 and the resume in m + 42, or in the cycle after the last
    dropped R beat if that is later."""
    writes, resume = plan.restore_of(flag_cycle)
    expected = list(range(flag_cycle + RESTORE_FIRST, flag_cycle + RESTORE_LAST + 1))
    if writes != expected:
        env.fail(f"source flagged in cycle {flag_cycle}: restore writes in cycles {writes[:3]}..{writes[-3:]} "
                 f"({len(writes)}), expected {expected[0]} to {expected[-1]}")
    last_r = max([read.r_cycle for read in env.monitor.reads
                  if read.r_cycle is not None and read.r_cycle > flag_cycle and read.cycle < (resume or 1 << 40)],
                 default=None)
    want = flag_cycle + RESUME_EARLIEST
    if last_r is not None:
        want = max(want, last_r + 1)
    if resume != want:
        env.fail(f"source flagged in cycle {flag_cycle}: resume in cycle {resume}, expected {want}"
                 + (f" (last dropped R beat in cycle {last_r})" if last_r is not None else ""))
    ar_offers = [cycle for cycle in env.monitor.ar_offers if flag_cycle < cycle <= resume]
    if ar_offers:
        env.fail(f"source flagged in cycle {flag_cycle}: a read offered on AR for the first time in cycles "
                 f"{ar_offers[:4]}, before the resume in {resume}")
    return writes, resume


def planned_sources(env):
    """Rollback sources that the reference model cannot see (path parity), by cycle: the
    model flags them there and the events of that cycle take no effect. A value ("fatal",
    cause) raises the fatal error in that cycle instead, after its events."""
    model = env.model
    plan = {}
    original = model._events

    def events(cycle):
        code = plan.pop(cycle, None)
        if code is None:
            return original(cycle)
        if isinstance(code, tuple):
            original(cycle)
            model.raise_fatal(code[1], cycle)
            return
        while model.compares and model.compares[0][0] <= cycle:
            model.compares.popleft()
        sources = [(code, model.golden.npc)]
        if model.force_at == cycle:
            sources.append((ref.SRC_FORCED, model.golden.npc))
        if model.force_at is not None and model.force_at <= cycle:
            model.force_at = None
        model._flag(cycle, sorted(sources))
    model._events = events
    return plan


def fatal_within(env, cause, first, last):
    """The fatal error found inside the controller at a cycle the specification bounds but does
    not fix: the reference model takes it in the cycle rec_fatal_set shows, which must lie in
    first to last."""
    def hook(cycle):
        if env.model.fatal is None and int(env.dut.rec_fatal_set.value):
            if not first <= cycle <= last:
                env.fail(f"cycle {cycle}: fatal error raised, expected in cycles {first} to {last}")
            env.model.raise_fatal(cause, cycle)
            env.expect_restart_at = cycle + 1
    env.edge_hooks.append(hook)


def hold_ar_from(env, cycle):
    """ARREADY low from cycle on. The RAM model's AR channel applies a hold two edges late, so
    the port is also driven low in the cycles before that."""
    env.ram.hold("ar")
    dut = env.dut

    def override(now):
        if now + 1 in (cycle, cycle + 1, cycle + 2):
            dut.m_axi_arready.value = 0
        elif now + 1 > cycle + 2:
            env.drive_hooks.remove(override)
    env.drive_hooks.append(override)


def when_record(env, pc, action):
    """Calls action(cycle) once, in the edge hook of the cycle in which the main core presents
    the record of pc."""
    done = []

    def hook(cycle):
        driven = env.main.driven
        if not done and driven is not None and driven.rt_valid and driven.rt_pc == pc:
            done.append(cycle)
            action(cycle)
    env.edge_hooks.append(hook)
    return done


def when_request(env, condition, action):
    """Calls action(cycle, outputs) once, in the edge hook of the cycle in which the main core's
    data request that meets condition is accepted."""
    done = []

    def hook(cycle):
        main = env.main
        driven, inputs = main.driven, main.inputs
        if done or driven is None or inputs is None or inputs.rs_restart:
            return
        if driven.dreq_valid and inputs.dreq_ready and condition(driven):
            done.append(cycle)
            action(cycle, driven)
    env.edge_hooks.append(hook)
    return done


def stb_entry_of(dut, word_addr):
    """The store-buffer entry in use whose address word holds word_addr (state from copy 0)."""
    state = access.peek(access.voted_copy(dut, "stb", 0))
    found = []
    for entry in range(8):
        if not state >> (3 * entry) & 7:
            continue
        value, status = ref.secded_decode(access.peek(access.stb_addr(dut, entry)), 34)
        if status == "ok" and (value & ((1 << 30) - 1)) == word_addr >> 2:
            found.append(entry)
    return found


# SCRIPTED CORE

@dataclass
class Request:
    addr: int
    we: bool = False
    be: int = 0xF
    data: int = 0


@dataclass
class Step:
    data: Request = None
    fetch: int = None
    record: dict = None
    wait: bool = False             # wait until every response has been taken


def record(pc, store=False, rd=0, value=0):
    return {"rt_pc": pc, "rt_insn": 0x00A5A023 if store else 0x00000013, "rt_npc": (pc + 4) & MASK32,
            "rt_store": store, "rt_rd_we": bool(rd), "rt_rd_idx": rd, "rt_rd_val": value & MASK32}


class ScriptCore:
    """A core that runs a fixed list of steps after its first resume, one a cycle: a step's
    requests are held until accepted and hold back the next step, and its record is presented
    in its first cycle. A pure function of its inputs, like the core model. The scripted cases
    expect no rollback, so after a second resume it stays idle."""

    def __init__(self, steps):
        self.steps = steps
        self.position = 0
        self.runs = 0
        self.running = False
        self.waiting = deque()
        self.outstanding = {"d": 0, "i": 0}
        self.accepted = []         # (cycle, port, request)
        self.responses = []        # (cycle, port, data, err)
        self.cycle_number = 0
        self._out = CoreOutputs()

    @property
    def outputs(self):
        return self._out

    def cycle(self, inputs, driven=None):
        out = self._out
        now = self.cycle_number
        if inputs.rs_restart:
            self.running = False
            self.waiting.clear()
            self.outstanding = {"d": 0, "i": 0}
            if inputs.rs_resume:
                self.runs += 1
                self.running = self.runs == 1
                self.position = 0
        elif self.running:
            for port, valid, ready in (("d", out.dreq_valid, inputs.dreq_ready),
                                       ("i", out.ireq_valid, inputs.ireq_ready)):
                if valid and ready:
                    request = next(item for item in self.waiting if item[0] == port)
                    self.waiting.remove(request)
                    self.outstanding[port] += 1
                    self.accepted.append((now, port, request[1]))
            if inputs.drsp_valid:
                self.outstanding["d"] -= 1
                self.responses.append((now, "d", inputs.drsp_data, inputs.drsp_err))
            if inputs.irsp_valid:
                self.outstanding["i"] -= 1
                self.responses.append((now, "i", inputs.irsp_data, inputs.irsp_err))
        self.cycle_number += 1
        self._out = self._drive()
        return self._out

    def _drive(self):
        out = CoreOutputs()
        if not self.running:
            return out
        if not self.waiting and self.position < len(self.steps):
            step = self.steps[self.position]
            if not (step.wait and any(self.outstanding.values())):
                self.position += 1
                if step.data is not None:
                    self.waiting.append(("d", step.data))
                if step.fetch is not None:
                    self.waiting.append(("i", step.fetch))
                for name, value in (step.record or {}).items():
                    setattr(out, name, value)
                out.rt_valid = step.record is not None
        for port, request in self.waiting:
            if port == "d" and self.outstanding["d"] < 4:
                out.dreq_valid = True
                out.dreq_addr = request.addr & ~3 & MASK32
                out.dreq_we = request.we
                out.dreq_be = request.be
                out.dreq_wdata = request.data if request.we else 0
            if port == "i" and self.outstanding["i"] < 4:
                out.ireq_valid = True
                out.ireq_addr = request
        return out


async def scripted(dut, steps, salt, io=False, **options):
    env = await started(dut, None, seed=seed_for(salt), io=io, core_factory=lambda: ScriptCore(steps),
                        stall_cycles=10**6, prepare=attach, **options)
    await env.running()
    return env


async def settle(env, stores, limit=400):
    """Waits for the end of the script, the expected number of stores on AXI and an idle block,
    then compares the golden words with the reference model."""
    core = env.main.core

    def done():
        return core.position == len(core.steps) and not core.waiting and len(env.monitor.stores) >= stores \
            and env.quiet() and env.monitor.idle()
    await env.until(done, limit, f"the end of the script, {stores} stores on AXI and an idle block")
    await env.cycles(4)
    env.check_golden_at = env.cycle + 2
    await env.until(lambda: getattr(env, "golden_compared", None) is not None, 10, "the golden word comparison")


def store_keys(stores):
    keys = []
    for request in stores:
        mask = sum(0xFF << (8 * lane) for lane in range(4) if request.be >> lane & 1)
        keys.append((request.addr & ~3 & MASK32, request.be, request.data & mask))
    return keys


def no_sources(env):
    if env.model.flags:
        env.fail(f"rollback sources {[(flag.cycle, flag.code) for flag in env.model.flags]}, expected none")


# FINDING 1: THE COMPARE'S OUTPUT REGISTER

def event_copy(dut, copy):
    return access._path(dut, f"u_cmp.u_event.g_copy[{copy}].copy_q")


def store_after_addi():
    """x7 retires just before store S, whose entry is pending at x7's event; x5 is then stored
    by S1 and x7 by S2."""
    program = Program("store_after_addi")
    program.li(A0, DATA)
    program.li(T1, 0x11)
    program.nops(20)
    pcs = {"addi_before_store": program.addi(T2, 0, 7)}
    pcs["store_retirement"] = program.store("sw", T1, A0, 0)
    pcs["rd_index"] = program.addi(T0, 0, 5)
    program.store("sw", T0, A0, 4)
    program.store("sw", T2, A0, 8)
    program.nops(8)
    program.finish()
    return program, pcs


@cocotb.test()
@cocotb.parametrize(case=("addi_before_store", "rd_index", "store_retirement"))
async def f01_event_copy_inverted(dut, case):
    """Every bit of one copy of the compare's voted output register inverted in the event cycle
    of an addi before a pending store, of the x5 write, or of a store's retirement: outvoted,
    with no rollback and every store written once."""
    program, pcs = store_after_addi()
    env = await directed(dut, program, 900 + len(case), latency=(0, 0))
    plan = env.plan
    copy = random.Random(env.seed).randrange(3)
    deposits = []

    def invert():
        handle = event_copy(dut, copy)
        deposits.append(access.flip(handle, *range(len(handle))))
    when_record(env, pcs[case], lambda cycle: plan.at(cycle + LATENCY, invert))
    await finish(env)
    if not deposits:
        env.fail(f"the record of {pcs[case]:#x} was never presented")
    no_sources(env)


# FINDING 2: TWO SOURCES IN A ROW AND STALE EVENTS

@cocotb.test()
async def f02_sources_in_consecutive_cycles(dut):
    """A retirement mismatch flagged in cycle m and a forced source in m + 1: the events of the
    main core's cycles m - 2 to m (x8, x10 to x12) never take effect, the second restore runs
    in m + 3 to m + 42 and the resume comes in m + 43."""
    program, pcs = straight_line("two_sources", (T0, S0, A1, A2, A3, 14), before=30)
    env = await directed(dut, program, 910, latency=(0, 0))
    plan = env.plan
    record = env.corrupt("main", "rt_rd_val", 0x100, lambda cycle, outputs, restart: not restart
                         and outputs.rt_valid and outputs.rt_pc == pcs[T0])
    timed = []

    def schedule(cycle):
        if record["cycle"] is not None and not timed:
            mismatch = record["cycle"] + LATENCY
            timed.append(mismatch)
            timed.append(plan.apb_write_ending(mismatch, ref.REG_CTRL, 1))
    env.drive_hooks.append(schedule)
    await finish(env)
    if not timed:
        env.fail("the x5 record was never presented")
    mismatch, write = timed
    if write.end != mismatch:
        env.fail(f"the write of CTRL.FORCE ended in cycle {write.end}, planned for {mismatch}")
    flags = [(flag.cycle, flag.code) for flag in env.model.flags]
    if flags != [(mismatch, ref.SRC_RETIRE), (mismatch + 1, ref.SRC_FORCED)]:
        env.fail(f"rollback sources {flags}, expected a retirement mismatch in {mismatch} and the forced "
                 f"source in {mismatch + 1}")
    presented = {cycle: values["driven"].rt_pc for cycle, values in plan.trace.items()
                 if values["driven"] is not None and values["driven"].rt_valid}
    stale = [presented.get(cycle) for cycle in range(mismatch - 3, mismatch + 1)]
    dut._log.info(f"records of cycles {mismatch - 3} to {mismatch}: {[hex(pc) if pc else None for pc in stale]}")
    check_restore_timing(env, plan, mismatch + 1)


# FINDING 16: BOOT AND ROLLBACK TIMING

@cocotb.test()
async def f16_boot_timing(dut):
    """Boot restore writes in cycles 1 to 40 after reset release and the resume in 41, with
    STATUS.STATE 1 while it runs."""
    program, _ = straight_line("boot", (T0, S0))
    env = await directed(dut, program, 920, latency=(0, 0))
    plan = env.plan
    await finish(env)
    release = min(plan.trace)
    resume = env.resumes[0]
    writes = plan.cycles(lambda v: v["inputs"].rs_wr_valid, end=resume)
    restart = plan.cycles(lambda v: not v["inputs"].rs_restart, end=resume)
    if [cycle - release for cycle in writes] != list(range(1, 41)) or resume - release != 41:
        env.fail(f"boot restore writes in cycles {[cycle - release for cycle in writes][:2]}.."
                 f"{[cycle - release for cycle in writes][-2:]} after release and the resume in "
                 f"{resume - release}, expected 1 to 40 and 41")
    if restart:
        env.fail(f"rs_restart_o low in cycles {restart[:4]} of the boot restore (release in {release})")


# FINDING 3: AN I/O LOAD WITH A YOUNGER STORE

@cocotb.test()
async def f03_io_load_before_younger_store(dut):
    """An I/O load, then a younger store accepted while the load waits for AR: the load is
    performed once, the store is written once, and nothing waits for the other."""
    # the load's record carries the FIFO's first value, which the core has by then from its response
    first = IoDevice().fifo[0]
    steps = [Step(data=Request(FIFO)), Step(data=Request(DATA, True, 0xF, 0x12345678)), Step(wait=True),
             Step(record=record(BOOT_ADDR, rd=A1, value=first)), Step(record=record(BOOT_ADDR + 4, store=True))]
    env = await scripted(dut, steps, 930, io=True, latency=(0, 2))
    await settle(env, 1)
    no_sources(env)
    core = env.main.core
    store_cycle = next(cycle for cycle, port, request in core.accepted if request.we) + env.main.start
    offers = [cycle for cycle, values in env.plan.trace.items()
              if values["arvalid"] and env.ram.window.contains(values["araddr"])]
    load_cycle = next(cycle for cycle, port, request in core.accepted if not request.we) + env.main.start
    if not offers or store_cycle >= offers[0]:
        env.fail(f"the younger store was accepted in cycle {store_cycle}, the I/O read first offered in "
                 f"{offers[:1]}: the case was not reached")
    if offers[0] < load_cycle + LATENCY + 1:
        env.fail(f"I/O load accepted in cycle {load_cycle} offered on AR in {offers[0]}, before the cycle after "
                 f"its data event ({load_cycle + LATENCY})")
    if env.ram.io.reads != [(IO_FIFO, first)]:
        env.fail(f"device reads {env.ram.io.reads}, expected one read of the FIFO")
    if env.monitor.store_keys() != store_keys([steps[1].data]):
        env.fail(f"AXI stores {env.monitor.store_keys()}, expected the one store")


# FINDING 8: I/O LOADS OF ONE OR TWO BYTES

def io_reads(env):
    """(address, ARSIZE) of every read of the I/O window on AR."""
    return [(read.addr, read.size) for read in env.monitor.reads if read.io]


@cocotb.test()
async def f08_io_byte_loads(dut):
    """lbu, lhu, lw and lb of the FIFO: each read is performed once, at the address of its lowest
    byte with ARSIZE 0, 1, 2 and 0, and the loaded values are the program's."""
    program = Program("io_bytes")
    program.li(A0, FIFO)
    program.li(S0, DATA)
    program.nops(8)
    program.load("lbu", A1, A0, 2)
    program.load("lhu", A2, A0, 2)
    program.load("lw", A3, A0, 0)
    program.load("lb", 14, A0, 1)
    for offset, register in enumerate((A1, A2, A3, 14)):
        program.store("sw", register, S0, 4 * offset)
    program.finish()
    env = await directed(dut, program, 940, io=True, latency=(0, 2))
    await finish(env)
    device_reads_match(env)
    seen = io_reads(env)
    expected = [(FIFO + 2, 0), (FIFO + 2, 1), (FIFO, 2), (FIFO + 1, 0)]
    if seen != expected:
        env.fail(f"I/O reads on AR {[(hex(addr), size) for addr, size in seen]}, expected "
                 f"{[(hex(addr), size) for addr, size in expected]}")


# FINDING 7 AND THE PROTOCOL MODELS' I/O CASE: THE I/O READ WINDOW

def io_load_program(name, before_io=()):
    """Stores to A and its low half, a load of A, an addi, then the FIFO load, whose value is stored."""
    program = Program(name)
    program.li(A0, FIFO)
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.nops(12)
    for kind, offset in before_io:
        if kind == "lw":
            program.load("lw", T2, S0, offset)
        else:
            program.store(kind, T1, S0, offset)
    program.addi(S1, 0, 9)
    pc = program.load("lw", A2, A0, 0)
    program.addi(T2, 0, 3)
    program.store("sw", A2, S0, 16)
    program.nops(4)
    program.finish()
    return program, pc


FORCE_KEEP_IO = 3                  # CTRL.FORCE with CTRL.IO_EN kept set


def io_request(env):
    return lambda outputs: not outputs.dreq_we and env.ram.window.contains(outputs.dreq_addr)


@cocotb.test()
@cocotb.parametrize(forced=("none", "open", "closed"))
async def f07_io_read_window(dut, forced):
    """The FIFO load right after an addi's record: its AR comes after its data event. A forced
    source three cycles into the read is the fatal error (I/O read lost) with one device read,
    and one in the cycle after the load's own retirement event is a plain rollback."""
    program, io_pc = io_load_program("io_window")
    env = await directed(dut, program, 950 + len(forced), io=True, latency=(0, 0))
    plan = env.plan
    accepted = when_request(env, io_request(env), lambda cycle, outputs: None)
    first_offer = []

    def offered(cycle, addr):
        if not first_offer:
            first_offer.append(cycle)
            if forced == "open":
                env.apb.queue.append(env.apb_access(True, ref.REG_CTRL, FORCE_KEEP_IO))
    env.monitor.on_io_read_checks.append(offered)
    if forced == "closed":
        when_record(env, io_pc, lambda cycle: plan.apb_write_ending(cycle + LATENCY, ref.REG_CTRL, FORCE_KEEP_IO))
    if forced == "open":
        env.allowed_fatal.add(ref.FATAL_IO_LOST)
        await env.until(lambda: env.model.fatal is not None, 400, "the fatal error")
        await env.cycles(40)
        if env.model.fatal != ref.FATAL_IO_LOST or env.model.flags[-1].cycle != first_offer[0] + 3:
            env.fail(f"fatal cause {env.model.fatal} at sources {[(f.cycle, f.code) for f in env.model.flags]}, "
                     f"expected I/O read lost for the source in {first_offer[0] + 3}")
        if len(env.ram.io.reads) != 1 or len([read for read in env.monitor.reads if read.io]) != 1:
            env.fail(f"device reads {env.ram.io.reads}, expected exactly one")
        env.check_store_prefix()
        await env.check_registers()
    else:
        await finish(env)
        device_reads_match(env)
        expected = [] if forced == "none" else [ref.SRC_FORCED]
        if [flag.code for flag in env.model.flags] != expected:
            env.fail(f"rollback sources {[(f.cycle, f.code) for f in env.model.flags]}, expected {expected}")
    if not accepted or not first_offer:
        env.fail("the I/O load was never accepted or never offered on AR")
    dut._log.info(f"I/O load accepted in cycle {accepted[0]}, first offered on AR in {first_offer[0]}")
    if first_offer[0] < accepted[0] + LATENCY + 1:
        env.fail(f"I/O load accepted in cycle {accepted[0]} first offered on AR in {first_offer[0]}, before "
                 f"the cycle after its data event")


@cocotb.test()
@cocotb.parametrize(delay=(0, 3))
async def model_io_read_offered_at_rollback(dut, delay):
    """Stores to A and its low half, a load of A, then the FIFO load, twice in a loop. The
    second FIFO read is held on AR and a forced source is flagged in its first cycle there, or
    three cycles later: the fatal error with cause I/O read lost, one AR to the FIFO in that
    round, its R beat dropped and no further request accepted. The first round gives the
    cycles from the load's acceptance to its first AR cycle, which the second round repeats."""
    program = Program("io_at_rollback")
    program.li(A0, FIFO)
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.li(15, 2)
    program.nops(12)
    loop = program.label("loop")
    program.store("sw", T1, S0, 0)
    program.store("sh", T1, S0, 0)
    program.load("lw", T2, S0, 0)
    program.addi(14, 0, 9)
    program.load("lw", A2, A0, 0)
    program.addi(T2, 0, 3)
    program.store("sw", A2, S0, 16)
    program.addi(15, 15, -1)
    program.bne(15, 0, loop)
    program.nops(4)
    program.finish()
    env = await directed(dut, program, 960 + delay, io=True, latency=(0, 0))
    plan = env.plan
    env.allowed_fatal.add(ref.FATAL_IO_LOST)
    accepted, offers, predicted = [], [], []
    env.monitor.on_io_read_checks.append(lambda cycle, addr: offers.append(cycle))

    def at_acceptance(cycle):
        driven, inputs = env.main.driven, env.main.inputs
        if not (driven.dreq_valid and inputs.dreq_ready and io_request(env)(driven)):
            return
        accepted.append(cycle)
        if len(accepted) == 2 and len(offers) == 1:
            offer = cycle + offers[0] - accepted[0]
            predicted.append(offer)
            plan.apb_write_ending(offer - 1 + delay, ref.REG_CTRL, FORCE_KEEP_IO)
            plan.at(offer - 2, lambda: hold_ar_from(env, offer))
            plan.at(offer + 40, lambda: env.ram.hold("ar", False))
    env.edge_hooks.append(at_acceptance)
    await env.until(lambda: env.model.fatal is not None or len(env.model.rollbacks()) == 1, 800,
                    "the forced source")
    if env.model.fatal is None:
        # the read was not offered in the source cycle, so it is discarded and performed after the restore
        await finish(env)
        device_reads_match(env)
        flags = [(flag.cycle, flag.code) for flag in env.model.flags]
        dut._log.info(f"I/O loads accepted in {accepted}, first on AR in {offers}, predicted {predicted}, "
                      f"sources {flags}: no I/O read offered in the source cycle, rolled back")
        if delay or flags != [(predicted[0], ref.SRC_FORCED)] or predicted[0] in offers:
            env.fail(f"sources {flags}, I/O reads first offered in {offers}: expected the fatal error")
        return
    await env.cycles(80)
    flags = [(flag.cycle, flag.code) for flag in env.model.flags]
    dut._log.info(f"I/O loads accepted in {accepted}, first on AR in {offers}, predicted {predicted}")
    if not predicted or offers[1:2] != predicted:
        env.fail(f"I/O loads accepted in {accepted}, first on AR in {offers}: the second round's read did not "
                 f"come in the predicted cycle {predicted}")
    if flags != [(predicted[0] + delay, ref.SRC_FORCED)] or env.model.fatal != ref.FATAL_IO_LOST:
        env.fail(f"sources {flags}, fatal cause {env.model.fatal}: expected the forced source in "
                 f"{predicted[0] + delay} and the fatal error with cause I/O read lost")
    io_reads = [read for read in env.monitor.reads if read.io]
    if len(io_reads) != 2 or io_reads[1].r_cycle is None or len(env.ram.io.reads) != 2:
        env.fail(f"I/O reads on AXI {io_reads}, device reads {env.ram.io.reads}: expected one a round, answered")
    late = plan.cycles(lambda v: v["inputs"].drsp_valid or v["inputs"].irsp_valid, start=predicted[0])
    if late:
        env.fail(f"responses offered to the main core in cycles {late[:4]} after the I/O read was offered")
    accepted_after = plan.cycles(lambda v: (v["driven"].dreq_valid and v["inputs"].dreq_ready)
                                 or (v["driven"].ireq_valid and v["inputs"].ireq_ready), start=flags[0][0] + 1)
    if accepted_after:
        env.fail(f"requests accepted in cycles {accepted_after[:4]} after the fatal error")
    env.check_store_prefix()
    await env.check_registers()


# THE PROTOCOL MODELS' CASES

@cocotb.test()
async def model_read_offered_at_rollback(dut):
    """sw and sh to A, then a load of B that misses, held on AR from its first cycle there while
    CTRL.FORCE is written: AR stays unchanged until accepted, the core gets no response for it,
    the resume comes in the cycle after its R beat, and both stores reach AXI once each."""
    miss = DATA + 0x100
    program = Program("read_at_rollback")
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.li(T2, 0x5566)
    program.nops(12)
    program.store("sw", T1, S0, 0)
    program.store("sh", T2, S0, 0)
    program.load("lw", A1, S0, 0x100)
    program.store("sw", A1, S0, 8)
    program.nops(4)
    program.finish()
    env = await directed(dut, program, 970, latency=(0, 0))
    plan = env.plan
    timed = []

    def presented(cycle):
        # a drive hook: env.main.driven is what the main core presents in cycle + 1
        driven = env.main.driven
        if not timed and driven.dreq_valid and not driven.dreq_we and driven.dreq_addr == miss:
            timed.append(cycle + 1)
            hold_ar_from(env, cycle + 2)
    env.drive_hooks.append(presented)

    def offered(cycle):
        values = plan.trace.get(cycle)
        if len(timed) == 1 and values and values["arvalid"] and values["araddr"] == miss:
            timed.append(cycle)
            env.apb.queue.append(env.apb_access(True, ref.REG_CTRL, 1))
    env.edge_hooks.append(offered)
    await env.until(lambda: env.model.flags, 400, "the forced source")
    flag = env.model.flags[0].cycle
    plan.at(flag + 50, lambda: env.ram.hold("ar", False))
    await finish(env)
    if len(timed) != 2:
        env.fail("the load of B never reached AR")
    first = timed[1]
    held = plan.cycles(lambda v: v["arvalid"] and v["araddr"] == miss, start=first, end=flag + 50)
    dut._log.info(f"load of B presented in {timed[0]}, first on AR in {first}, held {held[:2]}..{held[-2:]}, "
                  f"ARREADY then {plan.trace[first]['arready']}, source in {flag}")
    if plan.trace[first]["arready"] or held != list(range(first, held[-1] + 1)) or held[-1] < flag + 40:
        env.fail(f"the read of B was not held on AR from its first cycle {first} past the source in {flag}")
    responses = plan.cycles(lambda v: v["inputs"].drsp_valid, start=first, end=env.resumes[-1])
    if responses:
        env.fail(f"data responses offered in cycles {responses} between the held read and the resume")
    check_restore_timing(env, plan, flag)
    if [flag.code for flag in env.model.flags] != [ref.SRC_FORCED]:
        env.fail(f"rollback sources {[(f.cycle, f.code) for f in env.model.flags]}, expected one forced")


@cocotb.test()
async def model_store_on_aw_at_fatal(dut):
    """RETRY_LIMIT 0, a store held in the AW and W registers, then CTRL.FORCE: the fatal error
    with cause retry limit, AW and W unchanged until accepted, the store written once and its
    B response taken, and no other store offered."""
    program = Program("store_at_fatal")
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.nops(12)
    program.store("sw", T1, S0, 0)
    program.nops(12)
    program.store("sw", T1, S0, 4)
    program.store("sw", T1, S0, 8)
    program.finish()
    env = await directed(dut, program, 980, latency=(0, 0))
    plan = env.plan
    await env.write(ref.REG_RETRY_LIMIT, 0)
    env.ram.hold("aw")
    env.ram.hold("w")
    await env.until(lambda: plan.trace.get(env.cycle, {}).get("awvalid"), 400, "a store on AW")
    await env.write(ref.REG_CTRL, 1)
    await env.until(lambda: env.model.fatal is not None, 20, "the fatal error")
    fatal = env.model.fatal_cycle
    await env.cycles(20)
    env.ram.hold("aw", False)
    env.ram.hold("w", False)
    await env.cycles(80)
    if env.model.fatal != ref.FATAL_RETRY:
        env.fail(f"fatal cause {env.model.fatal}, expected retry limit")
    stores = env.monitor.stores
    if len(stores) != 1 or stores[0].b_cycle is None or stores[0].aw_cycle <= fatal:
        env.fail(f"stores on AXI {[(hex(s.addr), s.aw_cycle, s.b_cycle) for s in stores]}, expected the held one "
                 f"accepted after the fatal error in {fatal} and answered")
    offers = plan.cycles(lambda v: v["awvalid"] or v["wvalid"], start=stores[0].aw_cycle + 1)
    if offers:
        env.fail(f"AW or W offered again in cycles {offers[:4]}")
    env.check_store_prefix()
    await env.check_registers()


@cocotb.test()
async def model_two_stores_before_events(dut):
    """sw and sh to A presented in consecutive cycles, the first one's record after the second
    one's request: each data event confirms the oldest pending entry, no store-order rollback,
    and both stores reach AXI once each, in order."""
    stores = [Request(DATA, True, 0xF, 0x11223344), Request(DATA, True, 0x3, 0x00005566)]
    steps = [Step(data=stores[0]), Step(data=stores[1]), Step(record=record(BOOT_ADDR, store=True)),
             Step(record=record(BOOT_ADDR + 4, store=True))]
    env = await scripted(dut, steps, 990, latency=(0, 1))
    await settle(env, 2)
    no_sources(env)
    core = env.main.core
    accepted = [cycle for cycle, port, request in core.accepted]
    records = [cycle - env.main.start for cycle, values in env.plan.trace.items()
               if values["driven"] is not None and values["driven"].rt_valid]
    if len(accepted) != 2 or accepted[1] != accepted[0] + 1 or records[0] <= accepted[1]:
        env.fail(f"stores accepted in core cycles {accepted}, records in {records}: the case was not reached")
    if env.monitor.store_keys() != store_keys(stores):
        env.fail(f"AXI stores {env.monitor.store_keys()}, expected {store_keys(stores)}")


@cocotb.test()
async def model_two_committed_stores_aw_held(dut):
    """sw then sh to A, both committed with AWREADY low: the sh goes on AW and W only after both
    transfers of the sw, and memory ends with the sh's bytes over the sw's."""
    program = Program("aw_held")
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.li(T2, 0x5566)
    program.nops(12)
    program.store("sw", T1, S0, 0)
    program.store("sh", T2, S0, 0)
    program.nops(24)
    program.load("lw", A1, S0, 0)
    program.store("sw", A1, S0, 4)
    program.finish()
    env = await directed(dut, program, 1000, latency=(0, 0))
    plan = env.plan
    await env.running()
    env.ram.hold("aw")
    await env.until(lambda: len(env.model.committed) >= 2, 400, "both stores committed")
    await env.cycles(12)
    env.ram.hold("aw", False)
    await finish(env)
    first = env.monitor.stores[0]
    done = max(first.aw_cycle, first.w_cycle)
    early = plan.cycles(lambda v: v["wvalid"] and v["wstrb"] == 0x3, end=done)
    early += plan.cycles(lambda v: v["awvalid"], start=first.aw_cycle + 1, end=done)
    if early:
        env.fail(f"the second store was offered in cycles {early[:4]}, before both transfers of the first "
                 f"(AW {first.aw_cycle}, W {first.w_cycle})")
    if first.aw_cycle - first.w_cycle < 5:
        env.fail(f"the first store's AW in cycle {first.aw_cycle} and W in {first.w_cycle}: AW was not held")


# FINDING 11: A FULL STORE BUFFER

@cocotb.test()
async def f11_ready_low_with_full_buffer(dut):
    """AW held through a burst of stores: dreq_ready_o is low in every cycle in which all eight
    entries are in use, whatever the request presented."""
    program = Program("full_buffer")
    program.li(S0, DATA)
    program.li(T1, 0x01020304)
    program.nops(8)
    for index in range(12):
        program.store("sw", T1, S0, 4 * index)
    program.load("lw", A1, S0, 0)
    program.store("sw", A1, S0, 64)
    program.finish()
    env = await directed(dut, program, 1010, latency=(0, 0))
    in_use = [0]
    full = {"load": 0, "store": 0}
    problems = []

    def check(cycle):
        main = env.main
        driven, inputs = main.driven, main.inputs
        if inputs is None or driven is None:
            return
        if in_use[0] == 8:
            if driven.dreq_valid:
                full["store" if driven.dreq_we else "load"] += 1
            if inputs.dreq_ready:
                problems.append(cycle)
        if driven.dreq_valid and inputs.dreq_ready and driven.dreq_we and not inputs.rs_restart:
            in_use[0] += 1
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            in_use[0] -= 1
    env.edge_hooks.append(check)
    await env.running()
    env.ram.hold("aw")
    await env.cycles(120)
    env.ram.hold("aw", False)
    await finish(env)
    no_sources(env)
    if problems:
        env.fail(f"dreq_ready_o high with every store-buffer entry in use in cycles {problems[:6]}")
    if not full["store"]:
        env.fail(f"no store was presented while the buffer was full ({full}): the case was not reached")
    dut._log.info(f"requests presented to a full store buffer: {full}")


# FINDING 12: FORWARDED LOADS AND THE READS OF ONE ID

@cocotb.test()
async def f12_forwarded_loads_per_id_limit(dut):
    """A store, then ten loads of its word, one a cycle, with B held and R answered after eight
    cycles: each load forwards in the cycle after its lookup, a load stays outstanding until its
    R beat too, and no more than four reads of ID 1 are on AXI."""
    value = 0x0BADF00D
    loads = 10
    steps = [Step(data=Request(DATA, True, 0xF, value)), Step(record=record(BOOT_ADDR, store=True))]
    steps += [Step(data=Request(DATA)) for _ in range(loads)]
    steps += [Step(wait=True)] + [Step(record=record(BOOT_ADDR + 4 * (1 + index))) for index in range(loads)]
    env = await scripted(dut, steps, 1020, latency=(8, 8))
    env.ram.hold("b")
    await env.until(lambda: len(env.main.core.responses) >= loads + 1, 400, "every load's response")
    env.ram.hold("b", False)
    await settle(env, 1)
    no_sources(env)
    start = env.main.start
    core = env.main.core
    accepted = [cycle + start for cycle, port, request in core.accepted if not request.we]
    responses = [(cycle + start, data) for cycle, port, data, err in core.responses][1:]
    reads = [read for read in env.monitor.reads if read.id == 1]
    if len(reads) != loads or any(read.cycle not in env.monitor.ar_offers for read in reads):
        env.fail(f"{len(reads)} reads of ID 1, expected {loads}, each accepted in its first cycle on AR")
    if any(data != value for _, data in responses):
        env.fail(f"load data {[hex(data) for _, data in responses]}, expected {value:#x} from the store buffer")
    previous = None
    for index, (read, (cycle, _)) in enumerate(zip(reads, responses)):
        want = read.cycle + 1 if previous is None else max(read.cycle + 1, previous + 1)
        if cycle != want:
            env.fail(f"load {index}: looked up in cycle {read.cycle}, response in {cycle}, expected {want}")
        previous = cycle
    for index, cycle in enumerate(accepted):
        busy = [other for other in range(index)
                if max(responses[other][0], reads[other].r_cycle) >= cycle]
        if len(busy) >= 4:
            env.fail(f"load {index} accepted in cycle {cycle} with loads {busy} still outstanding (response or "
                     f"R beat to come)")
    if max(read.r_cycle - read.cycle for read in reads) < 8:
        env.fail("R beats came back in fewer than eight cycles: the case was not reached")


# FINDING 13: A FETCH AND A STORE OF ONE WORD IN ONE CYCLE

@cocotb.test()
async def f13_fetch_and_store_same_cycle(dut):
    """A store and a fetch of the same word accepted in one cycle on the two ports: the fetch
    returns the word as memory held it, and the store is written once."""
    word = DATA + 0x40
    old, new = 0x00100093, 0xDEADBEEF

    steps = [Step(data=Request(word, True, 0xF, new), fetch=word), Step(record=record(BOOT_ADDR, store=True)),
             Step(wait=True)]
    env = await scripted_with_memory(dut, steps, 1030, {word: old})
    await settle(env, 1)
    no_sources(env)
    core = env.main.core
    accepted = {port: cycle for cycle, port, request in core.accepted}
    fetched = [data for cycle, port, data, err in core.responses if port == "i"]
    if accepted.get("d") is None or accepted.get("d") != accepted.get("i"):
        env.fail(f"store and fetch accepted in core cycles {accepted}: the case was not reached")
    if fetched != [old]:
        env.fail(f"fetch returned {[hex(data) for data in fetched]}, expected the old word {old:#x}")
    if env.monitor.store_keys() != [(word, 0xF, new)] or env.ram.memory.read_word(word) != new:
        env.fail(f"AXI stores {env.monitor.store_keys()}, memory {env.ram.memory.read_word(word):#x}")


async def scripted_with_memory(dut, steps, salt, words, **options):
    def prepare(env):
        attach(env)
        for addr, value in words.items():
            env.ram.memory.write_word(addr, value)
    env = await started(dut, None, seed=seed_for(salt), core_factory=lambda: ScriptCore(steps),
                        stall_cycles=10**6, prepare=prepare, **options)
    await env.running()
    return env


# FINDING 5: UNCORRECTABLE STORE-BUFFER WORDS

@cocotb.test()
@cocotb.parametrize(path=("forward", "send"))
async def f05_uncorrectable_entry(dut, path):
    """Two bits flipped in the data word of a store-buffer entry: a load of its word, looked up
    while the entry is sent (B held), gets no response, and an entry waiting for the send is
    never offered on AW or W. The fatal error (store-buffer word) is raised in the cycle the word
    is found, and the store that depends on the load is never written."""
    program = Program(f"uncorrectable_{path}")
    program.li(S0, DATA)
    program.li(T1, 0x11223344)
    program.li(T2, 0x55667788)
    program.nops(12)
    first = program.store("sw", T1, S0, 0)
    second = program.store("sw", T2, S0, 4)
    program.nops(20)
    load = program.load("lw", A1, S0, 4 if path == "forward" else 0)
    program.store("sw", A1, S0, 8)
    program.finish()
    env = await directed(dut, program, 1040 + len(path), latency=(0, 0))
    plan = env.plan
    env.allowed_fatal.add(ref.FATAL_STB)
    target = DATA + 4
    found = []

    def flip_entry():
        entries = stb_entry_of(dut, target)
        if len(entries) != 1:
            env.fail(f"cycle {env.cycle}: entries {entries} hold {target:#x}, expected one")
        handle = access.stb_data(dut, entries[0])
        access.flip(handle, *random.Random(env.seed).sample(range(access.STB_DATA_BITS), 2))
        found.append(env.cycle)

    await env.running()

    sources = planned_sources(env)
    if path == "forward":
        env.ram.hold("b")

        def accepted(cycle, outputs):
            # the read goes on AR and looks up in the next cycle, and the microarchitecture decodes
            # the registered result a cycle later, where the word is found
            plan.at(cycle + 1, flip_entry)
            sources[cycle + 2] = ("fatal", ref.FATAL_STB)
        when_request(env, lambda outputs: not outputs.dreq_we and outputs.dreq_addr == target, accepted)
    else:
        env.ram.hold("aw")
        env.ram.hold("w")
        await env.until(lambda: len(env.model.committed) >= 2, 200, "both stores committed")
        await env.cycles(2)
        plan.at(env.cycle + 2, flip_entry)
        plan.at(env.cycle + 6, lambda: (env.ram.hold("aw", False), env.ram.hold("w", False)))
        fatal_within(env, ref.FATAL_STB, env.cycle + 2, env.cycle + 2 + 16)
    await env.until(lambda: env.model.fatal is not None, 300, "the fatal error")
    await env.cycles(10)
    env.ram.hold("b", False)
    await env.cycles(60)
    if env.model.fatal != ref.FATAL_STB:
        env.fail(f"fatal cause {env.model.fatal}, expected store-buffer word")
    deposit = found[0] + 1
    raised = env.fatal_seen - 1
    if path == "forward":
        offers = plan.cycles(lambda v: v["arvalid"] and v["araddr"] == target, start=deposit - 1)
        lookup = offers[0] if offers else None
        if lookup != deposit or raised != lookup + 1:
            env.fail(f"word upset for cycle {deposit}, load of it first on AR in {lookup}, fatal error raised in "
                     f"{raised}: expected the decode of the lookup result in {deposit + 1} to raise it")
        responses = plan.cycles(lambda v: v["inputs"].drsp_valid, start=deposit)
        if responses:
            env.fail(f"data responses offered in cycles {responses[:4]} after the uncorrectable word")
    elif not deposit <= raised <= deposit + 16:
        env.fail(f"word upset for cycle {deposit}, fatal error raised in {raised}: not within a scrub round")
    keys = env.monitor.store_keys()
    if keys != [(DATA, 0xF, 0x11223344)] + ([(DATA + 4, 0xF, 0x55667788)] if path == "forward" else []):
        env.fail(f"AXI stores {keys}")
    env.check_store_prefix()
    await env.check_registers()


# FINDING 16: ROLLBACK TIMING

def status_read_at(plan, cycle, reads):
    """An APB read of STATUS with its access phase in cycle."""
    record = plan.env.apb_access(False, ref.REG_STATUS)

    def queue():
        plan.env.apb.queue.append(record)
    plan.at(cycle - 2, queue)
    reads.append(record)


@cocotb.test()
@cocotb.parametrize(case=("plain", "dropped_read", "source_at_resume"))
async def f16_rollback_timing(dut, case):
    """A forced rollback: restore writes in m + 2 to m + 41, the resume in m + 42, or in the cycle
    after the last dropped R beat, and no read offered on AR for the first time in between;
    STATUS.STATE reads 1 from the stop to the resume. A fetch valid raised by the main core in
    m + 38 is a mismatch in the resume cycle m + 42, which holds the resume off and starts again."""
    program, _ = straight_line("rollback_timing", (T0, S0, A1, A2, A3, 14, 15, 16), before=60, after=40)
    env = await directed(dut, program, 1050 + len(case), latency=(0, 2) if case == "dropped_read" else (0, 0))
    plan = env.plan
    await env.running()
    await env.cycles(30)
    flag = env.cycle + 8
    write = plan.apb_write_ending(flag - 1, ref.REG_CTRL, 1)
    reads = []
    status_read_at(plan, flag + 2, reads)
    status_read_at(plan, flag + 30, reads)
    if case == "dropped_read":
        plan.at(flag - 2, lambda: env.ram.hold("r"))
        plan.at(flag + 55, lambda: env.ram.hold("r", False))
    if case == "source_at_resume":
        env.corrupt("main", "ireq_valid", 1, lambda cycle, outputs, restart: cycle == flag + 38)
    await finish(env)
    if write.end != flag - 1:
        env.fail(f"CTRL.FORCE written in cycle {write.end}, planned for {flag - 1}")
    if [read.rdata & 3 for read in reads] != [ref.STATE_RESTORE] * 2:
        env.fail(f"STATUS read {[hex(read.rdata) for read in reads]} in cycles {[read.end for read in reads]}, "
                 f"expected STATE 1 during the stop and the restore")
    flags = [(f.cycle, f.code) for f in env.model.flags]
    if case == "source_at_resume":
        if flags != [(flag, ref.SRC_FORCED), (flag + RESUME_EARLIEST, ref.SRC_FETCH)]:
            env.fail(f"rollback sources {flags}, expected the forced one and a fetch mismatch in {flag + 42}")
        resumes = plan.cycles(lambda v: v["inputs"].rs_resume, start=flag)
        if resumes[0] == flag + RESUME_EARLIEST:
            env.fail(f"resume in cycle {resumes[0]}, the cycle of a rollback source")
        check_restore_timing(env, plan, flag + RESUME_EARLIEST)
        return
    if flags != [(flag, ref.SRC_FORCED)]:
        env.fail(f"rollback sources {flags}, expected one forced")
    dropped = [read for read in env.monitor.reads if read.r_cycle is not None and read.r_cycle > flag
               and read.cycle <= flag]
    if case == "dropped_read" and (not dropped or max(read.r_cycle for read in dropped) <= flag + 42):
        env.fail(f"no read was dropped after cycle {flag + 42}: the case was not reached")
    check_restore_timing(env, plan, flag)


@cocotb.test()
async def f16_store_response_order(dut):
    """A load from memory answered late, then a store: the store's response comes in the cycle
    after the load's, and a store behind it in the cycle after its own acceptance."""
    stores = [Request(DATA + 8, True, 0xF, 0x01020304), Request(DATA + 12, True, 0xF, 0x05060708)]
    steps = [Step(data=Request(DATA)), Step(data=stores[0]), Step(wait=True), Step(record=record(BOOT_ADDR)),
             Step(record=record(BOOT_ADDR + 4, store=True)), Step(data=stores[1]),
             Step(record=record(BOOT_ADDR + 8, store=True))]
    env = await scripted(dut, steps, 1060, latency=(6, 6))
    await settle(env, 2)
    no_sources(env)
    core = env.main.core
    accepted = [cycle for cycle, port, request in core.accepted]
    responses = [cycle for cycle, port, data, err in core.responses]
    expected = [None, max(accepted[1] + 1, responses[0] + 1), accepted[2] + 1]
    if responses[1:] != expected[1:]:
        env.fail(f"requests accepted in core cycles {accepted}, responses in {responses}, expected the stores' "
                 f"in {expected[1:]}")
    if responses[0] <= accepted[1] + 1:
        env.fail(f"the load answered in core cycle {responses[0]}: the case was not reached")
    if env.monitor.store_keys() != store_keys(stores):
        env.fail(f"AXI stores {env.monitor.store_keys()}")


# FINDING 9: THE SCRUB UNDER A RETIREMENT EVERY CYCLE

async def corrected_by(env, handles, deposit, cycles):
    """The first cycle after the deposit in which each word decodes without error, by index."""
    corrected = {}

    def watch(cycle):
        if cycle <= deposit:
            return
        for index, handle in enumerate(handles):
            if index not in corrected and ref.secded_decode(access.peek(handle), len(handle) - 7)[1] == "ok":
                corrected[index] = cycle
    env.edge_hooks.append(watch)
    await env.cycles(cycles)
    env.edge_hooks.remove(watch)
    return corrected


@cocotb.test()
async def f09_golden_scrub_bound(dut):
    """One bit flipped in each of x16 to x31 while an instruction retires in every cycle: every
    word is corrected within a round of 41 scrub reads and the write-back after it."""
    program = Program("scrub_bound")
    program.nops(8)
    for index in range(400):
        program.addi(10 + index % 6, 10 + (index + 5) % 6, index & 0x7FF)
    program.finish()
    env = await directed(dut, program, 1070, latency=(0, 0))
    plan = env.plan
    await env.running()
    await env.cycles(80)
    words = list(range(15, 31))
    deposit = env.cycle + 2
    draw = random.Random(env.seed)

    def flip():
        for word in words:
            access.flip(access.golden_word(dut, word), draw.randrange(access.GOLDEN_BITS))
    plan.at(deposit, flip)
    corrected = await corrected_by(env, [access.golden_word(dut, word) for word in words], deposit, 60)
    bound = deposit + 2 + 41
    late = {words[index]: cycle for index, cycle in corrected.items() if cycle > bound}
    missing = [words[index] for index in range(len(words)) if index not in corrected]
    retiring = len(plan.cycles(lambda v: v["driven"].rt_valid, start=deposit, end=bound))
    dut._log.info(f"golden words flipped for cycle {deposit}: corrected by {max(corrected.values(), default=None)}, "
                  f"{retiring} retirements in {bound - deposit + 1} cycles")
    if missing or late:
        env.fail(f"flipped for cycle {deposit}: words {missing} never corrected, words {late} corrected after "
                 f"cycle {bound}")
    if retiring < (bound - deposit) * 3 // 4:
        env.fail(f"{retiring} retirements in {bound - deposit + 1} cycles: the case was not reached")
    env.model.corrected(len(words))
    await finish(env)


@cocotb.test()
async def f09_stb_scrub_bound(dut):
    """One bit flipped in every word of a full store buffer: all 16 words are corrected within
    a round of 16 scrub reads and the write-back after it, each counted once."""
    program = Program("stb_scrub_bound")
    program.li(S0, DATA)
    program.li(T1, 0x01020304)
    program.nops(8)
    for index in range(10):
        program.store("sw", T1, S0, 4 * index)
    program.finish()
    env = await directed(dut, program, 1080, latency=(0, 0))
    plan = env.plan
    await env.running()
    env.ram.hold("aw")
    await env.until(lambda: len(env.model.entries) + len(env.model.committed) - len(env.monitor.stores) >= 8,
                    300, "a full store buffer")
    await env.cycles(4)
    deposit = env.cycle + 2
    draw = random.Random(env.seed)
    handles = [access.stb_data(dut, entry) for entry in range(8)] + [access.stb_addr(dut, entry) for entry in range(8)]

    def flip():
        for handle in handles:
            access.flip(handle, draw.randrange(len(handle)))
    plan.at(deposit, flip)
    corrected = await corrected_by(env, handles, deposit, 30)
    bound = deposit + 2 + 16
    late = {index: cycle for index, cycle in corrected.items() if cycle > bound}
    missing = [index for index in range(16) if index not in corrected]
    if missing or late:
        env.fail(f"flipped for cycle {deposit}: words {missing} (data words 0 to 7, then address words) never "
                 f"corrected, words {late} corrected after cycle {bound}")
    env.ram.hold("aw", False)
    env.model.corrected(16)
    await finish(env)


# FINDING 14: A HELD MINSTRET INCREMENT

MINSTRET_WORD = ref.GPR_WORDS + ref.CSR_ORDER.index(ref.CSR_MINSTRET)


@cocotb.test()
@cocotb.parametrize(next_cycle=("forced", "minstreth_write", "minstret_write"))
async def f14_held_minstret_increment(dut, next_cycle):
    """One bit of minstret flipped in the cycle of an addi's event, so the increment is held,
    with a forced source, or a csrw of minstreth or minstret, in the next cycle: the held
    increment is added first and never blocked, as the restore writes and the golden state show."""
    program = Program(f"minstret_{next_cycle}")
    program.li(T1, 0xFFFFFFFF - 30)
    program.csrw(CSR_MINSTRET, T1)
    program.li(T2, 0x77)
    program.li(S0, DATA)
    program.nops(20)
    before = program.addi(A1, 0, 1)
    if next_cycle == "minstreth_write":
        program.csrw(CSR_MINSTRETH, T2)
    elif next_cycle == "minstret_write":
        program.csrw(CSR_MINSTRET, T2)
    else:
        program.addi(A2, 0, 2)
    program.nops(4)
    program.csrr(A3, CSR_MINSTRET)
    program.csrr(14, CSR_MINSTRETH)
    program.store("sw", A3, S0, 0)
    program.store("sw", 14, S0, 4)
    program.finish()
    env = await directed(dut, program, 1090 + len(next_cycle), latency=(0, 0))
    plan = env.plan
    timed = []

    bit = random.Random(env.seed).randrange(access.GOLDEN_BITS)

    def flip():
        access.flip(access.golden_word(dut, MINSTRET_WORD), bit)

    def presented(cycle):
        event = cycle + LATENCY
        timed.append(event)
        plan.at(event, flip)
        if next_cycle == "forced":
            timed.append(plan.apb_write_ending(event, ref.REG_CTRL, 1))
    when_record(env, before, presented)
    await finish(env, skip=(ref.REG_CNT_CORRECTED, ref.REG_IRQ_STATUS))
    if not timed:
        env.fail("the addi's record was never presented")
    dut._log.info(f"minstret bit {bit} flipped for the addi's event in cycle {timed[0]}")
    events = {cycle for cycle, _ in env.model.retired}
    flags = [(flag.cycle, flag.code) for flag in env.model.flags]
    if next_cycle == "forced":
        if flags != [(timed[0] + 1, ref.SRC_FORCED)]:
            env.fail(f"rollback sources {flags}, expected the forced one in {timed[0] + 1}")
    else:
        no_sources(env)
        written = CSR_MINSTRETH if next_cycle == "minstreth_write" else CSR_MINSTRET
        following = [record for cycle, record in env.model.retired if cycle == timed[0] + 1]
        if timed[0] not in events or not following or following[0].rt_csr_addr != written:
            env.fail(f"no addi event in cycle {timed[0]} followed by the CSR write's event: the case was not reached")
    corrected = env.model.registers.values[ref.REG_CNT_CORRECTED]
    count = (await env.read(ref.REG_CNT_CORRECTED)).rdata
    if count != corrected + 1:
        env.fail(f"CNT_CORRECTED {count}, expected one correction")


# FINDING 15: THE SHADOW'S OUTPUTS IN ITS RESET

@cocotb.test()
async def f15_shadow_payloads_in_reset(dut):
    """Random payloads on every compared shadow output, valids low, while the shadow core is
    held in reset: no mismatch, and the boot and the program run as without them."""
    program, _ = straight_line("shadow_reset", (T0, S0, A1))
    draw = random.Random(seed_for(1100))
    driven = []
    names = ("ireq_addr", "dreq_addr", "dreq_we", "dreq_be", "dreq_wdata", "rt_pc", "rt_insn", "rt_npc", "rt_rd_we",
             "rt_rd_idx", "rt_rd_val", "rt_csr_we", "rt_csr_addr", "rt_csr_val", "rt_store", "rt_trap", "rt_cause",
             "rt_tval")

    async def garble(env):
        # after the testbench has driven the next cycle, for every cycle the shadow is in reset
        while True:
            await RisingEdge(dut.clk_i)
            await Timer(2, unit="ps")
            if not int(dut.shadow_rst_no.value):
                for name in names:
                    handle = getattr(dut, f"shadow_{name}_i")
                    handle.value = draw.getrandbits(len(handle))
                driven.append(env.cycle + 1)

    def prepare(env):
        program.load_into(env)
        attach(env)
        cocotb.start_soon(garble(env))
    env = await started(dut, None, seed=seed_for(1100), prepare=prepare, timing=Timing(load_ahead=0))
    await finish(env)
    no_sources(env)
    release = min(env.plan.trace)
    in_reset = [cycle - release for cycle in driven if cycle >= release]
    if in_reset != list(range(ref.DELAY)):
        env.fail(f"random shadow payloads driven in cycles {in_reset} after reset release, expected the "
                 f"{ref.DELAY} cycles of the shadow's reset")


# FINDING 6: THE I/O WINDOW ON THE CORE PORTS

IO_PORTS = ("io_en_o", "io_base_o", "io_mask_o")


def io_ports(dut, prefix):
    return tuple(int(getattr(dut, f"{prefix}_{name}").value) for name in IO_PORTS)


@cocotb.test()
async def f06_io_window_ports(dut):
    """IO_BASE, IO_MASK and CTRL.IO_EN written one after the other: each core port shows the new
    value from the cycle after the write's access phase, and the shadow's D cycles later."""
    program, _ = straight_line("io_ports", (T0, S0))
    env = await directed(dut, program, 1110, latency=(0, 0))
    seen = {}

    def sample(cycle):
        seen[cycle] = (io_ports(dut, "main"), io_ports(dut, "shadow"))
    env.edge_hooks.append(sample)
    await env.running()
    await env.cycles(10)
    writes = [(ref.REG_IO_BASE, 0x02100000), (ref.REG_IO_MASK, 0xFFFFF000), (ref.REG_CTRL, 2)]
    ends = []
    for addr, value in writes:
        ends.append((await env.write(addr, value)).end)
    await env.cycles(6)
    expected = {}
    state = [0, 0, 0]
    for cycle in sorted(seen):
        for (addr, value), end in zip(writes, ends):
            if cycle == end + 1:
                state[{ref.REG_CTRL: 0, ref.REG_IO_BASE: 1, ref.REG_IO_MASK: 2}[addr]] = \
                    (value >> 1) & 1 if addr == ref.REG_CTRL else value
        expected[cycle] = tuple(state)
    for cycle in sorted(seen):
        main, shadow = seen[cycle]
        if main != expected[cycle]:
            env.fail(f"cycle {cycle}: main core I/O window ports {main}, expected {expected[cycle]} (writes ended "
                     f"in {ends})")
        if cycle - ref.DELAY in seen and shadow != seen[cycle - ref.DELAY][0]:
            env.fail(f"cycle {cycle}: shadow core I/O window ports {shadow}, the main core's of cycle "
                     f"{cycle - ref.DELAY} were {seen[cycle - ref.DELAY][0]}")
    await finish(env)


class PortWindowCore(CoreModel):
    """The core model taking its I/O window from its own io_en_o, io_base_o and io_mask_o."""

    def __init__(self, env, **options):
        super().__init__(**options)
        self.env = env

    def cycle(self, inputs, driven=None):
        prefix = "main" if self is self.env.main.core else "shadow"
        enable, base, mask = io_ports(self.env.dut, prefix)
        self.set_io_window(base, mask, bool(enable))
        return super().cycle(inputs, driven)


class BlindCore(CoreModel):
    """The core model with no I/O window at all."""

    def in_io_window(self, addr):
        return False


@cocotb.test()
@cocotb.parametrize(core=("ports", "blind"))
async def f06_speculative_io_load(dut, core):
    """A load answered late with a bus error, followed by a load of the FIFO that the core would
    issue ahead: the core sees the window on its ports and keeps the FIFO load back, so the trap
    is taken and the FIFO is never read. A core that ignores its ports shows that the case is
    reached: its speculative FIFO load is performed."""
    bad = DATA + 0x200
    program = Program("speculative_io")
    program.li(T1, HANDLER)
    program.csrw(CSR_MTVEC, T1)
    program.li(A0, FIFO)
    program.li(S0, bad)
    program.nops(12)
    program.load("lw", A1, S0, 0)
    program.load("lw", A2, A0, 0)
    program.store("sw", A2, S0, 4)
    program.finish()
    program.at(HANDLER)
    program.li(S1, DATA)
    program.store("sw", S1, S1, 0)
    program.finish()
    holder = []

    def prepare(env):
        program.load_into(env)
        attach(env)
        env.ram.slverr.add(bad)
        holder.append(env)
    seed = seed_for(1120)
    timing = Timing(load_ahead=3)
    factory = (lambda: PortWindowCore(holder[0], seed=seed, timing=timing)) if core == "ports" else \
        (lambda: BlindCore(seed=seed, timing=timing))
    env = await started(dut, None, seed=seed, io=True, prepare=prepare, latency=(6, 6), core_factory=factory)
    await finish(env)
    if core == "blind":
        if len(env.ram.io.reads) != 1:
            env.fail(f"device reads {env.ram.io.reads}: the core without a window did not read the FIFO ahead")
        return
    device_reads_match(env)
    if env.ram.io.reads:
        env.fail(f"device reads {env.ram.io.reads} down the trapped path")


# FINDINGS 4 AND 10: PARITY OF THE WORDS OFFERED TO THE MAIN CORE

def response_slots(dut):
    return [access._path(dut, f"u_axi.u_data.g_slot[{slot}].rsp_q") for slot in range(4)]


@cocotb.test()
@cocotb.parametrize(source=("memory", "forwarded"))
async def f04_f10_offered_word_parity(dut, source):
    """A load of 5, from memory or forwarded from the store buffer in the cycle its lookup result
    arrives, with bit 0 of the register that holds the word flipped in the cycle it is offered.
    From memory the response register carries parity: both cores take 4, the path-parity source
    is flagged in that cycle, so the load's retirement never takes effect and it runs again. The
    forwarded word is held in the store buffer's lookup data register with its check bits and
    read through the decoder, so the core takes 5 and nothing is flagged."""
    program = Program(f"offered_{source}")
    program.li(S0, DATA)
    program.li(T1, 5)
    program.nops(12)
    if source == "forwarded":
        program.store("sw", T1, S0, 0)
    program.load("lw", A1, S0, 0)
    program.store("sw", A1, S0, 4)
    program.finish()
    program.words[DATA] = 5

    def prepare(env):
        program.load_into(env)
        attach(env)
    env = await started(dut, None, seed=seed_for(1130 + len(source)), prepare=prepare, timing=Timing(load_ahead=0),
                        latency=(0, 0))
    sources = planned_sources(env)
    done, ported = [], []

    def holder(cycle):
        if source == "forwarded":
            handle = access._path(dut, "u_stb.lu_word_q")
            if access.secded_decode(access.peek(handle), 32) != (5, "ok"):
                env.fail(f"cycle {cycle}: the forwarded word 5 is offered while u_stb.lu_word_q holds "
                         f"{access.peek(handle):#x}")
            return handle
        slots = [handle for handle in response_slots(dut) if access.peek(handle) & MASK32 == 5]
        if len(slots) != 1:
            env.fail(f"cycle {cycle}: {len(slots)} response registers hold the offered word 5: "
                     f"{[hex(access.peek(handle)) for handle in response_slots(dut)]}")
        return slots[0]

    def offered(cycle):
        # called just after the edge that starts cycle + 1, with its port values settled
        if done or not int(dut.main_drsp_valid_o.value) or int(dut.main_drsp_data_o.value) != 5:
            return
        handle = holder(cycle + 1)
        done.append(cycle + 1)
        if source == "memory":
            sources[cycle + 1] = ref.SRC_PARITY

        async def deposit():
            await FallingEdge(dut.clk_i)
            await Timer(1, unit="ps")
            access.flip(handle, 0)
            await Timer(1, unit="ps")
            ported.append(int(dut.main_drsp_data_o.value))
        cocotb.start_soon(deposit())
    env.drive_hooks.append(offered)
    await finish(env)
    flags = [(flag.cycle, flag.code) for flag in env.model.flags]
    expected = [(done[0], ref.SRC_PARITY)] if done and source == "memory" else []
    if not done or flags != expected:
        env.fail(f"{source} word upset in cycle {done[:1]}, rollback sources {flags}, expected {expected}")
    taken = env.plan.trace[done[0]]["inputs"].drsp_data
    if source == "memory" and taken != 4:
        env.fail(f"the main core took {taken} in cycle {done[0]}: the upset did not reach the port")
    if source == "forwarded" and (taken != 5 or ported != [5]):
        env.fail(f"cycle {done[0]}: the port showed {ported} after the upset of u_stb.lu_word_q and the main core "
                 f"took {taken}, expected 5 corrected on the way")


@cocotb.test()
async def f10_request_parity_on_ar(dut):
    """The request parity of a load flipped in all three copies of the AR payload in its first
    cycle on AR, as an upset before the vote would: a path-parity source, a rollback that drops
    the read, and the load performed again."""
    program = Program("request_parity")
    program.li(S0, DATA)
    program.nops(12)
    program.load("lw", A1, S0, 0)
    program.store("sw", A1, S0, 4)
    program.finish()

    def prepare(env):
        program.load_into(env)
        attach(env)
        env.ram.memory.write_word(DATA, 0x3C3C3C3C)
    env = await started(dut, None, seed=seed_for(1140), prepare=prepare, timing=Timing(load_ahead=0))
    program.words[DATA] = 0x3C3C3C3C
    sources = planned_sources(env)
    done = []

    def first_ar(cycle):
        if done or not int(dut.m_axi_arvalid.value) or int(dut.m_axi_arid.value) != 1:
            return
        if int(dut.m_axi_araddr.value) != DATA:
            return
        done.append(cycle + 1)
        # the microarchitecture registers the parity error, so the source is flagged a cycle later
        sources[cycle + 2] = ref.SRC_PARITY

        async def deposit():
            await FallingEdge(dut.clk_i)
            await Timer(1, unit="ps")
            for copy in range(3):
                access.flip(access.voted_copy(dut, "ar", copy), 34)
        cocotb.start_soon(deposit())
    # called just after the edge that starts a cycle, with that cycle's values settled
    env.drive_hooks.append(first_ar)
    await finish(env)
    flags = [(flag.cycle, flag.code) for flag in env.model.flags]
    if not done or flags != [(done[0] + 1, ref.SRC_PARITY)]:
        env.fail(f"AR payload upset in cycle {done[:1]}, rollback sources {flags}, expected path parity a cycle later")


# FINDING 4: ONE COPY OF THE VOTED READ PATH AND I/O WINDOW

READ_PATH = {
    "io_window": ("u_regs.u_io", "io_traffic"),
    "fetch_slots": ("u_axi.u_fetch.u_slots", "smc_fence"),
    "data_slots": ("u_axi.u_data.u_slots", "mem_widths"),
    "read_tracking": ("u_axi.u_track", "store_copy"),
    "lookup_result": ("u_stb.u_lookup", "mem_widths"),
    "compare_output": ("u_cmp.u_event", "store_copy"),
}


@cocotb.test()
@cocotb.parametrize(name=tuple(READ_PATH))
async def f04_voted_copy_upsets(dut, name):
    """One bit of one copy of a voted register of the read path, the I/O window or the compare
    output flipped every few dozen cycles through a program with forwarding, partial overlaps,
    fetches after stores or I/O reads: always outvoted, so no rollback, every store and device
    read once and the program's results."""
    from lks_case import case_path, steady
    path, program = READ_PATH[name]
    seed = seed_for(1150 + list(READ_PATH).index(name))

    def prepare(env):
        env.load(case_path(program))
        attach(env)
    env = await started(dut, None, seed=seed, io=program == "io_traffic", prepare=prepare, timing=steady(seed),
                        latency=(0, 3), pause_rate=0.2)
    await env.running()
    draw = random.Random(seed)
    flips = []

    def flip():
        copy = draw.randrange(3)
        handle = access._path(dut, f"{path}.g_copy[{copy}].copy_q")
        bit = draw.randrange(len(handle))
        access.flip(handle, bit)
        flips.append((env.cycle + 1, copy, bit))
    cycle = env.cycle
    for _ in range(12):
        cycle += draw.randint(20, 60)
        env.plan.at(cycle, flip)
    await finish(env)
    dut._log.info(f"{path}: upsets (cycle, copy, bit) {flips}")
    if len(flips) < 6:
        env.fail(f"only {len(flips)} upsets made before the program finished")
    no_sources(env)
    if program == "io_traffic":
        device_reads_match(env)


@cocotb.test()
@cocotb.parametrize(change=("clear", "set"))
async def f06_window_of_acceptance_cycle(dut, change):
    """CTRL.IO_EN cleared, or set, by a write whose access phase is the cycle in which a load of
    the FIFO is accepted: the load is classified with that cycle's values, so it waits for its
    data event as an I/O read, or goes to AR in the next cycle as a memory read. A first round
    of the same loop gives the cycles from the acceptance of the memory load before it, whose
    latency is fixed, to the FIFO load's acceptance."""
    program = Program(f"window_{change}")
    program.li(A0, FIFO)
    program.li(S0, DATA)
    program.li(15, 2)
    program.nops(12)
    loop = program.label("loop")
    program.nops(8)
    program.load("lw", 14, S0, 0x40)
    program.load("lw", A2, A0, 0)
    program.store("sw", A2, S0, 0)
    program.nops(6)
    program.addi(15, 15, -1)
    program.bne(15, 0, loop)
    program.finish()

    def prepare(env):
        program.load_into(env)
        attach(env)
    env = await started(dut, None, seed=seed_for(1160 + len(change)), prepare=prepare, timing=Timing(load_ahead=0),
                        latency=(0, 0))
    await env.write(ref.REG_IO_BASE, IO_WINDOW[0])
    await env.write(ref.REG_IO_MASK, IO_WINDOW[1])
    if change == "clear":
        await env.write(ref.REG_CTRL, 2)
    plan = env.plan
    markers, loads, predicted = [], [], []

    def hook(cycle):
        driven, inputs = env.main.driven, env.main.inputs
        if driven.dreq_valid and inputs.dreq_ready and driven.dreq_addr == DATA + 0x40:
            markers.append(cycle)
            if len(markers) == 2 and len(loads) == 1:
                predicted.append(cycle + loads[0] - markers[0])
                predicted.append(plan.apb_write_ending(predicted[0], ref.REG_CTRL, 0 if change == "clear" else 2))
        if driven.dreq_valid and inputs.dreq_ready and not driven.dreq_we and driven.dreq_addr == FIFO:
            loads.append(cycle)
        ports.append((cycle, int(dut.main_io_en_o.value)))
    ports = []
    env.edge_hooks.append(hook)
    await finish(env)
    device_reads_match(env)
    no_sources(env)
    offers = [read.cycle for read in env.monitor.reads if read.addr == FIFO]
    if len(predicted) == 2 and predicted[1].end != predicted[0]:
        env.fail(f"the write of CTRL ended in cycle {predicted[1].end}, planned for {predicted[0]}")
    if len(loads) != 2 or loads[1:] != predicted[:1]:
        env.fail(f"loads before the FIFO accepted in {markers}, FIFO loads in {loads}: the second was predicted for "
                 f"{predicted}, so the case was not reached")
    fifo_offers = [cycle for cycle, arid, addr in env.monitor.ar_offered
                   if cycle > loads[1] and arid == ID_DATA and addr == FIFO]
    if not fifo_offers:
        env.fail(f"FIFO load accepted in cycle {loads[1]} never offered on AR")
    first = fifo_offers[0]
    dut._log.info(f"main io_en_o around the second FIFO load: {[p for p in ports if abs(p[0] - loads[1]) <= 2]}")
    if change == "clear" and first < loads[1] + LATENCY + 1:
        env.fail(f"FIFO load accepted in cycle {loads[1]} with IO_EN still set, first on AR in {first}: not held "
                 f"for its data event")
    if change == "set" and first != loads[1] + 1:
        env.fail(f"FIFO load accepted in cycle {loads[1]} with IO_EN still clear, first on AR in {first}, expected "
                 f"{loads[1] + 1} as a memory read")
    dut._log.info(f"FIFO loads accepted in {loads}, AR handshakes {offers}, first FIFO read offered after the second "
                  f"in {first}")
