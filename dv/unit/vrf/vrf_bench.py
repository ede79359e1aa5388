"""Drives rgv_vrf cycle by cycle and checks every output against the model."""

import random
from collections import defaultdict

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from secded_ref import encode
from vrf_model import (CLEAR_CYCLES, EG_BITS, EG_MASK, IDLE, LATENCY, NEG, NRD, NUNIT, NWR,
                       VrfModel)

ADDR_BITS = 7
ROB_BITS = 3
WORD_BITS = 39
LANES = 4


def bits_of(handle, low, width):
    """Field of a wide signal, read from its string so unknown bits elsewhere do no harm."""
    text = str(handle.value)
    high = low + width - 1
    field = text[len(text) - 1 - high:len(text) - low]
    assert all(c in "01" for c in field), f"{handle._name}[{high}:{low}] is {field}"
    return int(field, 2)


class Bench:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = VrfModel()
        self.t = 0
        self.pending_opd = defaultdict(list)  # cycle -> [(unit, slot, value)]
        self.pending_guard = defaultdict(list)  # cycle -> [addr]
        self.wb_plan = {}  # (cycle, unit) -> (data, mask)
        self.expect_err = {}  # cycle -> (single, double, addr, lane)
        self.ready = [1] * NEG
        self.grants = []
        self.wp_log = []
        self.opd_checks = 0
        self.raw_flip = {}  # addr -> flipped data bits stored in the array
        self.stored_flip = {}  # (addr, lane) -> flipped bits of the stored word
        self.guard_log = []

    async def reset(self):
        dut = self.dut
        clock = Clock(dut.clk_i, 10, unit="ns")
        clock.start()
        dut.rst_ni.value = 0
        self._drive([IDLE] * NUNIT, 0, 0, self.ready, {})
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.t = 0

    def _drive(self, reqs, hold, head, ready, wb):
        dut = self.dut
        valid = rd_en = rd_addr = rd_chk = wr_en = wr_addr = rob = prod = 0
        for unit, req in enumerate(reqs):
            valid |= req.valid << unit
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
        dut.gnt_hold_i.value = hold
        dut.rob_head_i.value = head
        dut.sb_ready_i.value = sum(bit << addr for addr, bit in enumerate(ready))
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

    async def cycle(self, reqs=None, hold=0, head=0, ready=None):
        """One clock cycle: drive, check this cycle's outputs, advance. Returns the grant vector."""
        dut = self.dut
        model = self.model
        t = self.t
        reqs = reqs if reqs is not None else [IDLE] * NUNIT
        if ready is not None:
            self.ready = list(ready)
        clear = t < CLEAR_CYCLES

        # write-back data of the units whose writes fall due now
        wb = {}
        for entry in model.due(t):
            if entry is not None:
                unit = entry[0]
                wb[unit] = self.wb_plan.get((t, unit),
                                            (self.rng.getrandbits(EG_BITS), self.random_mask()))
        self._drive(reqs, hold, head, self.ready, wb)
        await Timer(1, unit="ns")

        # grants
        grants, sources = model.arbitrate(t, reqs, hold, clear, head, self.ready)
        expected_gnt = sum(1 << u for u in grants)
        got_gnt = int(dut.gnt_o.value)
        assert got_gnt == expected_gnt, f"cycle {t}: gnt {got_gnt:05b}, expected {expected_gnt:05b}"

        # port writes reported to the scoreboard
        due = model.due(t)
        for port in range(NWR):
            got_valid = (int(dut.wp_valid_o.value) >> port) & 1
            assert got_valid == (due[port] is not None), f"cycle {t}: wp_valid[{port}] {got_valid}"
            assert ((int(dut.wp_valid_wb.value) >> port) & 1) == got_valid
            if due[port] is not None:
                assert bits_of(dut.wp_addr_o, port * ADDR_BITS, ADDR_BITS) == due[port][1]
                assert bits_of(dut.wp_addr_wb, port * ADDR_BITS, ADDR_BITS) == due[port][1]
                assert bits_of(dut.wp_rob_o, port * ROB_BITS, ROB_BITS) == due[port][2]
        done = model.write_back(t, wb)
        self.wp_log.extend((t, port, addr) for port, addr, _ in done)
        for _, addr, _ in done:
            self.raw_flip.pop(addr, None)
            for lane in range(LANES):
                self.stored_flip.pop((addr, lane), None)

        # clear
        assert int(dut.clear_busy_o.value) == int(clear), f"cycle {t}: clear_busy_o"

        # operands of grants made two cycles ago
        for unit, slot, value in self.pending_opd.pop(t, []):
            got = bits_of(dut.opd_o, (unit * NRD + slot) * EG_BITS, EG_BITS)
            assert got == value, f"cycle {t}: unit {unit} slot {slot} operand {got:#x}, expected {value:#x}"
            self.opd_checks += 1

        # guard vote of reads made in this cycle
        guard = any(not self.ready[addr] for addr in self.pending_guard.pop(t, []))
        assert int(dut.rd_guard_fail_o.value) == int(guard), f"cycle {t}: rd_guard_fail_o"
        self.guard_log.append((t, int(guard)))

        # error reports
        single, double, addr, lane = self.expect_err.pop(t, (0, 0, None, None))
        assert int(dut.rd_err_single_o.value) == single, f"cycle {t}: rd_err_single_o"
        assert int(dut.rd_err_double_o.value) == double, f"cycle {t}: rd_err_double_o"
        if addr is not None:
            assert int(dut.rd_err_addr_o.value) == addr, f"cycle {t}: rd_err_addr_o"
            assert int(dut.rd_err_lane_o.value) == lane, f"cycle {t}: rd_err_lane_o"

        # consequences of this cycle's grants
        for unit in grants:
            req = reqs[unit]
            for slot in range(NRD):
                if req.rd_en[slot]:
                    addr = req.rd_addr[slot]
                    value = model.mem[addr]
                    if sources[unit][slot][0] == "array":
                        # operands carry the raw word, errors included
                        value ^= self.raw_flip.get(addr, 0)
                        if req.rd_chk[slot]:
                            self.pending_guard[t + 1].append(addr)
                    self.pending_opd[t + 2].append((unit, slot, value))
        model.reserve(t, reqs, grants)
        self.grants.append((t, dict(grants)))

        self.t += 1
        await FallingEdge(dut.clk_i)
        return got_gnt

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def finish_clear(self):
        while self.t < CLEAR_CYCLES:
            await self.cycle()

    def word_handle(self, lane, addr):
        return self.dut.g_lane[lane].u_lane.g_word[addr].word_q

    def read_word(self, lane, addr):
        return int(self.word_handle(lane, addr).value)

    def flip(self, lane, addr, bits):
        """Flips stored bits of one word, as an upset would."""
        handle = self.word_handle(lane, addr)
        word = int(handle.value)
        for bit in bits:
            word ^= 1 << bit
            if bit < 32:
                self.raw_flip[addr] = self.raw_flip.get(addr, 0) ^ (1 << (32 * lane + bit))
            self.stored_flip[(addr, lane)] = self.stored_flip.get((addr, lane), 0) ^ (1 << bit)
        handle.value = word

    def model_word(self, lane, addr):
        return encode((self.model.mem[addr] >> (32 * lane)) & 0xFFFFFFFF)

    def check_array(self):
        """Every stored word equals the encoded model contents."""
        for addr in range(NEG):
            for lane in range(LANES):
                expected = self.model_word(lane, addr) ^ self.stored_flip.get((addr, lane), 0)
                got = self.read_word(lane, addr)
                assert got == expected, f"EG {addr} lane {lane}: word {got:#x}, expected {expected:#x}"


def write_req(addr, rob=0, prod=0):
    from vrf_model import Request
    return Request(valid=1, wr_en=1, wr_addr=addr, rob=rob, prod=prod)


def read_req(addrs, chk=(0, 0, 0), rob=0, prod=0, wr_addr=None):
    from vrf_model import Request
    en = [1 if slot < len(addrs) else 0 for slot in range(NRD)]
    addr = list(addrs) + [0] * (NRD - len(addrs))
    return Request(valid=1, rd_en=en, rd_addr=addr, rd_chk=chk, rob=rob, prod=prod,
                   wr_en=0 if wr_addr is None else 1, wr_addr=wr_addr or 0)


__all__ = ["Bench", "write_req", "read_req", "LATENCY", "NUNIT"]
