"""Drives rgv_vrf cycle by cycle and checks every output against the model."""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from vrf_model import (CLEAR_CYCLES, EG_BITS, EG_MASK, IDLE, LANES, NEG, NRD, NREG, NUNIT, NWR,
                       ROB_ENTRIES, Inputs, Request, VrfModel)

ADDR_BITS = 7
ROB_BITS = 3
WORD_BITS = 39
OLD_BITS = LANES * WORD_BITS


def bits_of(handle, low, width):
    """Field of a wide signal, read from its string so unknown bits elsewhere do no harm."""
    text = str(handle.value)
    high = low + width - 1
    field = text[len(text) - 1 - high:len(text) - low]
    assert all(c in "01" for c in field), f"{handle._name}[{high}:{low}] is {field}"
    return int(field, 2)


def pack_words(words):
    value = 0
    for lane, word in enumerate(words):
        value |= word << (lane * WORD_BITS)
    return value


def unpack_words(value):
    return [(value >> (lane * WORD_BITS)) & ((1 << WORD_BITS) - 1) for lane in range(LANES)]


class Bench:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = VrfModel()
        self.t = 0
        self.wb_plan = {}  # (cycle, unit) -> (data, mask)
        self.pend = [0] * NEG
        self.own = [[0] * NREG for _ in range(ROB_ENTRIES)]
        self.grants = []
        self.wp_log = []  # (cycle, port, addr) of every reported write
        self.log = []  # Expected of every cycle, checked
        self.opd_checks = 0
        self.last = None

    async def reset(self):
        dut = self.dut
        clock = Clock(dut.clk_i, 10, unit="ns")
        clock.start()
        dut.rst_ni.value = 0
        self._drive(Inputs(), {})
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.t = 0

    def _drive(self, inp, wb):
        dut = self.dut
        valid = rd_en = rd_addr = rd_chk = wr_en = wr_addr = rob = prod = first = wr_ok = 0
        for unit, req in enumerate(inp.reqs):
            valid |= req.valid << unit
            first |= req.first << unit
            wr_ok |= req.wr_ok << unit
            wr_en |= req.wr_en << unit
            wr_addr |= req.wr_addr << (unit * ADDR_BITS)
            rob |= req.rob << (unit * ROB_BITS)
            prod |= req.prod << (unit * NUNIT)
            for slot in range(NRD):
                index = unit * NRD + slot
                rd_en |= req.rd_en[slot] << index
                rd_chk |= req.rd_chk[slot] << index
                rd_addr |= req.rd_addr[slot] << (index * ADDR_BITS)
        dut.req_valid_i.value = valid
        dut.req_rd_en_i.value = rd_en
        dut.req_rd_addr_i.value = rd_addr
        dut.req_rd_chk_i.value = rd_chk
        dut.req_wr_en_i.value = wr_en
        dut.req_wr_addr_i.value = wr_addr
        dut.req_rob_i.value = rob
        dut.req_prod_i.value = prod
        dut.req_first_i.value = first
        dut.req_wr_ok_i.value = wr_ok
        dut.ds_valid_i.value = inp.ds_valid
        dut.ds_prod_i.value = inp.ds_prod
        dut.trap_hold_i.value = inp.trap_hold
        dut.flush_i.value = inp.flush
        dut.sb_fault_i.value = inp.sb_fault
        dut.iss_fault_i.value = inp.iss_fault
        dut.ul_used_i.value = inp.ul_used
        dut.rob_head_i.value = inp.head
        dut.sb_pend_i.value = sum(count << (2 * addr) for addr, count in enumerate(inp.pend))
        dut.sb_inc_i.value = inp.inc
        dut.iss_own_i.value = sum(inp.own[rob][reg] << (2 * (rob * NREG + reg))
                                  for rob in range(ROB_ENTRIES) for reg in range(NREG))
        restore = restore_addr = restore_old = 0
        for port, (addr, words) in inp.restore.items():
            restore |= 1 << port
            restore_addr |= addr << (port * ADDR_BITS)
            restore_old |= pack_words(words) << (port * OLD_BITS)
        dut.ul_restore_i.value = restore
        dut.ul_restore_addr_i.value = restore_addr
        dut.ul_restore_old_i.value = restore_old
        data = mask = 0
        for unit in range(NUNIT):
            d, m = wb.get(unit, (self.rng.getrandbits(EG_BITS), self.rng.getrandbits(EG_BITS)))
            data |= d << (unit * EG_BITS)
            mask |= m << (unit * EG_BITS)
        dut.wb_data_i.value = data
        dut.wb_bmask_i.value = mask

    def random_mask(self):
        kind = self.rng.randrange(4)
        if kind == 0:
            return EG_MASK
        if kind == 1:
            return self.rng.getrandbits(EG_BITS)
        if kind == 2:
            mask = 0
            for byte in range(16):
                if self.rng.random() < 0.5:
                    mask |= 0xFF << (8 * byte)
            return mask
        return 0

    async def cycle(self, reqs=None, hold=0, head=0, pend=None, flush=0, sb_fault=0, ul_used=0,
                    restore=None, own=None, inc=0, ds_valid=0, ds_prod=0, iss_fault=0):
        """One clock cycle: drive, check this cycle's outputs, advance. Returns the grant vector.

        pend and own stay as last given: the scoreboard counts per EG and the
        generation table as own[rob][reg]."""
        dut = self.dut
        model = self.model
        t = self.t
        if pend is not None:
            self.pend = list(pend)
        if own is not None:
            self.own = [list(row) for row in own]
        inp = Inputs(reqs, trap_hold=hold, flush=flush, sb_fault=sb_fault, head=head,
                     pend=self.pend, ul_used=ul_used, restore=restore, own=self.own, inc=inc,
                     ds_valid=ds_valid, ds_prod=ds_prod, iss_fault=iss_fault)

        # write-back data of the units whose writes fall due now
        wb = {}
        for entry in model.begin(t, flush):
            if entry is not None:
                unit = entry[0]
                wb[unit] = self.wb_plan.get((t, unit),
                                            (self.rng.getrandbits(EG_BITS), self.random_mask()))
        self._drive(inp, wb)
        await Timer(1, unit="ns")
        exp = model.step(t, inp, wb)
        self.last = exp
        self.log.append((t, exp))

        got_gnt = int(dut.gnt_o.value)
        assert got_gnt == exp.gnt, f"cycle {t}: gnt {got_gnt:05b}, expected {exp.gnt:05b}"
        assert int(dut.clear_busy_o.value) == exp.clear, f"cycle {t}: clear_busy_o"

        # port writes reported to the scoreboard and the undo log
        for port in range(NWR):
            entry = exp.due[port]
            got_valid = (int(dut.wp_valid_o.value) >> port) & 1
            assert got_valid == (entry is not None), f"cycle {t}: wp_valid[{port}] {got_valid}"
            assert ((int(dut.wp_valid_wb.value) >> port) & 1) == got_valid
            assert ((int(dut.wr_valid_o.value) >> port) & 1) == got_valid, f"cycle {t}: wr_valid"
            if entry is None:
                continue
            _, addr, rob = entry
            self.wp_log.append((t, port, addr))
            assert bits_of(dut.wp_addr_o, port * ADDR_BITS, ADDR_BITS) == addr
            assert bits_of(dut.wp_addr_wb, port * ADDR_BITS, ADDR_BITS) == addr
            assert bits_of(dut.wp_rob_o, port * ROB_BITS, ROB_BITS) == rob
            assert bits_of(dut.wr_addr_o, port * ADDR_BITS, ADDR_BITS) == addr
            assert bits_of(dut.wr_rob_o, port * ROB_BITS, ROB_BITS) == rob
            old = unpack_words(bits_of(dut.wr_old_o, port * OLD_BITS, OLD_BITS))
            assert old == exp.old[port], (
                f"cycle {t}: wr_old[{port}] {[hex(w) for w in old]}, "
                f"expected {[hex(w) for w in exp.old[port]]}")

        # replay and trap reports
        assert int(dut.rp_kill_o.value) == exp.kill, (
            f"cycle {t}: rp_kill {int(dut.rp_kill_o.value):05b}, expected {exp.kill:05b}")
        assert int(dut.rp_squash_o.value) == exp.squash, f"cycle {t}: rp_squash_o"
        assert int(dut.rp_wbkill_o.value) == exp.wbkill, (
            f"cycle {t}: rp_wbkill {int(dut.rp_wbkill_o.value):05b}, expected {exp.wbkill:05b}")
        assert int(dut.err_valid_o.value) == exp.err, f"cycle {t}: err_valid_o"
        if exp.err:
            got = int(dut.err_tval_o.value)
            assert got == exp.tval, f"cycle {t}: err_tval {got:#x}, expected {exp.tval:#x}"
        assert int(dut.vrf_idle_o.value) == exp.idle, f"cycle {t}: vrf_idle_o"

        # operands of grants made two cycles ago
        for unit, slot, value in exp.operands:
            got = bits_of(dut.opd_o, (unit * NRD + slot) * EG_BITS, EG_BITS)
            assert got == value, f"cycle {t}: unit {unit} slot {slot} operand {got:#x}, expected {value:#x}"
            self.opd_checks += 1

        self.grants.append((t, dict(exp.grants)))
        self.t += 1
        await FallingEdge(dut.clk_i)
        return got_gnt

    async def idle(self, cycles, **kwargs):
        for _ in range(cycles):
            await self.cycle(**kwargs)

    async def finish_clear(self):
        while self.t < CLEAR_CYCLES:
            await self.cycle()

    def word_handle(self, lane, addr):
        return self.dut.g_lane[lane].u_lane.g_word[addr].word_q

    def read_word(self, lane, addr):
        return int(self.word_handle(lane, addr).value)

    def flip(self, lane, addr, bits):
        """Flips stored bits of one word, as an upset would, in the array and the model."""
        handle = self.word_handle(lane, addr)
        word = int(handle.value)
        assert word == self.model.words[addr][lane], f"EG {addr} lane {lane} differs before a flip"
        for bit in bits:
            word ^= 1 << bit
        handle.value = word
        self.model.words[addr][lane] = word

    def check_array(self):
        """Every stored word equals the model's raw word."""
        for addr in range(NEG):
            for lane in range(LANES):
                expected = self.model.words[addr][lane]
                got = self.read_word(lane, addr)
                assert got == expected, f"EG {addr} lane {lane}: word {got:#x}, expected {expected:#x}"

    def events(self, key):
        """Cycles in which the model predicted a non-zero value of one Expected field."""
        return [t for t, exp in self.log if getattr(exp, key)]


def write_req(addr, rob=0, prod=0, wr_ok=1):
    return Request(valid=1, wr_en=1, wr_addr=addr, rob=rob, prod=prod, wr_ok=wr_ok)


def read_req(addrs, chk=(0, 0, 0), rob=0, prod=0, wr_addr=None, wr_ok=1):
    en = [1 if slot < len(addrs) else 0 for slot in range(NRD)]
    addr = list(addrs) + [0] * (NRD - len(addrs))
    return Request(valid=1, rd_en=en, rd_addr=addr, rd_chk=chk, rob=rob, prod=prod,
                   wr_en=0 if wr_addr is None else 1, wr_addr=wr_addr or 0, wr_ok=wr_ok)


__all__ = ["Bench", "write_req", "read_req", "IDLE", "NUNIT"]
