import re

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from dv.tb.flip_record import record_flips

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
    """Deposits the handle's value with the given bits inverted; returns (before, after). A second
    call on the same handle in one time step reads the value from before the first, which is then
    lost and fails the repair check, so several bits of one register go in one call."""
    before = peek(handle)
    width = len(handle)
    after = before
    for bit in bits:
        if not 0 <= bit < width:
            raise AccessError(f"bit {bit} outside {handle._path} ({width} bits)")
        after ^= 1 << bit
    handle.value = after
    _deposits[handle._path] = (get_sim_time(), after)
    _suspend_checks(handle, before, after)
    return before, after


def golden_values(dut):
    """The 41 golden words as decoded: (value, status) each."""
    return [secded_decode(peek(golden_word(dut, word)), 32) for word in range(41)]


# CHECKER SWITCHES
# A deposit that breaks a bound checker's assertion on purpose sets that checker's switch. Just
# after each later edge the switch is cleared if the deposited state is repaired, so the
# assertion is on again from the next edge.

MINSTRET_WORDS = (38, 39)
AXI_PAYLOADS = ("u_axi.u_ar", "u_axi.u_aw", "u_axi.u_w")
COPY_SWITCHES = {   # voted scope prefix -> its checker's switch
    "u_axi.": "u_axi.u_axi_chk.copy_upset",
    "u_stb.": "u_stb.u_stb_chk.copy_upset",
}
# Voted registers whose repair checker takes back the bits flipped since the last edge
FLIP_RECORDS = {   # voted scope -> its repair checker
    "u_cmp.u_event": "u_cmp.u_cmp_chk.u_copies",
    "u_rec.u_state": "u_rec.u_rec_chk.u_copies",
}

_switches = {}   # switch name -> [handle, holds (bit, repaired, time set), releasing task]
_deposits = {}   # handle path -> (time, value) of its last deposit


def _value(holds):
    return sum(1 << bit for bit in {hold[0] for hold in holds})


def suspend(switch, repaired, bit=0):
    """Sets the checker variable named below the top (bit bit of it) until repaired() is true
    just after an edge that follows this call."""
    dut = cocotb.top
    entry = _switches.setdefault(switch, [_path(dut, switch), [], None])
    handle, holds, task = entry
    holds.append((bit, repaired, get_sim_time()))
    handle.value = _value(holds)
    if task is None or task.done():
        entry[2] = cocotb.start_soon(_release(dut, handle, holds))


async def _release(dut, handle, holds):
    while holds:
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        now = get_sim_time()
        holds[:] = [hold for hold in holds if hold[2] >= now or not hold[1]()]
        handle.value = _value(holds)


def release_all():
    """Clears every switch, for a reset that discards the deposited state."""
    for entry in _switches.values():
        entry[1].clear()
        entry[0].value = 0


def _next_edge():
    return True


def _vote(values):
    first, second, third = values
    return first & second | first & third | second & third


def _copies(dut, scope):
    # A write lands later in the time step, so a read in the step of a deposit gets the value
    # from before it.
    values = []
    for copy in range(3):
        handle = _path(dut, f"{scope}.g_copy[{copy}].copy_q")
        time, value = _deposits.get(handle._path, (None, None))
        values.append(value if time == get_sim_time() else peek(handle))
    return values


def _resumed_after_restart(dut):
    """True once the cores have been seen in restart and out of it again."""
    seen = []

    def resumed():
        if int(dut.main_rs_restart_o.value):
            seen.append(True)
            return False
        return bool(seen)
    return resumed


def _suspend_checks(handle, before, after):
    dut = cocotb.top
    name = handle._path.split(".", 1)[1]

    # golden words
    match = re.fullmatch(r"u_ckpt\.g_word\[(\d+)\]\.word_q", name)
    if match:
        word = int(match[1])
        suspend("u_ckpt.u_ckpt_chk.word_upset", _next_edge, bit=word)
        if word in MINSTRET_WORDS:
            counts = [golden_word(dut, index) for index in MINSTRET_WORDS]
            pend = _path(dut, "u_ckpt.u_ckpt_chk.pend")
            suspend("u_ckpt.u_ckpt_chk.count_upset",
                    lambda: peek(pend) == 0 and (int(dut.fatal_o.value) or all(
                        secded_decode(peek(count), 32)[1] == "ok" for count in counts)))
        return

    # store-buffer words
    match = re.fullmatch(r"u_stb\.g_entry\[(\d+)\]\.(data|addr)_q", name)
    if match:
        entry, field = int(match[1]), match[2]
        width = 32 if field == "data" else 34
        busy = _path(dut, "u_stb.u_stb_chk.busy_o")
        status = secded_decode(after, width)[1]

        def left(*statuses):
            return lambda: not peek(busy) >> entry & 1 or secded_decode(peek(handle), width)[1] not in statuses
        if field == "addr" and status != "ok":
            suspend("u_stb.u_stb_chk.addr_upset", left("corrected", "uncorrectable"))
        if status == "uncorrectable":
            suspend("u_stb.u_stb_chk.double_upset", left("uncorrectable"))
        return

    # response registers, which carry parity to the core port
    if re.fullmatch(r"u_axi\.u_(fetch|data)\.g_slot\[\d\]\.rsp_q", name):
        suspend("u_axi.u_axi_chk.parity_upset", _resumed_after_restart(dut))
        return

    # voted copies
    match = re.fullmatch(r"(.+)\.g_copy\[(\d)\]\.copy_q", name)
    if match:
        scope, copy = match[1], int(match[2])
        if scope in FLIP_RECORDS:
            record_flips(_path(dut, FLIP_RECORDS[scope]), copy, before ^ after)
        switch = next((switch for prefix, switch in COPY_SWITCHES.items() if scope.startswith(prefix)), None)
        if switch:
            suspend(switch, lambda: len(set(_copies(dut, scope))) == 1)
        # A deposit that changes the vote of an AXI payload register stands for an upset ahead of
        # the vote, which only the path parity can find.
        copies = _copies(dut, scope)
        earlier = copies[:copy] + [before] + copies[copy + 1:]
        if scope in AXI_PAYLOADS and _vote(copies) != _vote(earlier):
            suspend("u_axi.u_axi_chk.parity_upset", _resumed_after_restart(dut))
