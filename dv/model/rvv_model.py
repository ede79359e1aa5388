VLEN = 512
VLENB = VLEN // 8
ELEN = 32
VILL = 0x80000000

CSR_VSTART = 0x008
CSR_VXSAT = 0x009
CSR_VXRM = 0x00A
CSR_VCSR = 0x00F
CSR_VL = 0xC20
CSR_VTYPE = 0xC21
CSR_VLENB = 0xC22
VECTOR_CSRS = (CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE, CSR_VLENB)
READ_ONLY_CSRS = (CSR_VL, CSR_VTYPE, CSR_VLENB)

OPCODE_LOAD_FP = 0x07
OPCODE_STORE_FP = 0x27
OPCODE_OP_V = 0x57
OPCODE_SYSTEM = 0x73

CAUSE_ILLEGAL = 2
CAUSE_LOAD_MISALIGNED = 4
CAUSE_LOAD_FAULT = 5
CAUSE_STORE_MISALIGNED = 6
CAUSE_STORE_FAULT = 7

WIDTH_EEW = {0: 8, 5: 16, 6: 32}
VECTOR_WIDTHS = (0, 5, 6, 7)

# OPIVV/OPIVX/OPIVI: funct6 -> (name, forms, group)
OPI_TABLE = {
    0x00: ("vadd", "VXI", "alu"),
    0x02: ("vsub", "VX", "alu"),
    0x03: ("vrsub", "XI", "alu"),
    0x04: ("vminu", "VX", "alu"),
    0x05: ("vmin", "VX", "alu"),
    0x06: ("vmaxu", "VX", "alu"),
    0x07: ("vmax", "VX", "alu"),
    0x09: ("vand", "VXI", "alu"),
    0x0A: ("vor", "VXI", "alu"),
    0x0B: ("vxor", "VXI", "alu"),
    0x0E: ("vslideup", "XI", "rdp"),
    0x0F: ("vslidedown", "XI", "rdp"),
    0x17: ("vmerge", "VXI", "alu"),
    0x18: ("vmseq", "VXI", "alu"),
    0x19: ("vmsne", "VXI", "alu"),
    0x1A: ("vmsltu", "VX", "alu"),
    0x1B: ("vmslt", "VX", "alu"),
    0x1C: ("vmsleu", "VXI", "alu"),
    0x1D: ("vmsle", "VXI", "alu"),
    0x1E: ("vmsgtu", "XI", "alu"),
    0x1F: ("vmsgt", "XI", "alu"),
    0x20: ("vsaddu", "VXI", "alu"),
    0x21: ("vsadd", "VXI", "alu"),
    0x22: ("vssubu", "VX", "alu"),
    0x23: ("vssub", "VX", "alu"),
    0x25: ("vsll", "VXI", "alu"),
    0x27: ("vsmul", "VX", "mul"),
    0x28: ("vsrl", "VXI", "alu"),
    0x29: ("vsra", "VXI", "alu"),
    0x2C: ("vnsrl", "VXI", "alu"),
    0x2D: ("vnsra", "VXI", "alu"),
    0x2E: ("vnclipu", "VXI", "alu"),
    0x2F: ("vnclip", "VXI", "alu"),
    0x30: ("vwredsumu", "V", "rdp"),
    0x31: ("vwredsum", "V", "rdp"),
}

# OPMVV/OPMVX: funct6 -> (name, forms, group)
OPM_TABLE = {
    0x00: ("vredsum", "V", "rdp"),
    0x04: ("vredminu", "V", "rdp"),
    0x05: ("vredmin", "V", "rdp"),
    0x06: ("vredmaxu", "V", "rdp"),
    0x07: ("vredmax", "V", "rdp"),
    0x08: ("vaaddu", "VX", "alu"),
    0x09: ("vaadd", "VX", "alu"),
    0x0A: ("vasubu", "VX", "alu"),
    0x0B: ("vasub", "VX", "alu"),
    0x10: ("vmvscalar", "VX", "rdp"),
    0x24: ("vmulhu", "VX", "mul"),
    0x25: ("vmul", "VX", "mul"),
    0x26: ("vmulhsu", "VX", "mul"),
    0x27: ("vmulh", "VX", "mul"),
    0x2D: ("vmacc", "VX", "mul"),
    0x2F: ("vnmsac", "VX", "mul"),
    0x30: ("vwaddu", "VX", "alu"),
    0x31: ("vwadd", "VX", "alu"),
    0x32: ("vwsubu", "VX", "alu"),
    0x33: ("vwsub", "VX", "alu"),
    0x34: ("vwaddu.w", "VX", "alu"),
    0x35: ("vwadd.w", "VX", "alu"),
    0x36: ("vwsubu.w", "VX", "alu"),
    0x37: ("vwsub.w", "VX", "alu"),
    0x38: ("vwmulu", "VX", "mul"),
    0x3A: ("vwmulsu", "VX", "mul"),
    0x3B: ("vwmul", "VX", "mul"),
}

SHIFTS = ("vsll", "vsrl", "vsra", "vnsrl", "vnsra", "vnclipu", "vnclip")
COMPARES = ("vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle", "vmsgtu", "vmsgt")
NARROWING = ("vnsrl", "vnsra", "vnclipu", "vnclip")
WIDENING = ("vwaddu", "vwadd", "vwsubu", "vwsub", "vwmulu", "vwmulsu", "vwmul")
WIDE_SOURCE = ("vwaddu.w", "vwadd.w", "vwsubu.w", "vwsub.w")
REDUCTIONS = ("vredsum", "vredminu", "vredmin", "vredmaxu", "vredmax", "vwredsumu", "vwredsum")
ACCUMULATE = ("vmacc", "vnmsac")


class Response:
    def __init__(self, trap=False, data=0, cause=0, vstart=0):
        self.trap = trap
        self.data = data
        self.cause = cause
        self.vstart = vstart

    def __eq__(self, other):
        return (isinstance(other, Response) and self.trap == other.trap and self.data == other.data
                and self.cause == other.cause and self.vstart == other.vstart)

    def __repr__(self):
        return (f"Response(trap={self.trap}, data=0x{self.data:08x}, cause={self.cause}, "
                f"vstart={self.vstart})")


class Decoded:
    """Fields of one instruction of the subset."""

    def __init__(self, insn, kind, name, group):
        self.insn = insn
        self.kind = kind          # 'arith', 'load', 'store', 'vset', 'csr'
        self.name = name
        self.group = group
        self.form = None          # 'vv', 'vx', 'vi' for arithmetic
        self.vm = (insn >> 25) & 1
        self.vd = (insn >> 7) & 31
        self.rs1 = (insn >> 15) & 31
        self.rs2 = (insn >> 20) & 31
        self.funct3 = (insn >> 12) & 7
        self.mop = (insn >> 26) & 3
        self.eew = None


class _Trap(Exception):
    def __init__(self, cause, tval, vstart):
        super().__init__(cause)
        self.cause = cause
        self.tval = tval
        self.vstart = vstart


class _Illegal(Exception):
    pass


# DECODE

def is_vector_instruction(insn):
    """True for the words the scalar core hands to the vector unit."""
    opcode = insn & 0x7F
    if opcode == OPCODE_OP_V:
        return True
    if opcode in (OPCODE_LOAD_FP, OPCODE_STORE_FP):
        return (insn >> 12) & 7 in VECTOR_WIDTHS
    if opcode == OPCODE_SYSTEM:
        return (insn >> 12) & 7 not in (0, 4) and (insn >> 20) in VECTOR_CSRS
    return False


def decode(insn):
    """Decodes a word of the subset; None for anything outside it or statically reserved."""
    insn &= 0xFFFFFFFF
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7

    if opcode == OPCODE_SYSTEM:
        if funct3 in (0, 4):
            return None
        decoded = Decoded(insn, "csr", "csr", "cfg")
        csr = insn >> 20
        writes = funct3 in (1, 5) or decoded.rs1 != 0
        if csr not in VECTOR_CSRS or (writes and csr in READ_ONLY_CSRS):
            return None
        return decoded

    if opcode in (OPCODE_LOAD_FP, OPCODE_STORE_FP):
        if funct3 not in WIDTH_EEW:
            return None
        nf, mew = insn >> 29, (insn >> 28) & 1
        mop = (insn >> 26) & 3
        if nf or mew or mop == 3:
            return None
        if mop == 0 and (insn >> 20) & 31:
            return None
        kind = "load" if opcode == OPCODE_LOAD_FP else "store"
        decoded = Decoded(insn, kind, {0: "unit", 1: "indexed", 2: "strided"}[mop], "lsu")
        decoded.eew = WIDTH_EEW[funct3]
        if kind == "load" and decoded.vm == 0 and decoded.vd == 0:
            return None
        return decoded

    if opcode != OPCODE_OP_V:
        return None

    if funct3 == 7:
        if insn >> 31 == 0:
            return Decoded(insn, "vset", "vsetvli", "cfg")
        if insn >> 30 == 3:
            return Decoded(insn, "vset", "vsetivli", "cfg")
        if insn >> 25 == 0x40:
            return Decoded(insn, "vset", "vsetvl", "cfg")
        return None

    funct6 = insn >> 26
    if funct3 in (0, 3, 4):
        entry = OPI_TABLE.get(funct6)
        letter = {0: "V", 3: "I", 4: "X"}[funct3]
    elif funct3 in (2, 6):
        entry = OPM_TABLE.get(funct6)
        letter = {2: "V", 6: "X"}[funct3]
    else:
        return None
    if entry is None or letter not in entry[1]:
        return None
    name, _, group = entry
    decoded = Decoded(insn, "arith", name, group)
    decoded.form = "v" + letter.lower()

    if name == "vmerge" and decoded.vm == 1:
        if decoded.rs2 != 0:
            return None
        decoded.name = "vmv.v"
    if name == "vmvscalar":
        if decoded.vm == 0:
            return None
        if letter == "V":
            if decoded.rs1 != 0:
                return None
            decoded.name = "vmv.x.s"
        else:
            if decoded.rs2 != 0:
                return None
            decoded.name = "vmv.s.x"

    # a masked instruction may not write v0 unless it writes a mask or a reduction scalar
    if (decoded.vm == 0 and decoded.vd == 0 and decoded.name not in COMPARES
            and decoded.name not in REDUCTIONS):
        return None
    return decoded


def classify(insn):
    decoded = decode(insn)
    return "illegal" if decoded is None else decoded.group


def writes_rd(insn):
    decoded = decode(insn)
    if decoded is None:
        return False
    return decoded.kind in ("vset", "csr") or decoded.name == "vmv.x.s"


# ARITHMETIC HELPERS

def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _roundoff(value, shift, vxrm):
    """value >> shift rounded by vxrm; value may be negative."""
    if shift == 0:
        return value
    lsb = (value >> shift) & 1
    half = (value >> (shift - 1)) & 1
    below = value & ((1 << (shift - 1)) - 1)
    if vxrm == 0:
        increment = half
    elif vxrm == 1:
        increment = half & (1 if below or lsb else 0)
    elif vxrm == 2:
        increment = 0
    else:
        increment = 1 if (not lsb and (half or below)) else 0
    return (value >> shift) + increment


def _clip_signed(value, bits):
    high, low = (1 << (bits - 1)) - 1, -(1 << (bits - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def _clip_unsigned(value, bits):
    high = (1 << bits) - 1
    if value > high:
        return high, True
    if value < 0:
        return 0, True
    return value, False


def _overlaps(base_a, size_a, base_b, size_b):
    return base_a < base_b + size_b and base_b < base_a + size_a


def _overlap_allowed(dst, dst_eew, dst_size, src, src_eew, src_size, src_fractional=False):
    """Register group overlap rules of RVV 1.0 section 5.2 (sizes in registers, at least 1)."""
    if not _overlaps(dst, dst_size, src, src_size):
        return True
    if dst_eew == src_eew:
        return dst == src and dst_size == src_size
    if dst_eew < src_eew:
        return dst == src
    # a wider destination may overlap only the highest part, and only a source of EMUL 1 or more
    return not src_fractional and src + src_size == dst + dst_size


class RvvModel:
    def __init__(self, mem=None):
        self.mem = mem
        self.fault_addresses = set()
        self.reset()

    def reset(self):
        self.vregs = [bytearray(VLENB) for _ in range(32)]
        self.vl = 0
        self.vtype = VILL
        self.vstart = 0
        self.vxrm = 0
        self.vxsat = 0

    # STATE ACCESS

    @property
    def vill(self):
        return self.vtype >> 31

    @property
    def sew(self):
        return 8 << ((self.vtype >> 3) & 7)

    @property
    def lmul(self):
        return 1 << (self.vtype & 7)

    @property
    def vlmax(self):
        return self.lmul * VLEN // self.sew

    def element(self, base, index, eew, regs=None):
        regs = self.vregs if regs is None else regs
        size = eew // 8
        offset = index * size
        register = base + offset // VLENB
        offset %= VLENB
        return int.from_bytes(regs[register][offset:offset + size], "little")

    def set_element(self, base, index, eew, value):
        size = eew // 8
        offset = index * size
        register = base + offset // VLENB
        offset %= VLENB
        self.vregs[register][offset:offset + size] = (value & ((1 << eew) - 1)).to_bytes(size, "little")

    def mask_bit(self, register, index, regs=None):
        regs = self.vregs if regs is None else regs
        return (regs[register][index >> 3] >> (index & 7)) & 1

    def set_mask_bit(self, register, index, value):
        byte = self.vregs[register][index >> 3]
        bit = 1 << (index & 7)
        self.vregs[register][index >> 3] = (byte | bit) if value else (byte & ~bit)

    # INTERFACE

    classify = staticmethod(classify)
    writes_rd = staticmethod(writes_rd)

    def execute(self, insn, rs1, rs2):
        insn &= 0xFFFFFFFF
        rs1 &= 0xFFFFFFFF
        rs2 &= 0xFFFFFFFF
        decoded = decode(insn)
        try:
            if decoded is None:
                raise _Illegal()
            if decoded.kind == "csr":
                return Response(data=self._csr(decoded, rs1))
            if decoded.kind == "vset":
                return Response(data=self._vset(decoded, rs1, rs2))
            if self.vill:
                raise _Illegal()
            if decoded.kind in ("load", "store"):
                data = self._memory(decoded, rs1, rs2)
            else:
                data = self._arith(decoded, rs1)
        except _Illegal:
            return Response(trap=True, data=insn, cause=CAUSE_ILLEGAL, vstart=self.vstart)
        except _Trap as trap:
            self.vstart = trap.vstart
            return Response(trap=True, data=trap.tval, cause=trap.cause, vstart=trap.vstart)
        self.vstart = 0
        return Response(data=data)

    # CONFIGURATION

    def read_csr(self, csr):
        return {
            CSR_VSTART: self.vstart,
            CSR_VXSAT: self.vxsat,
            CSR_VXRM: self.vxrm,
            CSR_VCSR: (self.vxrm << 1) | self.vxsat,
            CSR_VL: self.vl,
            CSR_VTYPE: self.vtype,
            CSR_VLENB: VLENB,
        }[csr]

    def _csr(self, decoded, rs1):
        csr = decoded.insn >> 20
        source = rs1 if decoded.funct3 < 4 else decoded.rs1
        writes = decoded.funct3 in (1, 5) or decoded.rs1 != 0
        old = self.read_csr(csr)
        if writes:
            operation = decoded.funct3 & 3
            if operation == 1:
                new = source
            elif operation == 2:
                new = old | source
            else:
                new = old & ~source
            if csr == CSR_VSTART:
                self.vstart = new & 0x1FF
            elif csr == CSR_VXSAT:
                self.vxsat = new & 1
            elif csr == CSR_VXRM:
                self.vxrm = new & 3
            elif csr == CSR_VCSR:
                self.vxrm = (new >> 1) & 3
                self.vxsat = new & 1
        return old

    @staticmethod
    def _vtype_legal(vtype):
        if vtype >> 31 or (vtype >> 8) & 0x7FFFFF:
            return False
        return (vtype >> 3) & 7 <= 2 and vtype & 7 <= 3

    def _vset(self, decoded, rs1, rs2):
        insn = decoded.insn
        if decoded.name == "vsetvli":
            new_vtype = (insn >> 20) & 0x7FF
        elif decoded.name == "vsetivli":
            new_vtype = (insn >> 20) & 0x3FF
        else:
            new_vtype = rs2
        self.vstart = 0
        if not self._vtype_legal(new_vtype):
            self.vtype, self.vl = VILL, 0
            return 0
        old_vlmax = None if self.vill else self.vlmax
        vlmax = (1 << (new_vtype & 7)) * VLEN // (8 << ((new_vtype >> 3) & 7))

        if decoded.name == "vsetivli":
            avl = decoded.rs1
        elif decoded.rs1 != 0:
            avl = rs1
        elif decoded.vd != 0:
            avl = vlmax
        else:
            if old_vlmax != vlmax:
                self.vtype, self.vl = VILL, 0
                return 0
            avl = self.vl
        self.vtype = new_vtype
        self.vl = min(avl, vlmax)
        return self.vl

    # ARITHMETIC

    def _check_group(self, register, size):
        if register % size:
            raise _Illegal()

    def _scalar_operand(self, decoded, rs1, sew):
        if decoded.form == "vx":
            return rs1 & ((1 << sew) - 1)
        if decoded.name in SHIFTS or decoded.name in ("vslideup", "vslidedown"):
            return decoded.rs1
        return _signed(decoded.rs1, 5) & ((1 << sew) - 1)

    def _arith(self, d, rs1):
        sew, lmul = self.sew, self.lmul
        name = d.name
        masked = d.vm == 0 and name != "vmerge"
        wide = name in WIDENING or name in WIDE_SOURCE
        narrow = name in NARROWING
        vv = d.form == "vv"

        # legality
        if (wide or narrow) and (sew > 16 or lmul > 4):
            raise _Illegal()
        if name in ("vwredsumu", "vwredsum") and sew > 16:
            raise _Illegal()
        if name in REDUCTIONS:
            self._check_group(d.rs2, lmul)
            if self.vstart != 0:
                raise _Illegal()
        elif name in ("vmv.x.s", "vmv.s.x"):
            pass
        elif name in COMPARES:
            self._check_group(d.rs2, lmul)
            if not _overlap_allowed(d.vd, 1, 1, d.rs2, sew, lmul):
                raise _Illegal()
            if vv:
                self._check_group(d.rs1, lmul)
                if not _overlap_allowed(d.vd, 1, 1, d.rs1, sew, lmul):
                    raise _Illegal()
        elif wide:
            self._check_group(d.vd, 2 * lmul)
            if name in WIDE_SOURCE:
                self._check_group(d.rs2, 2 * lmul)
                if not _overlap_allowed(d.vd, 2 * sew, 2 * lmul, d.rs2, 2 * sew, 2 * lmul):
                    raise _Illegal()
            else:
                self._check_group(d.rs2, lmul)
                if not _overlap_allowed(d.vd, 2 * sew, 2 * lmul, d.rs2, sew, lmul):
                    raise _Illegal()
            if vv:
                self._check_group(d.rs1, lmul)
                if not _overlap_allowed(d.vd, 2 * sew, 2 * lmul, d.rs1, sew, lmul):
                    raise _Illegal()
        elif narrow:
            self._check_group(d.vd, lmul)
            self._check_group(d.rs2, 2 * lmul)
            if not _overlap_allowed(d.vd, sew, lmul, d.rs2, 2 * sew, 2 * lmul):
                raise _Illegal()
            if vv:
                self._check_group(d.rs1, lmul)
        else:
            self._check_group(d.vd, lmul)
            if name != "vmv.v":
                self._check_group(d.rs2, lmul)
            if vv:
                self._check_group(d.rs1, lmul)
            if name == "vslideup" and _overlaps(d.vd, lmul, d.rs2, lmul):
                raise _Illegal()

        source = [bytes(register) for register in self.vregs]

        if name == "vmv.x.s":
            return _signed(self.element(d.rs2, 0, sew, source), sew) & 0xFFFFFFFF
        if name == "vmv.s.x":
            if self.vstart < self.vl:
                self.set_element(d.vd, 0, sew, rs1)
            return 0
        if name in REDUCTIONS:
            self._reduction(d, sew, source)
            return 0

        scalar = None if vv else self._scalar_operand(d, rs1, sew)
        if name in ("vslideup", "vslidedown"):
            self._slide(d, scalar if d.form == "vi" else rs1, sew, masked, source)
            return 0

        saturated = False
        for index in range(self.vstart, self.vl):
            if masked and not self.mask_bit(0, index, source):
                continue
            if name in WIDE_SOURCE or narrow:
                a = self.element(d.rs2, index, 2 * sew, source)
            elif name == "vmv.v":
                a = 0
            else:
                a = self.element(d.rs2, index, sew, source)
            b = self.element(d.rs1, index, sew, source) if vv else scalar

            if name in COMPARES:
                self.set_mask_bit(d.vd, index, self._compare(name, a, b, sew))
                continue
            if name == "vmerge":
                result = b if self.mask_bit(0, index, source) else a
            elif name == "vmv.v":
                result = b
            elif name in ACCUMULATE:
                accumulator = self.element(d.vd, index, sew, source)
                product = a * b
                result = accumulator + product if name == "vmacc" else accumulator - product
            else:
                result, clipped = self._operate(name, a, b, sew)
                saturated |= clipped
            self.set_element(d.vd, index, 2 * sew if wide else sew, result)
        if saturated:
            self.vxsat = 1
        return 0

    @staticmethod
    def _compare(name, a, b, sew):
        sa, sb = _signed(a, sew), _signed(b, sew)
        return {
            "vmseq": a == b, "vmsne": a != b,
            "vmsltu": a < b, "vmslt": sa < sb,
            "vmsleu": a <= b, "vmsle": sa <= sb,
            "vmsgtu": a > b, "vmsgt": sa > sb,
        }[name]

    def _operate(self, name, a, b, sew):
        """One element of a SEW operation; returns (result, saturated)."""
        sa, sb = _signed(a, sew), _signed(b, sew)
        mask = (1 << sew) - 1
        shift = b & (sew - 1)
        wide_shift = b & (2 * sew - 1)
        vxrm = self.vxrm

        if name == "vadd":
            return a + b, False
        if name == "vsub":
            return a - b, False
        if name == "vrsub":
            return b - a, False
        if name == "vand":
            return a & b, False
        if name == "vor":
            return a | b, False
        if name == "vxor":
            return a ^ b, False
        if name == "vsll":
            return a << shift, False
        if name == "vsrl":
            return a >> shift, False
        if name == "vsra":
            return sa >> shift, False
        if name == "vminu":
            return min(a, b), False
        if name == "vmin":
            return min(sa, sb), False
        if name == "vmaxu":
            return max(a, b), False
        if name == "vmax":
            return max(sa, sb), False

        if name == "vsaddu":
            return _clip_unsigned(a + b, sew)
        if name == "vsadd":
            return _clip_signed(sa + sb, sew)
        if name == "vssubu":
            return _clip_unsigned(a - b, sew)
        if name == "vssub":
            return _clip_signed(sa - sb, sew)
        if name == "vaaddu":
            return _roundoff(a + b, 1, vxrm), False
        if name == "vaadd":
            return _roundoff(sa + sb, 1, vxrm), False
        if name == "vasubu":
            return _roundoff(a - b, 1, vxrm), False
        if name == "vasub":
            return _roundoff(sa - sb, 1, vxrm), False
        if name == "vsmul":
            return _clip_signed(_roundoff(sa * sb, sew - 1, vxrm), sew)

        if name == "vnsrl":
            return a >> wide_shift, False
        if name == "vnsra":
            return _signed(a, 2 * sew) >> wide_shift, False
        if name == "vnclipu":
            return _clip_unsigned(_roundoff(a, wide_shift, vxrm), sew)
        if name == "vnclip":
            return _clip_signed(_roundoff(_signed(a, 2 * sew), wide_shift, vxrm), sew)

        if name == "vwaddu":
            return a + b, False
        if name == "vwadd":
            return sa + sb, False
        if name == "vwsubu":
            return a - b, False
        if name == "vwsub":
            return sa - sb, False
        if name == "vwaddu.w":
            return a + b, False
        if name == "vwadd.w":
            return _signed(a, 2 * sew) + sb, False
        if name == "vwsubu.w":
            return a - b, False
        if name == "vwsub.w":
            return _signed(a, 2 * sew) - sb, False

        if name == "vmul":
            return a * b, False
        if name == "vmulh":
            return (sa * sb) >> sew, False
        if name == "vmulhu":
            return (a * b) >> sew, False
        if name == "vmulhsu":
            return (sa * b) >> sew, False
        if name == "vwmulu":
            return a * b, False
        if name == "vwmulsu":
            return sa * b, False
        if name == "vwmul":
            return sa * sb, False
        raise AssertionError(f"no semantics for {name} ({mask:x})")

    def _reduction(self, d, sew, source):
        if self.vl == 0:
            return
        widening = d.name in ("vwredsumu", "vwredsum")
        result_eew = 2 * sew if widening else sew
        accumulator = self.element(d.rs1, 0, result_eew, source)
        signed = d.name in ("vredsum", "vredmin", "vredmax", "vwredsum")
        if signed:
            accumulator = _signed(accumulator, result_eew)
        for index in range(self.vl):
            if d.vm == 0 and not self.mask_bit(0, index, source):
                continue
            value = self.element(d.rs2, index, sew, source)
            if signed:
                value = _signed(value, sew)
            if d.name in ("vredsum", "vwredsumu", "vwredsum"):
                accumulator += value
            elif d.name in ("vredmin", "vredminu"):
                accumulator = min(accumulator, value)
            else:
                accumulator = max(accumulator, value)
        self.set_element(d.vd, 0, result_eew, accumulator)

    def _slide(self, d, offset, sew, masked, source):
        vlmax = self.vlmax
        if d.name == "vslideup":
            for index in range(max(self.vstart, offset), self.vl):
                if masked and not self.mask_bit(0, index, source):
                    continue
                self.set_element(d.vd, index, sew, self.element(d.rs2, index - offset, sew, source))
        else:
            for index in range(self.vstart, self.vl):
                if masked and not self.mask_bit(0, index, source):
                    continue
                position = index + offset
                value = self.element(d.rs2, position, sew, source) if position < vlmax else 0
                self.set_element(d.vd, index, sew, value)

    # MEMORY

    def _memory(self, d, rs1, rs2):
        sew, lmul = self.sew, self.lmul
        store = d.kind == "store"
        if d.name == "indexed":
            data_eew, data_size = sew, lmul
            index_emul = d.eew * lmul / sew
            if index_emul > 8:
                raise _Illegal()
            index_size = max(1, int(index_emul))
            self._check_group(d.rs2, index_size)
            self._check_group(d.vd, data_size)
            if not store and not _overlap_allowed(d.vd, data_eew, data_size, d.rs2, d.eew, index_size,
                                                  src_fractional=index_emul < 1):
                raise _Illegal()
        else:
            data_eew = d.eew
            emul = d.eew * lmul / sew
            if emul > 8:
                raise _Illegal()
            data_size = max(1, int(emul))
            self._check_group(d.vd, data_size)

        if self.vstart >= self.vl:
            return 0
        if self.mem is None:
            raise RuntimeError("vector memory access with no memory attached")

        source = [bytes(register) for register in self.vregs]
        width = data_eew // 8
        stride = _signed(rs2, 32)
        for index in range(self.vstart, self.vl):
            if d.vm == 0 and not self.mask_bit(0, index, source):
                continue
            if d.name == "unit":
                address = rs1 + index * width
            elif d.name == "strided":
                address = rs1 + index * stride
            else:
                address = rs1 + self.element(d.rs2, index, d.eew, source)
            address &= 0xFFFFFFFF
            # unit-stride accesses move whole beats, so only strided and indexed elements must be aligned
            if d.name != "unit" and address % width:
                raise _Trap(CAUSE_STORE_MISALIGNED if store else CAUSE_LOAD_MISALIGNED, address, index)
            if any((address + byte) & 0xFFFFFFFF in self.fault_addresses for byte in range(width)):
                raise _Trap(CAUSE_STORE_FAULT if store else CAUSE_LOAD_FAULT, address, index)
            if store:
                value = self.element(d.vd, index, data_eew, source)
                self.mem.write(address, value.to_bytes(width, "little"))
            else:
                value = int.from_bytes(self.mem.read(address, width), "little")
                self.set_element(d.vd, index, data_eew, value)
        return 0
