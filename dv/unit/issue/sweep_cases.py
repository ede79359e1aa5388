"""Instruction sweep of the issue unit: OP-V encodings, loads and stores, CSR accesses and
vset forms under every vtype, each case with register fields chosen to be aligned,
misaligned or overlapping."""

from dataclasses import dataclass, field

from model.rvv_model import OPI_TABLE, OPM_TABLE

VLEN = 512
OPC_OPV = 0x57
OPC_LOAD_FP = 0x07
OPC_STORE_FP = 0x27
OPC_SYSTEM = 0x73

CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR = 0x008, 0x009, 0x00A, 0x00F
CSR_VL, CSR_VTYPE, CSR_VLENB = 0xC20, 0xC21, 0xC22
VECTOR_CSRS = (CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE, CSR_VLENB)

# funct3 of OP-V
F3_OPIVV, F3_OPFVV, F3_OPMVV, F3_OPIVI, F3_OPIVX, F3_OPFVF, F3_OPMVX, F3_OPCFG = range(8)
FORM_OF = {F3_OPIVV: ("OPI", "V"), F3_OPIVX: ("OPI", "X"), F3_OPIVI: ("OPI", "I"),
           F3_OPMVV: ("OPM", "V"), F3_OPMVX: ("OPM", "X")}

# scalar operands: base addresses and strides stay aligned so that a legal access never faults
SCALAR = 0x0000_1234
BASE = 0x0000_1000
STRIDE = 0x40

# register numbers of the instruction words' scalar fields
X_AVL = 6
X_VTYPE = 7
X_RD = 5


@dataclass
class Case:
    """Instructions issued together; the last one is the case, the others set up its state."""
    section: str
    items: list = field(default_factory=list)  # (insn, rs1, rs2, text)
    setup: bool = False


# ENCODERS

def opv(funct6, vm, vs2, vs1, funct3, vd):
    return ((funct6 << 26) | (vm << 25) | ((vs2 & 31) << 20) | ((vs1 & 31) << 15) | (funct3 << 12)
            | ((vd & 31) << 7) | OPC_OPV)


def vsetvli(rd, rs1, vtypei):
    return ((vtypei & 0x7FF) << 20) | (rs1 << 15) | (F3_OPCFG << 12) | (rd << 7) | OPC_OPV


def vsetivli(rd, uimm, vtypei):
    return (0b11 << 30) | ((vtypei & 0x3FF) << 20) | (uimm << 15) | (F3_OPCFG << 12) | (rd << 7) | OPC_OPV


def vsetvl(rd, rs1, rs2):
    return (0b1000000 << 25) | (rs2 << 20) | (rs1 << 15) | (F3_OPCFG << 12) | (rd << 7) | OPC_OPV


def csr_insn(funct3, number, rs1, rd):
    return ((number & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | OPC_SYSTEM


def mem_insn(store, nf, mew, mop, vm, vs2, rs1, width, vd):
    opcode = OPC_STORE_FP if store else OPC_LOAD_FP
    return ((nf << 29) | (mew << 28) | (mop << 26) | (vm << 25) | (vs2 << 20) | (rs1 << 15)
            | (width << 12) | (vd << 7) | opcode)


def vtype_bits(vsew, vlmul, vta=0, vma=0):
    return (vma << 7) | (vta << 6) | (vsew << 3) | vlmul


def vlmax(vsew, vlmul):
    return (VLEN << vlmul) // (8 << vsew)


# VECTOR STATES
# Each state is entered by a vset. The legal ones take every SEW and LMUL with the
# tail and mask policies in turn; vl stays short so that the model runs quickly, and
# one state has vl 0.

@dataclass
class State:
    name: str
    setup: tuple
    lmul: int = 1
    vill: bool = False


def legal_states():
    states = []
    for vsew in range(3):
        for vlmul in range(4):
            index = 4 * vsew + vlmul
            vta, vma = index & 1, (index >> 1) & 1
            avl = (3, 17, 5)[index % 3]
            vt = vtype_bits(vsew, vlmul, vta, vma)
            text = f"vsetvli e{8 << vsew} m{1 << vlmul} vta{vta} vma{vma} avl {avl}"
            states.append(State(text, (vsetvli(X_RD, X_AVL, vt), avl, 0, text), 1 << vlmul))
    text = "vsetvli e16 m2 avl 0"
    states.append(State(text, (vsetvli(X_RD, X_AVL, vtype_bits(1, 1)), 0, 0, text), 2))
    return states


def vill_states():
    # three of the reserved vtype encodings, each giving vill
    settings = [
        ("vsetvli vlmul 5 (fractional)", vsetvli(X_RD, X_AVL, 0b000_101), 9, 0),
        ("vsetvli vsew 3 (SEW 64)", vsetvli(X_RD, X_AVL, 0b011_000), 9, 0),
        ("vsetvl vtype bit 31", vsetvl(X_RD, X_AVL, X_VTYPE), 9, 0x8000_0000),
    ]
    return [State(text, (insn, rs1, rs2, text), 1, True) for text, insn, rs1, rs2 in settings]


def setup_case(section, state):
    return Case(section, [state.setup], setup=True)


# OP-V ENCODINGS

def known_opv(funct6, funct3):
    if funct3 not in FORM_OF:
        return False
    table, letter = FORM_OF[funct3]
    entry = (OPI_TABLE if table == "OPI" else OPM_TABLE).get(funct6)
    return entry is not None and letter in entry[1]


def register_triples(lmul, vector_vs1):
    """(vd, vs2, vs1): disjoint aligned groups, v0, equal bases, a source in the top or the
    bottom of a double-width group, and bases off by one."""
    top = 8 + lmul if lmul < 8 else 16
    vds = sorted({0, 8, 9, top, 16 + lmul if lmul < 16 else 24, 31})
    vs2s = sorted({0, 8, 9, top, 16, 24})
    vs1s = sorted({0, 8, top, 24, 25}) if vector_vs1 else [8, 21]
    return [(vd, vs2, vs1) for vd in vds for vs2 in vs2s for vs1 in vs1s]


def opv_cases(states):
    cases = []
    for state in states:
        cases.append(setup_case("opv", state))
        for funct3 in range(7):
            for funct6 in range(64):
                known = known_opv(funct6, funct3)
                if state.vill or not known:
                    triples = [(8, 16, 24), (0, 0, 0)] if known else [(8, 16, 24), (1, 9, 17)]
                else:
                    triples = register_triples(state.lmul, funct3 in (F3_OPIVV, F3_OPMVV))
                for vm in (1, 0):
                    for vd, vs2, vs1 in triples:
                        insn = opv(funct6, vm, vs2, vs1, funct3, vd)
                        text = f"opv f6={funct6:#04x} f3={funct3} vm={vm} vd={vd} vs2={vs2} vs1={vs1}"
                        cases.append(Case("opv", [(insn, SCALAR, 0, f"{text} [{state.name}]")]))
    return cases


def vstart_cases():
    """vstart below, equal to and above vl before every known encoding, then a read of vstart."""
    cases = []
    for avl, lmul_code in ((5, 0), (2, 1), (3, 0)):
        text = f"vsetvli e8 m{1 << lmul_code} avl {avl}"
        cases.append(Case("vstart", [(vsetvli(X_RD, X_AVL, vtype_bits(0, lmul_code)), avl, 0, text)],
                          setup=True))
        lmul = 1 << lmul_code
        for funct3 in FORM_OF:
            for funct6 in range(64):
                if not known_opv(funct6, funct3):
                    continue
                for vm in (1, 0):
                    vs1 = 24 if funct3 in (F3_OPIVV, F3_OPMVV) else 3
                    insn = opv(funct6, vm, 16 if funct6 != 0b010111 or vm == 0 else 0, vs1, funct3, 8)
                    if funct6 == 0b010000:
                        insn = opv(funct6, vm, 16 if funct3 == F3_OPMVV else 0, 0, funct3, 8)
                    text = f"opv f6={funct6:#04x} f3={funct3} vm={vm} after vstart 3 [vl {avl}, m{lmul}]"
                    cases.append(Case("vstart", [
                        (csr_insn(5, CSR_VSTART, 3, 0), 0, 0, "csrwi vstart, 3"),
                        (insn, SCALAR, 0, text),
                        (csr_insn(2, CSR_VSTART, 0, X_RD), 0, 0, "csrr vstart"),
                    ]))
        for store in (0, 1):
            for mop in (0, 1, 2):
                insn = mem_insn(store, 0, 0, mop, 1, 16 if mop == 1 else 0, 10, 0b000, 8)
                cases.append(Case("vstart", [
                    (csr_insn(5, CSR_VSTART, 3, 0), 0, 0, "csrwi vstart, 3"),
                    (insn, BASE, STRIDE, f"{'store' if store else 'load'} mop {mop} after vstart 3"),
                    (csr_insn(2, CSR_VSTART, 0, X_RD), 0, 0, "csrr vstart"),
                ]))
    return cases


# LOADS AND STORES

LEGAL_WIDTHS = (0b000, 0b101, 0b110)
UNIT_MOPS = (0b00000, 0b01000, 0b01011, 0b10000, 0b00001, 0b11111)


def memory_cases(states):
    cases = []
    # every field combination under one legal state and under vill
    vill_state = next(state for state in states if state.vill)
    for state in (states[0], vill_state):
        cases.append(setup_case("memory", state))
        for store in (0, 1):
            for width in range(8):
                for mop in range(4):
                    for nf in range(8):
                        for mew in (0, 1):
                            for vm in (1, 0):
                                field_vs2 = (0, 0b01000, 0b01011, 0b10000) if mop == 0 else (16,)
                                for vs2 in field_vs2:
                                    insn = mem_insn(store, nf, mew, mop, vm, vs2, 10, width, 8)
                                    text = (f"{'store' if store else 'load'} width {width} mop {mop} "
                                            f"nf {nf} mew {mew} vm {vm} vs2 {vs2} [{state.name}]")
                                    cases.append(Case("memory", [(insn, BASE, STRIDE, text)]))
    # register fields of the legal forms under every state
    for state in states:
        if state.vill:
            continue
        cases.append(setup_case("memory", state))
        for store in (0, 1):
            for width in LEGAL_WIDTHS:
                for mop in (0, 1, 2):
                    for vm in (1, 0):
                        vds = (0, 8, 9, 10, 12, 16, 20, 24)
                        if mop == 0:
                            vs2s = UNIT_MOPS
                        elif mop == 1:
                            vs2s = (8, 9, 10, 12, 14, 15, 16, 24, 28)
                        else:
                            vs2s = (11,)
                        for vd in vds:
                            for vs2 in vs2s:
                                insn = mem_insn(store, 0, 0, mop, vm, vs2, 10, width, vd)
                                text = (f"{'store' if store else 'load'} width {width} mop {mop} vm {vm} "
                                        f"vd {vd} vs2 {vs2} [{state.name}]")
                                cases.append(Case("memory", [(insn, BASE, STRIDE, text)]))
    return cases


# CSR ACCESSES

def csr_numbers(full):
    numbers = list(range(0x000, 0x020)) + list(range(0xC00, 0xC40))
    others = [0x001, 0x002, 0x003, 0x100, 0x180, 0x300, 0x305, 0x341, 0x7B0, 0x800, 0xB00, 0xC80,
              0xCC0, 0xF11, 0xF14, 0xFFF]
    step = 0x0D1 if full else 0x1A3
    others += [n for n in range(0x011, 0x1000, step) if n not in numbers]
    return numbers + sorted(set(others) - set(numbers))


CSR_VALUES = (0, 1, 2, 3, 6, 7, 0x1FF, 0x200, 0x2A5, 0xFFFF_FFFF, 0x8000_0001)


def csr_cases(full):
    cases = []
    turn = 0
    for number in csr_numbers(full):
        vector = number in VECTOR_CSRS
        for funct3 in range(8):
            fields = [0, 1, 7, 31] if vector else [0, 9]
            for rs1 in fields:
                values = CSR_VALUES if (vector and funct3 < 4 and rs1 != 0) else (CSR_VALUES[turn % len(CSR_VALUES)],)
                for value in values:
                    turn += 1
                    insn = csr_insn(funct3, number, rs1, X_RD)
                    text = f"csr {number:#05x} funct3 {funct3} rs1 x{rs1}={value:#x}"
                    cases.append(Case("csr", [(insn, value, 0, text)]))
            if vector:
                cases.append(Case("csr", [(csr_insn(2, number, 0, X_RD), 0, 0, f"csrr {number:#05x}")]))
    return cases


# VSET FORMS

def avl_edges(vt):
    vsew, vlmul = (vt >> 3) & 7, vt & 7
    top = vlmax(vsew, vlmul) if vsew < 3 and vlmul < 4 else 64
    return sorted({0, 1, top - 1, top, top + 1, 2 * top, 1023, 1024, 0x7FFF_FFFF, 0xFFFF_FFFF})


def vset_cases(full):
    cases = []
    vtypes = [vtype_bits(vsew, vlmul, vta, vma) for vsew in range(8) for vlmul in range(8)
              for vta in (0, 1) for vma in (0, 1)]
    high = [1 << bit for bit in range(8, 11)]
    # vsetvli: every vtypei, every rd/rs1 pairing of x0, AVL edges
    for vt in vtypes + [vtype_bits(1, 1) | bit for bit in high]:
        for rd, rs1 in ((X_RD, X_AVL), (0, X_AVL), (X_RD, 0), (0, 0)):
            avls = avl_edges(vt) if rs1 else (12345,)
            for avl in avls:
                insn = vsetvli(rd, rs1, vt)
                cases.append(Case("vset", [(insn, avl, 0, f"vsetvli x{rd}, x{rs1}={avl}, {vt:#x}")]))
    # vsetivli: every uimm under the legal vtypes, edges under the others
    for vt in vtypes + [vtype_bits(2, 0) | (1 << 8), vtype_bits(2, 0) | (1 << 9)]:
        legal = (vt >> 3) & 7 < 3 and vt & 7 < 4
        uimms = range(32) if legal and (full or vt & 0xC0 == 0) else (0, 1, 31)
        for uimm in uimms:
            for rd in (X_RD, 0):
                insn = vsetivli(rd, uimm, vt)
                cases.append(Case("vset", [(insn, 0, 0, f"vsetivli x{rd}, {uimm}, {vt:#x}")]))
    # vsetvl: the vtypes above and every single bit from 8 to 31
    for vt in vtypes + [vtype_bits(2, 1) | (1 << bit) for bit in range(8, 32)]:
        for rd, rs1 in ((X_RD, X_AVL), (0, X_AVL), (X_RD, 0), (0, 0)):
            avls = avl_edges(vt & 0xFF) if rs1 else (99,)
            for avl in avls if full or rs1 == 0 else avls[::3]:
                insn = vsetvl(rd, rs1, X_VTYPE)
                cases.append(Case("vset", [(insn, avl, vt, f"vsetvl x{rd}, x{rs1}={avl}, {vt:#x}")]))
    # reserved configuration-setting encodings: bit 31 set, bit 30 clear, bits 29:25 not zero
    for upper in (0b1000001, 0b1000010, 0b1010000, 0b1011111, 0b1001100):
        insn = (upper << 25) | (X_VTYPE << 20) | (X_AVL << 15) | (F3_OPCFG << 12) | (X_RD << 7) | OPC_OPV
        cases.append(Case("vset", [(insn, 5, vtype_bits(0, 0), f"reserved vset, bits 31:25 {upper:#09b}")]))
    return cases


def keep_cases():
    """vsetvli x0, x0 after every legal vtype and after vill, to every vsew and vlmul code."""
    cases = []
    priors = [vtype_bits(vsew, vlmul) for vsew in range(3) for vlmul in range(4)] + [0b000_101]
    for prior in priors:
        for new_sew in range(8):
            for new_lmul in range(8):
                new = vtype_bits(new_sew, new_lmul, new_lmul & 1, new_sew & 1)
                cases.append(Case("vset", [
                    (vsetvli(X_RD, X_AVL, prior), 37, 0, f"vsetvli avl 37, {prior:#x}"),
                    (vsetvli(0, 0, new), 0, 0, f"vsetvli x0, x0, {new:#x} after {prior:#x}"),
                    (csr_insn(2, CSR_VL, 0, X_RD), 0, 0, "csrr vl"),
                    (csr_insn(2, CSR_VTYPE, 0, X_RD), 0, 0, "csrr vtype"),
                ]))
    return cases


def sections(full):
    """Every section in issue order, as (name, cases, stride): the CI run keeps every
    stride-th case of a section plus every set-up case."""
    states = legal_states() + vill_states()
    return [
        ("vset", vset_cases(full), 1 if full else 3),
        ("vset-keep", keep_cases(), 1),
        ("csr", csr_cases(full), 1 if full else 2),
        ("vstart", vstart_cases(), 1 if full else 2),
        ("memory", memory_cases(states), 1 if full else 5),
        ("opv", opv_cases(states), 1 if full else 23),
    ]


def select(cases, stride):
    chosen = []
    count = 0
    for case in cases:
        if case.setup:
            chosen.append(case)
            continue
        if count % stride == 0:
            chosen.append(case)
        count += 1
    return chosen
