import os
import re

import cocotb
from cocotb.handle import Force, HierarchyObject, Release
from cocotb.triggers import RisingEdge, Timer
from cocotb.types import LogicArray

from tb import radiation, vrf_access

WORD_BITS = 39
WORD_FLOP = re.compile(
    r"^\s*DFF\w+\s+\\(u_vrf\.g_lane\[(\d+)\]\.u_lane\.g_word\[(\d+)\]\.word_q\[(\d+)\]\S*)\s")
PROBE_FLOP = re.compile(r"^\s*DFF\w+\s+\\(u_vrf\.(err_valid_o|rp_squash_o)\S*)\s")


class FlopBit:
    """One netlist flip-flop of the register file, seen through its QN output."""

    def __init__(self, cell):
        self.cell = cell

    def read(self):
        value = str(self.cell.QN.value)
        return {"0": "1", "1": "0"}.get(value, "X")


class GateWord:
    """A register-file word of the netlist, 39 flip-flops named after the RTL's word_q bits.

    A write forces the D pins over the next rising edge, because a flop's state in the cell model
    cannot be deposited, and the flops load it at that edge."""

    def __init__(self, dut, bits):
        self.dut = dut
        self.bits = bits

    @property
    def value(self):
        return LogicArray("".join(bit.read() for bit in reversed(self.bits)))

    @value.setter
    def value(self, word):
        for index, bit in enumerate(self.bits):
            bit.cell.D.value = Force((word >> index) & 1)
        cocotb.start_soon(self._release())

    async def _release(self):
        await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        for bit in self.bits:
            bit.cell.D.value = Release()


class InvertedOutput:
    """A registered probe of the RTL read from its flip-flop's QN output."""

    def __init__(self, cell):
        self.cell = cell

    @property
    def value(self):
        return LogicArray(FlopBit(self.cell).read())


def cell(dut, name):
    # The simulator files an escaped name with brackets under the escape and closing space, and one
    # without brackets under the plain name; the other spellings give array objects.
    for key in ("\\" + name + " ", name):
        try:
            handle = dut[key]
        except (AttributeError, KeyError):
            continue
        if isinstance(handle, HierarchyObject):
            return handle
    raise AssertionError(f"netlist cell {name} not found in the simulation")


def netlist_flops(path):
    words = {}
    probes = {}
    with open(path) as netlist:
        for line in netlist:
            if "u_vrf." not in line:
                continue
            match = WORD_FLOP.match(line)
            if match:
                name, lane, address, bit = match[1], int(match[2]), int(match[3]), int(match[4])
                words.setdefault((lane, address), {})[bit] = name
                continue
            match = PROBE_FLOP.match(line)
            if match:
                probes[match[2]] = match[1]
    return words, probes


_attached = []


def attach(dut):
    """Points the testbench's register-file access and probes at the netlist's flip-flops. The
    netlist is read once, by the first test of a module."""
    if _attached:
        return
    words, probes = netlist_flops(os.environ["GATE_NETLIST"])
    missing = [key for key in ((lane, address) for lane in range(vrf_access.LANES)
                               for address in range(vrf_access.REGS * vrf_access.EGS_PER_REG))
               if len(words.get(key, {})) != WORD_BITS]
    if missing:
        raise AssertionError(f"{len(missing)} register-file words lack flip-flops in the netlist, "
                             f"first lane {missing[0][0]} address {missing[0][1]}")

    def word_handle(self, lane, address):
        key = (lane, address)
        handle = self._words.get(key)
        if handle is None:
            names = words[key]
            handle = GateWord(self.dut, [FlopBit(cell(self.dut, names[bit])) for bit in range(WORD_BITS)])
            self._words[key] = handle
        return handle

    vrf_access.VrfAccess.word_handle = word_handle

    original_probes = radiation.Probes.__init__

    def probes_init(self, probe_dut, env):
        original_probes(self, probe_dut, env)
        for name, cell_name in probes.items():
            self.handles[name] = InvertedOutput(cell(probe_dut, cell_name))

    radiation.Probes.__init__ = probes_init
    _attached.append(dut)
