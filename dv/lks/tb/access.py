from ..model.lks_model import secded_decode

GOLDEN_BITS = 39
STB_DATA_BITS = 39
STB_ADDR_BITS = 41


class AccessError(AssertionError):
    pass


def _child(scope, name, index=None):
    """A named child of a scope, or element index of a generate block, by either lookup."""
    if index is None:
        handle = getattr(scope, name, None)
        if handle is None:
            handle = scope._id(name, extended=False)
        return handle
    try:
        return getattr(scope, name)[index]
    except (AttributeError, IndexError, KeyError, TypeError):
        return scope._id(f"{name}[{index}]", extended=False)


def _path(dut, text):
    """Resolves a test-access name such as u_ckpt.g_word[3].word_q below the top."""
    handle = dut
    for part in text.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = _child(handle, name, int(index))
        else:
            handle = _child(handle, part)
    return handle


def golden_word(dut, word):
    return _path(dut, f"u_ckpt.g_word[{word}].word_q")


def stb_data(dut, entry):
    return _path(dut, f"u_stb.g_entry[{entry}].data_q")


def stb_addr(dut, entry):
    return _path(dut, f"u_stb.g_entry[{entry}].addr_q")


VOTED = {
    "stb": "u_stb.u_state",
    "rec": "u_rec.u_state",
    "ar": "u_axi.u_ar",
    "aw": "u_axi.u_aw",
    "w": "u_axi.u_w",
}


def voted_copy(dut, name, copy):
    return _path(dut, f"{VOTED[name]}.g_copy[{copy}].copy_q")


def peek(handle):
    value = handle.value
    if not value.is_resolvable:
        raise AccessError(f"{handle._path} is not resolvable: {value}")
    return int(value)


def flip(handle, *bits):
    """Deposits the handle's value with the given bits inverted; returns (before, after)."""
    before = peek(handle)
    width = len(handle)
    after = before
    for bit in bits:
        if not 0 <= bit < width:
            raise AccessError(f"bit {bit} outside {handle._path} ({width} bits)")
        after ^= 1 << bit
    handle.value = after
    return before, after


def golden_values(dut):
    """The 41 golden words as decoded: (value, status) each."""
    return [secded_decode(peek(golden_word(dut, word)), 32) for word in range(41)]
