from dataclasses import dataclass, field

from dv.model.elf import load_elf
from dv.model.memory import SparseMemory

from .hart import CAUSE_FETCH_MISALIGNED, LISTED_CSRS, MASK32, Hart

# DEVICES
# The addresses are those of the reference simulator's virt machine, so the programs run
# unchanged on it and on the testbench.
FINISHER = 0x00100000
FINISH_PASS = 0x5555
FINISH_FAIL = 0x3333
CLINT_BASE = 0x02000000
CLINT_MSIP = CLINT_BASE
CLINT_MTIMECMP = CLINT_BASE + 0x4000
CLINT_MTIME = CLINT_BASE + 0xBFF8
CLINT_SIZE = 0x10000
BOOT_ADDR = 0x80000000
MAX_INSTRUCTIONS = 200000


class IsaError(Exception):
    pass


@dataclass
class Store:
    """A store as the core's data port presents it."""

    addr: int  # word address
    be: int
    data: int  # bytes at their lanes


@dataclass
class IsaResult:
    x: list
    csr: dict
    pc: int
    memory: SparseMemory
    stores: list = field(default_factory=list)
    records: list = field(default_factory=list)
    finished: bool = False
    exit_code: int = None
    timing_ranges: list = field(default_factory=list)  # (start, end) of results that depend on timing
    symbols: dict = field(default_factory=dict)


class IdealMemory:
    """Memory with no latency, the finisher and the software-interrupt and compare registers of
    a CLINT. The CLINT's mtime reads as the count of records so far, and mtimecmp raises no
    timer interrupt."""

    def __init__(self, memory=None):
        self.memory = memory if memory is not None else SparseMemory()
        self.msip = 0
        self.mtimecmp = 0
        self.time = 0
        self.finish = None

    def read_word(self, addr):
        addr &= ~3 & MASK32
        if CLINT_BASE <= addr < CLINT_BASE + CLINT_SIZE:
            if addr == CLINT_MSIP:
                return self.msip
            if addr in (CLINT_MTIMECMP, CLINT_MTIMECMP + 4):
                return (self.mtimecmp >> (8 * (addr - CLINT_MTIMECMP))) & MASK32
            if addr in (CLINT_MTIME, CLINT_MTIME + 4):
                return (self.time >> (8 * (addr - CLINT_MTIME))) & MASK32
            return 0
        return int.from_bytes(self.memory.read(addr, 4), "little")

    def write_word(self, addr, be, data):
        addr &= ~3 & MASK32
        old = self.read_word(addr)
        mask = sum(0xFF << (8 * lane) for lane in range(4) if be >> lane & 1)
        value = (old & ~mask) | (data & mask)
        if addr == FINISHER:
            self.finish = value
        elif addr == CLINT_MSIP:
            self.msip = value & 1
        elif addr in (CLINT_MTIMECMP, CLINT_MTIMECMP + 4):
            shift = 8 * (addr - CLINT_MTIMECMP)
            self.mtimecmp = (self.mtimecmp & ~(MASK32 << shift)) | (value << shift)
        elif not CLINT_BASE <= addr < CLINT_BASE + CLINT_SIZE:
            for lane in range(4):
                if be >> lane & 1:
                    self.memory.write(addr + lane, bytes([(data >> (8 * lane)) & 0xFF]))


def load_program(path):
    """Loads an ELF file into a fresh memory and returns (memory, image)."""
    memory = SparseMemory()
    image = load_elf(path, memory)
    return memory, image


def timing_ranges(symbols):
    start, end = symbols.get("__timing_start"), symbols.get("__timing_end")
    return [(start, end)] if start is not None and end is not None and end > start else []


def run_program(path, max_instructions=MAX_INSTRUCTIONS, lines=None, boot_addr=BOOT_ADDR, observer=None):
    """Runs a program with an ideal memory and no timing, from the reset state, until it writes
    the finisher. lines(n) may give the (external, timer, software) interrupt lines before record
    n; the software line is also raised by the CLINT's msip. observer(hart, record) is called
    after each record. Returns an IsaResult."""
    memory, image = load_program(path)
    ideal = IdealMemory(memory)
    hart = Hart(boot_addr)
    result = IsaResult(x=hart.x, csr=hart.csr, pc=hart.pc, memory=memory, symbols=image.symbols,
                       timing_ranges=timing_ranges(image.symbols))
    for count in range(max_instructions):
        ideal.time = count
        hart.mcycle = count
        external, timer, software = lines(count) if lines else (False, False, False)
        hart.set_lines(external, timer, software or ideal.msip)
        record = step(hart, ideal, result.stores)
        result.records.append(record)
        if observer:
            observer(hart, record)
        if ideal.finish is not None:
            result.finished = True
            result.exit_code = 0 if ideal.finish & 0xFFFF == FINISH_PASS else ideal.finish >> 16
            break
    result.x = list(hart.x)
    result.csr = {address: hart.csr[address] for address in LISTED_CSRS}
    result.pc = hart.pc
    return result


def step(hart, ideal, stores=None):
    """Executes one instruction, or takes an interrupt, on an ideal memory. Returns the record."""
    cause = hart.pending_interrupt()
    if cause is not None:
        return hart.take_trap(hart.pc, 0, cause, 0)
    if hart.pc & 3:
        return hart.take_trap(hart.pc, 0, CAUSE_FETCH_MISALIGNED, hart.pc)
    current = hart.begin(hart.pc, ideal.read_word(hart.pc))
    access = current.access
    data = 0
    if access is not None:
        if access.we:
            if stores is not None:
                stores.append(Store(access.word_addr, access.be, access.lane_data))
            ideal.write_word(access.word_addr, access.be, access.lane_data)
        else:
            data = ideal.read_word(access.word_addr)
    return hart.finish(current, data)
