import random
from collections import deque
from dataclasses import dataclass, fields, replace

from .hart import CAUSE_FETCH_FAULT, CAUSE_FETCH_MISALIGNED, LISTED_CSRS, MASK32, Access, Hart, sext

MAX_OUTSTANDING = 4


class ProtocolError(Exception):
    """The controller broke the core contract (a response with nothing outstanding, a restore
    write outside restart, and the like)."""


@dataclass
class CoreInputs:
    """The controller's outputs to one core in one cycle (port names without prefix and suffix)."""

    ireq_ready: bool = False
    irsp_valid: bool = False
    irsp_data: int = 0
    irsp_err: bool = False
    dreq_ready: bool = False
    drsp_valid: bool = False
    drsp_data: int = 0
    drsp_err: bool = False
    irq_external: bool = False
    irq_timer: bool = False
    irq_software: bool = False
    rs_restart: bool = False
    rs_wr_valid: bool = False
    rs_wr_csr: bool = False
    rs_wr_addr: int = 0
    rs_wr_data: int = 0
    rs_resume: bool = False
    rs_pc: int = 0


@dataclass
class CoreOutputs:
    """The core's outputs in one cycle (port names without prefix and suffix)."""

    ireq_valid: bool = False
    ireq_addr: int = 0
    dreq_valid: bool = False
    dreq_addr: int = 0
    dreq_we: bool = False
    dreq_be: int = 0
    dreq_wdata: int = 0
    rt_valid: bool = False
    rt_pc: int = 0
    rt_insn: int = 0
    rt_npc: int = 0
    rt_rd_we: bool = False
    rt_rd_idx: int = 0
    rt_rd_val: int = 0
    rt_csr_we: bool = False
    rt_csr_addr: int = 0
    rt_csr_val: int = 0
    rt_store: bool = False
    rt_trap: bool = False
    rt_cause: int = 0
    rt_tval: int = 0

    def gated(self, restart):
        """The outputs as driven: every valid low while rs_restart_o is high."""
        if not restart:
            return self
        return replace(self, ireq_valid=False, dreq_valid=False, rt_valid=False)

    def as_dict(self):
        return {field.name: getattr(self, field.name) for field in fields(self)}


OUTPUT_FIELDS = tuple(field.name for field in fields(CoreOutputs))


@dataclass
class ArchState:
    x: list
    csr: dict
    pc: int


@dataclass
class Timing:
    """Timing knobs. With a seed, fetch_depth is drawn once and the stalls per instruction."""

    fetch_depth: int = MAX_OUTSTANDING  # fetches outstanding or buffered ahead of execution
    stall_rate: float = 0.0  # chance of extra cycles before an instruction retires
    max_stall: int = 3
    load_rate: float = 0.0  # chance of extra cycles between a load response and its retirement
    max_load_delay: int = 2
    load_ahead: int = MAX_OUTSTANDING - 1  # loads issued behind a load that waits for its data

    @classmethod
    def from_seed(cls, seed):
        draw = random.Random(f"timing-{seed}")
        return cls(fetch_depth=draw.randint(1, MAX_OUTSTANDING), stall_rate=draw.choice((0.0, 0.1, 0.3)),
                   max_stall=draw.randint(1, 4), load_rate=draw.choice((0.0, 0.3, 0.7)),
                   max_load_delay=draw.randint(1, 3), load_ahead=draw.randint(0, MAX_OUTSTANDING - 1))


class _Fetch:
    def __init__(self, addr, stream):
        self.addr = addr
        self.stream = stream


class _Slot:
    """A data request from presentation to response."""

    def __init__(self, access):
        self.access = access
        self.wanted = access is not None and not access.we  # a load whose data is still used
        self.accepted = False
        self.result = None  # (data, err) of a load


class CoreModel:
    """A cycle-level RV32IM machine-mode core that meets the core contract of the lockstep
    controller.

    The model is a pure function of the inputs passed to cycle() and of its seed, so two
    instances fed the same inputs, one of them D cycles later, give the same outputs D cycles
    apart. The stall draws are reseeded at every resume from the seed, the resume pc and the
    restored minstret, so two instances that differ before a restart agree after the same
    restore. Execution is in order, one instruction at a time, with up to fetch_depth sequential
    fetches ahead of it. A load or store is issued when every older instruction has retired.
    While a load waits for its data, up to load_ahead of the loads that follow it in the fetch
    buffer are issued speculatively, except I/O loads. A store is issued only for an instruction
    that will retire, which then retires in the cycle after its request is accepted or later.

    Cycle 0 is the first cycle after the core's reset is released. Out of reset the core waits
    for a restart and resume (the boot restore). Call cycle() once per rising edge with the
    controller's outputs of the cycle that ends at that edge. It returns the core's outputs for
    the next cycle, before the rs_restart_o gating (see CoreOutputs.gated)."""

    def __init__(self, seed=None, timing=None, io_base=0, io_mask=0, io_enable=False):
        self.hart = Hart()
        self.timing = timing or (Timing.from_seed(seed) if seed is not None else Timing())
        self.seed = seed
        self._draw = random.Random(f"stalls-{seed}")
        self.io_base = io_base
        self.io_mask = io_mask
        self.io_enable = io_enable
        self.cycle_number = 0
        self._out = CoreOutputs()
        self._flips = []  # (cycle, target, bit)
        self._corruptions = []  # (cycle, field, mask)
        self._pc_flip = 0
        self._parted = False  # upset since the last restart, so the responses may be the other copy's
        self._idle()

    # STATE
    def _idle(self):
        self._running = False
        self._fetches = deque()  # accepted, response not yet taken
        self._buffer = deque()  # (addr, word, err) taken, not yet executed
        self._stream = 0  # fetches of an older stream are dropped when they return
        self._fetch_pc = 0  # next address to request in the current stream
        self._ireq = None  # _Fetch presented and not yet accepted
        self._io_fetch = False  # the next instruction was fetched from the I/O window
        self._data = deque()  # accepted _Slots awaiting their response
        self._requests = deque()  # _Slots not yet accepted, the first one presented
        self._presented = None  # the _Slot presented in the current cycle
        self._head = None  # _Slot of the current instruction
        self._ahead = deque()  # (pc, word, _Slot) of loads issued ahead, in program order
        self._step = None
        self._wait = 0
        self._record = None  # record to present in the next cycle

    def set_io_window(self, base, mask, enable):
        """Changes the I/O window that the core keeps its speculative requests out of. The shadow
        instance must get the same change D cycles later, or the two stop being copies."""
        self.io_base = base
        self.io_mask = mask
        self.io_enable = enable

    def in_io_window(self, addr):
        return self.io_enable and (addr & self.io_mask & ~3) == (self.io_base & self.io_mask & ~3)

    def arch_state(self):
        """The architectural state as the next instruction would see it: x0 to x31, the listed
        CSRs and the pc of the next instruction."""
        return ArchState(x=list(self.hart.x), csr={address: self.hart.csr[address] for address in LISTED_CSRS},
                         pc=self.hart.pc ^ self._pc_flip)

    @property
    def outputs(self):
        """The outputs of the current cycle (the last ones returned by cycle())."""
        return self._out

    # FAULT HOOKS
    def flip_gpr(self, index, bit, at_cycle=None):
        """Flips bit of x[index] at the edge that ends cycle at_cycle (at once if None)."""
        self._schedule_flip(index, bit, at_cycle)

    def flip_pc(self, bit, at_cycle=None):
        """Flips bit of the pc of the next instruction to start, as flip_gpr."""
        self._schedule_flip("pc", bit, at_cycle)

    def corrupt_output(self, name, mask, at_cycle):
        """XORs mask into the output field name (a CoreOutputs field, a bool for a valid) in cycle
        at_cycle only. The model's own state is unchanged, and handshakes follow what was driven."""
        if name not in OUTPUT_FIELDS:
            raise ValueError(f"no output {name}")
        self._corruptions.append((at_cycle, name, mask))

    def _schedule_flip(self, target, bit, at_cycle):
        if at_cycle is None:
            self._apply_flip(target, bit)
        else:
            self._flips.append((at_cycle, target, bit))

    def _apply_flip(self, target, bit):
        self._parted = True
        if target == "pc":
            self._pc_flip ^= 1 << bit
        elif target:
            self.hart.x[target] ^= 1 << bit

    # CYCLE
    def cycle(self, inputs, driven=None):
        """Takes the controller's outputs of the current cycle and returns the core's outputs for
        the next one. driven gives the outputs actually driven in the current cycle when the
        testbench changed them, so that handshakes follow the port."""
        current = self.cycle_number
        if driven is not None:
            self._out = driven
        for flip in [flip for flip in self._flips if flip[0] == current]:
            self._apply_flip(flip[1], flip[2])
            self._flips.remove(flip)
        self.hart.set_lines(inputs.irq_external, inputs.irq_timer, inputs.irq_software)

        if inputs.rs_restart:
            self._restart(inputs)
        else:
            if inputs.rs_wr_valid or inputs.rs_resume:
                raise ProtocolError(f"cycle {current}: restore write or resume without restart")
            if self._running:
                self._handshakes(inputs)
                self._responses(inputs)
                self._execute()
                self._issue_ahead()
                self._issue_fetch()
            elif inputs.irsp_valid or inputs.drsp_valid:
                raise ProtocolError(f"cycle {current}: response while the core waits for resume")

        self.cycle_number += 1
        self._out = self._drive()
        return self._out

    def _restart(self, inputs):
        if inputs.irsp_valid or inputs.drsp_valid:
            raise ProtocolError(f"cycle {self.cycle_number}: response during restart")
        self._idle()
        self._pc_flip = 0
        self._parted = False
        if inputs.rs_wr_valid:
            self.hart.restore(inputs.rs_wr_csr, inputs.rs_wr_addr, inputs.rs_wr_data)
        if inputs.rs_resume:
            self._running = True
            self.hart.pc = inputs.rs_pc & MASK32
            self._reseed()
            self._fetch_pc = (self.hart.pc + 4) & MASK32
            self._ireq = _Fetch(self.hart.pc, self._stream)
            self._io_fetch = self.in_io_window(self.hart.pc)

    def _reseed(self):
        # The stall draws restart at every resume from what the restore sets, so a core that was
        # upset draws the same stalls as its copy after the rollback.
        self._draw = random.Random(f"stalls-{self.seed}-{self.hart.pc:08x}-{self.hart.minstret:016x}")

    def _handshakes(self, inputs):
        out = self._out
        if out.ireq_valid and inputs.ireq_ready:
            fetch = self._ireq
            if fetch is None or out.ireq_addr != fetch.addr:
                fetch = _Fetch(out.ireq_addr, -1)  # raised or changed by an output corruption
            self._fetches.append(fetch)
            self._ireq = None
        if out.dreq_valid and inputs.dreq_ready:
            if self._presented is None:
                self._data.append(_Slot(None))  # raised by an output corruption
            else:
                self._presented.accepted = True
                self._data.append(self._requests.popleft())

    def _responses(self, inputs):
        if inputs.irsp_valid:
            if not self._fetches and not self._parted:
                raise ProtocolError(f"cycle {self.cycle_number}: fetch response with none outstanding")
            fetch = self._fetches.popleft() if self._fetches else None
            if fetch is not None and fetch.stream == self._stream:
                self._buffer.append((fetch.addr, inputs.irsp_data & MASK32, bool(inputs.irsp_err)))
        if inputs.drsp_valid:
            # an upset copy may be sent the responses of requests that only the other copy made
            if not self._data and not self._parted:
                raise ProtocolError(f"cycle {self.cycle_number}: data response with none outstanding")
            slot = self._data.popleft() if self._data else _Slot(None)
            if slot.wanted:
                slot.result = (inputs.drsp_data & MASK32, bool(inputs.drsp_err))
                if slot is self._head and self.timing.load_rate and self._draw.random() < self.timing.load_rate:
                    self._wait += self._draw.randint(1, self.timing.max_load_delay)

    def _flush(self, pc):
        self._stream += 1
        self._buffer.clear()
        self._fetch_pc = pc
        self._drop_ahead()

    def _drop_ahead(self):
        for _, _, slot in self._ahead:
            slot.wanted = False
        self._ahead.clear()
        # a presented request stays until accepted
        self._requests = deque(slot for slot in self._requests if slot.wanted or slot is self._presented)

    def _stream_head(self):
        """The address that the fetch stream delivers next."""
        if self._buffer:
            return self._buffer[0][0]
        for fetch in self._fetches:
            if fetch.stream == self._stream:
                return fetch.addr
        if self._ireq is not None and self._ireq.stream == self._stream:
            return self._ireq.addr
        return self._fetch_pc

    def _execute(self):
        step = self._step
        if step is None:
            self._start()
            return
        if self._wait:
            self._wait -= 1
            return
        slot = self._head
        if slot is not None and (not slot.accepted or (not slot.access.we and slot.result is None)):
            return
        data, err = slot.result if slot is not None and slot.result else (0, False)
        self._complete(self.hart.finish(step, data, err))

    def _start(self):
        hart = self.hart
        hart.pc ^= self._pc_flip
        self._pc_flip = 0
        hart.mcycle = self.cycle_number + 1
        # an instruction fetched from the I/O window must retire, so it goes before any interrupt
        cause = None if self._io_fetch else hart.pending_interrupt()
        if cause is not None:
            pc = hart.pc
            self._complete(hart.take_trap(pc, 0, cause, 0))
            return
        if hart.pc & 3:
            self._complete(hart.take_trap(hart.pc, 0, CAUSE_FETCH_MISALIGNED, hart.pc))
            return
        if self._stream_head() != hart.pc:
            self._flush(hart.pc)
        if not self._buffer:
            return
        addr, word, err = self._buffer.popleft()
        self._io_fetch = False
        if err:
            self._complete(hart.take_trap(addr, 0, CAUSE_FETCH_FAULT, addr))
            return
        step = hart.begin(addr, word)
        self._step = step
        self._head = None
        if self._ahead:
            ahead_pc, ahead_word, slot = self._ahead.popleft()
            access = step.access
            if ahead_pc == addr and ahead_word == word and access is not None and not access.we \
                    and (slot.access.word_addr, slot.access.be) == (access.word_addr, access.be):
                self._head = slot
            else:
                slot.wanted = False
                self._drop_ahead()
        if self.timing.stall_rate and self._draw.random() < self.timing.stall_rate:
            self._wait = self._draw.randint(1, self.timing.max_stall)
        if step.access is not None and self._head is None:
            self._head = _Slot(step.access)
            self._requests.append(self._head)
        if step.record is not None and step.record.trap or step.access is None:
            self._execute()

    def _complete(self, record):
        self._record = record
        self._step = None
        self._head = None
        self._wait = 0
        if record.npc != record.pc + 4 or record.trap or (record.insn & 0x707F) == 0x100F:
            self._flush(self.hart.pc)

    def _issue_ahead(self):
        """Issues the next load of the fetch buffer while the current load waits, if its base
        register is written by none of the loads before it."""
        step = self._step
        if step is None or step.access is None or step.access.we or len(self._ahead) >= self.timing.load_ahead:
            return
        if len(self._ahead) >= len(self._buffer):
            return
        written = {(step.insn >> 7) & 31} | {(word >> 7) & 31 for _, word, _ in self._ahead}
        addr, word, err = self._buffer[len(self._ahead)]
        funct3 = (word >> 12) & 7
        base = (word >> 15) & 31
        if err or word & 0x7F != 0x03 or funct3 not in (0, 1, 2, 4, 5) or (base and base in written):
            return
        size = 1 << (funct3 & 3)
        address = (self.hart.x[base] + sext(word >> 20, 12)) & MASK32
        if address & (size - 1) or self.in_io_window(address):
            return
        slot = _Slot(Access(address, False, size, load_signed=funct3 < 4))
        self._ahead.append((addr, word, slot))
        self._requests.append(slot)

    def _issue_fetch(self):
        if self._ireq is not None:
            return
        ahead = sum(fetch.stream == self._stream for fetch in self._fetches) + len(self._buffer)
        if len(self._fetches) >= MAX_OUTSTANDING or ahead >= self.timing.fetch_depth:
            return
        addr = self._fetch_pc
        if self.in_io_window(addr) and (ahead or self._step is not None or self._record is not None
                                        or addr != self.hart.pc):
            return
        self._ireq = _Fetch(addr, self._stream)
        self._fetch_pc = (addr + 4) & MASK32
        self._io_fetch = self.in_io_window(addr)

    def _drive(self):
        out = CoreOutputs()
        if self._ireq is not None:
            out.ireq_valid = True
            out.ireq_addr = self._ireq.addr
        self._presented = None
        if self._requests and len(self._data) < MAX_OUTSTANDING:
            self._presented = self._requests[0]
            access = self._presented.access
            out.dreq_valid = True
            out.dreq_addr = access.word_addr
            out.dreq_we = access.we
            out.dreq_be = access.be
            out.dreq_wdata = access.lane_data if access.we else 0
        record = self._record
        if record is not None:
            out.rt_valid = True
            out.rt_pc = record.pc
            out.rt_insn = record.insn
            out.rt_npc = record.npc
            out.rt_rd_we = record.rd_we
            out.rt_rd_idx = record.rd_idx
            out.rt_rd_val = record.rd_val
            out.rt_csr_we = record.csr_we
            out.rt_csr_addr = record.csr_addr
            out.rt_csr_val = record.csr_val
            out.rt_store = record.store
            out.rt_trap = record.trap
            out.rt_cause = record.cause
            out.rt_tval = record.tval
            self._record = None
        for corruption in [c for c in self._corruptions if c[0] == self.cycle_number]:
            value = getattr(out, corruption[1])
            setattr(out, corruption[1], (not value) if isinstance(value, bool) else value ^ corruption[2])
            self._parted = True
            self._corruptions.remove(corruption)
        return out
