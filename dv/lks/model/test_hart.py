import pytest

from .hart import (INTERRUPT, LISTED_CSRS, MASK32, MCAUSE, MCYCLE, MEPC, MIE, MINSTRET, MINSTRETH,
                   MISA, MSCRATCH, MSTATUS, MTVAL, MTVEC, Hart)

# ENCODERS


def r_type(funct7, rs2, rs1, funct3, rd, opcode=0x33):
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def i_type(imm, rs1, funct3, rd, opcode=0x13):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def s_type(imm, rs2, rs1, funct3):
    return (((imm >> 5) & 0x7F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((imm & 31) << 7) | 0x23


def b_type(imm, rs2, rs1, funct3):
    return ((((imm >> 12) & 1) << 31) | (((imm >> 5) & 0x3F) << 25) | (rs2 << 20) | (rs1 << 15)
            | (funct3 << 12) | (((imm >> 1) & 0xF) << 8) | (((imm >> 11) & 1) << 7) | 0x63)


def csr_op(funct3, rd, rs1, address):
    return (address << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | 0x73


CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI = 1, 2, 3, 5, 6, 7
ECALL, EBREAK, MRET = 0x00000073, 0x00100073, 0x30200073
MUL, MULH, MULHSU, MULHU, DIV, DIVU, REM, REMU = range(8)
PC = 0x80000100

# HELPERS


def execute(insn, registers=None, data=0, hart=None):
    hart = hart or Hart(PC)
    for index, value in (registers or {}).items():
        hart.x[index] = value & MASK32
    step = hart.begin(hart.pc, insn)
    return hart, step, hart.finish(step, data)


def result(insn, a=0, b=0):
    _, _, record = execute(insn, {1: a, 2: b})
    assert record.rd_we and record.rd_idx == 3 and not record.trap
    return record.rd_val

# DIVIDE AND MULTIPLY


@pytest.mark.parametrize("funct3, a, b, expected", [
    (DIV, 7, 0, MASK32),
    (DIVU, 7, 0, MASK32),
    (REM, 7, 0, 7),
    (REMU, 7, 0, 7),
    (REM, -7, 0, -7 & MASK32),
    (DIV, 0x80000000, -1, 0x80000000),
    (REM, 0x80000000, -1, 0),
    (DIVU, 0x80000000, -1, 0),
    (REMU, 0x80000000, -1, 0x80000000),
    (DIV, -7, 2, -3 & MASK32),
    (REM, -7, 2, -1 & MASK32),
    (DIV, 7, -2, -3 & MASK32),
    (REM, 7, -2, 1),
    (DIVU, -7, 2, 0x7FFFFFFC),
    (REMU, -7, 2, 1),
])
def test_divide_corners(funct3, a, b, expected):
    assert result(r_type(1, 2, 1, funct3, 3), a, b) == expected


@pytest.mark.parametrize("funct3, a, b, expected", [
    (MUL, 0xFFFFFFFF, 0xFFFFFFFF, 1),
    (MULH, 0xFFFFFFFF, 0xFFFFFFFF, 0),
    (MULHU, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFE),
    (MULHSU, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF),
    (MULH, 0x80000000, 0x80000000, 0x40000000),
    (MULHSU, 0x80000000, 2, 0xFFFFFFFF),
    (MULHU, 0x80000000, 2, 1),
])
def test_multiply_high_halves(funct3, a, b, expected):
    assert result(r_type(1, 2, 1, funct3, 3), a, b) == expected

# SHIFTS AND COMPARES


@pytest.mark.parametrize("insn, a, b, expected", [
    (r_type(0, 2, 1, 1, 3), 1, 33, 2),  # sll uses rs2[4:0]
    (r_type(0, 2, 1, 5, 3), 0x80000000, 31, 1),
    (r_type(0x20, 2, 1, 5, 3), 0x80000000, 31, MASK32),
    (r_type(0x20, 2, 1, 5, 3), 0x80000000, 32, 0x80000000),
    (i_type(31, 1, 1, 3), 1, 0, 0x80000000),
    (i_type(0x400 | 4, 1, 5, 3), 0xF0000000, 0, 0xFF000000),  # srai
    (i_type(4, 1, 5, 3), 0xF0000000, 0, 0x0F000000),
    (r_type(0, 2, 1, 2, 3), -1, 0, 1),  # slt
    (r_type(0, 2, 1, 3, 3), -1, 0, 0),  # sltu
    (i_type(-1, 1, 3, 3), 5, 0, 1),  # sltiu compares with 0xffffffff
    (i_type(-2048, 1, 0, 3), 0, 0, 0xFFFFF800),
])
def test_shifts_and_compares(insn, a, b, expected):
    assert result(insn, a, b) == expected


def test_shift_immediate_with_reserved_bit_is_illegal():
    _, _, record = execute(i_type(0x200 | 1, 1, 1, 3))
    assert record.trap and record.cause == 2 and record.tval == i_type(0x200 | 1, 1, 1, 3)

# LOADS AND STORES


@pytest.mark.parametrize("funct3, offset, word, expected", [
    (0, 0, 0x000000FF, 0xFFFFFFFF),
    (4, 0, 0x000000FF, 0x000000FF),
    (0, 3, 0x80000000, 0xFFFFFF80),
    (4, 3, 0x80000000, 0x00000080),
    (1, 2, 0x80000000, 0xFFFF8000),
    (5, 2, 0x80000000, 0x00008000),
    (1, 0, 0x00007FFF, 0x00007FFF),
    (2, 0, 0x89ABCDEF, 0x89ABCDEF),
])
def test_load_sign_extension_and_lanes(funct3, offset, word, expected):
    hart, step, record = execute(i_type(offset, 1, funct3, 3, opcode=0x03), {1: 0x1000}, data=word)
    assert step.access.word_addr == 0x1000 and not step.access.we
    assert step.access.be == ((1 << (1 << (funct3 & 3))) - 1) << offset
    assert record.rd_val == expected and not record.store


@pytest.mark.parametrize("funct3, offset, be, data", [
    (0, 1, 0b0010, 0x0000EF00),
    (0, 3, 0b1000, 0xEF000000),
    (1, 2, 0b1100, 0xCDEF0000),
    (2, 0, 0b1111, 0x89ABCDEF),
])
def test_store_lanes(funct3, offset, be, data):
    _, step, record = execute(s_type(offset, 2, 1, funct3), {1: 0x2000, 2: 0x89ABCDEF})
    assert step.access.we and step.access.word_addr == 0x2000
    assert step.access.be == be and step.access.lane_data == data
    assert record.store and not record.rd_we


@pytest.mark.parametrize("insn, offset, cause", [
    (i_type(1, 1, 2, 3, opcode=0x03), 1, 4),
    (i_type(3, 1, 1, 3, opcode=0x03), 3, 4),
    (i_type(1, 1, 5, 3, opcode=0x03), 1, 4),
    (s_type(2, 2, 1, 2), 2, 6),
    (s_type(1, 2, 1, 1), 1, 6),
])
def test_misaligned_access_traps_without_request(insn, offset, cause):
    hart, step, record = execute(insn, {1: 0x1000})
    assert step.access is None
    assert record.trap and record.cause == cause and record.tval == 0x1000 + offset
    assert hart.csr[MEPC] == PC and hart.csr[MCAUSE] == cause


def test_misaligned_jump_target_traps_on_the_jump():
    hart, _, record = execute(i_type(2, 1, 0, 5, opcode=0x67), {1: 0x3000})
    assert record.trap and record.cause == 0 and record.tval == 0x3002 and record.pc == PC
    assert not record.rd_we and hart.x[5] == 0


def test_branch_to_misaligned_target_traps_only_when_taken():
    insn = b_type(6, 0, 0, 0)  # beq x0, x0, +6
    assert execute(insn)[2].trap
    assert execute(b_type(6, 1, 0, 0), {1: 1})[2].npc == PC + 4

# CSR RULES


def test_csr_instruction_reports_value_after_and_no_write_when_reading():
    hart = Hart(PC)
    hart.x[1] = 0xF0F0
    _, _, record = execute(csr_op(CSRRW, 3, 1, MSCRATCH), hart=hart)
    assert record.csr_we and record.csr_addr == MSCRATCH and record.csr_val == 0xF0F0
    assert record.rd_val == 0
    _, _, record = execute(csr_op(CSRRS, 4, 0, MSCRATCH), hart=hart)
    assert not record.csr_we and record.rd_val == 0xF0F0
    _, _, record = execute(csr_op(CSRRCI, 4, 0, MSCRATCH), hart=hart)
    assert not record.csr_we
    _, _, record = execute(csr_op(CSRRSI, 4, 0, MSCRATCH), hart=hart)
    assert not record.csr_we
    _, _, record = execute(csr_op(CSRRCI, 4, 0x10, MSCRATCH), hart=hart)
    assert record.csr_we and record.csr_val == 0xF0E0 and record.rd_val == 0xF0F0
    _, _, record = execute(csr_op(CSRRW, 0, 0, MSCRATCH), hart=hart)
    assert record.csr_we and record.csr_val == 0 and not record.rd_we


def test_csr_write_of_unchanged_bits_is_still_a_write():
    hart = Hart(PC)
    _, _, record = execute(csr_op(CSRRS, 0, 1, MSCRATCH), hart=hart)  # x1 = 0
    assert record.csr_we and record.csr_val == 0


@pytest.mark.parametrize("address, written, held", [
    (MSTATUS, MASK32, 0x1888),
    (MSTATUS, 0, 0x1800),
    (MIE, MASK32, 0x888),
    (MTVEC, MASK32, 0xFFFFFFFD),
    (MEPC, MASK32, 0xFFFFFFFC),
    (MCAUSE, MASK32, MASK32),
    (MTVAL, 0x12345678, 0x12345678),
])
def test_csr_legal_values(address, written, held):
    hart, _, record = execute(csr_op(CSRRW, 0, 1, address), {1: written})
    assert record.csr_val == held and hart.csr[address] == held


def test_constant_and_counter_csrs_take_no_write():
    for address in (MCYCLE, MISA, 0x7C0, 0x344):
        hart, _, record = execute(csr_op(CSRRW, 3, 1, address), {1: 5})
        assert not record.csr_we and not record.trap
    _, _, record = execute(csr_op(CSRRS, 3, 0, MISA))
    assert record.rd_val == 0x40001100


def test_write_to_read_only_csr_is_illegal():
    _, _, record = execute(csr_op(CSRRW, 0, 1, 0xF11))
    assert record.trap and record.cause == 2
    _, _, record = execute(csr_op(CSRRS, 3, 0, 0xF11))
    assert not record.trap and record.rd_val == 0

# MINSTRET


def test_minstret_counts_retirements_but_not_traps():
    hart = Hart(PC)
    execute(i_type(1, 0, 0, 1), hart=hart)
    execute(i_type(1, 0, 0, 1), hart=hart)
    assert hart.csr[MINSTRET] == 2
    execute(ECALL, hart=hart)
    assert hart.csr[MINSTRET] == 2


def test_minstret_write_is_not_counted():
    hart = Hart(PC)
    _, _, record = execute(csr_op(CSRRW, 0, 1, MINSTRET), {1: 100}, hart=hart)
    assert record.csr_val == 100 and hart.csr[MINSTRET] == 100
    _, _, record = execute(csr_op(CSRRW, 0, 1, MINSTRETH), {1: 7}, hart=hart)
    assert hart.csr[MINSTRETH] == 7 and hart.csr[MINSTRET] == 100
    _, _, record = execute(csr_op(CSRRS, 3, 0, MINSTRET), hart=hart)
    assert record.rd_val == 100 and hart.csr[MINSTRET] == 101


def test_minstret_carries_into_minstreth():
    hart = Hart(PC)
    hart.csr[MINSTRET] = MASK32
    execute(i_type(0, 0, 0, 0), hart=hart)
    assert hart.csr[MINSTRET] == 0 and hart.csr[MINSTRETH] == 1

# TRAPS AND MRET


@pytest.mark.parametrize("insn, cause, tval", [
    (ECALL, 11, 0),
    (EBREAK, 3, PC),
    (0x00000000, 2, 0),
    (0xFFFFFFFF, 2, 0xFFFFFFFF),
    (0x10200073, 2, 0x10200073),
])
def test_trap_record_and_csr_updates(insn, cause, tval):
    hart = Hart(PC)
    hart.csr[MTVEC] = 0x80000401  # vectored: exceptions still go to the base
    hart.csr[MSTATUS] = 0x1808
    _, _, record = execute(insn, hart=hart)
    assert record.trap and record.cause == cause and record.tval == tval
    assert record.pc == PC and record.npc == 0x80000400 and not record.rd_we
    assert record.csr_we and record.csr_addr == MSTATUS and record.csr_val == 0x1880
    assert hart.csr[MEPC] == PC and hart.csr[MCAUSE] == cause and hart.csr[MTVAL] == tval
    assert hart.pc == 0x80000400


def test_mret_restores_interrupt_enable():
    hart = Hart(PC)
    hart.csr[MSTATUS] = 0x1880
    hart.csr[MEPC] = 0x80000200
    _, _, record = execute(MRET, hart=hart)
    assert not record.trap and record.npc == 0x80000200
    assert record.csr_we and record.csr_addr == MSTATUS and record.csr_val == 0x1888
    assert hart.csr[MINSTRET] == 1 and hart.pc == 0x80000200
    hart.csr[MSTATUS] = 0x1808
    _, _, record = execute(MRET, hart=hart)
    assert record.csr_val == 0x1880


@pytest.mark.parametrize("lines, enable, expected", [
    ((1, 1, 1), 0x888, INTERRUPT | 11),
    ((0, 1, 1), 0x888, INTERRUPT | 3),
    ((0, 1, 0), 0x888, INTERRUPT | 7),
    ((1, 1, 1), 0x080, INTERRUPT | 7),
    ((1, 1, 1), 0x000, None),
])
def test_interrupt_priority_and_enables(lines, enable, expected):
    hart = Hart(PC)
    hart.csr[MIE] = enable
    hart.csr[MSTATUS] = 0x1808
    hart.set_lines(*lines)
    assert hart.pending_interrupt() == expected
    hart.csr[MSTATUS] = 0x1800
    assert hart.pending_interrupt() is None


def test_vectored_interrupt_target():
    hart = Hart(PC)
    hart.csr[MTVEC] = 0x80000401
    record = hart.take_trap(PC, 0, INTERRUPT | 7, 0)
    assert record.npc == 0x8000041C and record.insn == 0 and record.trap


def test_restore_writes_every_listed_csr_and_gpr():
    hart = Hart(PC)
    for index in range(1, 32):
        hart.restore(False, index, index * 3)
    hart.restore(False, 0, 5)
    for address in LISTED_CSRS:
        hart.restore(True, address, 0x1888 if address == MSTATUS else address)
    assert hart.x == [0] + [index * 3 for index in range(1, 32)]
    assert hart.csr[MSTATUS] == 0x1888 and hart.csr[MINSTRETH] == MINSTRETH
