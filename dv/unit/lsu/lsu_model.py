"""RVV 1.0 model of vle/vse, vlse/vsse and vluxei/vsuxei with element-precise faults."""

EG_BITS = 128
EGS_PER_REG = 4
NEG = 128
MEM_SIZE = 1 << 16
XLEN_MASK = 0xFFFF_FFFF

MOP_UNIT, MOP_INDEXED, MOP_STRIDED = 0, 1, 2
CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_ACCESS = 4, 5
CAUSE_STORE_MISALIGNED, CAUSE_STORE_ACCESS = 6, 7


class Access:
    """One load or store as dispatched to the unit."""

    def __init__(self, store, mop, eew, sew, lmul, vl, vd, base, stride=0, vs2=0, masked=False,
                 vstart=0):
        self.store = store
        self.mop = mop
        self.eew = eew      # code: data EEW, or index EEW for indexed accesses
        self.sew = sew
        self.lmul = lmul
        self.vl = vl
        self.vd = vd
        self.vs2 = vs2
        self.base = base & XLEN_MASK
        self.stride = stride & XLEN_MASK
        self.masked = masked
        self.vstart = vstart
        self.rob = 0
        self.chk = 0
        self.prod = 0

    @property
    def data_eew(self):
        return self.sew if self.mop == MOP_INDEXED else self.eew

    def __repr__(self):
        kind = {MOP_UNIT: "unit", MOP_STRIDED: "strided", MOP_INDEXED: "indexed"}[self.mop]
        return (f"{'store' if self.store else 'load'} {kind} eew={8 << self.eew} sew={8 << self.sew} "
                f"lmul={1 << self.lmul} vl={self.vl} vstart={self.vstart} vd=v{self.vd} "
                f"vs2=v{self.vs2} base={self.base:#x} stride={self.stride:#x} "
                f"masked={int(self.masked)}")


def elem(egs, reg, index, nbytes):
    bit = index * nbytes * 8
    eg = reg * EGS_PER_REG + bit // EG_BITS
    return (egs[eg] >> (bit % EG_BITS)) & ((1 << (8 * nbytes)) - 1)


def set_elem(egs, reg, index, nbytes, value):
    bit = index * nbytes * 8
    eg = reg * EGS_PER_REG + bit // EG_BITS
    shift = bit % EG_BITS
    field = ((1 << (8 * nbytes)) - 1) << shift
    egs[eg] = (egs[eg] & ~field) | ((value << shift) & field)


def mask_bit(egs, index):
    return (egs[index // EG_BITS] >> (index % EG_BITS)) & 1


def element_address(acc, egs, i):
    nbytes = 1 << acc.data_eew
    if acc.mop == MOP_UNIT:
        return (acc.base + i * nbytes) & XLEN_MASK
    if acc.mop == MOP_STRIDED:
        return (acc.base + i * acc.stride) & XLEN_MASK
    return (acc.base + elem(egs, acc.vs2, i, 1 << acc.eew)) & XLEN_MASK


def active_elements(acc, egs):
    return [i for i in range(acc.vstart, acc.vl) if not acc.masked or mask_bit(egs, i)]


def register_groups(acc):
    """Registers the access reads and the registers it writes."""
    data = range(acc.vd, acc.vd + max(1, ((1 << acc.data_eew) << acc.lmul) >> acc.sew))
    reads = {0} if acc.masked else set()
    if acc.mop == MOP_INDEXED:
        reads |= set(range(acc.vs2, acc.vs2 + max(1, ((1 << acc.eew) << acc.lmul) >> acc.sew)))
    if acc.store:
        return reads | set(data), set()
    return reads, set(data)


def first_pass_writes(acc, egs):
    """Writes a store sends once when nothing fails: unit-stride beats with an active byte, or
    strided and indexed elements up to the first misaligned one."""
    nbytes = 1 << acc.data_eew
    blocks = set()
    count = 0
    for i in active_elements(acc, egs):
        addr = element_address(acc, egs, i)
        if acc.mop == MOP_UNIT:
            blocks |= {(addr + k) & ~0xF for k in range(nbytes)}
        elif addr % nbytes:
            break
        else:
            count += 1
    return len(blocks) if acc.mop == MOP_UNIT else count


def resolution(acc, egs, failed, fails):
    """Writes a store sends once every write on the bus has been answered, given its failed writes
    (address, AxSIZE, strobed bytes) in the order sent, and the faulting element or None. fails
    tells whether the memory answers a write with an error."""
    sent = []
    nbytes = 1 << acc.data_eew
    active = active_elements(acc, egs)
    if acc.mop != MOP_UNIT:
        addr = failed[0][0]
        return sent, next(i for i in active if element_address(acc, egs, i) == addr)
    for k, (beat, size, strobed) in enumerate(failed):
        if k:
            sent.append((beat, size))
            if not fails(beat, size, strobed):
                continue
        block = beat & ~0xF
        for i in active:
            addr = element_address(acc, egs, i)
            mine = [a for a in range(addr, addr + nbytes) if a & ~0xF == block]
            if not mine:
                continue
            if addr % nbytes == 0:
                sent.append((addr, acc.data_eew))
                if fails(addr, acc.data_eew, mine):
                    return sent, i
                continue
            for a in mine:
                sent.append((a, 0))
                if fails(a, 0, [a]):
                    return sent, i
    return sent, None


def overlaps(addr, nbytes, errors):
    for lo, hi in errors:
        for k in range(nbytes):
            a = (addr + k) % MEM_SIZE
            if lo <= a < hi:
                return True
    return False


class Outcome:
    def __init__(self):
        self.trap = False
        self.cause = 0
        self.tval = 0
        self.vstart = 0
        self.egs = None
        self.allowed = {}     # byte address -> set of values a store may leave there
        self.writes = []      # element groups the load writes, in order


def execute(acc, egs, mem, errors):
    """Runs one access on copies of the register file and memory, as RVV 1.0 defines it."""
    out = Outcome()
    out.egs = list(egs)
    nbytes = 1 << acc.data_eew
    active = active_elements(acc, egs)
    fault = None
    for i in active:
        addr = element_address(acc, egs, i)
        if acc.mop != MOP_UNIT and addr % nbytes:
            fault = (i, CAUSE_STORE_MISALIGNED if acc.store else CAUSE_LOAD_MISALIGNED, addr)
            break
        if overlaps(addr, nbytes, errors):
            fault = (i, CAUSE_STORE_ACCESS if acc.store else CAUSE_LOAD_ACCESS, addr)
            break
    limit = acc.vl
    if fault is not None:
        out.trap = True
        out.vstart, out.cause, out.tval = fault
        limit = fault[0]
    for i in active:
        addr = element_address(acc, egs, i)
        value = elem(egs, acc.vd, i, nbytes)
        if i < limit:
            if acc.store:
                for k in range(nbytes):
                    out.allowed.setdefault((addr + k) % MEM_SIZE, set()).add((value >> (8 * k)) & 0xFF)
            else:
                data = 0
                for k in range(nbytes):
                    data |= mem[(addr + k) % MEM_SIZE] << (8 * k)
                set_elem(out.egs, acc.vd, i, nbytes, data)
        elif acc.store and (i > limit or (i == limit and acc.mop == MOP_UNIT and nbytes > 1
                                            and acc.base % nbytes)):
            # elements above a faulting one may have been written, and so may the bytes of a
            # faulting unit-stride element at an unaligned address (its bytes in another beat, and
            # those retried after its failing byte)
            for k in range(nbytes):
                a = (addr + k) % MEM_SIZE
                out.allowed.setdefault(a, {mem[a]}).add((value >> (8 * k)) & 0xFF)
    if not acc.store and limit > acc.vstart:
        first = (acc.vstart * nbytes) // 16
        last = (limit * nbytes - 1) // 16
        out.writes = [acc.vd * EGS_PER_REG + g for g in range(first, last + 1)]
    return out
