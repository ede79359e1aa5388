import random
from dataclasses import dataclass

VLEN = 512
OP_V = 0x57
OP_SYSTEM = 0x73

# funct3 of OP-V
OPIVV, OPFVV, OPMVV, OPIVI, OPIVX, OPFVF, OPMVX, OPCFG = range(8)

CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR = 0x008, 0x009, 0x00A, 0x00F
CSR_VL, CSR_VTYPE, CSR_VLENB = 0xC20, 0xC21, 0xC22
VECTOR_CSRS = (CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE, CSR_VLENB)
CSR_NAMES = {CSR_VSTART: "vstart", CSR_VXSAT: "vxsat", CSR_VXRM: "vxrm", CSR_VCSR: "vcsr",
             CSR_VL: "vl", CSR_VTYPE: "vtype", CSR_VLENB: "vlenb"}

CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI = 1, 2, 3, 5, 6, 7
CSR_OP_NAMES = {1: "csrrw", 2: "csrrs", 3: "csrrc", 5: "csrrwi", 6: "csrrsi", 7: "csrrci"}

SEWS = (8, 16, 32)
LMULS = (1, 2, 4, 8)
VSEW_CODE = {8: 0, 16: 1, 32: 2}
VLMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3}


@dataclass
class Op:
    insn: int
    rs1: int = 0
    rs2: int = 0
    text: str = ""


# ENCODERS

def vtype_value(sew, lmul, vta=0, vma=0):
    return VLMUL_CODE[lmul] | (VSEW_CODE[sew] << 3) | (vta << 6) | (vma << 7)


def vlmax(sew, lmul):
    return lmul * VLEN // sew


def encode_opv(funct6, vm, vs2, field1, funct3, vd):
    return ((funct6 << 26) | ((vm & 1) << 25) | ((vs2 & 31) << 20) | ((field1 & 31) << 15)
            | (funct3 << 12) | ((vd & 31) << 7) | OP_V)


def vsetvli(rd, rs1, vtype):
    return ((vtype & 0x7FF) << 20) | ((rs1 & 31) << 15) | (OPCFG << 12) | ((rd & 31) << 7) | OP_V


def vsetivli(rd, uimm, vtype):
    return ((0b11 << 30) | ((vtype & 0x3FF) << 20) | ((uimm & 31) << 15) | (OPCFG << 12)
            | ((rd & 31) << 7) | OP_V)


def vsetvl(rd, rs1, rs2):
    return ((1 << 31) | ((rs2 & 31) << 20) | ((rs1 & 31) << 15) | (OPCFG << 12)
            | ((rd & 31) << 7) | OP_V)


def csr_insn(funct3, rd, csr, rs1_or_uimm):
    return ((csr & 0xFFF) << 20) | ((rs1_or_uimm & 31) << 15) | (funct3 << 12) | ((rd & 31) << 7) | OP_SYSTEM


def csr_read(csr, rd=5):
    return Op(csr_insn(CSRRS, rd, csr, 0), text=f"csrr x{rd}, {CSR_NAMES.get(csr, hex(csr))}")


def csr_write(csr, value, rs1=6):
    return Op(csr_insn(CSRRW, 0, csr, rs1), rs1=value,
              text=f"csrw {CSR_NAMES.get(csr, hex(csr))}, x{rs1}({value:#x})")


def csr_write_imm(csr, uimm):
    return Op(csr_insn(CSRRWI, 0, csr, uimm), text=f"csrwi {CSR_NAMES.get(csr, hex(csr))}, {uimm}")


def set_vtype(sew, lmul, avl=None, vta=0, vma=0, rd=5, rs1=7):
    """vsetvli with AVL from rs1, or VLMAX when avl is None."""
    vt = vtype_value(sew, lmul, vta, vma)
    if avl is None:
        return Op(vsetvli(rd, 0, vt), text=f"vsetvli x{rd}, x0, e{sew}, m{lmul}, t{'a' if vta else 'u'}, "
                                          f"m{'a' if vma else 'u'}")
    return Op(vsetvli(rd, rs1, vt), rs1=avl,
              text=f"vsetvli x{rd}, x{rs1}({avl}), e{sew}, m{lmul}, t{'a' if vta else 'u'}, "
                   f"m{'a' if vma else 'u'}")


# ALU OPERATIONS OF THE SUBSET
# name: (funct3 of the .vv form, funct6, forms, kind)
#   forms: v = .vv, x = .vx, i = .vi
#   kind: plain, cmp (mask result), merge, move, narrow (vs2 wide), widen, widenw (vs2 wide, vd wide)

ALU_OPS = {
    "vadd": (OPIVV, 0b000000, "vxi", "plain"),
    "vsub": (OPIVV, 0b000010, "vx", "plain"),
    "vrsub": (OPIVV, 0b000011, "xi", "plain"),
    "vminu": (OPIVV, 0b000100, "vx", "plain"),
    "vmin": (OPIVV, 0b000101, "vx", "plain"),
    "vmaxu": (OPIVV, 0b000110, "vx", "plain"),
    "vmax": (OPIVV, 0b000111, "vx", "plain"),
    "vand": (OPIVV, 0b001001, "vxi", "plain"),
    "vor": (OPIVV, 0b001010, "vxi", "plain"),
    "vxor": (OPIVV, 0b001011, "vxi", "plain"),
    "vmerge": (OPIVV, 0b010111, "vxi", "merge"),
    "vmv.v": (OPIVV, 0b010111, "vxi", "move"),
    "vmseq": (OPIVV, 0b011000, "vxi", "cmp"),
    "vmsne": (OPIVV, 0b011001, "vxi", "cmp"),
    "vmsltu": (OPIVV, 0b011010, "vx", "cmp"),
    "vmslt": (OPIVV, 0b011011, "vx", "cmp"),
    "vmsleu": (OPIVV, 0b011100, "vxi", "cmp"),
    "vmsle": (OPIVV, 0b011101, "vxi", "cmp"),
    "vmsgtu": (OPIVV, 0b011110, "xi", "cmp"),
    "vmsgt": (OPIVV, 0b011111, "xi", "cmp"),
    "vsaddu": (OPIVV, 0b100000, "vxi", "plain"),
    "vsadd": (OPIVV, 0b100001, "vxi", "plain"),
    "vssubu": (OPIVV, 0b100010, "vx", "plain"),
    "vssub": (OPIVV, 0b100011, "vx", "plain"),
    "vsll": (OPIVV, 0b100101, "vxi", "plain"),
    "vsrl": (OPIVV, 0b101000, "vxi", "plain"),
    "vsra": (OPIVV, 0b101001, "vxi", "plain"),
    "vnsrl": (OPIVV, 0b101100, "vxi", "narrow"),
    "vnsra": (OPIVV, 0b101101, "vxi", "narrow"),
    "vnclipu": (OPIVV, 0b101110, "vxi", "narrow"),
    "vnclip": (OPIVV, 0b101111, "vxi", "narrow"),
    "vaaddu": (OPMVV, 0b001000, "vx", "plain"),
    "vaadd": (OPMVV, 0b001001, "vx", "plain"),
    "vasubu": (OPMVV, 0b001010, "vx", "plain"),
    "vasub": (OPMVV, 0b001011, "vx", "plain"),
    "vwaddu": (OPMVV, 0b110000, "vx", "widen"),
    "vwadd": (OPMVV, 0b110001, "vx", "widen"),
    "vwsubu": (OPMVV, 0b110010, "vx", "widen"),
    "vwsub": (OPMVV, 0b110011, "vx", "widen"),
    "vwaddu.w": (OPMVV, 0b110100, "vx", "widenw"),
    "vwadd.w": (OPMVV, 0b110101, "vx", "widenw"),
    "vwsubu.w": (OPMVV, 0b110110, "vx", "widenw"),
    "vwsub.w": (OPMVV, 0b110111, "vx", "widenw"),
}

# MULTIPLY OPERATIONS OF THE SUBSET
#   kinds as above, plus accumulate (vd is also a source)

MUL_OPS = {
    "vmul": (OPMVV, 0b100101, "vx", "plain"),
    "vmulh": (OPMVV, 0b100111, "vx", "plain"),
    "vmulhu": (OPMVV, 0b100100, "vx", "plain"),
    "vmulhsu": (OPMVV, 0b100110, "vx", "plain"),
    "vwmul": (OPMVV, 0b111011, "vx", "widen"),
    "vwmulu": (OPMVV, 0b111000, "vx", "widen"),
    "vwmulsu": (OPMVV, 0b111010, "vx", "widen"),
    "vmacc": (OPMVV, 0b101101, "vx", "accumulate"),
    "vnmsac": (OPMVV, 0b101111, "vx", "accumulate"),
    "vsmul": (OPIVV, 0b100111, "vx", "plain"),
}

ARITH_OPS = {**ALU_OPS, **MUL_OPS}

FORM_FUNCT3 = {
    (OPIVV, "v"): OPIVV, (OPIVV, "x"): OPIVX, (OPIVV, "i"): OPIVI,
    (OPMVV, "v"): OPMVV, (OPMVV, "x"): OPMVX,
}


def form_suffix(name, kind, form):
    if kind == "merge":
        return {"v": ".vvm", "x": ".vxm", "i": ".vim"}[form]
    if kind == "move":
        return {"v": ".v", "x": ".x", "i": ".i"}[form]
    if kind == "narrow":
        return {"v": ".wv", "x": ".wx", "i": ".wi"}[form]
    if kind == "widenw":
        return {"v": "v", "x": "x"}[form]
    return {"v": ".vv", "x": ".vx", "i": ".vi"}[form]


def alu(name, form, vd, vs2, src, vm=1, scalar=0, rs1=5):
    """One ALU or multiply instruction; src is vs1 for .vv, the immediate for .vi, ignored for .vx."""
    funct3_vv, funct6, forms, kind = ARITH_OPS[name]
    if form not in forms:
        raise ValueError(f"{name} has no {form} form")
    funct3 = FORM_FUNCT3[(funct3_vv, form)]
    if kind == "move":
        vs2, vm = 0, 1
    if kind == "merge":
        vm = 0
    field1 = {"v": src, "x": rs1, "i": src & 31}[form]
    insn = encode_opv(funct6, vm, vs2, field1, funct3, vd)
    operand = {"v": f"v{src}", "x": f"x{rs1}({scalar & 0xFFFFFFFF:#x})", "i": f"{_simm5(src)}"}[form]
    if kind == "move":
        sources = operand
    elif kind == "accumulate":
        sources = f"{operand}, v{vs2}"
    else:
        sources = f"v{vs2}, {operand}"
    tail = ", v0" if kind == "merge" else (", v0.t" if vm == 0 else "")
    text = f"{name}{form_suffix(name, kind, form)} v{vd}, {sources}{tail}"
    return Op(insn, rs1=scalar if form == "x" else 0, text=text)


mul = alu


# REDUCTION AND PERMUTE OPERATIONS

REDUCTION_OPS = {
    "vredsum": (OPMVV, 0b000000),
    "vredminu": (OPMVV, 0b000100),
    "vredmin": (OPMVV, 0b000101),
    "vredmaxu": (OPMVV, 0b000110),
    "vredmax": (OPMVV, 0b000111),
    "vwredsumu": (OPIVV, 0b110000),
    "vwredsum": (OPIVV, 0b110001),
}
WIDENING_REDUCTIONS = ("vwredsumu", "vwredsum")
SLIDE_FUNCT6 = {"vslideup": 0b001110, "vslidedown": 0b001111}
MOVE_SCALAR_FUNCT6 = 0b010000


def _mask_text(vm):
    return "" if vm else ", v0.t"


def reduction(name, vd, vs2, vs1, vm=1):
    funct3, funct6 = REDUCTION_OPS[name]
    return Op(encode_opv(funct6, vm, vs2, vs1, funct3, vd),
              text=f"{name}.vs v{vd}, v{vs2}, v{vs1}{_mask_text(vm)}")


def slide(name, form, vd, vs2, offset, vm=1, rs1=5):
    """vslideup or vslidedown; offset is the rs1 value for .vx and the 5-bit immediate for .vi."""
    funct6 = SLIDE_FUNCT6[name]
    if form == "x":
        return Op(encode_opv(funct6, vm, vs2, rs1, OPIVX, vd), rs1=offset,
                  text=f"{name}.vx v{vd}, v{vs2}, x{rs1}({offset & 0xFFFFFFFF:#x}){_mask_text(vm)}")
    return Op(encode_opv(funct6, vm, vs2, offset & 31, OPIVI, vd),
              text=f"{name}.vi v{vd}, v{vs2}, {offset & 31}{_mask_text(vm)}")


def move_to_scalar(rd, vs2):
    return Op(encode_opv(MOVE_SCALAR_FUNCT6, 1, vs2, 0, OPMVV, rd), text=f"vmv.x.s x{rd}, v{vs2}")


def move_from_scalar(vd, value, rs1=5):
    return Op(encode_opv(MOVE_SCALAR_FUNCT6, 1, 0, rs1, OPMVX, vd), rs1=value,
              text=f"vmv.s.x v{vd}, x{rs1}({value & 0xFFFFFFFF:#x})")


# LOADS AND STORES

MEMORY_MODES = {"unit": 0, "indexed": 1, "strided": 2}
MEMORY_WIDTH_CODE = {8: 0, 16: 5, 32: 6}
BASE_REG, STRIDE_REG = 10, 11


def memory_op(store, mode, eew, vd, base, stride=0, vs2=0, vm=1, stride_reg=STRIDE_REG, rs1=BASE_REG):
    """vle/vse, vlse/vsse (stride_reg 0 is x0) and vluxei/vsuxei (eew is the index EEW)."""
    field1 = {"unit": 0, "indexed": vs2, "strided": stride_reg}[mode]
    insn = ((MEMORY_MODES[mode] << 26) | ((vm & 1) << 25) | ((field1 & 31) << 20) | ((rs1 & 31) << 15)
            | (MEMORY_WIDTH_CODE[eew] << 12) | ((vd & 31) << 7) | (0x27 if store else 0x07))
    name = {"unit": "e", "strided": "se", "indexed": "uxei"}[mode]
    text = f"v{'s' if store else 'l'}{name}{eew}.v v{vd}, (x{rs1}({base & 0xFFFFFFFF:#x}))"
    if mode == "strided":
        text += f", x{stride_reg}({stride})" if stride_reg else ", x0"
    if mode == "indexed":
        text += f", v{vs2}"
    text += _mask_text(vm)
    rs2 = stride & 0xFFFFFFFF if mode == "strided" and stride_reg else 0
    return Op(insn, rs1=base & 0xFFFFFFFF, rs2=rs2, text=text)


def _simm5(value):
    value &= 31
    return value - 32 if value & 16 else value


# ENCODINGS OUTSIDE THE SUBSET
# each is reserved or absent from the subset, whatever the vtype

ILLEGAL_FUNCT = (
    ("vadc.vvm", OPIVV, 0b010000, 0),
    ("vmadc.vv", OPIVV, 0b010001, 1),
    ("vsbc.vvm", OPIVV, 0b010010, 0),
    ("vrgather.vv", OPIVV, 0b001100, 1),
    ("vssrl.vv", OPIVV, 0b101010, 1),
    ("vssra.vi", OPIVI, 0b101011, 1),
    ("vdivu.vv", OPMVV, 0b100000, 1),
    ("vrem.vx", OPMVX, 0b100011, 1),
    ("vfadd.vv", OPFVV, 0b000000, 1),
    ("vfmul.vf", OPFVF, 0b100100, 1),
    ("vcompress.vm", OPMVV, 0b010111, 1),
    ("opivv funct6 001101", OPIVV, 0b001101, 1),
)


class StreamGenerator:
    """Random instruction streams on a fixed seed.

    By default a stream holds ALU and configuration instructions only. With mixed, multiply,
    reduction, slide and scalar-move instructions and producer-consumer pairs are added. The mixed
    option draws nothing from the generator in the default case, so the ALU-only seeds keep their
    streams. With dense, runs of instructions on a few register groups that depend on each other in
    every direction are added, and they too draw nothing when the option is off.
    """

    EDGE_SCALARS = (0, 1, 2, 0x7F, 0x80, 0xFF, 0x7FFF, 0x8000, 0xFFFF, 0x7FFFFFFF,
                    0x80000000, 0xFFFFFFFF, 0xFFFFFFFE)

    DENSE_BASES = (8, 16, 24, 0, 4, 20)

    def __init__(self, seed, illegal_rate=0.04, wild_rate=0.04, mixed=False, memory=None,
                 memory_rate=0.25, dense=False, dense_rate=0.5):
        self.rng = random.Random(seed)
        self.mixed = mixed
        self.dense = dense
        self.dense_rate = dense_rate
        self.memory = memory                 # (base, bytes) of the window that loads and stores use
        self.memory_rate = memory_rate
        self.illegal_rate = illegal_rate
        self.wild_rate = wild_rate
        self.sew, self.lmul, self.vl = 8, 1, 0
        self.vill = True

    # helpers

    def scalar(self):
        if self.rng.random() < 0.35:
            return self.rng.choice(self.EDGE_SCALARS)
        if self.rng.random() < 0.3:
            return self.rng.randrange(0, 40)
        return self.rng.getrandbits(32)

    def xreg(self):
        return self.rng.randrange(1, 32)

    def group(self, size, avoid=(), allow_v0=True):
        """A register group base aligned to size that overlaps none of the groups in avoid."""
        choices = []
        for base in range(0, 32, size):
            if not allow_v0 and base == 0:
                continue
            span = set(range(base, base + size))
            if any(span & set(range(b, b + s)) for b, s in avoid):
                continue
            choices.append(base)
        return self.rng.choice(choices)

    # instruction kinds

    def vset(self):
        rng = self.rng
        sew, lmul = rng.choice(SEWS), rng.choice(LMULS)
        style = rng.random()
        if style >= 0.92 and not self.vill and rng.random() < 0.75:
            # vl is kept only for a vtype of the same VLMAX
            ratio = self.sew // self.lmul
            sew, lmul = rng.choice([(s, m) for s in SEWS for m in LMULS if s // m == ratio and s >= m])
        vta, vma = rng.getrandbits(1), rng.getrandbits(1)
        vt = vtype_value(sew, lmul, vta, vma)
        limit = vlmax(sew, lmul)
        illegal_vtype = rng.random() < 0.04
        if illegal_vtype:
            vt = rng.choice((vt | 0x100, (vt & ~7) | 5, (vt & ~7) | 4, (vt & ~0x38) | (3 << 3),
                             (vt & ~0x38) | (5 << 3), vt | (1 << 30)))
        avl = rng.choice((0, 1, limit, limit + 1, limit * 2 + 3, rng.randrange(0, limit + 1),
                          rng.randrange(2, 40), 0xFFFFFFFF))
        names = f"e{sew}, m{lmul}{' (vtype ' + hex(vt) + ')' if illegal_vtype else ''}"
        rd = self.xreg()
        if style < 0.45:
            op = Op(vsetvli(rd, 7, vt), rs1=avl, text=f"vsetvli x{rd}, x7({avl}), {names}")
            new_vl = min(avl, limit)
        elif style < 0.6:
            uimm = rng.randrange(0, 32)
            op = Op(vsetivli(rd, uimm, vt), text=f"vsetivli x{rd}, {uimm}, {names}")
            new_vl = min(uimm, limit)
        elif style < 0.8:
            op = Op(vsetvl(rd, 7, 8), rs1=avl, rs2=vt, text=f"vsetvl x{rd}, x7({avl}), x8({vt:#x})")
            new_vl = min(avl, limit)
        elif style < 0.92:
            op = Op(vsetvli(rd, 0, vt), text=f"vsetvli x{rd}, x0, {names}")
            new_vl = limit
        else:
            op = Op(vsetvli(0, 0, vt), text=f"vsetvli x0, x0, {names}")
            keeps = not self.vill and vlmax(self.sew, self.lmul) == limit
            illegal_vtype = illegal_vtype or not keeps
            new_vl = self.vl
        if illegal_vtype:
            self.vill, self.vl = True, 0
        else:
            self.vill, self.sew, self.lmul, self.vl = False, sew, lmul, new_vl
        return op

    def csr(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.35:
            csr = rng.choice(VECTOR_CSRS)
            return csr_read(csr, rd=self.xreg())
        if pick < 0.6:
            csr = rng.choice((CSR_VXRM, CSR_VXSAT, CSR_VCSR))
            funct3 = rng.choice((CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI))
            rd = rng.choice((0, self.xreg()))
            if funct3 >= CSRRWI:
                uimm = rng.randrange(0, 32)
                return Op(csr_insn(funct3, rd, csr, uimm),
                          text=f"{CSR_OP_NAMES[funct3]} x{rd}, {CSR_NAMES[csr]}, {uimm}")
            src = rng.choice((0, self.xreg()))
            value = self.scalar() if src else 0
            return Op(csr_insn(funct3, rd, csr, src), rs1=value,
                      text=f"{CSR_OP_NAMES[funct3]} x{rd}, {CSR_NAMES[csr]}, x{src}({value:#x})")
        if pick < 0.75:
            # write to a read-only CSR, read-only access to it, or a CSR that is not a vector CSR
            csr = rng.choice((CSR_VL, CSR_VTYPE, CSR_VLENB, 0x001, 0x300, 0xC00, 0x00B))
            funct3 = rng.choice((CSRRW, CSRRS, CSRRWI, CSRRCI))
            src = rng.choice((0, self.xreg()))
            value = self.scalar() if src else 0
            return Op(csr_insn(funct3, self.xreg(), csr, src), rs1=value,
                      text=f"{CSR_OP_NAMES[funct3]} x?, {CSR_NAMES.get(csr, hex(csr))}, {src}")
        if pick < 0.9:
            return csr_write_imm(CSR_VXRM, rng.randrange(0, 4))
        return csr_write(CSR_VSTART, rng.randrange(0, 512))

    def vstart_then_alu(self):
        limit = max(self.vl, 1)
        value = self.rng.choice((self.rng.randrange(0, limit + 1), 1, self.rng.randrange(0, 512)))
        return [csr_write(CSR_VSTART, value), self.alu_op()]

    def alu_op(self, name=None):
        rng = self.rng
        if name is None:
            name = rng.choice(list(ALU_OPS))
        funct3_vv, funct6, forms, kind = ALU_OPS[name]
        form = rng.choice(forms)
        vm = 0 if rng.random() < 0.35 else 1
        lmul = self.lmul
        wide = kind in ("narrow", "widen", "widenw")
        if wide and (lmul == 8 or self.sew == 32) and rng.random() < 0.7:
            name = rng.choice([n for n, v in ALU_OPS.items() if v[3] == "plain"])
            funct3_vv, funct6, forms, kind = ALU_OPS[name]
            form = rng.choice(forms)
            wide = False
        big = min(2 * lmul, 8) if wide else lmul

        if rng.random() < self.wild_rate:
            vd, vs2, vs1 = rng.randrange(32), rng.randrange(32), rng.randrange(32)
        elif kind == "cmp":
            vs2 = self.group(lmul)
            vs1 = self.group(lmul)
            vd = 0 if rng.random() < 0.5 else self.group(1, avoid=((vs2, lmul), (vs1, lmul)))
        elif kind == "narrow":
            vs2 = self.group(big, allow_v0=vm)
            vs1 = self.group(lmul, allow_v0=vm)
            vd = vs2 if rng.random() < 0.2 else self.group(lmul, avoid=((vs2, big),), allow_v0=vm)
        elif kind in ("widen", "widenw"):
            vd = self.group(big, allow_v0=vm)
            vs2 = self.group(big if kind == "widenw" else lmul, avoid=((vd, big),))
            if kind == "widenw" and rng.random() < 0.3:
                vs2 = vd
            vs1 = self.group(lmul, avoid=((vd, big),))
        else:
            vd = self.group(lmul, allow_v0=vm and kind != "merge")
            vs2 = self.group(lmul)
            vs1 = self.group(lmul)
        if kind == "merge":
            vm = 0
        imm = rng.randrange(32)
        src = vs1 if form == "v" else imm
        return alu(name, form, vd, vs2, src, vm=vm, scalar=self.scalar(), rs1=self.xreg())

    def compare_into_v0(self):
        name = self.rng.choice([n for n, v in ALU_OPS.items() if v[3] == "cmp"])
        op = self.alu_op(name)
        # force vd = v0 and keep the sources aligned
        op.insn = (op.insn & ~(31 << 7))
        op.text = op.text.replace(op.text.split()[1], "v0,", 1)
        return op

    def illegal(self):
        rng = self.rng
        name, funct3, funct6, vm = rng.choice(ILLEGAL_FUNCT)
        insn = encode_opv(funct6, vm, rng.randrange(32), rng.randrange(32), funct3, rng.randrange(32))
        return Op(insn, rs1=self.scalar(), text=f"{name} (outside the subset)")

    def mul_op(self, name=None):
        rng = self.rng
        if name is None:
            name = rng.choice(list(MUL_OPS))
        kind = MUL_OPS[name][3]
        if kind == "widen" and (self.lmul == 8 or self.sew == 32) and rng.random() < 0.7:
            name = rng.choice([n for n, v in MUL_OPS.items() if v[3] != "widen"])
            kind = MUL_OPS[name][3]
        form = rng.choice("vx")
        vm = 0 if rng.random() < 0.35 else 1
        lmul = self.lmul
        big = min(2 * lmul, 8) if kind == "widen" else lmul

        if rng.random() < self.wild_rate:
            vd, vs2, vs1 = rng.randrange(32), rng.randrange(32), rng.randrange(32)
        elif kind == "widen":
            vd = self.group(big, allow_v0=vm)
            vs2 = self.group(lmul, avoid=((vd, big),))
            vs1 = self.group(lmul, avoid=((vd, big),))
        else:
            vd = self.group(lmul, allow_v0=vm)
            vs2 = self.group(lmul)
            vs1 = self.group(lmul)
        src = vs1 if form == "v" else 0
        return mul(name, form, vd, vs2, src, vm=vm, scalar=self.scalar(), rs1=self.xreg())

    def slide_offset(self, form):
        rng = self.rng
        if form == "i":
            return rng.randrange(32)
        limit = vlmax(self.sew, self.lmul)
        return rng.choice((0, 1, 2, limit - 1, limit, limit + 1, 2 * limit, rng.randrange(0, limit),
                           rng.randrange(0, 8), 0x80000000, 0xFFFFFFFF, rng.getrandbits(32)))

    def reduction_op(self, vs2=None):
        rng = self.rng
        name = rng.choice(list(REDUCTION_OPS))
        if name in WIDENING_REDUCTIONS and self.sew == 32 and rng.random() < 0.7:
            name = rng.choice([n for n in REDUCTION_OPS if n not in WIDENING_REDUCTIONS])
        vm = 0 if rng.random() < 0.35 else 1
        if vs2 is None:
            vs2 = rng.randrange(32) if rng.random() < self.wild_rate else self.group(self.lmul)
        return reduction(name, rng.randrange(32), vs2, rng.randrange(32), vm=vm)

    def slide_op(self, vs2=None):
        rng = self.rng
        name = rng.choice(("vslideup", "vslidedown"))
        form = rng.choice("xi")
        vm = 0 if rng.random() < 0.35 else 1
        lmul = self.lmul
        if rng.random() < self.wild_rate:
            vd, vs2 = rng.randrange(32), rng.randrange(32) if vs2 is None else vs2
        else:
            if vs2 is None:
                vs2 = self.group(lmul)
            if name == "vslideup":
                vd = self.group(lmul, avoid=((vs2, lmul),), allow_v0=vm)
            elif vs2 and rng.random() < 0.25:
                vd = vs2
            else:
                vd = self.group(lmul, allow_v0=vm)
        return slide(name, form, vd, vs2, self.slide_offset(form), vm=vm, rs1=self.xreg())

    def rdp_op(self):
        pick = self.rng.random()
        if pick < 0.45:
            return self.reduction_op()
        if pick < 0.8:
            return self.slide_op()
        if pick < 0.9:
            return move_to_scalar(self.xreg(), self.rng.randrange(32))
        return move_from_scalar(self.rng.randrange(32), self.scalar(), rs1=self.xreg())

    def chained_pair(self):
        """A producer and a consumer that reads the producer's destination group."""
        rng = self.rng
        lmul = self.lmul
        target = self.group(lmul, allow_v0=False)

        def other():
            return self.group(lmul, avoid=((target, lmul),))

        vm = 0 if rng.random() < 0.3 else 1
        producer = rng.choice(("vmul", "vmacc", "vnmsac", "vsmul", "vmulh", "vadd", "vslidedown",
                               "vmv.s.x"))
        if producer == "vadd":
            first = alu("vadd", "v", target, other(), other(), vm=vm)
        elif producer == "vslidedown":
            first = slide("vslidedown", "x", target, other(), self.slide_offset("x"), vm=vm)
        elif producer == "vmv.s.x":
            first = move_from_scalar(target, self.scalar())
        else:
            form = rng.choice("vx")
            first = mul(producer, form, target, other(), other() if form == "v" else 0, vm=vm,
                        scalar=self.scalar(), rs1=self.xreg())

        consumer = rng.random()
        if consumer < 0.35:
            second = self.reduction_op(vs2=target)
        elif consumer < 0.6:
            second = self.slide_op(vs2=target)
        elif consumer < 0.75:
            second = move_to_scalar(self.xreg(), target)
        elif consumer < 0.9:
            name = rng.choice(("vmul", "vmacc", "vmulhu", "vsmul"))
            second = mul(name, "v", other(), target, target if rng.random() < 0.3 else other())
        else:
            second = reduction(rng.choice(list(REDUCTION_OPS)[:5]), rng.randrange(32), other(), target)
        return [first, second]

    def vstart_then_unit_op(self):
        limit = max(self.vl, 1)
        value = self.rng.choice((self.rng.randrange(0, limit + 1), 1, limit - 1, limit,
                                 self.rng.randrange(0, 512)))
        follower = self.rng.choice((self.mul_op, self.slide_op, self.rdp_op, self.alu_op))
        return [csr_write(CSR_VSTART, value), follower()]

    # dependency-dense runs

    def dense_group(self, size, avoid=(), allow_v0=True):
        """A group from a few fixed bases, so that runs keep meeting the same registers."""
        choices = []
        for base in self.DENSE_BASES:
            span = set(range(base, base + size))
            if base % size or (base == 0 and not allow_v0):
                continue
            if any(span & set(range(b, b + s)) for b, s in avoid):
                continue
            choices.append(base)
        if not choices:
            return self.group(size, avoid=avoid, allow_v0=allow_v0)
        return self.rng.choice(choices)

    def dense_arith(self, vd, vs2, vs1, vm, unit=None):
        """A single-width .vv operation of the ALU or the multiply unit."""
        rng = self.rng
        if unit is None:
            unit = rng.choice(("alu", "mul"))
        if unit == "alu":
            name = rng.choice([n for n, v in ALU_OPS.items() if v[3] == "plain" and "v" in v[2]])
        else:
            name = rng.choice(("vmul", "vmulh", "vmulhu", "vmulhsu", "vsmul"))
        return alu(name, "v", vd, vs2, vs1, vm=vm)

    def dense_ops(self):
        """A few instructions on two or three groups that each depend on the one before: in-place
        updates, accumulators, a source overwritten by its consumer, a reader between two writers of
        its source, several writers of one group, or widening and narrowing neighbours."""
        rng = self.rng
        if self.vill:
            return [self.vset()]
        lmul, sew = self.lmul, self.sew
        vm = 0 if rng.random() < 0.3 else 1
        a = self.dense_group(lmul, allow_v0=vm)
        b = self.dense_group(lmul, avoid=((a, lmul),), allow_v0=vm)
        c = self.dense_group(lmul, avoid=((a, lmul), (b, lmul)), allow_v0=vm)
        arith = self.dense_arith
        pattern = rng.choice(("in_place", "accumulate", "overwrite", "reader", "writers", "widen"))
        if pattern == "in_place":
            ops = [arith(a, a, b, vm), arith(a, a, c, vm), arith(a, b, a, vm)]
        elif pattern == "accumulate":
            names = [rng.choice(("vmacc", "vnmsac")) for _ in range(3)]
            ops = [mul(names[0], "v", a, b, c, vm=vm), mul(names[1], "v", a, c, b, vm=vm),
                   arith(b, a, c, vm, "alu"), mul(names[2], "v", a, b, b, vm=vm)]
        elif pattern == "overwrite":
            ops = [arith(a, b, c, vm), arith(b, a, c, vm), arith(c, b, a, vm)]
        elif pattern == "reader":
            ops = [arith(a, b, c, vm), arith(c, a, a, vm), arith(a, b, b, vm)]
        elif pattern == "writers":
            ops = [arith(a, b, c, vm, "alu"), arith(a, c, b, vm, "mul"), arith(a, b, b, vm, "alu"),
                   arith(c, a, a, vm)]
        elif sew < 32 and lmul < 8:
            wide = self.dense_group(2 * lmul, allow_v0=vm)
            a = self.dense_group(lmul, avoid=((wide, 2 * lmul),), allow_v0=vm)
            b = self.dense_group(lmul, avoid=((wide, 2 * lmul), (a, lmul)), allow_v0=vm)
            ops = [alu(rng.choice(("vwadd", "vwaddu", "vwsub")), "v", wide, a, b, vm=vm),
                   alu(rng.choice(("vwadd.w", "vwsubu.w")), "v", wide, wide, a, vm=vm),
                   alu(rng.choice(("vnsrl", "vnsra", "vnclipu")), "v", a, wide, b, vm=vm),
                   arith(b, a, a, vm)]
        else:
            ops = [arith(a, a, a, vm), arith(b, a, a, vm), arith(a, b, a, vm)]
        if rng.random() < 0.15:
            ops.insert(0, csr_write(CSR_VSTART, rng.randrange(0, max(self.vl, 1))))
        return ops

    # loads and stores

    def memory_ops(self):
        """One load or store in the window, behind the instructions that prepare its index group."""
        rng = self.rng
        if self.vill:
            return [self.vset()]
        window, size = self.memory
        middle = window + size // 2
        sew, lmul, vl = self.sew, self.lmul, self.vl
        store = rng.random() < 0.45
        mode = rng.choice(("unit", "unit", "strided", "indexed"))
        masked = rng.random() < 0.35
        eew = rng.choice(SEWS)
        if eew * lmul > 8 * sew and rng.random() < 0.8:
            eew = rng.choice([e for e in SEWS if e * lmul <= 8 * sew])
        group_size = max(1, eew * lmul // sew)
        data_eew = sew if mode == "indexed" else eew
        data_regs = lmul if mode == "indexed" else group_size
        width = data_eew // 8
        ops = []
        if group_size > 8:
            # EMUL over 8 is reserved, so this one is illegal
            return [memory_op(store, mode, eew, rng.randrange(0, 32, 8), middle, vm=int(not masked))]

        avoid = [(0, 1)] if masked else []
        vs2, stride, stride_reg = 0, 0, STRIDE_REG
        if mode == "indexed":
            vs2 = self.group(group_size, avoid=avoid)
            avoid.append((vs2, group_size))
            reach = min(1 << eew, size // 4)
            pattern = reach - 1 if rng.random() < 0.06 else (reach - 1) & ~(width - 1)
            source = self.group(group_size)
            index_lmul = group_size if eew * lmul >= sew else 1
            ops += [set_vtype(eew, index_lmul, avl=vl),
                    alu("vand", "x", vs2, source, 0, scalar=pattern, rs1=12),
                    set_vtype(sew, lmul, avl=vl)]
            base = middle - reach // 2
        elif mode == "strided":
            kind = rng.choice(("positive", "negative", "zero", "x0", "positive"))
            limit = max(1, (size // 4) // (max(vl, 1) * width))
            stride = rng.randint(1, limit) * width
            if kind == "negative":
                stride = -stride
            elif kind == "zero":
                stride = 0
            elif kind == "x0":
                stride_reg = 0
                stride = 0
            if width > 1 and stride and rng.random() < 0.08:
                stride += rng.choice((1, width // 2)) * (1 if stride > 0 else -1)
            base = middle + rng.randrange(-64, 64, width)
            if width > 1 and rng.random() < 0.04:
                base += 1
        else:
            span = size // 4
            base = middle + rng.randrange(-span, span - vlmax(sew, lmul) * width, width)
            if width > 1 and rng.random() < 0.3:
                base += rng.randrange(1, width)
        vd = self.group(data_regs, avoid=avoid, allow_v0=not masked)
        ops.append(memory_op(store, mode, eew, vd, base, stride, vs2, vm=int(not masked),
                             stride_reg=stride_reg))
        return ops

    # streams

    def chunk(self):
        """The next instruction, or the next few that belong together."""
        if self.dense and self.rng.random() < self.dense_rate:
            return self.dense_ops()
        pick = self.rng.random()
        if self.memory is not None:
            if pick < self.memory_rate:
                return self.memory_ops()
            pick = (pick - self.memory_rate) / (1 - self.memory_rate)
        if self.mixed:
            if pick < 0.2:
                return [self.mul_op()]
            if pick < 0.36:
                return [self.rdp_op()]
            if pick < 0.44:
                return self.chained_pair()
            if pick < 0.48:
                return self.vstart_then_unit_op()
            pick = (pick - 0.48) / 0.52
        if pick < 0.12:
            return [self.vset()]
        if pick < 0.22:
            return [self.csr()]
        if pick < 0.27:
            return self.vstart_then_alu()
        if pick < 0.34:
            return [self.compare_into_v0()]
        if pick < 0.34 + self.illegal_rate:
            return [self.illegal()]
        return [self.alu_op()]

    def stream(self, length):
        ops = [self.vset()]
        while len(ops) < length:
            ops.extend(self.chunk())
        return ops
