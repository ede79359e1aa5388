from collections import deque
from dataclasses import dataclass, field, replace

DELAY = 2
COMPARE_LATENCY = DELAY + 2
MASK32 = 0xFFFFFFFF

# SOURCES AND CAUSES
SRC_FETCH = 1
SRC_DATA = 2
SRC_RETIRE = 3
SRC_STORE_ORDER = 4
SRC_PARITY = 5
SRC_FORCED = 6

FATAL_RETRY = 1
FATAL_GOLDEN = 2
FATAL_STB = 3
FATAL_IO_LOST = 4

STATE_RUN = 0
STATE_RESTORE = 1
STATE_FATAL = 2

# GOLDEN STATE LAYOUT
GPR_WORDS = 31
CSR_ORDER = (0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0xB02, 0xB82)
CSR_MSTATUS, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MINSTRET, \
    CSR_MINSTRETH = CSR_ORDER
MSTATUS_RESET = 0x00001800
GOLDEN_WORDS = 41
WORD_NPC = 40
RESTORE_WRITES = 40

# REGISTERS
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_RETRY_LIMIT = 0x00C
REG_IO_BASE = 0x010
REG_IO_MASK = 0x014
REG_IRQ_STATUS = 0x018
REG_IRQ_ENABLE = 0x01C
REG_CNT_FETCH = 0x020
REG_CNT_DATA = 0x024
REG_CNT_RETIRE = 0x028
REG_CNT_ROLLBACK = 0x02C
REG_CNT_CORRECTED = 0x030
REG_CNT_BUS_ERROR = 0x034
REG_MISMATCH_ADDR = 0x038
REG_MISMATCH_INFO = 0x03C
REG_BUS_ERROR_ADDR = 0x040
REG_BUS_ERROR_INFO = 0x044
REG_FATAL_INFO = 0x048

ID_VALUE = 0x4C4B5301
RETRY_LIMIT_RESET = 3
IRQ_ROLLBACK, IRQ_CORRECTED, IRQ_BUS_ERROR, IRQ_FATAL = (1, 2, 4, 8)

# name, access, reset value, writable bits
REGISTER_MAP = {
    REG_ID: ("ID", "RO", ID_VALUE, 0),
    REG_CTRL: ("CTRL", "RW", 0, 0x3),
    REG_STATUS: ("STATUS", "RO", None, 0),
    REG_RETRY_LIMIT: ("RETRY_LIMIT", "RW", RETRY_LIMIT_RESET, 0xF),
    REG_IO_BASE: ("IO_BASE", "RW", 0, 0xFFFFFFFC),
    REG_IO_MASK: ("IO_MASK", "RW", 0, 0xFFFFFFFC),
    REG_IRQ_STATUS: ("IRQ_STATUS", "W1C", 0, 0xF),
    REG_IRQ_ENABLE: ("IRQ_ENABLE", "RW", 0, 0xF),
    REG_CNT_FETCH: ("CNT_FETCH", "RW0", 0, MASK32),
    REG_CNT_DATA: ("CNT_DATA", "RW0", 0, MASK32),
    REG_CNT_RETIRE: ("CNT_RETIRE", "RW0", 0, MASK32),
    REG_CNT_ROLLBACK: ("CNT_ROLLBACK", "RW0", 0, MASK32),
    REG_CNT_CORRECTED: ("CNT_CORRECTED", "RW0", 0, MASK32),
    REG_CNT_BUS_ERROR: ("CNT_BUS_ERROR", "RW0", 0, MASK32),
    REG_MISMATCH_ADDR: ("MISMATCH_ADDR", "RO", 0, 0),
    REG_MISMATCH_INFO: ("MISMATCH_INFO", "RO", 0, 0),
    REG_BUS_ERROR_ADDR: ("BUS_ERROR_ADDR", "RO", 0, 0),
    REG_BUS_ERROR_INFO: ("BUS_ERROR_INFO", "RO", 0, 0),
    REG_FATAL_INFO: ("FATAL_INFO", "RO", 0, 0),
}
SOURCE_COUNTER = {SRC_FETCH: REG_CNT_FETCH, SRC_DATA: REG_CNT_DATA, SRC_RETIRE: REG_CNT_RETIRE,
                  SRC_STORE_ORDER: REG_CNT_RETIRE}


class ModelError(AssertionError):
    pass


# SECDED

def secded_encode(data, width):
    """Stored word of the extended Hamming code: data, then c5..c0, then the overall parity."""
    checks = 0
    position = 1
    for bit in range(width):
        position += 1
        while position & (position - 1) == 0:
            position += 1
        if data >> bit & 1:
            checks ^= position
    checks &= 0x3F
    word = (data & ((1 << width) - 1)) | checks << width
    overall = bin(word).count("1") & 1
    return word | overall << (width + 6)


def secded_decode(word, width):
    """(data, status) with status 'ok', 'corrected' or 'uncorrectable'."""
    data = word & ((1 << width) - 1)
    stored = word >> width & 0x3F
    overall = bin(word & ((1 << (width + 7)) - 1)).count("1") & 1
    syndrome = stored ^ (secded_encode(data, width) >> width & 0x3F)
    if syndrome == 0 and overall == 0:
        return data, "ok"
    if overall == 0:
        return data, "uncorrectable"
    if syndrome == 0 or syndrome & (syndrome - 1) == 0:
        return data, "corrected"
    position = 1
    for bit in range(width):
        position += 1
        while position & (position - 1) == 0:
            position += 1
        if position == syndrome:
            return data ^ (1 << bit), "corrected"
    return data, "uncorrectable"


# COMPARED OUTPUTS OF ONE CORE IN ONE CYCLE

@dataclass
class CoreOutputs:
    ireq_valid: int = 0
    ireq_addr: int = 0
    dreq_valid: int = 0
    dreq_addr: int = 0
    dreq_we: int = 0
    dreq_be: int = 0
    dreq_wdata: int = 0
    rt_valid: int = 0
    rt_pc: int = 0
    rt_insn: int = 0
    rt_npc: int = 0
    rt_rd_we: int = 0
    rt_rd_idx: int = 0
    rt_rd_val: int = 0
    rt_csr_we: int = 0
    rt_csr_addr: int = 0
    rt_csr_val: int = 0
    rt_store: int = 0
    rt_trap: int = 0
    rt_cause: int = 0
    rt_tval: int = 0

    def fetch_key(self):
        return (self.ireq_valid, self.ireq_addr if self.ireq_valid else None)

    def data_key(self):
        if not self.dreq_valid:
            return (0,)
        return (1, self.dreq_addr, self.dreq_we, self.dreq_be, self.dreq_wdata if self.dreq_we else None)

    def retire_key(self):
        if not self.rt_valid:
            return (0,)
        return (1, self.rt_pc, self.rt_insn, self.rt_npc, self.rt_rd_we, self.rt_csr_we, self.rt_store,
                self.rt_trap,
                (self.rt_rd_idx, self.rt_rd_val) if self.rt_rd_we else None,
                (self.rt_csr_addr, self.rt_csr_val) if self.rt_csr_we else None,
                (self.rt_cause, self.rt_tval) if self.rt_trap else None)

    def differing_groups(self, other):
        groups = []
        if self.fetch_key() != other.fetch_key():
            groups.append(SRC_FETCH)
        if self.data_key() != other.data_key():
            groups.append(SRC_DATA)
        if self.retire_key() != other.retire_key():
            groups.append(SRC_RETIRE)
        return groups


@dataclass
class StoreEntry:
    addr: int                      # byte address of the word
    be: int
    data: int
    accepted: int
    confirmed: int = None
    committed: int = None

    def key(self):
        return (self.addr & ~3 & MASK32, self.be, self.data & self.lane_mask())

    def lane_mask(self):
        return sum(0xFF << (8 * lane) for lane in range(4) if self.be >> lane & 1)


@dataclass
class Flag:
    cycle: int
    code: int
    addr: int
    fatal: int = None              # fatal cause raised instead of a rollback
    sources: tuple = ()


@dataclass
class Golden:
    gprs: list = field(default_factory=lambda: [0] * 32)
    csrs: dict = field(default_factory=lambda: {csr: 0 for csr in CSR_ORDER})
    npc: int = 0

    @classmethod
    def reset(cls, boot_addr):
        golden = cls()
        golden.csrs[CSR_MSTATUS] = MSTATUS_RESET
        golden.npc = boot_addr & MASK32
        return golden

    def copy(self):
        return Golden(list(self.gprs), dict(self.csrs), self.npc)

    def words(self):
        """The 41 golden words in test-access order."""
        return self.gprs[1:] + [self.csrs[csr] for csr in CSR_ORDER] + [self.npc]

    def restore_writes(self):
        """(is_csr, address, value) in the order of the restore sequence."""
        writes = [(0, index, self.gprs[index]) for index in range(1, 32)]
        writes += [(1, csr, self.csrs[csr]) for csr in CSR_ORDER]
        return writes

    def retire(self, record):
        if record.rt_rd_we and record.rt_rd_idx:
            self.gprs[record.rt_rd_idx] = record.rt_rd_val & MASK32
        counted = not record.rt_trap
        if record.rt_csr_we:
            if record.rt_csr_addr in self.csrs:
                self.csrs[record.rt_csr_addr] = record.rt_csr_val & MASK32
            if record.rt_csr_addr in (CSR_MINSTRET, CSR_MINSTRETH):
                counted = False
        if record.rt_trap:
            self.csrs[CSR_MEPC] = record.rt_pc & MASK32
            self.csrs[CSR_MCAUSE] = record.rt_cause & MASK32
            self.csrs[CSR_MTVAL] = record.rt_tval & MASK32
        if counted:
            count = (self.csrs[CSR_MINSTRETH] << 32 | self.csrs[CSR_MINSTRET]) + 1
            self.csrs[CSR_MINSTRET] = count & MASK32
            self.csrs[CSR_MINSTRETH] = count >> 32 & MASK32
        self.npc = record.rt_npc & MASK32


class Registers:
    """APB register file as software sees it."""

    def __init__(self):
        self.values = {addr: (reset or 0) for addr, (_, _, reset, _) in REGISTER_MAP.items()}
        self.lost = set()              # counters written in this cycle: their event is lost

    def count(self, addr):
        if addr in self.lost:
            return
        self.values[addr] = min(self.values[addr] + 1, MASK32)

    def raise_irq(self, bit):
        self.values[REG_IRQ_STATUS] |= bit

    def write(self, addr, data):
        """Effect of an APB write; returns PSLVERR. Strobes other than 4'b1111 are the caller's."""
        if addr not in REGISTER_MAP:
            return True
        _, access, _, bits = REGISTER_MAP[addr]
        if access == "RW":
            self.values[addr] = data & bits
        elif access == "W1C":
            self.values[addr] &= ~data & MASK32
        elif access == "RW0":
            self.values[addr] = 0
            self.lost.add(addr)
        return False


class LockstepModel:
    """Transaction-level reference of the controller, stepped once per clock cycle.

    Each step takes the compared outputs that both cores present in that cycle and the
    main core's handshakes, and it predicts the rollback sources, the golden state, the
    store-buffer entries and the order in which committed stores must reach AXI, and
    the registers.
    """

    def __init__(self, boot_addr=0, retry_limit=RETRY_LIMIT_RESET):
        self.boot_addr = boot_addr & MASK32
        self.golden = Golden.reset(boot_addr)
        self.registers = Registers()
        self.registers.values[REG_RETRY_LIMIT] = retry_limit & 0xF
        self.cycle = None
        self.main_history = {}         # cycle -> (outputs, fetch accepted, data accepted)
        self.entries = deque()         # uncommitted store entries, oldest first
        self.committed = []            # every committed store, in commit order
        self.retired = []              # every equal retirement event: (cycle, record)
        self.flags = []
        self.last_flag = None
        self.retry = 0
        self.running = False
        self.run_from = None
        self.state = STATE_RESTORE
        self.fatal = None
        self.fatal_cycle = None
        self.io_open_since = None
        self.force_at = None
        self.restore_source = self.golden.copy()
        self.compares = deque()        # (event cycle, main cycle, main side, shadow outputs)
        self.observer = None           # observer(cycle, record, golden) after each equal retirement

    # CONFIGURATION

    @property
    def io_enabled(self):
        return bool(self.registers.values[REG_CTRL] & 2)

    def in_io_window(self, addr):
        mask = self.registers.values[REG_IO_MASK]
        return self.io_enabled and (addr & mask) == (self.registers.values[REG_IO_BASE] & mask)

    @property
    def retry_limit(self):
        return self.registers.values[REG_RETRY_LIMIT] & 0xF

    # INPUTS FROM THE TESTBENCH, BEFORE THE STEP OF THEIR CYCLE

    def apb_write(self, cycle, addr, data, strobe=0xF):
        """An APB write whose access phase ends in this cycle, before its step; returns PSLVERR."""
        if addr not in REGISTER_MAP or strobe != 0xF:
            return True
        if addr == REG_CTRL and data & 1 and self.running and self.fatal is None:
            self.force_at = cycle + 1
        self.registers.write(addr, data)
        self.registers.values[REG_CTRL] &= ~1
        return False

    def resumed(self, cycle):
        """rs_resume_o was high to the main core in this cycle: ports run from the next."""
        self.running = True
        self.run_from = cycle + 1
        self.state = STATE_RUN

    def bus_error(self, addr, resp):
        self.registers.values[REG_BUS_ERROR_ADDR] = addr & MASK32
        self.registers.values[REG_BUS_ERROR_INFO] = resp & 3
        self.registers.count(REG_CNT_BUS_ERROR)
        self.registers.raise_irq(IRQ_BUS_ERROR)

    def corrected(self, count=1):
        for _ in range(count):
            self.registers.count(REG_CNT_CORRECTED)
        self.registers.raise_irq(IRQ_CORRECTED)

    def io_read_accepted(self):
        """An I/O read's AR transfer was accepted in the cycle about to be stepped."""
        self.io_open_since = self.cycle

    def raise_fatal(self, cause, cycle):
        """A fatal cause found inside the controller (an uncorrectable word)."""
        if self.fatal is None:
            self._fatal(cause, cycle)

    # STEP

    def step(self, cycle, main, shadow, fetch_accepted=False, data_accepted=False, io_read=False):
        """One clock cycle: main and shadow are CoreOutputs presented in this cycle."""
        self.cycle = cycle
        if io_read:
            self.io_read_accepted()
        if self.fatal is not None:
            self.registers.lost.clear()
            return

        self.main_history[cycle] = (replace(main), bool(fetch_accepted), bool(data_accepted))
        self.main_history.pop(cycle - DELAY - 3, None)

        # compare of the main core's cycle c - D with the shadow's cycle c, an event at c + 2
        older = self.main_history.get(cycle - DELAY)
        if older is not None:
            self.compares.append((cycle + 2, cycle - DELAY, older, replace(shadow)))

        # a store accepted while running is a pending entry at once
        if data_accepted and main.dreq_valid and main.dreq_we:
            if not self.running:
                raise ModelError(f"cycle {cycle}: store accepted while the controller is not running")
            self.entries.append(StoreEntry(main.dreq_addr, main.dreq_be, main.dreq_wdata, cycle))

        self._events(cycle)
        self.registers.lost.clear()

    def _events(self, cycle):
        event = None
        while self.compares and self.compares[0][0] <= cycle:
            due, origin, (main, fetch_accepted, data_accepted), shadow = self.compares.popleft()
            if due == cycle:
                event = (origin, main, fetch_accepted, data_accepted, shadow)

        sources = []
        live = event is not None and (self.last_flag is None or self.last_flag < event[0])
        if live:
            origin, main, fetch_accepted, data_accepted, shadow = event
            groups = main.differing_groups(shadow)
            for group in groups:
                address = {SRC_FETCH: main.ireq_addr, SRC_DATA: main.dreq_addr,
                           SRC_RETIRE: main.rt_pc}[group]
                sources.append((group, address))
            if not groups and main.rt_valid and main.rt_store:
                confirmed_now = data_accepted and main.dreq_valid and main.dreq_we
                entry = self.entries[0] if self.entries else None
                if entry is None or not (entry.confirmed is not None
                                         or (confirmed_now and entry.accepted == origin)):
                    sources.append((SRC_STORE_ORDER, main.rt_pc))
        if self.force_at == cycle:
            sources.append((SRC_FORCED, self.golden.npc))
        if self.force_at is not None and self.force_at <= cycle:
            self.force_at = None

        if sources:
            self._flag(cycle, sorted(sources))
            return
        if not live:
            return

        # events of the current epoch take effect
        origin, main, fetch_accepted, data_accepted, shadow = event
        if data_accepted and main.dreq_valid and main.dreq_we:
            for entry in self.entries:
                if entry.accepted == origin:
                    entry.confirmed = cycle
        if main.rt_valid:
            if main.rt_store:
                entry = self.entries.popleft()
                entry.committed = cycle
                self.committed.append(entry)
            self.golden.retire(main)
            self.retired.append((cycle, main))
            if self.observer is not None:
                self.observer(cycle, main, self.golden)
            self.retry = 0
            if self.io_open_since is not None and self.io_open_since < cycle:
                self.io_open_since = None

    def _flag(self, cycle, sources):
        code, addr = sources[0]
        self.last_flag = cycle
        flag = Flag(cycle, code, addr, sources=tuple(s for s, _ in sources))
        self.flags.append(flag)
        values = self.registers.values
        values[REG_MISMATCH_ADDR] = addr & MASK32
        values[REG_MISMATCH_INFO] = code
        if code in SOURCE_COUNTER:
            self.registers.count(SOURCE_COUNTER[code])
        if self.io_open_since is not None:
            flag.fatal = FATAL_IO_LOST
        elif self.retry >= self.retry_limit:
            flag.fatal = FATAL_RETRY
        if flag.fatal is not None:
            self._fatal(flag.fatal, cycle)
            return
        self.retry += 1
        self.registers.count(REG_CNT_ROLLBACK)
        self.registers.raise_irq(IRQ_ROLLBACK)
        self.entries.clear()
        self.running = False
        self.state = STATE_RESTORE
        self.restore_source = self.golden.copy()

    def _fatal(self, cause, cycle):
        self.fatal = cause
        self.fatal_cycle = cycle
        self.running = False
        self.state = STATE_FATAL
        self.registers.values[REG_FATAL_INFO] = cause
        self.registers.raise_irq(IRQ_FATAL)

    # PREDICTIONS

    def rollbacks(self):
        return [flag for flag in self.flags if flag.fatal is None]

    def expected_restore(self):
        """The restore writes and resume pc that the last rollback or the boot must show."""
        return self.restore_source.restore_writes(), self.restore_source.npc

    def committed_stores(self):
        return [entry.key() for entry in self.committed]

    def status(self, unfreed=0):
        """STATUS with the committed entries not yet freed by their B response given by the caller."""
        used = len(self.entries) + unfreed
        return self.state | (self.retry & 0xF) << 4 | used << 8

    def register(self, addr):
        """Expected read value; STATUS counts only uncommitted entries, the caller adds the rest."""
        if addr == REG_STATUS:
            return self.status()
        return self.registers.values[addr]

    def irq(self):
        values = self.registers.values
        return int(bool(values[REG_IRQ_STATUS] & values[REG_IRQ_ENABLE]))
