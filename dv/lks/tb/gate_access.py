import re

from cocotb.types import LogicArray

from ..model.lks_model import GOLDEN_WORDS
from . import access

WORD_FLOP = re.compile(r"^\\?u_ckpt\.g_word\[(\d+)\]\.word_q\[(\d+)\]\S*\s?$")


class GoldenWord:
    """A golden word of the netlist, read from the QN outputs of its 39 flip-flops, which keep
    the RTL's word_q bit names."""

    def __init__(self, word, cells):
        self._path = f"u_ckpt.g_word[{word}].word_q"
        self.cells = cells

    def __len__(self):
        return len(self.cells)

    @property
    def value(self):
        bits = (str(cell.QN.value) for cell in reversed(self.cells))
        return LogicArray("".join({"0": "1", "1": "0"}.get(bit, "X") for bit in bits))


def golden_flops(dut):
    # The router names tie cells after the flop they serve, so only a cell with a QN pin counts.
    words = {}
    dut._discover_all()
    for name, handle in dut._sub_handles.items():
        match = WORD_FLOP.match(name)
        if not match or not hasattr(handle, "QN"):
            continue
        bits = words.setdefault(int(match[1]), {})
        bit = int(match[2])
        if bit in bits:
            raise AssertionError(f"golden word {match[1]} bit {bit} has two flip-flops in the netlist")
        bits[bit] = handle
    return words


_attached = []


def attach(dut):
    """Points the testbench's golden-word access at the netlist's flip-flops. Deposits and
    the other test access names stay unmapped, so a test that reaches them fails."""
    if _attached:
        return
    flops = golden_flops(dut)
    words = {}
    for word in range(GOLDEN_WORDS):
        bits = flops.get(word, {})
        if sorted(bits) != list(range(access.GOLDEN_BITS)):
            raise AssertionError(f"golden word {word} has {len(bits)} of {access.GOLDEN_BITS} flip-flops "
                                 f"in the netlist")
        words[word] = GoldenWord(word, [bits[bit] for bit in range(access.GOLDEN_BITS)])

    access.golden_word = lambda dut, word: words[word]
    _attached.append(dut)
