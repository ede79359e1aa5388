"""Element semantics of the ALU instructions, after RVV 1.0 (integer, fixed-point,
widening, narrowing and compare instructions), on a 32 x 512-bit register file."""

VLEN_BYTES = 64
NREG = 32

OPS = [
    "ADD", "SUB", "RSUB", "AND", "OR", "XOR", "SLL", "SRL", "SRA", "MINU", "MIN", "MAXU", "MAX",
    "MERGE", "SADDU", "SADD", "SSUBU", "SSUB", "AADDU", "AADD", "ASUBU", "ASUB", "WADDU", "WADD",
    "WSUBU", "WSUB", "NSRL", "NSRA", "NCLIPU", "NCLIP",
    "MSEQ", "MSNE", "MSLTU", "MSLT", "MSLEU", "MSLE", "MSGTU", "MSGT",
]
OPCODE = {name: (index if index < 30 else 32 + index - 30) for index, name in enumerate(OPS)}

WIDENING = {"WADDU", "WADD", "WSUBU", "WSUB"}
NARROWING = {"NSRL", "NSRA", "NCLIPU", "NCLIP"}
COMPARES = {"MSEQ", "MSNE", "MSLTU", "MSLT", "MSLEU", "MSLE", "MSGTU", "MSGT"}
FIXED_POINT = {"SADDU", "SADD", "SSUBU", "SSUB", "AADDU", "AADD", "ASUBU", "ASUB", "NCLIPU", "NCLIP"}

# operand forms RVV 1.0 defines for each instruction
FORMS = {
    "ADD": "vv vx vi", "SUB": "vv vx", "RSUB": "vx vi", "AND": "vv vx vi", "OR": "vv vx vi",
    "XOR": "vv vx vi", "SLL": "vv vx vi", "SRL": "vv vx vi", "SRA": "vv vx vi",
    "MINU": "vv vx", "MIN": "vv vx", "MAXU": "vv vx", "MAX": "vv vx", "MERGE": "vv vx vi",
    "SADDU": "vv vx vi", "SADD": "vv vx vi", "SSUBU": "vv vx", "SSUB": "vv vx",
    "AADDU": "vv vx", "AADD": "vv vx", "ASUBU": "vv vx", "ASUB": "vv vx",
    "WADDU": "vv vx", "WADD": "vv vx", "WSUBU": "vv vx", "WSUB": "vv vx",
    "NSRL": "vv vx vi", "NSRA": "vv vx vi", "NCLIPU": "vv vx vi", "NCLIP": "vv vx vi",
    "MSEQ": "vv vx vi", "MSNE": "vv vx vi", "MSLTU": "vv vx", "MSLT": "vv vx",
    "MSLEU": "vv vx vi", "MSLE": "vv vx vi", "MSGTU": "vx vi", "MSGT": "vx vi",
}
# immediates of these are unsigned (uimm), the others sign-extended
UIMM = {"SLL", "SRL", "SRA", "NSRL", "NSRA", "NCLIPU", "NCLIP"}

RNU, RNE, RDN, ROD = 0, 1, 2, 3


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bit(value, index):
    return (value >> index) & 1 if index >= 0 else 0


def roundoff(value, shift, vxrm):
    """Vector fixed-point rounding: (value >> shift) + r, r from the rounding mode."""
    if shift == 0:
        return value
    guard = bit(value, shift - 1)
    sticky = 1 if shift >= 2 and (value & ((1 << (shift - 1)) - 1)) else 0
    lsb = bit(value, shift)
    if vxrm == RNU:
        r = guard
    elif vxrm == RNE:
        r = guard & (sticky | lsb)
    elif vxrm == RDN:
        r = 0
    else:
        r = (1 - lsb) & (1 if (guard or sticky) else 0)
    return (value >> shift) + r


class Vrf:
    def __init__(self, data=None):
        self.data = bytearray(data) if data is not None else bytearray(NREG * VLEN_BYTES)

    def copy(self):
        return Vrf(self.data)

    def get(self, reg, index, eew):
        size = eew // 8
        offset = reg * VLEN_BYTES + index * size
        return int.from_bytes(self.data[offset:offset + size], "little")

    def put(self, reg, index, eew, value):
        size = eew // 8
        offset = reg * VLEN_BYTES + index * size
        self.data[offset:offset + size] = (value & ((1 << eew) - 1)).to_bytes(size, "little")

    def mask_bit(self, reg, index):
        return (self.data[reg * VLEN_BYTES + index // 8] >> (index % 8)) & 1

    def put_mask_bit(self, reg, index, value):
        offset = reg * VLEN_BYTES + index // 8
        self.data[offset] = (self.data[offset] & ~(1 << (index % 8))) | ((value & 1) << (index % 8))

    def eg(self, address):
        return int.from_bytes(self.data[address * 16:address * 16 + 16], "little")

    def put_eg(self, address, value):
        self.data[address * 16:address * 16 + 16] = value.to_bytes(16, "little")


def execute(vrf, ins):
    """Runs one instruction on vrf in place; returns True when an active element saturated."""
    op, sew, vl, vstart = ins["op"], ins["sew"], ins["vl"], ins["vstart"]
    masked = ins["masked"]
    vxrm = ins["vxrm"]
    mask = (1 << sew) - 1
    sat = False
    results = []
    for i in range(vstart, vl):
        mbit = vrf.mask_bit(0, i)
        if masked and not mbit and op != "MERGE":
            continue
        if ins["opnd"] == "vv":
            b = vrf.get(ins["vs1"], i, sew)
        else:
            b = ins["scalar"] & mask
        sb = to_signed(b, sew)
        if op in NARROWING:
            a = vrf.get(ins["vs2"], i, 2 * sew)
            shift = b & (2 * sew - 1)
            if op == "NSRL":
                value = a >> shift
            elif op == "NSRA":
                value = to_signed(a, 2 * sew) >> shift
            elif op == "NCLIPU":
                value = roundoff(a, shift, vxrm)
                if value > mask:
                    value, sat = mask, True
            else:
                value = roundoff(to_signed(a, 2 * sew), shift, vxrm)
                low, high = -(1 << (sew - 1)), (1 << (sew - 1)) - 1
                if value > high or value < low:
                    value, sat = min(max(value, low), high), True
            results.append(("elem", i, sew, value))
            continue
        if op in WIDENING:
            wide = 2 * sew
            if ins["wide_vs2"]:
                a = vrf.get(ins["vs2"], i, wide)
                sa = to_signed(a, wide)
            else:
                a = vrf.get(ins["vs2"], i, sew)
                sa = to_signed(a, sew)
            if op == "WADDU":
                value = a + b
            elif op == "WADD":
                value = sa + sb
            elif op == "WSUBU":
                value = a - b
            else:
                value = sa - sb
            results.append(("elem", i, wide, value))
            continue
        a = vrf.get(ins["vs2"], i, sew)
        sa = to_signed(a, sew)
        if op in COMPARES:
            value = {
                "MSEQ": a == b, "MSNE": a != b, "MSLTU": a < b, "MSLT": sa < sb,
                "MSLEU": a <= b, "MSLE": sa <= sb, "MSGTU": a > b, "MSGT": sa > sb,
            }[op]
            results.append(("mask", i, 1, int(value)))
            continue
        low, high = -(1 << (sew - 1)), (1 << (sew - 1)) - 1
        shift = b & (sew - 1)
        if op == "ADD":
            value = a + b
        elif op == "SUB":
            value = a - b
        elif op == "RSUB":
            value = b - a
        elif op == "AND":
            value = a & b
        elif op == "OR":
            value = a | b
        elif op == "XOR":
            value = a ^ b
        elif op == "SLL":
            value = a << shift
        elif op == "SRL":
            value = a >> shift
        elif op == "SRA":
            value = sa >> shift
        elif op == "MINU":
            value = min(a, b)
        elif op == "MIN":
            value = min(sa, sb)
        elif op == "MAXU":
            value = max(a, b)
        elif op == "MAX":
            value = max(sa, sb)
        elif op == "MERGE":
            value = b if (not masked or mbit) else a
        elif op == "SADDU":
            value = a + b
            if value > mask:
                value, sat = mask, True
        elif op == "SSUBU":
            value = a - b
            if value < 0:
                value, sat = 0, True
        elif op in ("SADD", "SSUB"):
            value = sa + sb if op == "SADD" else sa - sb
            if value > high or value < low:
                value, sat = min(max(value, low), high), True
        elif op == "AADDU":
            value = roundoff(a + b, 1, vxrm)
        elif op == "AADD":
            value = roundoff(sa + sb, 1, vxrm)
        elif op == "ASUBU":
            value = roundoff(a - b, 1, vxrm)
        elif op == "ASUB":
            value = roundoff(sa - sb, 1, vxrm)
        else:
            raise ValueError(op)
        results.append(("elem", i, sew, value))
    # every source is read before the destination is written
    for kind, i, eew, value in results:
        if kind == "mask":
            vrf.put_mask_bit(ins["vd"], i, value)
        else:
            vrf.put(ins["vd"], i, eew, value)
    return sat
