import random

import cocotb
from cocotb.triggers import Timer

from secded_ref import DATA_POSITION, encode, decode

WORDS = 40
DOUBLE_SAMPLES = 3000


async def settle():
    await Timer(1, unit="ns")


def random_words(rng, count):
    words = [0, 0xFFFFFFFF, 0x55555555, 0xAAAAAAAA]
    words += [rng.getrandbits(32) for _ in range(count - len(words))]
    return words


@cocotb.test()
async def reference_self_check(dut):
    """The Python reference follows the specified positions and corrects every flip."""
    rng = random.Random(1)
    assert encode(0) == 0
    # d0 sits at position 3, so it feeds c0 and c1
    assert encode(1) == 1 | (0b000011 << 32) | (1 << 38)
    # d31 at position 38 = 0b100110 feeds c1, c2 and c5
    assert (encode(1 << 31) >> 32) & 0x3F == 0b100110
    for _ in range(200):
        data = rng.getrandbits(32)
        word = encode(data)
        assert bin(word).count("1") % 2 == 0
        for bit in range(39):
            _, single, double, fixed = decode(word ^ (1 << bit))
            assert single and not double and fixed == data
    assert DATA_POSITION[4] == 9


@cocotb.test()
async def encoder_matches_reference(dut):
    rng = random.Random(2)
    for data in random_words(rng, 500) + [1 << i for i in range(32)]:
        dut.data_i.value = data
        await settle()
        got = int(dut.enc_word_o.value)
        assert got == encode(data), f"data {data:#010x}: got {got:#012x}, expected {encode(data):#012x}"


@cocotb.test()
async def clean_words_decode_unchanged(dut):
    rng = random.Random(3)
    for data in random_words(rng, 300):
        dut.dec_word_i.value = encode(data)
        await settle()
        assert int(dut.dec_syndrome_o.value) == 0
        assert int(dut.dec_single_o.value) == 0
        assert int(dut.dec_double_o.value) == 0
        assert int(dut.dec_data_o.value) == data


@cocotb.test()
async def every_single_flip_corrected(dut):
    """Each of the 39 stored bits flipped in turn, on random words."""
    rng = random.Random(4)
    for data in random_words(rng, WORDS):
        word = encode(data)
        for bit in range(39):
            bad = word ^ (1 << bit)
            syndrome, _, _, _ = decode(bad)
            dut.dec_word_i.value = bad
            await settle()
            assert int(dut.dec_single_o.value) == 1, f"word {word:#x} bit {bit}: single not flagged"
            assert int(dut.dec_double_o.value) == 0, f"word {word:#x} bit {bit}: double flagged"
            assert int(dut.dec_data_o.value) == data, f"word {word:#x} bit {bit}: not corrected"
            assert int(dut.dec_syndrome_o.value) == syndrome
            # the syndrome names the flipped position, and the parity bit flags it
            expected_position = {32 + i: 1 << i for i in range(6)}.get(bit, 0)
            if bit < 32:
                expected_position = DATA_POSITION[bit]
            assert syndrome == (1 << 6) | expected_position


@cocotb.test()
async def double_flips_detected(dut):
    rng = random.Random(5)
    for _ in range(DOUBLE_SAMPLES):
        data = rng.getrandbits(32)
        first, second = rng.sample(range(39), 2)
        bad = encode(data) ^ (1 << first) ^ (1 << second)
        dut.dec_word_i.value = bad
        await settle()
        assert int(dut.dec_double_o.value) == 1, f"data {data:#x} bits {first},{second}: double not flagged"
        assert int(dut.dec_single_o.value) == 0, f"data {data:#x} bits {first},{second}: single flagged"
        assert int(dut.dec_syndrome_o.value) == decode(bad)[0]


@cocotb.test()
async def flags_agree_with_reference_on_random_words(dut):
    """Arbitrary 39-bit patterns, including triple flips and syndromes past position 38."""
    rng = random.Random(6)
    for _ in range(2000):
        word = rng.getrandbits(39)
        dut.dec_word_i.value = word
        await settle()
        syndrome, single, double, data = decode(word)
        assert int(dut.dec_syndrome_o.value) == syndrome
        assert int(dut.dec_single_o.value) == int(single)
        assert int(dut.dec_double_o.value) == int(double)
        assert int(dut.dec_data_o.value) == data
