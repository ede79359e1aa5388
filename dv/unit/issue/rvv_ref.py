"""Reference decoder and vector-state model for the issue unit, written from RVV 1.0
and the interface specification of Raglan-VPU."""

import os
import re

VLEN = 512
ELEN = 32
NREG = 32
EG_BYTES = 16

UNIT_INDEX = {"ALU": 0, "ALU1": 1, "MUL": 2, "RDP": 3, "LSU": 4}
UNIT_NONE = 7

OPC_OPV = 0x57
OPC_LOAD_FP = 0x07
OPC_STORE_FP = 0x27
OPC_SYSTEM = 0x73

CSR_VSTART = 0x008
CSR_VXSAT = 0x009
CSR_VXRM = 0x00A
CSR_VCSR = 0x00F
CSR_VL = 0xC20
CSR_VTYPE = 0xC21
CSR_VLENB = 0xC22
CSR_RW = (CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR)
CSR_RO = (CSR_VL, CSR_VTYPE, CSR_VLENB)


def read_defines(path=None):
    """Constants of the shared definitions file, as name -> int."""
    if path is None:
        path = os.environ.get("RGV_DEFINES")
    if path is None:
        here = os.path.dirname(os.path.abspath(__file__))
        path = os.path.join(here, "..", "..", "..", "rtl", "rgv_defines.vh")
    consts = {}
    pattern = re.compile(r"localparam\s+(?:integer|\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);")
    for line in open(path):
        match = pattern.search(line)
        if not match:
            continue
        name, text = match.group(1), match.group(2).strip()
        sized = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
        if sized:
            base = {"b": 2, "d": 10, "h": 16}[sized.group(2)]
            consts[name] = int(sized.group(3).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            consts[name] = int(text)
    return consts


def bits(word, hi, lo):
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


# Integer OP-V tables of RVV 1.0: funct6 -> (mnemonic, forms, unit, operation, shape).
# Forms: V = .vv, X = .vx, I = .vi for the OPI group; V = OPMVV and X = OPMVX for OPM.
OPI = {
    0b000000: ("vadd", "VXI", "ALU", "ALU_ADD", "plain"),
    0b000010: ("vsub", "VX", "ALU", "ALU_SUB", "plain"),
    0b000011: ("vrsub", "XI", "ALU", "ALU_RSUB", "plain"),
    0b000100: ("vminu", "VX", "ALU", "ALU_MINU", "plain"),
    0b000101: ("vmin", "VX", "ALU", "ALU_MIN", "plain"),
    0b000110: ("vmaxu", "VX", "ALU", "ALU_MAXU", "plain"),
    0b000111: ("vmax", "VX", "ALU", "ALU_MAX", "plain"),
    0b001001: ("vand", "VXI", "ALU", "ALU_AND", "plain"),
    0b001010: ("vor", "VXI", "ALU", "ALU_OR", "plain"),
    0b001011: ("vxor", "VXI", "ALU", "ALU_XOR", "plain"),
    0b001110: ("vslideup", "XI", "RDP", "RDP_SLIDEUP", "slideup"),
    0b001111: ("vslidedown", "XI", "RDP", "RDP_SLIDEDOWN", "slidedown"),
    0b010111: ("vmerge", "VXI", "ALU", "ALU_MERGE", "merge"),
    0b011000: ("vmseq", "VXI", "ALU", "ALU_MSEQ", "compare"),
    0b011001: ("vmsne", "VXI", "ALU", "ALU_MSNE", "compare"),
    0b011010: ("vmsltu", "VX", "ALU", "ALU_MSLTU", "compare"),
    0b011011: ("vmslt", "VX", "ALU", "ALU_MSLT", "compare"),
    0b011100: ("vmsleu", "VXI", "ALU", "ALU_MSLEU", "compare"),
    0b011101: ("vmsle", "VXI", "ALU", "ALU_MSLE", "compare"),
    0b011110: ("vmsgtu", "XI", "ALU", "ALU_MSGTU", "compare"),
    0b011111: ("vmsgt", "XI", "ALU", "ALU_MSGT", "compare"),
    0b100000: ("vsaddu", "VXI", "ALU", "ALU_SADDU", "plain"),
    0b100001: ("vsadd", "VXI", "ALU", "ALU_SADD", "plain"),
    0b100010: ("vssubu", "VX", "ALU", "ALU_SSUBU", "plain"),
    0b100011: ("vssub", "VX", "ALU", "ALU_SSUB", "plain"),
    0b100101: ("vsll", "VXI", "ALU", "ALU_SLL", "plain"),
    0b100111: ("vsmul", "VX", "MUL", "MUL_SMUL", "plain"),
    0b101000: ("vsrl", "VXI", "ALU", "ALU_SRL", "plain"),
    0b101001: ("vsra", "VXI", "ALU", "ALU_SRA", "plain"),
    0b101100: ("vnsrl", "VXI", "ALU", "ALU_NSRL", "narrow"),
    0b101101: ("vnsra", "VXI", "ALU", "ALU_NSRA", "narrow"),
    0b101110: ("vnclipu", "VXI", "ALU", "ALU_NCLIPU", "narrow"),
    0b101111: ("vnclip", "VXI", "ALU", "ALU_NCLIP", "narrow"),
    0b110000: ("vwredsumu", "V", "RDP", "RDP_WREDSUMU", "wide_reduction"),
    0b110001: ("vwredsum", "V", "RDP", "RDP_WREDSUM", "wide_reduction"),
}

OPM = {
    0b000000: ("vredsum", "V", "RDP", "RDP_REDSUM", "reduction"),
    0b000100: ("vredminu", "V", "RDP", "RDP_REDMINU", "reduction"),
    0b000101: ("vredmin", "V", "RDP", "RDP_REDMIN", "reduction"),
    0b000110: ("vredmaxu", "V", "RDP", "RDP_REDMAXU", "reduction"),
    0b000111: ("vredmax", "V", "RDP", "RDP_REDMAX", "reduction"),
    0b001000: ("vaaddu", "VX", "ALU", "ALU_AADDU", "plain"),
    0b001001: ("vaadd", "VX", "ALU", "ALU_AADD", "plain"),
    0b001010: ("vasubu", "VX", "ALU", "ALU_ASUBU", "plain"),
    0b001011: ("vasub", "VX", "ALU", "ALU_ASUB", "plain"),
    0b010000: ("vmv_scalar", "VX", "RDP", None, "scalar_move"),
    0b100100: ("vmulhu", "VX", "MUL", "MUL_MULHU", "plain"),
    0b100101: ("vmul", "VX", "MUL", "MUL_MUL", "plain"),
    0b100110: ("vmulhsu", "VX", "MUL", "MUL_MULHSU", "plain"),
    0b100111: ("vmulh", "VX", "MUL", "MUL_MULH", "plain"),
    0b101101: ("vmacc", "VX", "MUL", "MUL_MACC", "accumulate"),
    0b101111: ("vnmsac", "VX", "MUL", "MUL_NMSAC", "accumulate"),
    0b110000: ("vwaddu", "VX", "ALU", "ALU_WADDU", "widen"),
    0b110001: ("vwadd", "VX", "ALU", "ALU_WADD", "widen"),
    0b110010: ("vwsubu", "VX", "ALU", "ALU_WSUBU", "widen"),
    0b110011: ("vwsub", "VX", "ALU", "ALU_WSUB", "widen"),
    0b110100: ("vwaddu.w", "VX", "ALU", "ALU_WADDU", "widen_w"),
    0b110101: ("vwadd.w", "VX", "ALU", "ALU_WADD", "widen_w"),
    0b110110: ("vwsubu.w", "VX", "ALU", "ALU_WSUBU", "widen_w"),
    0b110111: ("vwsub.w", "VX", "ALU", "ALU_WSUB", "widen_w"),
    0b111000: ("vwmulu", "VX", "MUL", "MUL_WMULU", "widen"),
    0b111010: ("vwmulsu", "VX", "MUL", "MUL_WMULSU", "widen"),
    0b111011: ("vwmul", "VX", "MUL", "MUL_WMUL", "widen"),
}

# .vi forms whose immediate is unsigned (shift amounts, clip shifts, slide offsets)
UNSIGNED_IMM = {"vsll", "vsrl", "vsra", "vnsrl", "vnsra", "vnclipu", "vnclip", "vslideup", "vslidedown"}


class Operand:
    """A register group used by an instruction: EEW in bits (0 for a mask) and register count."""

    def __init__(self, base, eew, regs, fractional=False):
        self.base = base
        self.eew = eew
        self.regs = regs
        self.fractional = fractional  # EMUL below 1, held in one register

    def set(self):
        return set(range(self.base, self.base + max(1, int(self.regs))))


class State:
    """Architectural vector state as the issue unit holds it."""

    def __init__(self):
        self.vill = True
        self.vtype = 0
        self.vl = 0
        self.vstart = 0
        self.vxrm = 0
        self.vxsat = 0

    def sew(self):
        return 8 << bits(self.vtype, 5, 3)

    def lmul(self):
        return 1 << bits(self.vtype, 2, 0)

    def vlmax(self):
        return self.lmul() * VLEN // self.sew()

    def vtype_word(self):
        return 0x8000_0000 if self.vill else self.vtype


class Outcome:
    """What the issue unit must do with one instruction."""

    def __init__(self):
        self.kind = None  # "illegal", "vset", "csr", "unit"
        self.data = 0
        self.unit = None
        self.fields = {}
        self.dst = set()
        self.src = set()
        self.clr = set()
        self.groups = {}
        self.used = set()
        self.reads_vd = False  # vd is a source: an accumulator or store data
        self.sync = False
        self.aligned = False


def parse_vtype(value):
    """Returns (vill, vtype bits 7:0) for a requested vtype."""
    vlmul = value & 7
    vsew = (value >> 3) & 7
    ill = (value >> 8) != 0 or vlmul >= 4 or vsew >= 3
    return (True, 0) if ill else (False, value & 0xFF)


def vlmax_of(vtype):
    sew = 8 << ((vtype >> 3) & 7)
    lmul = 1 << (vtype & 7)
    return lmul * VLEN // sew


def overlap_legal(dst, src):
    """RVV 1.0 section 5.2: may the destination group share registers with the source group?"""
    common = dst.set() & src.set()
    if not common:
        return True
    if dst.eew == src.eew:
        return True
    if dst.eew < src.eew:
        # narrower destination: only in the lowest-numbered part of the source
        return min(dst.set()) == min(src.set())
    # wider destination: source EMUL at least 1 and in the highest-numbered part of the destination
    return not src.fractional and max(src.set()) == max(dst.set())


class Reference:
    def __init__(self, consts):
        self.c = consts
        self.state = State()

    # decode and check one instruction against the current state, and update the state
    def step(self, insn, rs1, rs2):
        opcode = insn & 0x7F
        funct3 = bits(insn, 14, 12)
        if opcode == OPC_OPV and funct3 == 0b111:
            out = self._vset(insn, rs1, rs2)
        elif opcode == OPC_SYSTEM:
            out = self._csr(insn, rs1)
        elif opcode == OPC_OPV:
            out = self._arith(insn, rs1)
        elif opcode in (OPC_LOAD_FP, OPC_STORE_FP):
            out = self._memory(insn, rs1, rs2)
        else:
            out = self._illegal(insn)
        if out.kind == "illegal":
            out.data = insn
        if out.kind in ("unit", "vset"):
            out.fields["vstart"] = self.state.vstart
            self.state.vstart = 0
        return out

    def _illegal(self, insn):
        out = Outcome()
        out.kind = "illegal"
        out.data = insn
        return out

    def _vset(self, insn, rs1, rs2):
        st = self.state
        rd = bits(insn, 11, 7)
        rs1_field = bits(insn, 19, 15)
        if bits(insn, 31, 31) == 0:
            requested, avl, immediate = bits(insn, 30, 20), rs1, False
        elif bits(insn, 31, 30) == 0b11:
            requested, avl, immediate = bits(insn, 29, 20), rs1_field, True
        elif bits(insn, 31, 25) == 0b1000000:
            requested, avl, immediate = rs2, rs1, False
        else:
            return self._illegal(insn)
        ill, vtype = parse_vtype(requested)
        if not immediate and rs1_field == 0 and rd == 0:
            if not ill and (st.vill or vlmax_of(vtype) != st.vlmax()):
                ill = True
            new_vl = st.vl
        elif not immediate and rs1_field == 0:
            new_vl = vlmax_of(vtype) if not ill else 0
        else:
            new_vl = min(avl, vlmax_of(vtype)) if not ill else 0
        if ill:
            vtype, new_vl = 0, 0
        st.vill, st.vtype, st.vl = ill, vtype, new_vl
        out = Outcome()
        out.kind = "vset"
        out.data = new_vl
        return out

    def _csr(self, insn, rs1):
        st = self.state
        funct3 = bits(insn, 14, 12)
        number = bits(insn, 31, 20)
        uimm = bits(insn, 19, 15)
        if funct3 in (0, 4):
            return self._illegal(insn)
        source = uimm if funct3 & 4 else rs1
        writes = (funct3 & 3) == 1 or uimm != 0
        if number in CSR_RO and writes:
            return self._illegal(insn)
        if number not in CSR_RO and number not in CSR_RW:
            return self._illegal(insn)
        old = {
            CSR_VSTART: st.vstart,
            CSR_VXSAT: st.vxsat,
            CSR_VXRM: st.vxrm,
            CSR_VCSR: (st.vxrm << 1) | st.vxsat,
            CSR_VL: st.vl,
            CSR_VTYPE: st.vtype_word(),
            CSR_VLENB: VLEN // 8,
        }[number]
        if writes:
            op = funct3 & 3
            new = source if op == 1 else (old | source) if op == 2 else (old & ~source)
            new &= 0xFFFF_FFFF
            if number == CSR_VSTART:
                st.vstart = new & 0x1FF
            elif number == CSR_VXSAT:
                st.vxsat = new & 1
            elif number == CSR_VXRM:
                st.vxrm = new & 3
            elif number == CSR_VCSR:
                st.vxsat = new & 1
                st.vxrm = (new >> 1) & 3
        out = Outcome()
        out.kind = "csr"
        out.data = old
        out.sync = number in CSR_RW
        return out

    def _operand_fields(self, out, insn, form, scalar):
        out.fields["masked"] = bits(insn, 25, 25) == 0
        out.fields["vd"] = bits(insn, 11, 7)
        out.fields["vs1"] = bits(insn, 19, 15)
        out.fields["vs2"] = bits(insn, 24, 20)
        out.fields["scalar"] = scalar
        out.fields["form"] = form

    def _finish(self, out, insn, operands, dst, sources, exempt_v0=False):
        """Shared legality and mask computation for a vector instruction."""
        st = self.state
        masked = bits(insn, 25, 25) == 0
        ops = [dst] + sources if dst is not None else list(sources)
        for op in ops:
            if op.regs > 8 or op.regs < 1:
                return self._illegal(insn)
            if op.base % int(op.regs) != 0:
                return self._illegal(insn)
        if dst is not None:
            for src in sources:
                if not overlap_legal(dst, src):
                    return self._illegal(insn)
            if masked and not exempt_v0 and 0 in dst.set():
                return self._illegal(insn)
        out.dst = dst.set() if dst is not None else set()
        out.src = set()
        for src in sources:
            out.src |= src.set()
        if masked:
            out.src.add(0)
        out.groups = operands
        # element groups written, for the scoreboard
        out.clr = set()
        if dst is not None and st.vl > 0 and st.vstart < st.vl:
            if dst.eew == 0:
                for i in range(st.vstart, st.vl):
                    out.clr.add(4 * dst.base + i // (8 * EG_BYTES))
            elif out.fields.get("single_dst"):
                out.clr.add(4 * dst.base)
            else:
                # vslideup leaves the elements below its offset untouched (RVV 1.0)
                first = st.vstart
                if out.fields.get("slide_offset") is not None:
                    first = max(first, out.fields["slide_offset"])
                for i in range(first, st.vl):
                    out.clr.add(4 * dst.base + (i * dst.eew // 8) // EG_BYTES)
        return out

    def _arith(self, insn, rs1):
        st = self.state
        funct3 = bits(insn, 14, 12)
        funct6 = bits(insn, 31, 26)
        vm = bits(insn, 25, 25)
        vd, vs1, vs2 = bits(insn, 11, 7), bits(insn, 19, 15), bits(insn, 24, 20)
        if funct3 in (0b000, 0b100, 0b011):
            table = OPI
            form = {0b000: "V", 0b100: "X", 0b011: "I"}[funct3]
        elif funct3 in (0b010, 0b110):
            table = OPM
            form = {0b010: "V", 0b110: "X"}[funct3]
        else:
            return self._illegal(insn)
        if funct6 not in table:
            return self._illegal(insn)
        name, forms, unit, op, shape = table[funct6]
        if form not in forms:
            return self._illegal(insn)
        out = Outcome()
        out.kind = "unit"
        out.unit = unit
        # single-width element-wise operations resolve WAR and WAW per EG
        out.aligned = unit in ("ALU", "MUL") and shape in ("plain", "accumulate", "merge")
        imm = bits(insn, 19, 15)
        if form == "I":
            scalar = imm if name in UNSIGNED_IMM else (imm - 32 if imm & 16 else imm) & 0xFFFF_FFFF
        elif form == "X":
            scalar = rs1
        else:
            scalar = None
        self._operand_fields(out, insn, form, scalar)
        out.fields["wide_vs2"] = shape in ("widen_w", "narrow")

        # scalar moves
        if shape == "scalar_move":
            if vm == 0:
                return self._illegal(insn)
            if form == "V":
                if vs1 != 0:
                    return self._illegal(insn)
                op = "RDP_MVXS"
            else:
                if vs2 != 0:
                    return self._illegal(insn)
                op = "RDP_MVSX"
        out.fields["op"] = self.c["RGV_" + op]
        if st.vill:
            return self._illegal(insn)

        sew, lmul = st.sew(), st.lmul()
        v1 = [Operand(vs1, sew, lmul)] if form == "V" else []
        groups = {}
        if shape in ("plain", "accumulate", "slideup", "slidedown"):
            dst = Operand(vd, sew, lmul)
            sources = [Operand(vs2, sew, lmul)] + v1
            if shape == "accumulate":
                sources.append(Operand(vd, sew, lmul))
                out.reads_vd = True
            if shape == "slideup":
                out.fields["slide_offset"] = scalar
            if shape == "slideup" and dst.set() & sources[0].set():
                return self._illegal(insn)
        elif shape == "merge":
            dst = Operand(vd, sew, lmul)
            if vm == 1 and vs2 != 0:
                return self._illegal(insn)
            sources = ([Operand(vs2, sew, lmul)] if vm == 0 else []) + v1
        elif shape == "compare":
            dst = Operand(vd, 0, 1)
            sources = [Operand(vs2, sew, lmul)] + v1
        elif shape in ("widen", "widen_w", "narrow"):
            if sew > 16 or lmul > 4:
                return self._illegal(insn)
            if shape == "widen":
                dst = Operand(vd, 2 * sew, 2 * lmul)
                sources = [Operand(vs2, sew, lmul)] + v1
            elif shape == "widen_w":
                dst = Operand(vd, 2 * sew, 2 * lmul)
                sources = [Operand(vs2, 2 * sew, 2 * lmul)] + v1
            else:
                dst = Operand(vd, sew, lmul)
                sources = [Operand(vs2, 2 * sew, 2 * lmul)] + v1
        elif shape in ("reduction", "wide_reduction"):
            if st.vstart != 0:
                return self._illegal(insn)
            width = sew
            if shape == "wide_reduction":
                width = 2 * sew
                if width > ELEN:
                    return self._illegal(insn)
            out.fields["single_dst"] = True
            dst = Operand(vd, width, 1)
            sources = [Operand(vs2, sew, lmul), Operand(vs1, width, 1)]
            # the scalar destination may overlap anything, v0 included
            result = self._finish(out, insn, None, None, sources)
            if result.kind == "illegal":
                return result
            out.dst = dst.set()
            out.clr = {4 * vd} if st.vl > 0 and st.vstart < st.vl else set()
            out.groups = {"vd": dst.set(), "vs1": {vs1}, "vs2": sources[0].set()}
            out.used = {"vd", "vs1", "vs2"}
            return out
        elif shape == "scalar_move":
            if op == "RDP_MVXS":
                dst = None
                sources = [Operand(vs2, sew, 1)]
            else:
                out.fields["single_dst"] = True
                dst = Operand(vd, sew, 1)
                sources = []
        else:
            raise AssertionError(shape)

        out.used = {"vs2"} if (shape != "merge" or vm == 0) and op != "RDP_MVSX" else set()
        if dst is not None or shape == "accumulate":
            out.used.add("vd")
        if form == "V" and op != "RDP_MVXS":
            out.used.add("vs1")
        groups["vd"] = (dst.set() if dst is not None else set())
        groups["vs2"] = Operand(vs2, *(self._shape_vs2(shape, sew, lmul))).set()
        groups["vs1"] = Operand(vs1, sew, lmul).set()
        exempt = shape == "compare"
        return self._finish(out, insn, groups, dst, sources, exempt_v0=exempt)

    @staticmethod
    def _shape_vs2(shape, sew, lmul):
        if shape in ("widen_w", "narrow"):
            return (2 * sew, 2 * lmul)
        if shape == "scalar_move":
            return (sew, 1)
        return (sew, lmul)

    def _memory(self, insn, rs1, rs2):
        st = self.state
        width = bits(insn, 14, 12)
        store = (insn & 0x7F) == OPC_STORE_FP
        eew = {0b000: 8, 0b101: 16, 0b110: 32}.get(width)
        nf, mew, mop = bits(insn, 31, 29), bits(insn, 28, 28), bits(insn, 27, 26)
        umop = bits(insn, 24, 20)
        if eew is None or nf != 0 or mew != 0 or mop == 0b11:
            return self._illegal(insn)
        if mop == 0b00 and umop != 0:
            return self._illegal(insn)
        out = Outcome()
        out.kind = "unit"
        out.unit = "LSU"
        self._operand_fields(out, insn, "X", rs1)
        out.fields["op"] = self.c["RGV_LSU_STORE" if store else "RGV_LSU_LOAD"]
        out.fields["mop"] = {0b00: 0, 0b01: 1, 0b10: 2}[mop]
        out.fields["eew"] = {8: 0, 16: 1, 32: 2}[eew]
        out.fields["rs2"] = rs2
        out.fields["wide_vs2"] = False
        if st.vill:
            return self._illegal(insn)
        sew, lmul = st.sew(), st.lmul()
        vd, vs2 = bits(insn, 11, 7), bits(insn, 24, 20)
        if mop == 0b01:
            data = Operand(vd, sew, lmul)
            index_regs = eew * lmul / sew
            sources = [Operand(vs2, eew, max(1, index_regs), fractional=index_regs < 1)]
        else:
            # EMUL below 1 takes one register
            data_regs = eew * lmul / sew
            data = Operand(vd, eew, max(1, data_regs), fractional=data_regs < 1)
            sources = []
        groups = {"vd": data.set(), "vs2": sources[0].set() if sources else set(), "vs1": set()}
        out.used = {"vd", "vs2"} if mop == 0b01 else {"vd"}
        if store:
            out.reads_vd = True
            result = self._finish(out, insn, groups, None, sources + [data])
            return result
        return self._finish(out, insn, groups, data, sources)
