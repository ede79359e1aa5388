LANES = 4
REGS = 32
EGS_PER_REG = 4
WORD_BYTES = 4
EG_BYTES = LANES * WORD_BYTES
VLENB = EGS_PER_REG * EG_BYTES

WORD_BITS = 39
EG_BITS = LANES * WORD_BITS

CHECK_POSITIONS = (1, 2, 4, 8, 16, 32)
DATA_POSITIONS = tuple(p for p in range(1, 39) if p not in CHECK_POSITIONS)


# SECDED CODE

def check_bits(data):
    """The seven check bits of a 32-bit word: c5..c0 in bits 5:0, overall parity in bit 6."""
    checks = 0
    for i in range(6):
        bit = 0
        for d, position in enumerate(DATA_POSITIONS):
            if position & (1 << i):
                bit ^= (data >> d) & 1
        checks |= bit << i
    parity = bin(data).count("1") + bin(checks).count("1")
    return checks | ((parity & 1) << 6)


_CHECK_TABLE = None


def _fast_check_bits(data):
    global _CHECK_TABLE
    if _CHECK_TABLE is None:
        # the code is linear, so one table per data byte is XORed together
        _CHECK_TABLE = [[check_bits(b << (8 * k)) for b in range(256)] for k in range(4)]
    return (_CHECK_TABLE[0][data & 0xFF] ^ _CHECK_TABLE[1][(data >> 8) & 0xFF]
            ^ _CHECK_TABLE[2][(data >> 16) & 0xFF] ^ _CHECK_TABLE[3][(data >> 24) & 0xFF])


def encode(data):
    data &= 0xFFFFFFFF
    return data | (_fast_check_bits(data) << 32)


def is_codeword(word):
    return encode(word & 0xFFFFFFFF) == word


def eg_address(reg, eg):
    return reg * EGS_PER_REG + eg


# REGISTER-FILE TEST ACCESS

class VrfError(AssertionError):
    pass


class VrfAccess:
    """Peek and poke of register-file words through the test-access names.

    Every change written into a word is also told to the block-level checker, whose undo-log
    restore check must know which bits the testbench changed and when. The checker gets the XOR
    of all changes so far in tb_flips, one bit per bit of the array."""

    def __init__(self, dut):
        self.dut = dut
        self._words = {}
        self._flips = 0
        try:
            self._flips_handle = dut.u_top_chk.tb_flips
        except AttributeError:
            self._flips_handle = None

    @staticmethod
    def _child(scope, name, index):
        try:
            return getattr(scope, name)[index]
        except (AttributeError, IndexError, KeyError, TypeError):
            return scope._id(f"{name}[{index}]", extended=False)

    def word_handle(self, lane, address):
        key = (lane, address)
        handle = self._words.get(key)
        if handle is None:
            lane_scope = self._child(self.dut.u_vrf, "g_lane", lane).u_lane
            handle = self._child(lane_scope, "g_word", address).word_q
            self._words[key] = handle
        return handle

    # words

    def peek_word(self, lane, address, check=True):
        value = self.word_handle(lane, address).value
        if not value.is_resolvable:
            raise VrfError(f"register-file word lane {lane} address {address} is not resolvable: {value}")
        word = int(value)
        if check and not is_codeword(word):
            raise VrfError(f"register-file word lane {lane} address {address} holds {word:#012x}, "
                           f"check bits {word >> 32:#04x} but data {word & 0xFFFFFFFF:#010x} "
                           f"needs {encode(word) >> 32:#04x}")
        return word

    def write_word(self, lane, address, raw, tell=True):
        """Deposits a raw 39-bit word and records the bits it changed."""
        handle = self.word_handle(lane, address)
        if self._flips_handle is None:
            handle.value = raw
            return
        before = handle.value
        handle.value = raw
        if before.is_resolvable:
            self._flips ^= (int(before) ^ raw) << (address * EG_BITS + lane * WORD_BITS)
        if tell:
            self.tell_checker()

    def tell_checker(self):
        if self._flips_handle is not None:
            self._flips_handle.value = self._flips

    def poke_word(self, lane, address, data, tell=True):
        self.write_word(lane, address, encode(data), tell)

    # whole registers, as the model holds them: byte 0 is element 0 of SEW 8

    def peek_reg(self, reg):
        out = bytearray(VLENB)
        for eg in range(EGS_PER_REG):
            for lane in range(LANES):
                data = self.peek_word(lane, eg_address(reg, eg)) & 0xFFFFFFFF
                offset = eg * EG_BYTES + lane * WORD_BYTES
                out[offset:offset + WORD_BYTES] = data.to_bytes(WORD_BYTES, "little")
        return out

    def poke_reg(self, reg, contents, tell=True):
        if len(contents) != VLENB:
            raise ValueError(f"register contents must be {VLENB} bytes")
        for eg in range(EGS_PER_REG):
            for lane in range(LANES):
                offset = eg * EG_BYTES + lane * WORD_BYTES
                data = int.from_bytes(contents[offset:offset + WORD_BYTES], "little")
                self.poke_word(lane, eg_address(reg, eg), data, tell=False)
        if tell:
            self.tell_checker()

    def peek_all(self):
        return [self.peek_reg(r) for r in range(REGS)]

    def poke_all(self, regs):
        for r in range(REGS):
            self.poke_reg(r, regs[r], tell=False)
        self.tell_checker()


def diff_regs(expected, seen, limit=8):
    """Readable list of differing elements (32-bit words) between two register sets."""
    lines = []
    for reg in range(REGS):
        if bytes(expected[reg]) == bytes(seen[reg]):
            continue
        for word in range(VLENB // WORD_BYTES):
            a = int.from_bytes(expected[reg][4 * word:4 * word + 4], "little")
            b = int.from_bytes(seen[reg][4 * word:4 * word + 4], "little")
            if a != b:
                lines.append(f"v{reg} word {word} (EG {word // 4} lane {word % 4}): "
                             f"expected {a:#010x} seen {b:#010x}")
                if len(lines) >= limit:
                    return lines
    return lines
