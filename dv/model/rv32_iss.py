from .rvv_model import is_vector_instruction, writes_rd

MASK32 = 0xFFFFFFFF
SYSCALL_WRITE = 64
SYSCALL_EXIT = 93


class VecRequest:
    def __init__(self, insn, rs1_value, rs2_value, rd):
        self.insn = insn
        self.rs1_value = rs1_value
        self.rs2_value = rs2_value
        self.rd = rd

    def __repr__(self):
        return (f"VecRequest(insn=0x{self.insn:08x}, rs1=0x{self.rs1_value:08x}, "
                f"rs2=0x{self.rs2_value:08x}, rd={self.rd})")


class VectorTrap(Exception):
    def __init__(self, resp):
        super().__init__(f"vector trap: {resp!r}")
        self.resp = resp


class ScalarError(Exception):
    pass


def _signed(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def _sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Rv32Iss:
    def __init__(self, mem, entry, sp=None):
        self.mem = mem
        self.pc = entry & MASK32
        self.x = [0] * 32
        if sp is not None:
            self.x[2] = sp & MASK32
        self.halted = False
        self.exit_code = None
        self.retired = 0
        self.pending = None
        self.output = bytearray()  # bytes written to stdout and stderr

    def _write(self, rd, value):
        if rd:
            self.x[rd] = value & MASK32

    def _load(self, address, size, signed):
        value = int.from_bytes(self.mem.read(address & MASK32, size), "little")
        return _sext(value, size * 8) & MASK32 if signed else value

    def step(self):
        """Executes one instruction, or returns a VecRequest for a vector one."""
        if self.halted:
            raise ScalarError("step after exit")
        if self.pending is not None:
            raise ScalarError(f"step while {self.pending!r} is outstanding")
        insn = int.from_bytes(self.mem.read(self.pc, 4), "little")
        rs1 = (insn >> 15) & 31
        rs2 = (insn >> 20) & 31
        if is_vector_instruction(insn):
            self.pending = VecRequest(insn, self.x[rs1], self.x[rs2], (insn >> 7) & 31)
            return self.pending
        self._execute(insn)
        self.retired += 1
        return None

    def complete(self, req, resp):
        if req is not self.pending:
            raise ScalarError(f"{req!r} is not the outstanding request")
        if resp.trap:
            raise VectorTrap(resp)
        if writes_rd(req.insn):
            self._write(req.rd, resp.data)
        self.pending = None
        self.pc = (self.pc + 4) & MASK32
        self.retired += 1

    def _execute(self, insn):
        x = self.x
        opcode = insn & 0x7F
        rd = (insn >> 7) & 31
        funct3 = (insn >> 12) & 7
        rs1 = (insn >> 15) & 31
        rs2 = (insn >> 20) & 31
        funct7 = insn >> 25
        imm_i = _sext(insn >> 20, 12)
        imm_s = _sext(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
        imm_b = _sext(((insn >> 31) << 12) | (((insn >> 7) & 1) << 11)
                      | (((insn >> 25) & 0x3F) << 5) | (((insn >> 8) & 0xF) << 1), 13)
        imm_j = _sext(((insn >> 31) << 20) | (((insn >> 12) & 0xFF) << 12)
                      | (((insn >> 20) & 1) << 11) | (((insn >> 21) & 0x3FF) << 1), 21)
        next_pc = (self.pc + 4) & MASK32
        a, b = x[rs1], x[rs2]

        if opcode == 0x37:
            self._write(rd, insn & 0xFFFFF000)
        elif opcode == 0x17:
            self._write(rd, self.pc + (insn & 0xFFFFF000))
        elif opcode == 0x6F:
            self._write(rd, next_pc)
            next_pc = (self.pc + imm_j) & MASK32
        elif opcode == 0x67 and funct3 == 0:
            target = (a + imm_i) & ~1 & MASK32
            self._write(rd, next_pc)
            next_pc = target
        elif opcode == 0x63:
            taken = {
                0: a == b, 1: a != b,
                4: _signed(a) < _signed(b), 5: _signed(a) >= _signed(b),
                6: a < b, 7: a >= b,
            }.get(funct3)
            if taken is None:
                raise ScalarError(f"unknown branch 0x{insn:08x} at 0x{self.pc:08x}")
            if taken:
                next_pc = (self.pc + imm_b) & MASK32
        elif opcode == 0x03:
            sizes = {0: (1, True), 1: (2, True), 2: (4, False), 4: (1, False), 5: (2, False)}
            if funct3 not in sizes:
                raise ScalarError(f"unknown load 0x{insn:08x} at 0x{self.pc:08x}")
            size, signed = sizes[funct3]
            self._write(rd, self._load(a + imm_i, size, signed))
        elif opcode == 0x23:
            if funct3 > 2:
                raise ScalarError(f"unknown store 0x{insn:08x} at 0x{self.pc:08x}")
            size = 1 << funct3
            self.mem.write((a + imm_s) & MASK32, (b & ((1 << (8 * size)) - 1)).to_bytes(size, "little"))
        elif opcode == 0x13:
            shamt = rs2
            if funct3 == 0:
                result = a + imm_i
            elif funct3 == 2:
                result = int(_signed(a) < imm_i)
            elif funct3 == 3:
                result = int(a < (imm_i & MASK32))
            elif funct3 == 4:
                result = a ^ imm_i
            elif funct3 == 6:
                result = a | imm_i
            elif funct3 == 7:
                result = a & imm_i
            elif funct3 == 1 and funct7 == 0:
                result = a << shamt
            elif funct3 == 5 and funct7 == 0:
                result = a >> shamt
            elif funct3 == 5 and funct7 == 0x20:
                result = _signed(a) >> shamt
            else:
                raise ScalarError(f"unknown op-imm 0x{insn:08x} at 0x{self.pc:08x}")
            self._write(rd, result)
        elif opcode == 0x33 and funct7 in (0, 0x20):
            shift = b & 31
            result = {
                (0, 0): lambda: a + b, (0, 0x20): lambda: a - b,
                (1, 0): lambda: a << shift,
                (2, 0): lambda: int(_signed(a) < _signed(b)),
                (3, 0): lambda: int(a < b),
                (4, 0): lambda: a ^ b,
                (5, 0): lambda: a >> shift, (5, 0x20): lambda: _signed(a) >> shift,
                (6, 0): lambda: a | b, (7, 0): lambda: a & b,
            }.get((funct3, funct7))
            if result is None:
                raise ScalarError(f"unknown op 0x{insn:08x} at 0x{self.pc:08x}")
            self._write(rd, result())
        elif opcode == 0x33 and funct7 == 1:
            self._write(rd, self._muldiv(funct3, a, b))
        elif opcode == 0x0F and funct3 in (0, 1):
            pass
        elif insn == 0x00000073:
            if x[17] == SYSCALL_EXIT:
                self.halted = True
                self.exit_code = x[10]
            elif x[17] == SYSCALL_WRITE and x[10] in (1, 2):
                self.output += self.mem.read(x[11], x[12])
                self._write(10, x[12])
            else:
                raise ScalarError(f"unsupported ecall {x[17]} at 0x{self.pc:08x}")
        else:
            raise ScalarError(f"unknown instruction 0x{insn:08x} at 0x{self.pc:08x}")
        self.pc = next_pc

    @staticmethod
    def _muldiv(funct3, a, b):
        sa, sb = _signed(a), _signed(b)
        if funct3 == 0:
            return a * b
        if funct3 == 1:
            return (sa * sb) >> 32
        if funct3 == 2:
            return (sa * b) >> 32
        if funct3 == 3:
            return (a * b) >> 32
        if funct3 == 4:
            if b == 0:
                return MASK32
            if sa == -(1 << 31) and sb == -1:
                return a
            quotient = abs(sa) // abs(sb)
            return -quotient if (sa < 0) != (sb < 0) else quotient
        if funct3 == 5:
            return MASK32 if b == 0 else a // b
        if funct3 == 6:
            if b == 0:
                return a
            if sa == -(1 << 31) and sb == -1:
                return 0
            remainder = abs(sa) % abs(sb)
            return -remainder if sa < 0 else remainder
        return a if b == 0 else a % b
