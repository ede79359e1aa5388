"""Reference extended Hamming code of the register file, written from the interface specification."""

DATA_BITS = 32
HAMMING_BITS = 6
LAST_POSITION = DATA_BITS + HAMMING_BITS  # positions 1 to 38


def _data_positions():
    positions = []
    for position in range(1, LAST_POSITION + 1):
        if position & (position - 1):
            positions.append(position)
    return positions


DATA_POSITION = _data_positions()  # DATA_POSITION[i] is the position of d_i
assert DATA_POSITION[0] == 3 and DATA_POSITION[1] == 5 and DATA_POSITION[2] == 6
assert DATA_POSITION[31] == 38 and len(DATA_POSITION) == DATA_BITS


def encode(data):
    """Returns the 39-bit stored word: parity in bit 38, c5..c0 in 37:32, data in 31:0."""
    check = 0
    for i in range(HAMMING_BITS):
        bit = 0
        for d in range(DATA_BITS):
            if (DATA_POSITION[d] >> i) & 1:
                bit ^= (data >> d) & 1
        check |= bit << i
    word = (check << DATA_BITS) | data
    parity = bin(word).count("1") & 1
    return word | (parity << 38)


def decode(word):
    """Returns (syndrome, single, double, corrected data) by position bookkeeping."""
    # Rebuild the codeword positions 1..38 from the stored word.
    codeword = {}
    for i in range(HAMMING_BITS):
        codeword[1 << i] = (word >> (DATA_BITS + i)) & 1
    for d in range(DATA_BITS):
        codeword[DATA_POSITION[d]] = (word >> d) & 1
    syndrome = 0
    for position, bit in codeword.items():
        if bit:
            syndrome ^= position
    parity = bin(word).count("1") & 1
    data = word & 0xFFFFFFFF
    single = bool(parity) and syndrome <= LAST_POSITION
    double = (not parity and syndrome != 0) or (parity and syndrome > LAST_POSITION)
    if single and syndrome in DATA_POSITION:
        data ^= 1 << DATA_POSITION.index(syndrome)
    return (parity << 6) | syndrome, single, double, data
