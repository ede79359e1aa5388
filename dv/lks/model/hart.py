from dataclasses import dataclass

MASK32 = 0xFFFFFFFF

# CSR ADDRESSES
MSTATUS = 0x300
MISA = 0x301
MIE = 0x304
MTVEC = 0x305
MSTATUSH = 0x310
MSCRATCH = 0x340
MEPC = 0x341
MCAUSE = 0x342
MTVAL = 0x343
MIP = 0x344
MCYCLE = 0xB00
MINSTRET = 0xB02
MCYCLEH = 0xB80
MINSTRETH = 0xB82
MVENDORID = 0xF11
MARCHID = 0xF12
MIMPID = 0xF13
MHARTID = 0xF14

# restore order of the listed CSRs
LISTED_CSRS = (MSTATUS, MIE, MTVEC, MSCRATCH, MEPC, MCAUSE, MTVAL, MINSTRET, MINSTRETH)

MSTATUS_MIE = 1 << 3
MSTATUS_MPIE = 1 << 7
MSTATUS_MPP = 3 << 11
MSTATUS_RESET = MSTATUS_MPP
MIE_MASK = 0x888
MISA_VALUE = 0x40001100

# CAUSES
CAUSE_FETCH_MISALIGNED = 0
CAUSE_FETCH_FAULT = 1
CAUSE_ILLEGAL = 2
CAUSE_BREAKPOINT = 3
CAUSE_LOAD_MISALIGNED = 4
CAUSE_LOAD_FAULT = 5
CAUSE_STORE_MISALIGNED = 6
CAUSE_ECALL_M = 11
INTERRUPT = 1 << 31
IRQ_SOFTWARE = 3
IRQ_TIMER = 7
IRQ_EXTERNAL = 11

# highest priority first
IRQ_PRIORITY = (IRQ_EXTERNAL, IRQ_SOFTWARE, IRQ_TIMER)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def signed(value):
    return sext(value, 32)


@dataclass
class Record:
    """One retirement record, with the fields of the rt_* ports."""

    pc: int
    insn: int
    npc: int
    rd_we: bool = False
    rd_idx: int = 0
    rd_val: int = 0
    csr_we: bool = False
    csr_addr: int = 0
    csr_val: int = 0
    store: bool = False
    trap: bool = False
    cause: int = 0
    tval: int = 0


@dataclass
class Access:
    """The data request of a load or store, as the core presents it on its data port."""

    addr: int  # the byte address of the instruction
    we: bool
    size: int
    load_signed: bool = False
    wdata: int = 0  # register value before lane placement

    @property
    def word_addr(self):
        return self.addr & ~3 & MASK32

    @property
    def be(self):
        return ((1 << self.size) - 1) << (self.addr & 3)

    @property
    def lane_data(self):
        shift = 8 * (self.addr & 3)
        return ((self.wdata & ((1 << (8 * self.size)) - 1)) << shift) & MASK32

    def extract(self, word):
        value = (word >> (8 * (self.addr & 3))) & ((1 << (8 * self.size)) - 1)
        return sext(value, 8 * self.size) & MASK32 if self.load_signed else value


class Step:
    """An instruction between decode and retirement."""

    def __init__(self, pc, insn):
        self.pc = pc
        self.insn = insn
        self.access = None
        self.record = None  # set at decode unless the instruction waits for a load
        self.trap = None  # (cause, tval) of an exception found at decode


class Hart:
    """The architectural state of an RV32IM machine-mode hart and the semantics of its instructions.

    An instruction is split in two so that a timed core can put its data request in between:
    begin() decodes and executes all but a load's writeback, finish() takes the load data and
    commits the retirement. Neither touches memory."""

    def __init__(self, pc=0):
        self.x = [0] * 32
        self.pc = pc & MASK32
        self.csr = {address: 0 for address in LISTED_CSRS}
        self.csr[MSTATUS] = MSTATUS_RESET
        self.mip = 0
        self.mcycle = 0

    # STATE ACCESS
    @property
    def minstret(self):
        return (self.csr[MINSTRETH] << 32) | self.csr[MINSTRET]

    @minstret.setter
    def minstret(self, value):
        self.csr[MINSTRET] = value & MASK32
        self.csr[MINSTRETH] = (value >> 32) & MASK32

    def set_lines(self, external, timer, software):
        self.mip = ((bool(external) << IRQ_EXTERNAL) | (bool(timer) << IRQ_TIMER)
                    | (bool(software) << IRQ_SOFTWARE))

    def restore(self, is_csr, address, value):
        """A restore write: a GPR (index in bits 4:0) or a listed CSR, written as is."""
        value &= MASK32
        if not is_csr:
            index = address & 31
            if index:
                self.x[index] = value
        elif address in LISTED_CSRS:
            self.csr[address] = self._legal(address, value)

    def read_csr(self, address):
        if address in LISTED_CSRS:
            return self.csr[address]
        return {MIP: self.mip, MISA: MISA_VALUE, MCYCLE: self.mcycle & MASK32,
                MCYCLEH: (self.mcycle >> 32) & MASK32}.get(address, 0)

    @staticmethod
    def _legal(address, value):
        if address == MSTATUS:
            return (value & (MSTATUS_MIE | MSTATUS_MPIE)) | MSTATUS_MPP
        if address == MIE:
            return value & MIE_MASK
        if address == MTVEC:
            return value & ~2 & MASK32  # direct or vectored
        if address == MEPC:
            return value & ~3 & MASK32
        return value & MASK32

    # INTERRUPTS
    def pending_interrupt(self):
        """The cause of the interrupt to take at this boundary, or None."""
        if not self.csr[MSTATUS] & MSTATUS_MIE:
            return None
        enabled = self.mip & self.csr[MIE]
        for bit in IRQ_PRIORITY:
            if enabled >> bit & 1:
                return INTERRUPT | bit
        return None

    def take_trap(self, pc, insn, cause, tval):
        """Enters the handler and returns the trap record."""
        status = self.csr[MSTATUS]
        status = (status & ~(MSTATUS_MIE | MSTATUS_MPIE)) | ((status & MSTATUS_MIE) << 4) | MSTATUS_MPP
        self.csr[MSTATUS] = status
        self.csr[MEPC] = pc & ~3 & MASK32
        self.csr[MCAUSE] = cause & MASK32
        self.csr[MTVAL] = tval & MASK32
        base = self.csr[MTVEC] & ~3 & MASK32
        vectored = self.csr[MTVEC] & 1 and cause & INTERRUPT
        self.pc = (base + 4 * (cause & 0x7FFFFFFF)) & MASK32 if vectored else base
        return Record(pc=pc, insn=insn, npc=self.pc, csr_we=True, csr_addr=MSTATUS, csr_val=status,
                      trap=True, cause=cause & MASK32, tval=tval & MASK32)

    # EXECUTION
    def begin(self, pc, insn):
        """Decodes and executes the instruction at pc without changing the state. The record is
        complete unless the instruction is a load or traps; finish() commits it."""
        step = Step(pc, insn)
        step.record = self._execute(step)
        return step

    def finish(self, step, data=0, err=False):
        """Completes the instruction: a load takes its response word. Returns the record and
        commits it (pc, GPR, CSR, minstret)."""
        if step.trap is not None:
            return self.take_trap(step.pc, step.insn, *step.trap)
        record = step.record
        if record is None:
            access = step.access
            if err:
                return self.take_trap(step.pc, step.insn, CAUSE_LOAD_FAULT, access.addr)
            rd = (step.insn >> 7) & 31
            record = Record(pc=step.pc, insn=step.insn, npc=(step.pc + 4) & MASK32)
            self._set_rd(record, rd, access.extract(data))
        if record.trap:
            return record
        if record.rd_we:
            self.x[record.rd_idx] = record.rd_val
        if record.csr_we:
            self.csr[record.csr_addr] = record.csr_val
        if not (record.csr_we and record.csr_addr in (MINSTRET, MINSTRETH)):
            self.minstret = self.minstret + 1
        self.pc = record.npc
        return record

    def _set_rd(self, record, rd, value):
        if rd:
            record.rd_we = True
            record.rd_idx = rd
            record.rd_val = value & MASK32

    def _trap(self, step, cause, tval):
        step.access = None
        step.trap = (cause, tval & MASK32)
        return Record(pc=step.pc, insn=step.insn, npc=step.pc, trap=True, cause=cause, tval=tval & MASK32)

    def _execute(self, step):
        insn, pc = step.insn, step.pc
        opcode = insn & 0x7F
        rd = (insn >> 7) & 31
        funct3 = (insn >> 12) & 7
        rs1 = (insn >> 15) & 31
        rs2 = (insn >> 20) & 31
        funct7 = insn >> 25
        a = self.x[rs1]
        b = self.x[rs2]
        imm_i = sext(insn >> 20, 12)
        imm_s = sext(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
        imm_b = sext(((insn >> 31) << 12) | (((insn >> 7) & 1) << 11) | (((insn >> 25) & 0x3F) << 5)
                     | (((insn >> 8) & 0xF) << 1), 13)
        imm_j = sext(((insn >> 31) << 20) | (((insn >> 12) & 0xFF) << 12) | (((insn >> 20) & 1) << 11)
                     | (((insn >> 21) & 0x3FF) << 1), 21)
        record = Record(pc=pc, insn=insn, npc=(pc + 4) & MASK32)
        illegal = None

        if opcode == 0x37:  # lui
            self._set_rd(record, rd, insn & 0xFFFFF000)
        elif opcode == 0x17:  # auipc
            self._set_rd(record, rd, pc + (insn & 0xFFFFF000))
        elif opcode == 0x6F:  # jal
            target = (pc + imm_j) & MASK32
            if target & 3:
                return self._trap(step, CAUSE_FETCH_MISALIGNED, target)
            self._set_rd(record, rd, pc + 4)
            record.npc = target
        elif opcode == 0x67 and funct3 == 0:  # jalr
            target = (a + imm_i) & ~1 & MASK32
            if target & 3:
                return self._trap(step, CAUSE_FETCH_MISALIGNED, target)
            self._set_rd(record, rd, pc + 4)
            record.npc = target
        elif opcode == 0x63 and funct3 not in (2, 3):  # branches
            taken = {0: a == b, 1: a != b, 4: signed(a) < signed(b), 5: signed(a) >= signed(b),
                     6: a < b, 7: a >= b}[funct3]
            if taken:
                target = (pc + imm_b) & MASK32
                if target & 3:
                    return self._trap(step, CAUSE_FETCH_MISALIGNED, target)
                record.npc = target
        elif opcode == 0x03 and funct3 in (0, 1, 2, 4, 5):  # loads
            size = 1 << (funct3 & 3)
            address = (a + imm_i) & MASK32
            if address & (size - 1):
                return self._trap(step, CAUSE_LOAD_MISALIGNED, address)
            step.access = Access(address, False, size, load_signed=funct3 < 4)
            return None
        elif opcode == 0x23 and funct3 in (0, 1, 2):  # stores
            size = 1 << funct3
            address = (a + imm_s) & MASK32
            if address & (size - 1):
                return self._trap(step, CAUSE_STORE_MISALIGNED, address)
            step.access = Access(address, True, size, wdata=b)
            record.store = True
        elif opcode == 0x13:  # register-immediate
            shamt = rs2
            if funct3 == 1 and funct7 == 0:
                value = a << shamt
            elif funct3 == 5 and funct7 == 0:
                value = a >> shamt
            elif funct3 == 5 and funct7 == 0x20:
                value = signed(a) >> shamt
            elif funct3 in (1, 5):
                illegal = True
                value = 0
            else:
                value = self._alu(funct3, False, a, imm_i & MASK32)
            if not illegal:
                self._set_rd(record, rd, value)
        elif opcode == 0x33 and funct7 in (0, 0x20) and (funct7 == 0 or funct3 in (0, 5)):
            self._set_rd(record, rd, self._alu(funct3, funct7 == 0x20, a, b))
        elif opcode == 0x33 and funct7 == 1:
            self._set_rd(record, rd, self._muldiv(funct3, a, b))
        elif opcode == 0x0F and funct3 in (0, 1):  # fence, fence.i
            pass
        elif opcode == 0x73:
            return self._system(step, record, rd, funct3, rs1, a)
        else:
            illegal = True
        if illegal:
            return self._trap(step, CAUSE_ILLEGAL, insn)
        return record

    @staticmethod
    def _alu(funct3, alternate, a, b):
        if funct3 == 0:
            return (a - b if alternate else a + b) & MASK32
        if funct3 == 1:
            return (a << (b & 31)) & MASK32
        if funct3 == 2:
            return int(signed(a) < signed(b))
        if funct3 == 3:
            return int(a < b)
        if funct3 == 4:
            return a ^ b
        if funct3 == 5:
            return (signed(a) >> (b & 31) if alternate else a >> (b & 31)) & MASK32
        if funct3 == 6:
            return a | b
        return a & b

    @staticmethod
    def _muldiv(funct3, a, b):
        sa, sb = signed(a), signed(b)
        if funct3 == 0:
            return (a * b) & MASK32
        if funct3 == 1:
            return ((sa * sb) >> 32) & MASK32
        if funct3 == 2:
            return ((sa * b) >> 32) & MASK32
        if funct3 == 3:
            return ((a * b) >> 32) & MASK32
        if funct3 == 4:  # div
            if b == 0:
                return MASK32
            if sa == -(1 << 31) and sb == -1:
                return a
            quotient = abs(sa) // abs(sb)
            return (quotient if (sa < 0) == (sb < 0) else -quotient) & MASK32
        if funct3 == 5:  # divu
            return MASK32 if b == 0 else a // b
        if funct3 == 6:  # rem
            if b == 0:
                return a
            if sa == -(1 << 31) and sb == -1:
                return 0
            remainder = abs(sa) % abs(sb)
            return (-remainder if sa < 0 else remainder) & MASK32
        return a if b == 0 else a % b

    def _system(self, step, record, rd, funct3, rs1, a):
        insn = step.insn
        if funct3 == 0:
            if insn == 0x00000073:
                return self._trap(step, CAUSE_ECALL_M, 0)
            if insn == 0x00100073:
                return self._trap(step, CAUSE_BREAKPOINT, step.pc)
            if insn == 0x30200073:  # mret
                status = self.csr[MSTATUS]
                status = (status & ~MSTATUS_MIE) | ((status & MSTATUS_MPIE) >> 4) | MSTATUS_MPIE
                record.csr_we = True
                record.csr_addr = MSTATUS
                record.csr_val = status | MSTATUS_MPP
                record.npc = self.csr[MEPC]
                return record
            if insn == 0x10500073:  # wfi, as a no-op
                return record
            return self._trap(step, CAUSE_ILLEGAL, insn)
        if funct3 == 4:
            return self._trap(step, CAUSE_ILLEGAL, insn)

        address = insn >> 20
        operand = rs1 if funct3 & 4 else a
        kind = funct3 & 3
        writes = kind == 1 or rs1 != 0
        if writes and address >> 10 == 3:
            return self._trap(step, CAUSE_ILLEGAL, insn)
        old = self.read_csr(address)
        if kind == 1:
            new = operand
        elif kind == 2:
            new = old | operand
        else:
            new = old & ~operand
        self._set_rd(record, rd, old)
        if writes and address in LISTED_CSRS:
            record.csr_we = True
            record.csr_addr = address
            record.csr_val = self._legal(address, new)
        return record
