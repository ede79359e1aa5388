"""Unit test of the load-store unit against the RVV 1.0 model in lsu_model, with an AXI RAM."""
import os
import random
import re

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiBus, AxiRam

from lsu_model import (Access, execute, EG_BITS, EGS_PER_REG, NEG, MEM_SIZE, MOP_UNIT,
                       MOP_INDEXED, MOP_STRIDED, active_elements, elem, element_address,
                       first_pass_writes, register_groups, resolution)

EG_MASK = (1 << EG_BITS) - 1
WATCHDOG_CYCLES = 3000  # cycles without a dispatch or a completion
MAX_OUT = 8
LAT = 3
ROB_SIZE = 8


def _read_codes():
    here = os.path.dirname(os.path.abspath(__file__))
    path = os.path.join(here, "..", "..", "..", "rtl", "rgv_defines.vh")
    codes = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*localparam \[5:0\] RGV_LSU_(\w+) = 6'd(\d+);", line)
            if match:
                codes[match.group(1)] = int(match.group(2))
    return codes


CODES = _read_codes()
OP_LOAD = CODES["LOAD"]
OP_STORE = CODES["STORE"]


def pause_source(rng, prob, burst=1):
    """Yields pause flags: runs of up to burst cycles, starting with probability prob."""
    while True:
        if prob and rng.random() < prob:
            for _ in range(rng.randint(1, burst)):
                yield True
        else:
            yield False


class FaultRam:
    """AXI RAM that answers SLVERR for any access touching an error range. A write fails on its
    strobed bytes, or with whole_beat set on every byte of its AxSIZE container, as a read does."""

    def __init__(self, dut, errors):
        self.errors = errors
        self.whole_beat = False
        self.held = set()              # channels stalled by the test until released
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, size=MEM_SIZE)
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        self.read_ar = None
        self.write_aw = None
        read_if = self.ram.read_if
        write_if = self.ram.write_if
        for channel in (read_if.ar_channel, read_if.r_channel, write_if.aw_channel,
                        write_if.w_channel, write_if.b_channel):
            channel.queue_occupancy_limit = 16
        ar_recv = read_if.ar_channel.recv
        aw_recv = write_if.aw_channel.recv

        async def recv_ar():
            ar = await ar_recv()
            self.read_ar = (int(ar.araddr), int(ar.arsize))
            return ar

        async def recv_aw():
            aw = await aw_recv()
            self.write_aw = (int(aw.awaddr), int(aw.awsize))
            return aw

        read_if.ar_channel.recv = recv_ar
        write_if.aw_channel.recv = recv_aw
        plain_read = read_if._read
        plain_write = write_if._write

        async def read(address, length):
            addr, size = self.read_ar
            if self.touches(addr, self.span(addr, size)):
                raise ValueError("error range")
            return await plain_read(address, length)

        async def write(address, data):
            addr, size = self.write_aw
            if self.whole_beat and self.touches(addr, self.span(addr, size)):
                raise ValueError("error range")
            if self.touches(address, len(data)):
                raise ValueError("error range")
            await plain_write(address, data)

        read_if._read = read
        write_if._write = write
        self.pauses(None, 0)

    @staticmethod
    def span(addr, size):
        return (1 << size) - (addr % (1 << size))

    def touches(self, addr, length):
        for lo, hi in self.errors:
            for k in range(length):
                if lo <= (addr + k) % MEM_SIZE < hi:
                    return True
        return False

    def write_fails(self, addr, size, strobed):
        """Whether a write of these strobed bytes is answered with an error."""
        if self.whole_beat and self.touches(addr, self.span(addr, size)):
            return True
        return any(self.touches(a, 1) for a in strobed)

    def pauses(self, rng, prob, burst=1, channels=("ar", "r", "aw", "w", "b")):
        read_if = self.ram.read_if
        write_if = self.ram.write_if
        table = {"ar": read_if.ar_channel, "r": read_if.r_channel, "aw": write_if.aw_channel,
                 "w": write_if.w_channel, "b": write_if.b_channel}
        for name, channel in table.items():
            source = pause_source(rng, prob if name in channels else 0, burst)
            channel.set_pause_generator(self.gated(name, source))

    def gated(self, name, source):
        for pause in source:
            yield pause or name in self.held


class Grant:
    def __init__(self, cycle, acc, rd_en, rd_addr, wr_en, wr_addr):
        self.cycle = cycle
        self.acc = acc
        self.rd_en = rd_en
        self.rd_addr = rd_addr
        self.wr_en = wr_en
        self.wr_addr = wr_addr
        self.operands = None
        self.lost = False


class Write:
    """One write transaction as seen on AW, W and B."""

    def __init__(self):
        self.owner = None
        self.addr = None
        self.size = None
        self.aw_cycle = None
        self.offer_cycle = None        # first cycle in which AW was offered
        self.w_cycle = None
        self.strb = None
        self.data = None
        self.resp = None
        self.b_cycle = None
        self.seq = None                # index among the writes of its store

    def strobed(self):
        block = self.addr & ~0xF
        return [block + k for k in range(16) if (self.strb >> k) & 1]


class Bench:
    def __init__(self, dut, seed, errors=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = errors if errors is not None else []
        self.cycle = 0
        self.failures = []
        self.vrf = [0] * NEG
        self.grants = {}
        self.inflight = []             # dispatched and not committed, in program order
        self.by_rob = {}               # ROB index -> latest instruction dispatched with it
        self.rd_out = 0
        self.wr_out = 0
        self.max_rd_out = 0
        self.max_wr_out = 0
        self.ar_cycles = []
        self.ar_log = []
        self.aw_log = []
        self.gnt_prob = 0.8
        self.replay_prob = 0.0
        self.dispatch_prob = 0.7
        self.rob_head = 0
        self.mem_ram = None
        self.flush_now = False
        self.kill_now = False          # a register-file error: kill EX, squash RD
        self.hold_grants = False       # grants stopped for a pending trap
        self.hold_dispatch = False     # no instruction goes to the unit
        self.trap_flush = False        # a trap at a completed instruction flushes the younger ones
        self.requeue = []              # instructions discarded by such a flush, run again
        self.hooks = []                # called once a cycle, before the flush and the grant
        self.wbkill_addr = None        # the register file suppresses the write-back of this EG
        self.wbkill_cycle = None
        self.grant_gate = None         # refuses grants to requests it returns False for
        self.clear_axi()

    def clear_axi(self):
        self.writes = []
        self.aw_count = 0
        self.w_count = 0
        self.b_count = 0
        self.reads = []                # owner of each read, in the order sent
        self.r_count = 0
        self.unresolved = {}           # failed write -> strobed bytes not yet written again
        self.draining = False          # an error response came back with writes still unanswered
        self.aw_offered = False
        self.aw_offer_cycle = None
        self.ar_offered = False

    def error(self, text):
        if len(self.failures) < 20:
            self.dut._log.error(text)
        self.failures.append(text)

    async def start(self):
        dut = self.dut
        self.checker_base = int(dut.u_lsu_chk.failures.value)
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        self.mem_ram = FaultRam(dut, self.errors)
        await self.reset()

    async def reset(self, cycles=3, early=False):
        """Holds reset for some cycles. With early set it returns as reset is released, so the
        next step drives the first cycle out of reset."""
        dut = self.dut
        dut.rst_ni.value = 0
        dut.ds_valid_i.value = 0
        dut.gr_gnt_i.value = 0
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        dut.rp_wbkill_i.value = 0
        dut.flush_i.value = 0
        dut.rob_head_i.value = 0
        dut.ex_opd_i.value = 0
        self.idle_bus()
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.check_reset_quiet()
        dut.rst_ni.value = 1
        self.grants = {}
        self.inflight = []
        self.by_rob = {}
        self.rd_out = 0
        self.wr_out = 0
        self.clear_axi()
        if not early:
            await FallingEdge(dut.clk_i)

    def check_reset_quiet(self):
        dut = self.dut
        for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
            if int(getattr(dut, "m_axi_" + name).value):
                self.error(f"m_axi_{name} high during reset")

    def idle_bus(self):
        dut = self.dut
        rng = self.rng
        dut.ds_op_i.value = rng.getrandbits(6)
        dut.ds_masked_i.value = rng.getrandbits(1)
        dut.ds_vd_i.value = rng.getrandbits(5)
        dut.ds_vs2_i.value = rng.getrandbits(5)
        dut.ds_scalar_i.value = rng.getrandbits(32)
        dut.ds_rs2_i.value = rng.getrandbits(32)
        dut.ds_sew_i.value = rng.getrandbits(2)
        dut.ds_lmul_i.value = rng.getrandbits(2)
        dut.ds_vl_i.value = rng.getrandbits(10)
        dut.ds_vstart_i.value = rng.getrandbits(9)
        dut.ds_rob_i.value = rng.getrandbits(3)
        dut.ds_chk_i.value = rng.getrandbits(4)
        dut.ds_prod_i.value = rng.getrandbits(5)
        dut.ds_mop_i.value = rng.getrandbits(2)
        dut.ds_eew_i.value = rng.getrandbits(2)

    def dispatch(self, acc, valid=1):
        """Drives the dispatch bus with an access. Like the dispatch-stage register, the bus carries
        the next access while it waits, because the unit's busy flag looks at its kind."""
        dut = self.dut
        dut.ds_valid_i.value = valid
        dut.ds_op_i.value = OP_STORE if acc.store else OP_LOAD
        dut.ds_masked_i.value = int(acc.masked)
        dut.ds_vd_i.value = acc.vd
        dut.ds_vs2_i.value = acc.vs2
        dut.ds_scalar_i.value = acc.base
        dut.ds_rs2_i.value = acc.stride
        dut.ds_sew_i.value = acc.sew
        dut.ds_lmul_i.value = acc.lmul
        dut.ds_vl_i.value = acc.vl
        dut.ds_vstart_i.value = acc.vstart
        dut.ds_rob_i.value = acc.rob
        dut.ds_chk_i.value = acc.chk
        dut.ds_prod_i.value = acc.prod
        dut.ds_mop_i.value = acc.mop
        dut.ds_eew_i.value = acc.eew

    def memory(self):
        return bytearray(self.mem_ram.ram.read(0, MEM_SIZE))

    def prepare(self, acc, rob, chk=0, prod=0, head_delay=None):
        """Per-run state of an access about to be queued."""
        acc.rob, acc.chk, acc.prod = rob, chk, prod
        if head_delay is not None:
            acc.head_delay = head_delay
        acc.written = []
        acc.wb_values = {}
        acc.cpl_cycle = None
        acc.cpl = None
        acc.dispatch_cycle = None
        acc.flushed = False
        acc.expect = None
        acc.vrf_before = None
        acc.mem_before = None
        acc.first_pass = 0
        acc.aw_sent = 0
        acc.ar_cycles = []
        acc.r_cycles = []

    # IN-FLIGHT INSTRUCTIONS
    def pending_stores(self):
        return [acc for acc in self.inflight if acc.store and acc.cpl_cycle is None]

    def unanswered(self, acc=None):
        """Writes sent on AW and not answered, of one store or of all."""
        return [w for w in self.writes[self.b_count:self.aw_count] if acc is None or w.owner is acc]

    def may_dispatch(self, acc):
        """The issue unit's hazard rules against older instructions in flight. A register written
        by an older load is also waited for, because the bench does not model chaining."""
        reads, writes = register_groups(acc)
        for older in self.inflight:
            if older.cpl_cycle is not None:
                continue
            older_reads, older_writes = register_groups(older)
            if writes & older_reads:
                return False
            if older_writes & (reads | writes):
                return False
        return True

    # AXI MONITOR
    def monitor_axi(self, c):
        dut = self.dut
        arvalid = int(dut.m_axi_arvalid.value)
        awvalid = int(dut.m_axi_awvalid.value)
        ar_hs = arvalid and int(dut.m_axi_arready.value)
        r_hs = int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
        aw_hs = awvalid and int(dut.m_axi_awready.value)
        w_hs = int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)
        b_hs = int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value)

        # reads: no block with an older store's write unanswered or failed and unresolved
        if arvalid:
            addr = int(dut.m_axi_araddr.value)
            block = addr & ~0xF
            for w in self.unanswered():
                if w.addr & ~0xF == block:
                    self.error(f"cycle {c}: read of {addr:#x} offered while the write to {w.addr:#x} "
                               f"of the same block is unanswered")
                    break
            for w, left in self.unresolved.items():
                if any(a & ~0xF == block for a in left):
                    self.error(f"cycle {c}: read of {addr:#x} offered while the failed write to "
                               f"{w.addr:#x} of the same block is unresolved")
                    break
            if not self.ar_offered:
                self.check_first_read(c, addr)
        if ar_hs:
            self.ar_cycles.append(c)
            self.ar_log.append((c, int(dut.m_axi_araddr.value), int(dut.m_axi_arsize.value)))
            owner = self.reader()
            self.reads.append(owner)
            if owner is not None:
                owner.ar_cycles.append(c)
        if r_hs:
            if self.r_count < len(self.reads) and self.reads[self.r_count] is not None:
                self.reads[self.r_count].r_cycles.append(c)
            self.r_count += 1
        self.ar_offered = bool(arvalid and not ar_hs)

        # writes: only the oldest store sends, and nothing new while an error is drained
        if awvalid:
            stores = self.pending_stores()
            if stores and self.rob_head != stores[0].rob:
                self.error(f"cycle {c}: store writes while not the oldest: {stores[0]}")
            if not self.aw_offered:
                self.aw_offer_cycle = c
                if not stores:
                    self.error(f"cycle {c}: write to {int(dut.m_axi_awaddr.value):#x} offered with no "
                               f"store to send it")
                if self.draining:
                    self.error(f"cycle {c}: write to {int(dut.m_axi_awaddr.value):#x} offered after an "
                               f"error response, with {len(self.unanswered())} writes unanswered")
        if aw_hs:
            write = self.write_slot(self.aw_count)
            write.addr = int(dut.m_axi_awaddr.value)
            write.size = int(dut.m_axi_awsize.value)
            write.aw_cycle = c
            write.offer_cycle = self.aw_offer_cycle
            stores = self.pending_stores()
            write.owner = stores[0] if stores else None
            if write.owner is not None:
                write.seq = write.owner.aw_sent
                write.owner.aw_sent += 1
            self.aw_count += 1
            self.aw_log.append((c, write.addr, write.size))
        if w_hs:
            write = self.write_slot(self.w_count)
            write.strb = int(dut.m_axi_wstrb.value)
            write.data = int(dut.m_axi_wdata.value)
            write.w_cycle = c
            self.w_count += 1
        if b_hs:
            write = self.write_slot(self.b_count)
            write.resp = int(dut.m_axi_bresp.value)
            write.b_cycle = c
            self.b_count += 1
            owner = write.owner
            # A failed strided or indexed element, or a failed element retry, is the fault
            # itself, so nothing of the store is left to resolve.
            if write.resp:
                self.draining = True
                if owner is not None and owner.mop == MOP_UNIT:
                    if write.seq >= owner.first_pass and write.size < 4:
                        self.unresolved = {w: left for w, left in self.unresolved.items()
                                           if w.owner is not owner}
                    else:
                        self.unresolved[write] = set(write.strobed())
            else:
                for left in self.unresolved.values():
                    left.difference_update(write.strobed())
                self.unresolved = {w: left for w, left in self.unresolved.items() if left}
        if not self.unanswered():
            self.draining = False
        self.aw_offered = bool(awvalid and not aw_hs)

        self.rd_out += ar_hs - r_hs
        self.wr_out += aw_hs - b_hs
        self.max_rd_out = max(self.max_rd_out, self.rd_out)
        self.max_wr_out = max(self.max_wr_out, self.wr_out)

    def write_slot(self, index):
        while len(self.writes) <= index:
            self.writes.append(Write())
        return self.writes[index]

    def reader(self):
        """The load a read belongs to: the oldest unit-stride load whose beats hold the address, else
        the youngest load, since two loads are held only as an older load behind a younger
        unit-stride one."""
        loads = [acc for acc in self.inflight if not acc.store and acc.cpl_cycle is None]
        addr = int(self.dut.m_axi_araddr.value)
        for acc in loads:
            if acc.mop == MOP_UNIT:
                low = (acc.base + (acc.vstart << acc.data_eew)) & ~0xF
                if low <= addr < acc.base + (acc.vl << acc.data_eew):
                    return acc
        return loads[-1] if loads else None

    def check_first_read(self, c, addr):
        """A load reads nothing until every older store has sent each of its writes once."""
        load = self.reader()
        if load is None:
            self.error(f"cycle {c}: read of {addr:#x} offered with no load in the unit")
            return
        for older in self.inflight:
            if older is load:
                break
            if older.store and older.cpl_cycle is None and older.aw_sent < older.first_pass:
                self.error(f"cycle {c}: read of {addr:#x} offered while the older store has sent "
                           f"{older.aw_sent} of its {older.first_pass} writes: {load}")

    # ONE CYCLE
    def step(self, queue):
        dut = self.dut
        rng = self.rng
        c = self.cycle

        self.monitor_axi(c)

        # write-back of the micro-op granted LAT cycles ago
        grant = self.grants.get(c - LAT)
        bmask = int(dut.wb_bmask_o.value)
        dut.rp_wbkill_i.value = 0
        if (grant is not None and grant.wr_en and not grant.lost and grant.wr_addr == self.wbkill_addr
                and self.wbkill_cycle is None):
            dut.rp_wbkill_i.value = 1
            self.wbkill_cycle = c
        elif grant is not None and grant.wr_en and not grant.lost:
            data = int(dut.wb_data_o.value)
            old = self.vrf[grant.wr_addr]
            self.vrf[grant.wr_addr] = (old & ~bmask & EG_MASK) | (data & bmask)
            grant.acc.written.append(grant.wr_addr)
            grant.acc.wb_values[grant.wr_addr] = self.vrf[grant.wr_addr]
        elif bmask:
            self.error(f"cycle {c}: bit mask {bmask:#x} without a write slot")

        # read stage and operands
        grant = self.grants.get(c - 1)
        if grant is not None:
            grant.operands = [self.vrf[grant.rd_addr[s]] if grant.rd_en[s] else rng.getrandbits(EG_BITS)
                              for s in range(3)]
        grant = self.grants.get(c - 2)
        operands = grant.operands if grant is not None and grant.operands else \
            [rng.getrandbits(EG_BITS) for _ in range(3)]
        dut.ex_opd_i.value = operands[0] | (operands[1] << EG_BITS) | (operands[2] << (2 * EG_BITS))

        self.take_completion(c)
        self.check_stop_point(c)
        self.commit(c)
        for hook in list(self.hooks):
            hook(c, queue)

        # flush: the unit drops its instruction with its micro-ops in RD and EX
        dut.flush_i.value = 0
        if self.flush_now:
            self.flush_now = False
            dut.flush_i.value = 1
            for age in (1, 2):
                if self.grants.get(c - age) is not None:
                    self.grants[c - age].lost = True
            self.flush(queue)
            dut.gr_gnt_i.value = 0
            dut.ds_valid_i.value = 0
            dut.rp_kill_i.value = 0
            dut.rp_squash_i.value = 0
            self.idle_bus()
            return

        # replay, or the first cycle of a register-file error: kill EX, squash RD, no grant
        replay = self.kill_now or (self.replay_prob and rng.random() < self.replay_prob)
        self.kill_now = False
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        if replay:
            dut.rp_kill_i.value = 1
            dut.rp_squash_i.value = 1
            for age in (1, 2):
                if self.grants.get(c - age) is not None:
                    self.grants[c - age].lost = True

        # grant
        busy = int(dut.ex_busy_o.value)
        gnt = 0
        if int(dut.gr_req_o.value):
            rd_en = int(dut.gr_rd_en_o.value)
            addr = int(dut.gr_rd_addr_o.value)
            rob = int(dut.gr_rob_o.value)
            acc = self.by_rob.get(rob)
            if acc is not None and (acc.flushed or acc.dispatch_cycle is None):
                acc = None
            # A store that faulted completes with its data reads still requested, and the unit
            # stays busy until they have been granted.
            if acc is not None and acc.cpl_cycle is not None and not (acc.store and busy):
                acc = None
            if acc is None:
                self.error(f"cycle {c}: request with ROB {rob} and no instruction")
            elif (not replay and not self.hold_grants and rng.random() < self.gnt_prob
                  and (self.grant_gate is None or self.grant_gate(rd_en, addr, int(dut.gr_wr_en_o.value)))):
                gnt = 1
                grant = Grant(c, acc, [(rd_en >> s) & 1 for s in range(3)],
                              [(addr >> (7 * s)) & 0x7F for s in range(3)],
                              int(dut.gr_wr_en_o.value), int(dut.gr_wr_addr_o.value))
                self.grants[c] = grant
                self.check_grant(grant, int(dut.gr_rd_chk_o.value), rob, int(dut.gr_prod_o.value))
        dut.gr_gnt_i.value = gnt

        # dispatch
        if (queue and not busy and not self.hold_dispatch and self.may_dispatch(queue[0])
                and rng.random() < self.dispatch_prob):
            acc = queue.pop(0)
            acc.dispatch_cycle = c
            acc.vrf_before = list(self.vrf)
            if not self.pending_stores():
                acc.mem_before = self.memory()
            acc.first_pass = first_pass_writes(acc, acc.vrf_before) if acc.store else 0
            self.inflight.append(acc)
            self.by_rob[acc.rob] = acc
            self.dispatch(acc)
        elif queue and self.may_dispatch(queue[0]) and not self.hold_dispatch:
            self.dispatch(queue[0], valid=0)
        else:
            dut.ds_valid_i.value = 0
            self.idle_bus()

    def take_completion(self, c):
        dut = self.dut
        if not int(dut.cpl_valid_o.value):
            return
        rob = int(dut.cpl_rob_o.value)
        acc = self.by_rob.get(rob)
        if acc is not None and acc.dispatch_cycle is None:
            acc = None
        if acc is None or acc.flushed or acc.cpl_cycle is not None:
            self.error(f"cycle {c}: completion with ROB {rob}, which names no instruction in the unit")
            return
        for older in self.inflight:
            if older is acc:
                break
            if not older.store and older.cpl_cycle is None:
                self.error(f"cycle {c}: completion ahead of an older load: {acc}")
        acc.cpl_cycle = c
        acc.cpl = (rob, int(dut.cpl_trap_o.value), int(dut.cpl_cause_o.value),
                   int(dut.cpl_data_o.value), int(dut.cpl_vstart_o.value))
        acc.stop_valid_at_cpl = int(dut.stop_valid_o.value) and int(dut.stop_rob_o.value) == rob
        if acc.store:
            left = [w for w in self.unresolved if w.owner is acc]
            for w in left:
                del self.unresolved[w]
            # this cycle's responses are already counted
            if self.unanswered(acc):
                self.error(f"cycle {c}: store completed with {len(self.unanswered(acc))} writes "
                           f"unanswered: {acc}")

    def check_stop_point(self, c):
        """A store offers no stop point while a write of it is unanswered, and the write tail
        never offers one. The stop point of a store is its first element not yet written: it lies
        between vstart and vl, and every active element below it has had its first byte written
        by a write of the store answered OKAY.

        Element and write addresses are compared as the bus carries them, in the full 32-bit
        space. The bench RAM wraps at 64 KiB, but an index group can hold an older load's data or
        indices drawn for another access at a narrower width, so an indexed element can lie above
        the RAM. Reducing only the element's address to the RAM size made such an element look
        unwritten although its own write had been answered OKAY."""
        dut = self.dut
        if not int(dut.stop_valid_o.value):
            return
        acc = self.by_rob.get(int(dut.stop_rob_o.value))
        if acc is None or acc.flushed or not acc.store or acc.cpl_cycle is not None:
            return
        owed = [w for w in self.writes[:self.aw_count] if w.owner is acc and
                (w.b_cycle is None or w.b_cycle >= c)]
        if owed:
            self.error(f"cycle {c}: stop point offered with {len(owed)} writes unanswered: {acc}")
        stop = int(dut.stop_vstart_o.value)
        if not acc.vstart <= stop <= acc.vl:
            self.error(f"cycle {c}: stop point {stop} outside vstart {acc.vstart} to vl {acc.vl}: {acc}")
            return
        written = set()
        for w in self.writes[:self.aw_count]:
            if w.owner is acc and w.resp == 0 and w.b_cycle is not None and w.b_cycle < c:
                written.update(w.strobed())
        for i in active_elements(acc, acc.vrf_before):
            if i >= stop:
                break
            if element_address(acc, acc.vrf_before, i) not in written:
                self.error(f"cycle {c}: stop point {stop} offered above element {i}, which is not "
                           f"written: {acc}")
                break

    def commit(self, c):
        """The oldest completed instruction commits, one per cycle, after its head delay. rob_head
        follows one cycle later, as a registered head pointer would."""
        dut = self.dut
        if not self.inflight:
            dut.rob_head_i.value = self.rob_head
            return
        head = self.inflight[0]
        if head.head_delay > 0:
            head.head_delay -= 1
            self.rob_head = (head.rob - 1) % ROB_SIZE
        else:
            self.rob_head = head.rob
            if head.cpl_cycle is not None and head.cpl_cycle < c:
                self.inflight.pop(0)
                self.check_access(head)
                if head.store:
                    mem = self.memory()
                    for acc in self.inflight:
                        if acc.mem_before is None:
                            acc.mem_before = mem
                if self.trap_flush and head.cpl[1]:
                    # the trap at the oldest instruction discards every younger one
                    self.flush_now = True
        dut.rob_head_i.value = self.rob_head

    def flush(self, queue):
        """Every instruction in flight that has not completed is discarded."""
        kept = []
        for acc in self.inflight:
            if acc.cpl_cycle is not None and not self.trap_flush:
                kept.append(acc)
                continue
            acc.flushed = True
            for w in list(self.unresolved):
                if w.owner is acc:
                    del self.unresolved[w]
            self.requeue.append(acc)
        self.inflight = kept
        for acc in kept:
            if acc.mem_before is None:
                acc.mem_before = self.memory()
        if self.trap_flush:
            for acc in self.requeue:
                if self.by_rob.get(acc.rob) is acc:
                    del self.by_rob[acc.rob]
            again = list(self.requeue)
            self.requeue = []
            for acc in reversed(again):
                self.prepare(acc, acc.rob, acc.chk, acc.prod)
                queue.insert(0, acc)
        else:
            self.requeue = []

    def check_grant(self, grant, chk, rob, prod):
        acc = grant.acc
        if rob != acc.rob or prod != acc.prod:
            self.error(f"grant with ROB {rob} prod {prod:#x}: {acc}")
        reads = [(s, grant.rd_addr[s]) for s in range(3) if grant.rd_en[s]]
        if grant.wr_en:
            if reads:
                self.error(f"write micro-op also reads: {acc}")
            return
        if len(reads) != 1:
            self.error(f"micro-op reads {reads}: {acc}")
            return
        slot, eg = reads[0]
        data_egs = range(acc.vd * EGS_PER_REG, acc.vd * EGS_PER_REG + 32)
        index_egs = range(acc.vs2 * EGS_PER_REG, acc.vs2 * EGS_PER_REG + 32)
        if slot == 0 and acc.masked and eg < EGS_PER_REG:
            want = (acc.chk >> 3) & 1
        elif slot == 0 and acc.mop == MOP_INDEXED and eg in index_egs:
            want = (acc.chk >> 0) & 1
        elif slot == 2 and acc.store and eg in data_egs:
            want = (acc.chk >> 2) & 1
        else:
            self.error(f"unexpected read of EG {eg} in slot {slot}: {acc}")
            return
        if ((chk >> slot) & 1) != want:
            self.error(f"read check bit of slot {slot} wrong: {acc}")

    async def run(self, program, init=None, mem_init=None):
        """Runs accesses in program order and checks each at its commit: registers, memory and
        its completion."""
        dut = self.dut
        rng = self.rng
        if init is None:
            init = [rng.getrandbits(EG_BITS) for _ in range(NEG)]
        self.vrf = list(init)
        if mem_init is not None:
            self.mem_ram.ram.write(0, bytes(mem_init))
        # consecutive ROB indices from a random start, one draw per access
        starts = []
        for index, acc in enumerate(program):
            starts.append(rng.randrange(ROB_SIZE))
            self.prepare(acc, (starts[0] + index) % ROB_SIZE, rng.getrandbits(4), rng.getrandbits(5))
            if not hasattr(acc, "head_delay"):
                acc.head_delay = rng.choice((0, 0, 0, 5))
        queue = list(program)
        start = self.cycle
        progress, seen = self.cycle, None
        while queue or self.inflight:
            self.step(queue)
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            state = (len(queue), len(self.inflight))
            if state != seen:
                progress, seen = self.cycle, state
            # a hang ends the test, so that a hanging fault costs one watchdog and not one per program
            if self.cycle - progress > WATCHDOG_CYCLES:
                self.error(f"watchdog: {WATCHDOG_CYCLES} cycles without progress, in flight {self.inflight}")
                raise AssertionError(f"watchdog after {self.cycle - start} cycles")
        for _ in range(4):
            self.step([])
            await FallingEdge(dut.clk_i)
            self.cycle += 1
        return self.cycle - start

    def check_access(self, acc):
        mem = self.memory()
        before = acc.mem_before if acc.store else mem
        exp = execute(acc, acc.vrf_before, before, self.errors)
        acc.expect = exp
        rob, trap, cause, tval, vstart = acc.cpl
        name = repr(acc)
        if rob != acc.rob:
            self.error(f"completion ROB {rob}, expected {acc.rob}: {name}")
        got = (trap, cause if trap else 0, tval if trap else 0, vstart if trap else 0)
        want = (int(exp.trap), exp.cause, exp.tval, exp.vstart if exp.trap else 0)
        if got != want:
            self.error(f"completion trap/cause/tval/vstart {got}, expected {want}: {name}")
        if acc.stop_valid_at_cpl:
            self.error(f"stop point still offered at completion: {name}")
        if acc.store:
            for a in range(MEM_SIZE):
                allowed = exp.allowed.get(a)
                if allowed is None:
                    if mem[a] != before[a]:
                        self.error(f"byte {a:#x} changed to {mem[a]:#x} outside the store: {name}")
                        break
                elif mem[a] not in allowed:
                    self.error(f"byte {a:#x} is {mem[a]:#x}, allowed {sorted(allowed)}: {name}")
                    break
        else:
            if acc.written != exp.writes:
                self.error(f"writes {acc.written}, expected {exp.writes}: {name}")
            for eg in exp.writes:
                if eg in acc.wb_values and acc.wb_values[eg] != exp.egs[eg]:
                    self.error(f"EG {eg} is {acc.wb_values[eg]:032x}, expected {exp.egs[eg]:032x}: {name}")
                    break

    def finish(self):
        failures = int(self.dut.u_lsu_chk.failures.value) - self.checker_base
        if failures:
            self.error(f"{failures} checker assertion failures")
        assert not self.failures, f"{len(self.failures)} errors, first: {self.failures[0]}"


# PROGRAM GENERATION

def vlmax(sew, lmul):
    return (1 << lmul) * 512 // (8 << sew)


def emul_ok(eew, sew, lmul):
    """EMUL = EEW/SEW*LMUL must not exceed 8."""
    return (1 << eew) * (1 << lmul) <= 8 * (1 << sew)


def group_regs(eew, sew, lmul):
    return max(1, ((1 << eew) * (1 << lmul)) // (1 << sew))


def pick_reg(rng, size, avoid=()):
    choices = [r for r in range(0, 32, size) if r != 0 and not set(range(r, r + size)) & set(avoid)]
    return rng.choice(choices)


def random_access(rng, store, mop, eew, sew, lmul, vl=None, vstart=0, masked=None, base=None,
                  stride=None):
    if vl is None:
        vl = rng.randint(1, vlmax(sew, lmul))
    if masked is None:
        masked = rng.random() < 0.5
    deew = sew if mop == MOP_INDEXED else eew
    nbytes = 1 << deew
    vd = pick_reg(rng, group_regs(deew, sew, lmul))
    vs2 = 0
    if mop == MOP_INDEXED:
        vs2 = pick_reg(rng, group_regs(eew, sew, lmul), range(vd, vd + group_regs(deew, sew, lmul)))
    if base is None:
        base = 0x4000 + rng.randrange(0x2000)
        if mop != MOP_UNIT:
            base &= ~(nbytes - 1)
    if stride is None:
        stride = 0
        if mop == MOP_STRIDED:
            stride = rng.choice((nbytes, 2 * nbytes, 0, -nbytes, -3 * nbytes, 5 * nbytes, 16 * nbytes))
    return Access(store, mop, eew, sew, lmul, vl, vd, base, stride, vs2, masked, vstart)


def index_values(rng, acc, init, limit=0x800, align=True):
    """Writes small zero-extended indices into the index register group."""
    nbytes = 1 << acc.data_eew
    width = 1 << acc.eew
    top = min(limit, 1 << (8 * width))
    for i in range(acc.vl):
        value = rng.randrange(top)
        if align:
            value &= ~(nbytes - 1)
        bit = i * width * 8
        eg = acc.vs2 * EGS_PER_REG + bit // EG_BITS
        shift = bit % EG_BITS
        field = ((1 << (8 * width)) - 1) << shift
        init[eg] = (init[eg] & ~field) | (value << shift)


def random_state(rng):
    init = [rng.getrandbits(EG_BITS) for _ in range(NEG)]
    mem = bytearray(rng.getrandbits(8) for _ in range(MEM_SIZE))
    return init, mem


async def run_program(bench, program, fix_index=True):
    rng = bench.rng
    init, mem = random_state(rng)
    # Indices are small so addresses stay in the RAM. A later load may overwrite an index
    # group, and the model then sees the same new values as the unit.
    if fix_index:
        for acc in program:
            if acc.mop == MOP_INDEXED:
                index_values(rng, acc, init)
    await bench.run(program, init=init, mem_init=mem)


def every_mode(rng, stores=(False, True)):
    program = []
    for store in stores:
        for mop in (MOP_UNIT, MOP_STRIDED, MOP_INDEXED):
            for eew in range(3):
                for sew in range(3):
                    for lmul in range(4):
                        if not emul_ok(eew, sew, lmul):
                            continue
                        if mop != MOP_INDEXED and eew != sew and rng.random() < 0.6:
                            continue
                        program.append(random_access(rng, store, mop, eew, sew, lmul))
    return program


# TESTS

@cocotb.test()
async def test_every_mode(dut):
    """Each mode at each EEW, SEW and LMUL, masked and unmasked, loads and stores."""
    bench = Bench(dut, 1)
    await bench.start()
    rng = bench.rng
    program = every_mode(rng)
    rng.shuffle(program)
    for start in range(0, len(program), 10):
        await run_program(bench, program[start:start + 10])
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_edges(dut):
    """vl and vstart edges, unaligned bases, zero and negative strides."""
    bench = Bench(dut, 2)
    await bench.start()
    rng = bench.rng
    program = []
    for store in (False, True):
        for sew in range(3):
            lmul = rng.randrange(4)
            top = vlmax(sew, lmul)
            for vl, vstart in ((0, 0), (1, 0), (top, 0), (top, top - 1), (top, min(top, 511)), (5, 7),
                               (top, rng.randrange(top)), (17, 16)):
                mop = rng.choice((MOP_UNIT, MOP_STRIDED, MOP_INDEXED))
                program.append(random_access(rng, store, mop, sew, sew, lmul, vl=vl, vstart=vstart))
            for offset in range(16):
                eew = rng.randrange(3)
                if emul_ok(eew, sew, lmul):
                    acc = random_access(rng, store, MOP_UNIT, eew, sew, lmul, base=0x5000 + offset)
                    acc.vstart = rng.choice((0, 0, rng.randrange(acc.vl)))
                    program.append(acc)
            for stride in (0, -1, -2, -4, -16, -64):
                nbytes = 1 << sew
                program.append(random_access(rng, store, MOP_STRIDED, sew, sew, lmul,
                                             stride=stride * nbytes if stride != -1 else -nbytes))
    for start in range(0, len(program), 12):
        await run_program(bench, program[start:start + 12])
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_backpressure(dut):
    """Random pauses on every AXI channel, random grant rate, replays of micro-ops."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    for prob, burst, gnt, replay in ((0.3, 1, 0.7, 0.0), (0.5, 6, 0.5, 0.05), (0.2, 20, 0.9, 0.02)):
        bench.mem_ram.pauses(rng, prob, burst)
        bench.gnt_prob = gnt
        bench.replay_prob = replay
        program = every_mode(rng)
        rng.shuffle(program)
        for start in range(0, 40, 10):
            await run_program(bench, program[start:start + 10])
            if bench.failures:
                break
    bench.finish()


@cocotb.test()
async def test_outstanding_limit(dut):
    """Answers held back long enough that 8 reads and 8 writes are outstanding."""
    bench = Bench(dut, 4)
    await bench.start()
    rng = bench.rng
    bench.mem_ram.pauses(rng, 0.2, 40, channels=("r", "b"))
    bench.gnt_prob = 1.0
    program = [random_access(rng, store, MOP_UNIT, 2, 2, 3, vl=128, masked=False)
               for store in (False, True, False, True)]
    program += [random_access(rng, store, MOP_STRIDED, 0, 0, 2, vl=200, masked=False, stride=3)
                for store in (False, True)]
    await run_program(bench, program)
    if bench.max_rd_out != MAX_OUT or bench.max_wr_out != MAX_OUT:
        bench.error(f"at most {bench.max_rd_out} reads and {bench.max_wr_out} writes outstanding, "
                    f"expected {MAX_OUT} of each")
    bench.finish()


@cocotb.test()
async def test_rate(dut):
    """Unit-stride beats and strided elements issue at one per cycle with a prompt RAM."""
    bench = Bench(dut, 5)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    for acc in (random_access(rng, False, MOP_UNIT, 2, 2, 3, vl=128, masked=False, base=0x4000),
                random_access(rng, False, MOP_STRIDED, 1, 1, 3, vl=256, masked=False, stride=6),
                random_access(rng, False, MOP_UNIT, 0, 0, 3, vl=512, masked=True, base=0x4003)):
        bench.ar_cycles = []
        await run_program(bench, [acc])
        expected = 33 if acc.mop == MOP_UNIT else acc.vl
        span = bench.ar_cycles[-1] - bench.ar_cycles[0] + 1 if bench.ar_cycles else 0
        if acc.mop == MOP_STRIDED and span > len(bench.ar_cycles) + 2:
            bench.error(f"{len(bench.ar_cycles)} reads over {span} cycles: {acc}")
        if acc.mop == MOP_UNIT and not acc.masked and span > len(bench.ar_cycles) + 2:
            bench.error(f"{len(bench.ar_cycles)} beats over {span} cycles: {acc}")
        dut._log.info(f"{len(bench.ar_cycles)} reads over {span} cycles (bound {expected}): {acc}")
    bench.finish()


@cocotb.test()
async def test_faults(dut):
    """SLVERR on an all-inactive part of a beat, on the third active element, mid indexed store,
    and misaligned strided and indexed elements."""
    errors = []
    bench = Bench(dut, 6, errors)
    await bench.start()
    rng = bench.rng
    for store in (False, True):
        # only inactive elements of a beat in the error range: no fault
        errors[:] = [(0x4010, 0x4014)]
        init, mem = random_state(rng)
        acc = Access(store, MOP_UNIT, 0, 0, 0, 48, 8, 0x4000, masked=True)
        init[0] = (init[0] & ~(0xF << 16)) | (0xFFFF_FFFF_FFFF & ~(0xF << 16))
        await bench.run([acc], init=init, mem_init=mem)
        if acc.expect.trap:
            bench.error("test setup: inactive-element error range trapped in the model")

        # third active element faults
        errors[:] = [(0x4105, 0x4106)]
        init, mem = random_state(rng)
        acc = Access(store, MOP_UNIT, 0, 0, 0, 40, 8, 0x4100, masked=True)
        init[0] = 0b1110_1010_0101 | (init[0] & ~0xFFF)
        await bench.run([acc], init=init, mem_init=mem)
        if acc.expect.vstart != 5 or acc.expect.cause not in (5, 7):
            bench.error(f"test setup: expected a fault at element 5, model says {acc.expect.vstart}")

        # middle element of an indexed access
        init, mem = random_state(rng)
        acc = Access(store, MOP_INDEXED, 0, 2, 1, 9, 8, 0x4200, vs2=16)
        for i in range(9):
            init[16 * 4] = (init[16 * 4] & ~(0xFF << (8 * i))) | ((i * 8) << (8 * i))
        errors[:] = [(0x4220, 0x4224)]
        await bench.run([acc], init=init, mem_init=mem)
        if acc.expect.vstart != 4:
            bench.error(f"test setup: expected a fault at element 4, model says {acc.expect.vstart}")

        # misaligned strided and indexed elements
        errors[:] = []
        init, mem = random_state(rng)
        program = [Access(store, MOP_STRIDED, 2, 2, 0, 10, 8, 0x4300, stride=14),
                   Access(store, MOP_STRIDED, 1, 1, 0, 10, 8, 0x4300, stride=7),
                   Access(store, MOP_INDEXED, 0, 2, 0, 10, 8, 0x4400, vs2=16)]
        for i in range(10):
            init[16 * 4] = (init[16 * 4] & ~(0xFF << (8 * i))) | ((4 * i + (2 if i == 6 else 0)) << (8 * i))
        await bench.run(program, init=init, mem_init=mem)

        # random error ranges across modes
        for _ in range(12):
            lo = 0x4000 + rng.randrange(0x2000)
            errors[:] = [(lo, lo + rng.randint(1, 40))]
            acc = random_access(rng, store, rng.choice((MOP_UNIT, MOP_STRIDED, MOP_INDEXED)),
                                0, 0, rng.randrange(4), base=lo - rng.randrange(200))
            if acc.mop == MOP_UNIT:
                acc.base = lo - rng.randrange(200)
            await run_program(bench, [acc])
        errors[:] = []
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_store_waits_for_oldest(dut):
    """A store sends nothing until it is the oldest, and a later load reads what it wrote."""
    bench = Bench(dut, 7)
    await bench.start()
    rng = bench.rng
    program = []
    for _ in range(6):
        st = random_access(rng, True, rng.choice((MOP_UNIT, MOP_STRIDED)), 2, 2, 1, masked=False,
                           base=0x4800, stride=4)
        st.head_delay = 40
        ld = random_access(rng, False, MOP_UNIT, 2, 2, 1, masked=False, base=0x4800 + 4 * rng.randrange(4))
        program += [st, ld]
    await run_program(bench, program)
    for acc in program:
        if acc.store and acc.cpl_cycle is not None and acc.cpl_cycle - acc.dispatch_cycle < 40:
            bench.error(f"store completed {acc.cpl_cycle - acc.dispatch_cycle} cycles after "
                        f"dispatch while not the oldest for 40: {acc}")
    bench.finish()


@cocotb.test()
async def test_reset_outstanding(dut):
    """Reset with reads and writes outstanding; the unit and RAM start clean afterwards."""
    bench = Bench(dut, 8)
    await bench.start()
    rng = bench.rng
    bench.mem_ram.pauses(rng, 0.3, 30, channels=("r", "b"))
    for store in (False, True):
        acc = random_access(rng, store, MOP_UNIT, 2, 2, 3, vl=128, masked=False)
        init, mem = random_state(rng)
        bench.vrf = init
        bench.mem_ram.ram.write(0, bytes(mem))
        bench.prepare(acc, 0, head_delay=0)
        queue = [acc]
        for _ in range(60):
            bench.step(queue)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
        if bench.rd_out + bench.wr_out == 0:
            bench.error("no transaction outstanding at reset")
        await bench.reset(cycles=4)
    bench.mem_ram.pauses(rng, 0.2, 3)
    program = every_mode(rng)
    rng.shuffle(program)
    await run_program(bench, program[:12])
    bench.finish()


async def run_until_flush(bench, acc, settle):
    """Starts one access and flushes it once reads or writes are outstanding; returns the counts."""
    dut = bench.dut
    bench.prepare(acc, 0, head_delay=0)
    queue = [acc]
    for _ in range(400):
        bench.step(queue)
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
        if acc.cpl_cycle is not None:
            break
        if bench.rd_out + bench.wr_out >= settle:
            break
    owed = (bench.rd_out, bench.wr_out)
    bench.flush_now = True
    bench.step([])
    await FallingEdge(dut.clk_i)
    bench.cycle += 1
    # a write already offered stays on the bus until accepted, and its answer is still owed
    while int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
        bench.step([])
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
    return owed


@cocotb.test()
async def test_flush_owed(dut):
    """A flush with reads or writes still owed: the answers are dropped and the next access is exact."""
    bench = Bench(dut, 9)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.mem_ram.pauses(rng, 0.4, 12, channels=("r", "b"))
    flushed = 0
    for round_ in range(8):
        store = round_ % 2 == 1
        init, mem = random_state(rng)
        bench.vrf = list(init)
        bench.mem_ram.ram.write(0, bytes(mem))
        first = random_access(rng, store, rng.choice((MOP_UNIT, MOP_STRIDED)), 2, 2, 3, vl=128,
                              masked=False, base=0x4000 + 4 * rng.randrange(0x200), stride=4)
        owed = await run_until_flush(bench, first, rng.randint(2, MAX_OUT))
        if first.cpl_cycle is None and sum(owed):
            flushed += 1
        dut._log.info(f"flush with {owed[0]} reads and {owed[1]} writes owed "
                      f"(completed: {first.cpl_cycle is not None}): {first}")
        # the next accesses stay clear of the flushed one, whose writes may still land
        program = []
        for _ in range(3):
            mop = rng.choice((MOP_UNIT, MOP_STRIDED, MOP_INDEXED))
            acc = random_access(rng, rng.random() < 0.5, mop, rng.randrange(3), 2, 1,
                                base=0x7000 + rng.randrange(0x800))
            if mop == MOP_INDEXED:
                index_values(rng, acc, bench.vrf)
            program.append(acc)
        await bench.run(program, init=bench.vrf)
        if bench.rd_out or bench.wr_out:
            bench.error(f"{bench.rd_out} reads and {bench.wr_out} writes still outstanding after round "
                        f"{round_}")
        if bench.failures:
            break
    if flushed < 6:
        bench.error(f"only {flushed} of 8 flushes hit an access with answers owed")
    bench.finish()


@cocotb.test()
async def test_suppressed_write_back(dut):
    """A load whose last write-back is suppressed for an uncorrectable old word does not complete,
    not even in the cycle of the suppression, and reports the first element of that group as its stop
    point until it is flushed."""
    bench = Bench(dut, 12)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    for mop in (MOP_UNIT, MOP_STRIDED, MOP_UNIT, MOP_STRIDED):
        init, mem = random_state(rng)
        bench.vrf = list(init)
        bench.mem_ram.ram.write(0, bytes(mem))
        # 16 elements of 32 bits fill the four groups of one register
        acc = random_access(rng, False, mop, 2, 2, 1, vl=16, masked=False,
                            base=0x4000 + 4 * rng.randrange(0x100), stride=4)
        bench.prepare(acc, 0, head_delay=0)
        bench.wbkill_addr = acc.vd * EGS_PER_REG + 3
        bench.wbkill_cycle = None
        queue = [acc]
        held = 0
        for _ in range(400):
            bench.step(queue)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            if acc.cpl_cycle is not None:
                bench.error(f"cycle {acc.cpl_cycle}: the load completed after its last write-back was "
                            f"suppressed in cycle {bench.wbkill_cycle}: {acc}")
                break
            if bench.wbkill_cycle is None or bench.cycle <= bench.wbkill_cycle + 1:
                continue
            stop = (int(dut.stop_valid_o.value), int(dut.stop_vstart_o.value))
            if stop != (1, 12):
                bench.error(f"cycle {bench.cycle}: stop point {stop}, expected element 12 of the "
                            f"suppressed group: {acc}")
                break
            held += 1
            if held == 20:
                break
        if bench.wbkill_cycle is None:
            bench.error(f"the last write-back was never granted: {acc}")
        bench.wbkill_addr = None
        bench.flush_now = True
        bench.step([])
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
        while int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value) or int(dut.ex_busy_o.value):
            bench.step([])
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
        if bench.failures:
            break
    bench.finish()


def beats_sent_twice(log):
    beats = [addr for _, addr, size in log if size == 4]
    return sorted({addr for addr in beats if beats.count(addr) > 1})


@cocotb.test()
async def test_unaligned_retry(dut):
    """An element that spans two beats at an unaligned base is retried one byte at a time over its
    bytes in the failed beat; an error on a neighbour's byte is charged to the neighbour, and after a
    retry that finds no faulting element no beat already answered is sent again."""
    errors = []
    bench = Bench(dut, 10, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    for store in (False, True):
        for eew, base, error, want in ((2, 0x4002, 0x4012, 4),   # element 3 spans 0x400e..0x4011
                                       (2, 0x4002, 0x4010, 3),
                                       (1, 0x4101, 0x4110, 7),   # element 7 spans 0x410f..0x4110
                                       (2, 0x4203, 0x4213, 4)):
            errors[:] = [(error, error + 1)]
            init, mem = random_state(rng)
            acc = Access(store, MOP_UNIT, eew, eew, 1, 24, 8, base)
            await bench.run([acc], init=init, mem_init=mem)
            if not acc.expect.trap or acc.expect.vstart != want:
                bench.error(f"test setup: expected a fault at element {want}, model says "
                            f"{acc.expect.vstart}: {acc}")
        # the only error is on bytes of masked-off elements: no trap, and the later beats that were
        # on the bus when the error came back are not sent again
        bench.mem_ram.pauses(rng, 0.3, 6, channels=("r", "b"))
        for eew, base in ((2, 0x4302), (1, 0x4401), (2, 0x4500), (0, 0x4603)):
            nbytes = 1 << eew
            errors[:] = [(base + 5 * nbytes + nbytes - 1, base + 5 * nbytes + nbytes)]
            init, mem = random_state(rng)
            init[0] = init[0] & ~(1 << 5)
            acc = Access(store, MOP_UNIT, eew, eew, 2, 60, 8, base, masked=True)
            bench.ar_log, bench.aw_log = [], []
            await bench.run([acc], init=init, mem_init=mem)
            if acc.expect.trap:
                bench.error(f"test setup: the model traps: {acc}")
            again = beats_sent_twice(bench.aw_log if store else bench.ar_log)
            if again and store:
                bench.error(f"beats {[hex(a) for a in again]} written again after a clean retry: {acc}")
            if again and not store:
                dut._log.info(f"beats {[hex(a) for a in again]} read again (data not kept): {acc}")
        bench.mem_ram.pauses(rng, 0.0)
        # random error ranges at unaligned bases
        for _ in range(10):
            eew = rng.randrange(1, 3)
            base = 0x4000 + rng.randrange(0x1000)
            base |= 1 if rng.random() < 0.5 else 0
            if base % (1 << eew) == 0:
                base += 1
            lo = base + rng.randrange(200)
            errors[:] = [(lo, lo + rng.randint(1, 3))]
            acc = random_access(rng, store, MOP_UNIT, eew, eew, rng.randrange(4), base=base)
            await run_program(bench, [acc])
        errors[:] = []
        if bench.failures:
            break
    bench.finish()


# Unit-stride stores at LMUL 8 whose failed beats fail again once sent after a clean retry: the base,
# and the beats (from the first) with an error on a masked-off element.
FAILS_AGAIN = ((0x4000, (4, 7)), (0x4204, (3, 4)), (0x4400, (2, 5, 12)), (0x4602, (1, 2, 9)))


def okay_beats_written_again(writes):
    latest, again = {}, []
    for w in writes:
        if w.size == 4 and latest.get(w.addr) == 0:
            again.append(w.addr)
        latest[w.addr] = w.resp
    return again


def far_okay_beats(writes, distance):
    """Beats answered OKAY that were on the bus when a beat was answered with an error for the
    second time, more than distance beats after it."""
    far, failed = [], set()
    for k, w in enumerate(writes):
        if w.size != 4 or not w.resp:
            continue
        if w.addr in failed:
            far += [v.addr for v in writes[k + 1:] if v.size == 4 and v.resp == 0
                    and v.aw_cycle < w.b_cycle and v.addr - w.addr > 16 * distance]
        failed.add(w.addr)
    return far


@cocotb.test()
async def test_beat_fails_again(dut):
    """A beat that failed on the bus behind an earlier failed beat fails again when it is sent after
    that beat's clean retry, with OKAY beats more than 8 beats after it on the bus. Every failed beat
    resolves to no element, and no beat answered OKAY is written again."""
    errors = []
    bench = Bench(dut, 12, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.mem_ram.whole_beat = True

    # each write response held until 20 cycles after its write, so 8 writes are on the bus
    # whenever an error comes back
    def delayed(c, queue):
        oldest = bench.writes[bench.b_count] if bench.b_count < len(bench.writes) else None
        if oldest is not None and oldest.aw_cycle is not None and c - oldest.aw_cycle >= 20:
            bench.mem_ram.held.discard("b")
        else:
            bench.mem_ram.held.add("b")

    bench.hooks.append(delayed)
    for base, beats in FAILS_AGAIN:
        block = base & ~0xF
        errors[:] = [(base + 16 * b + 1, base + 16 * b + 2) for b in beats]
        init, mem = random_state(rng)
        set_mask(init, 128, [i for i in range(128) if i // 4 not in beats or i % 4])
        acc = Access(True, MOP_UNIT, 2, 2, 3, 128, 8, base, masked=True)
        acc.head_delay = 0
        await bench.run([acc], init=init, mem_init=mem)
        if acc.expect.trap:
            bench.error(f"test setup: the model traps: {acc}")
        writes = [w for w in bench.writes if w.owner is acc]
        again = okay_beats_written_again(writes)
        if again:
            bench.error(f"beats {[hex(a) for a in again]} answered OKAY and written again: {acc}")
            log_writes(bench, writes)
        if not far_okay_beats(writes, 8):
            log_writes(bench, writes)
            bench.error(f"test setup: no beat answered OKAY lay more than 8 beats after a second "
                        f"failed beat (block {block:#x}): {acc}")
        if bench.failures:
            break
    bench.hooks.remove(delayed)
    bench.mem_ram.held.discard("b")
    bench.mem_ram.whole_beat = False
    errors[:] = []
    bench.finish()


@cocotb.test()
async def test_write_error_with_writes_queued(dut):
    """A write error comes back while 8 writes are outstanding and the next one waits to be sent:
    the waiting write is withdrawn and never reaches the bus."""
    errors = []
    bench = Bench(dut, 11, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.mem_ram.pauses(rng, 0.15, 30, channels=("b",))
    for round_ in range(8):
        mop = MOP_UNIT if round_ % 2 == 0 else MOP_STRIDED
        base = 0x4000 + 0x400 * round_
        stride = 4 if mop == MOP_STRIDED else 0
        # the error lands on the 10th to 20th transaction, so 8 are outstanding and one waits
        where = base + 16 * rng.randrange(10, 20) if mop == MOP_UNIT else base + 4 * rng.randrange(10, 20)
        errors[:] = [(where, where + 1)]
        acc = random_access(rng, True, mop, 2, 2, 3, vl=128, masked=False, base=base, stride=stride)
        acc.head_delay = 0
        await run_program(bench, [acc])
        # rgv_lsu_chk checks that no write starts once the error is known
        if bench.failures:
            break
    errors[:] = []
    bench.finish()


# WRITE TAIL

class ResponseGate:
    """Holds write responses until a store has sent each of its writes once, then releases them
    at release_at: all at once, or one every spacing cycles."""

    def __init__(self, bench, store, delay=None, spacing=0, limit=600):
        self.bench = bench
        self.store = store
        self.delay = delay
        self.spacing = spacing
        self.limit = limit
        self.sent = None               # cycle in which the store had sent every write once
        self.release_at = None
        bench.mem_ram.held.add("b")
        bench.hooks.append(self.tick)

    def tick(self, c, queue):
        store = self.store
        bench = self.bench
        if (self.sent is None and store.dispatch_cycle is not None and store.aw_sent >= store.first_pass
                and bench.w_count >= bench.aw_count):
            self.sent = c
            if self.delay is not None:
                self.release_at = c + self.delay
        started = store.dispatch_cycle
        if self.release_at is None and started is not None and c > started + self.limit:
            bench.error(f"test setup: write responses held {self.limit} cycles: {store}")
            self.release_at = c
        if self.release_at is None or c < self.release_at:
            bench.mem_ram.held.add("b")
        elif self.spacing and (c - self.release_at) % self.spacing:
            bench.mem_ram.held.add("b")
        else:
            bench.mem_ram.held.discard("b")

    def close(self):
        self.bench.mem_ram.held.discard("b")
        if self.tick in self.bench.hooks:
            self.bench.hooks.remove(self.tick)


def set_mask(init, vl, active):
    """v0 bits of elements 0 to vl-1: set for the elements listed, clear for the others."""
    active = set(active)
    for i in range(vl):
        eg, bit = divmod(i, EG_BITS)
        if i in active:
            init[eg] |= 1 << bit
        else:
            init[eg] &= ~(1 << bit)


def check_resolution(bench, acc, early_error_allowed=False):
    """The writes a store sends after an error response that came back once every write had been
    sent: exactly those the specification lists, and none after the faulting retry beyond a retry
    already on the bus. Returns the faulting element, or None."""
    name = repr(acc)
    writes = [w for w in bench.writes if w.owner is acc]
    first, after = writes[:acc.first_pass], writes[acc.first_pass:]
    failed = [w for w in first if w.resp]
    if not failed:
        if after:
            bench.error(f"{len(after)} writes sent again with no error response: {name}")
        return None
    first_error = min(w.b_cycle for w in writes if w.resp)
    if any(w.aw_cycle is None or w.aw_cycle > first_error or w.w_cycle > first_error for w in first):
        if not early_error_allowed:
            bench.error(f"test setup: an error response came back before the last write was sent: {name}")
        return "early"
    want, fault = resolution(acc, acc.vrf_before, [(w.addr, w.size, w.strobed()) for w in failed],
                             bench.mem_ram.write_fails)
    got = [(w.addr, w.size) for w in after]
    text = ", ".join(f"{a:#x}/{s}" for a, s in got)
    if got[:len(want)] != want:
        bench.error(f"writes after the error response [{text}], expected "
                    f"[{', '.join(f'{a:#x}/{s}' for a, s in want)}]: {name}")
    elif len(got) > len(want):
        # only a retry of a later element that was already on the bus may follow
        last_answer = after[len(want) - 1].b_cycle if want else first_error
        for w in after[len(want):]:
            if w.offer_cycle > last_answer:
                bench.error(f"write to {w.addr:#x} offered in cycle {w.offer_cycle}, after the fault was "
                            f"known in cycle {last_answer} (writes [{text}]): {name}")
            elif fault is None or w.size == 4 or w.addr & ~0xF != want[-1][0] & ~0xF:
                answered = next((f for f in first if (f.addr, f.size) == (w.addr, w.size) and not f.resp),
                                None)
                again = f", answered OKAY in cycle {answered.b_cycle} and" if answered else ""
                bench.error(f"write to {w.addr:#x} size {w.size}{again} sent again in cycle {w.aw_cycle}, "
                            f"which is no retry of a failed beat (writes [{text}]): {name}")
            else:
                continue
            log_writes(bench, writes)
            break
    for w in after:
        original = next((f for f in failed if (f.addr, f.size) == (w.addr, w.size)), None)
        if original is not None and w.strb != original.strb:
            bench.error(f"beat {w.addr:#x} sent again with strobes {w.strb:#x}, first sent with "
                        f"{original.strb:#x}: {name}")
    expected = acc.expect.vstart if acc.expect is not None and acc.expect.trap else None
    if fault != expected:
        bench.error(f"test setup: resolution ends at element {fault}, the model at {expected}: {name}")
    return fault


def log_writes(bench, writes):
    for w in writes:
        bench.dut._log.info(f"write {w.seq}: {w.addr:#x} size {w.size} strobes {w.strb:#06x} "
                            f"offered in cycle {w.offer_cycle}, sent in {w.aw_cycle}, data in {w.w_cycle}, "
                            f"answered {w.resp} in {w.b_cycle}")


async def run_with_gate(bench, program, store, init, mem, delay, spacing=0):
    gate = ResponseGate(bench, store, delay, spacing)
    await bench.run(program, init=init, mem_init=mem)
    gate.close()
    return gate


@cocotb.test()
async def test_tail_blocks(dut):
    """A store then a load with long write-response latency, the load on the same, an adjacent or
    a disjoint 16-byte block, or on the store's block but none of its bytes."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    cases = []
    for unaligned in (0, 2):
        base = 0x4000 + 0x800 * unaligned + unaligned
        store = Access(True, MOP_UNIT, 2, 2, 0, 16, 8, base)
        # four or five beats from base
        end = ((base + 64 - 1) | 0xF) + 1
        cases.append(("same", store, Access(False, MOP_UNIT, 2, 2, 0, 8, 16, base + 20)))
        cases.append(("same, strided", store, Access(False, MOP_STRIDED, 2, 2, 0, 5, 16, (base & ~3) + 4,
                                                     stride=16)))
        cases.append(("adjacent", store, Access(False, MOP_UNIT, 2, 2, 0, 4, 16, end)))
        cases.append(("disjoint", store, Access(False, MOP_UNIT, 2, 2, 0, 16, 16, base + 0x400)))
    cases.append(("same block, other bytes", Access(True, MOP_UNIT, 2, 2, 0, 2, 8, 0x5104),
                  Access(False, MOP_UNIT, 2, 2, 0, 1, 16, 0x510C)))
    for kind, shape, load_shape in cases:
        for spacing in (0, 5):
            init, mem = random_state(rng)
            store, load = (Access(a.store, a.mop, a.eew, a.sew, a.lmul, a.vl, a.vd, a.base, a.stride)
                           for a in (shape, load_shape))
            store.head_delay = load.head_delay = 0
            await run_with_gate(bench, [store, load], store, init, mem, delay=40, spacing=spacing)
            dut._log.info(f"{kind}, responses {'one every 5 cycles' if spacing else 'together'}: store "
                          f"completed in cycle {store.cpl_cycle}, load dispatched in "
                          f"{load.dispatch_cycle} and read first in "
                          f"{load.ar_cycles[0] if load.ar_cycles else None}")
    # the load's block is written by the store and a write to it sits behind others
    for spacing in (3, 7):
        init, mem = random_state(rng)
        store = Access(True, MOP_STRIDED, 2, 2, 0, 8, 8, 0x5000, stride=32)
        load = Access(False, MOP_UNIT, 2, 2, 0, 4, 16, 0x50E0)
        store.head_delay = load.head_delay = 0
        await run_with_gate(bench, [store, load], store, init, mem, delay=20, spacing=spacing)
    bench.finish()


# Unit-stride stores of six or seven beats with errors that come back once every write has been
# sent: name, base, masked-off elements, error ranges, whole-beat errors, faulting element.
ONE_FAILED_BEAT = (
    ("last write", 0x4000, (), [(0x4058, 0x4059)], False, 22),
    ("middle write", 0x4000, (), [(0x4024, 0x4025)], False, 9),
    ("last write, inactive bytes", 0x4000, (22,), [(0x4058, 0x4059)], True, None),
    ("unaligned, earlier beat's element", 0x4102, (), [(0x4110, 0x4111)], False, 3),
    ("unaligned, last write", 0x4102, (), [(0x4160, 0x4161)], False, 23),
    ("unaligned, second byte of a spanning element", 0x4102, (), [(0x4131, 0x4132)], False, 11),
    ("unaligned, inactive bytes", 0x4102, (3,), [(0x4110, 0x4111)], True, None),
)
TWO_FAILED_BEATS = (
    ("two writes, first faults", 0x4000, (), [(0x4014, 0x4015), (0x4044, 0x4045)], False, 5),
    ("two writes, first clean", 0x4000, (5,), [(0x4014, 0x4015), (0x4044, 0x4045)], True, 17),
    ("two writes, both clean", 0x4000, (5, 17), [(0x4014, 0x4015), (0x4044, 0x4045)], True, None),
    ("two unaligned writes, first clean", 0x4102, (3,), [(0x4110, 0x4111), (0x4140, 0x4141)], True, 15),
)


async def run_tail_store_cases(dut, seed, cases):
    errors = []
    bench = Bench(dut, seed, errors)
    await bench.start()
    rng = bench.rng
    bench.trap_flush = True
    for name, base, inactive, ranges, whole_beat, want in cases:
        # a load elsewhere, a load over the later beats, and one element of the first failed
        # block that the error misses, which must see the retried data
        block = ranges[0][0] & ~0xF
        free = next(a for a in range(block, block + 16, 4)
                    if not any(lo < a + 4 and a < hi for lo, hi in ranges))
        loads = ((Access(False, MOP_UNIT, 2, 2, 0, 8, 16, base + 0x800), 0),
                 (Access(False, MOP_UNIT, 2, 2, 0, 8, 16, base + 0x40), 2),
                 (Access(False, MOP_STRIDED, 2, 2, 0, 1, 16, free, stride=4), rng.choice((0, 1, 3))))
        for load, spacing in loads:
            errors[:] = ranges
            bench.mem_ram.whole_beat = whole_beat
            init, mem = random_state(rng)
            set_mask(init, 24, [i for i in range(24) if i not in inactive])
            store = Access(True, MOP_UNIT, 2, 2, 1, 24, 8, base, masked=True)
            store.head_delay = load.head_delay = 0
            await run_with_gate(bench, [store, load], store, init, mem, delay=rng.randint(5, 30),
                                spacing=spacing)
            fault = check_resolution(bench, store)
            if store.expect is None or fault != want:
                bench.error(f"test setup: {name}: expected a fault at {want}, resolved to {fault}")
            dut._log.info(f"{name}: store completion {store.cpl}, load dispatched in "
                          f"{load.dispatch_cycle}")
    errors[:] = []
    bench.mem_ram.whole_beat = False
    bench.finish()


@cocotb.test()
async def test_tail_write_errors(dut):
    """SLVERR on the last or the middle write of a unit-stride store whose writes have all been
    sent, followed by a load: aligned and unaligned bases, and beats whose failed bytes are all
    inactive, which complete clean."""
    await run_tail_store_cases(dut, 14, ONE_FAILED_BEAT)


@cocotb.test()
async def test_tail_two_failed_writes(dut):
    """SLVERR on two writes of a unit-stride store whose writes have all been sent, followed by a
    load: the first failed beat faults, or its retries are clean and the second is sent again
    whole before its own retries. Beats answered OKAY are not sent again."""
    await run_tail_store_cases(dut, 22, TWO_FAILED_BEATS)


@cocotb.test()
async def test_tail_element_errors(dut):
    """SLVERR on a strided and on an indexed store element (the middle one, the last one, and two
    of them) once every write has been sent, followed by a load: the first failed element faults
    and nothing of the store is sent again."""
    errors = []
    bench = Bench(dut, 15, errors)
    await bench.start()
    rng = bench.rng
    bench.trap_flush = True
    indices = [0x00, 0x24, 0x08, 0x5C, 0x10, 0x40, 0x30]
    for mop, bad, want in ((MOP_STRIDED, [3], 3), (MOP_STRIDED, [6], 6), (MOP_STRIDED, [2, 5], 2),
                           (MOP_INDEXED, [3], 3), (MOP_INDEXED, [6], 6), (MOP_INDEXED, [1, 4], 1)):
        for load_base in (0x4800, 0x42C0):
            init, mem = random_state(rng)
            if mop == MOP_STRIDED:
                store = Access(True, MOP_STRIDED, 2, 2, 0, 7, 8, 0x4300, stride=-24)
            else:
                store = Access(True, MOP_INDEXED, 0, 2, 0, 7, 8, 0x4300, vs2=16)
                for i, value in enumerate(indices):
                    init[16 * 4] = (init[16 * 4] & ~(0xFF << (8 * i))) | (value << (8 * i))
            errors[:] = []
            for i in bad:
                addr = 0x4300 + (-24 * i if mop == MOP_STRIDED else indices[i])
                errors.append((addr + 1, addr + 2))
            load = Access(False, MOP_UNIT, 2, 2, 1, 32, 16, load_base)
            store.head_delay = load.head_delay = 0
            await run_with_gate(bench, [store, load], store, init, mem, delay=rng.randint(5, 30),
                                spacing=rng.choice((0, 3)))
            fault = check_resolution(bench, store)
            if fault != want:
                bench.error(f"test setup: expected a fault at {want}, resolved to {fault}: {store}")
    errors[:] = []
    bench.finish()


@cocotb.test()
async def test_zero_stride_store_error(dut):
    """A masked store with a zero stride (rs2 = x0) whose writes all fail: one write per active
    element to the one address, answered once every write has been sent or while the store is
    still sending. The first active element faults and nothing is sent again."""
    errors = []
    bench = Bench(dut, 31, errors)
    await bench.start()
    rng = bench.rng
    bench.trap_flush = True
    active = [2, 5, 6, 9, 11, 12, 17]
    for held in (True, True, False, False):
        init, mem = random_state(rng)
        set_mask(init, 20, active)
        store = Access(True, MOP_STRIDED, 2, 2, 0, 20, 8, 0x4300, stride=0, masked=True)
        load = Access(False, MOP_UNIT, 2, 2, 0, 8, 16, 0x4800)
        store.head_delay = load.head_delay = 0
        errors[:] = [(0x4301, 0x4302)]
        if held:
            await run_with_gate(bench, [store, load], store, init, mem, delay=rng.randint(5, 30),
                                spacing=rng.choice((0, 3)))
        else:
            await bench.run([store, load], init=init, mem_init=mem)
        writes = [w for w in bench.writes if w.owner is store]
        if held and len(writes) != len(active):
            bench.error(f"{len(writes)} writes for {len(active)} active elements: {store}")
            log_writes(bench, writes)
        if any(w.addr != 0x4300 or w.size != 2 for w in writes):
            bench.error(f"a write outside the element at 0x4300: {store}")
            log_writes(bench, writes)
        fault = check_resolution(bench, store, early_error_allowed=not held)
        if held and fault != active[0]:
            bench.error(f"resolved to element {fault}, expected {active[0]}: {store}")
        if store.cpl is None or store.cpl[1] != 1 or store.cpl[4] != active[0]:
            bench.error(f"completion {store.cpl}, expected a fault at element {active[0]}: {store}")
    errors[:] = []
    bench.finish()


@cocotb.test()
async def test_tail_handoff_race(dut):
    """An error response on an earlier write lands around the cycle in which the store's last
    write is accepted, so the store either resolves the error itself or hands it to the write
    tail: every response has one owner, the fault and memory are exact, and no write is sent
    while the error is drained or after the fault is known."""
    errors = []
    bench = Bench(dut, 20, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.trap_flush = True
    same_cycle = 0
    early = 0
    for round_ in range(40):
        base = 0x4000 + 0x100 * (round_ % 16)
        failed = rng.choice((0, 0, 1, 2))
        mop = MOP_UNIT if round_ % 4 else MOP_STRIDED
        if mop == MOP_UNIT:
            store = Access(True, MOP_UNIT, 2, 2, 1, 24, 8, base)
            lo = base + 16 * failed + 4 * rng.randrange(4)
        else:
            store = Access(True, MOP_STRIDED, 2, 2, 0, 6, 8, base, stride=36)
            lo = base + 36 * failed
        errors[:] = [(lo + 1, lo + 2)]
        load = Access(False, MOP_UNIT, 2, 2, 0, 8, 16, base + rng.choice((0x800, 0x40)))
        store.head_delay = load.head_delay = 0
        init, mem = random_state(rng)
        gate = ResponseGate(bench, store)
        # the responses flow from a random cycle near the store's last write
        lead = rng.randint(0, 6)

        def release(c, queue, gate=gate, store=store, lead=lead):
            if gate.release_at is None and store.aw_sent >= store.first_pass - 1 - lead // 3:
                gate.release_at = c + lead

        bench.hooks.append(release)
        await bench.run([store, load], init=init, mem_init=mem)
        bench.hooks.remove(release)
        gate.close()
        writes = [w for w in bench.writes if w.owner is store]
        first = writes[:store.first_pass]
        first_error = min((w.b_cycle for w in writes if w.resp), default=None)
        if first_error is None:
            bench.error(f"round {round_}: no error response: {store}")
            continue
        if first and first[-1].w_cycle == first_error:
            same_cycle += 1
        if check_resolution(bench, store, early_error_allowed=True) == "early":
            early += 1
    dut._log.info(f"{same_cycle} of 40 error responses fell in the cycle of the last write's data, "
                  f"{early} came back before it")
    if same_cycle < 3:
        bench.error(f"only {same_cycle} of 40 error responses fell in the cycle of the last write's data")
    errors[:] = []
    bench.finish()


@cocotb.test()
async def test_tail_completion_collision(dut):
    """The write tail completes a store in the cycle the younger load completes: the store's
    completion goes first and the load's follows one cycle later. The responses are released at
    every offset from the load's first read, so one offset puts both completions in one cycle."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.dispatch_prob = 1.0
    points = []
    for offset in range(0, 24):
        init, mem = random_state(rng)
        store = Access(True, MOP_UNIT, 2, 2, 0, 16, 8, 0x4000)
        load = Access(False, MOP_UNIT, 2, 2, 0, 4, 16, 0x6000)
        store.head_delay = load.head_delay = 0
        gate = ResponseGate(bench, store, delay=80)

        def anchor(c, queue, gate=gate, load=load, offset=offset):
            if load.ar_cycles and gate.release_at is not None:
                gate.release_at = min(gate.release_at, max(c, load.ar_cycles[0] + offset))

        bench.hooks.append(anchor)
        await bench.run([store, load], init=init, mem_init=mem)
        bench.hooks.remove(anchor)
        gate.close()
        if store.cpl_cycle is None or load.cpl_cycle is None or not load.ar_cycles:
            bench.error(f"offset {offset}: store or load did not complete")
            break
        points.append((offset, store.cpl_cycle, load.cpl_cycle, load.cpl_cycle - load.ar_cycles[0]))
    dut._log.info("offset, store completion, load completion, load latency from its first read: "
                  + "; ".join(f"{o} {s} {l} {t}" for o, s, l, t in points))
    if points:
        alone = [t for _, s, l, t in points if abs(s - l) > 2]
        fastest = min(alone) if alone else min(t for *_, t in points)
        for offset, store_cpl, load_cpl, latency in points:
            if latency > fastest + 1 or (latency == fastest + 1 and store_cpl != load_cpl - 1):
                bench.error(f"offset {offset}: load completed {latency} cycles after its first read "
                            f"(alone {fastest}), store completed in {store_cpl}, load in {load_cpl}")
        if not any(latency == fastest + 1 and store_cpl == load_cpl - 1
                   for _, store_cpl, load_cpl, latency in points):
            bench.error("no offset made the store's and the load's completions fall in one cycle")
    bench.finish()


@cocotb.test()
async def test_tail_trap_at_younger_load(dut):
    """A register-file error while a store's write responses are due and a younger load runs:
    the store in the write tail completes with grants stopped and offers no stop point, and the
    trap is then taken at the load, whose stop point is its first unwritten group, with a flush.
    When the store's completion carries a fault, the trap is the store's and the load is flushed.
    A trap is never taken at a younger instruction before the store has completed, so the bench
    flushes only after the store's completion."""
    errors = []
    bench = Bench(dut, 17, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.dispatch_prob = 1.0
    stops = 0
    for round_ in range(8):
        init, mem = random_state(rng)
        store = Access(True, MOP_UNIT, 2, 2, 0, 16, 8, 0x4000 + 0x100 * round_ + (round_ % 3))
        # in the last rounds the store's completion carries a fault, so the trap is the store's
        faulting = round_ >= 6
        errors[:] = [(store.base + 0x21, store.base + 0x22)] if faulting else []
        load = Access(False, MOP_UNIT, 2, 2, 2, 64, 16, 0x6000 + 0x100 * round_, masked=round_ % 2 == 1)
        later = Access(False, MOP_UNIT, 2, 2, 0, 8, 24, store.base)
        for acc in (store, load, later):
            acc.head_delay = 0
        gate = ResponseGate(bench, store)
        state = {"error": None, "flush": None}

        def trap(c, queue, gate=gate, store=store, load=load, later=later, state=state,
                 wait=rng.randint(1, 6), settle=rng.randint(0, 12)):
            if state["error"] is None:
                if gate.sent is None:
                    return
                started = load.dispatch_cycle is not None and len(load.written) >= 1
                if not started and c < gate.sent + 40 + settle:
                    return
                # the error: kill and squash, then no grant and no dispatch until the trap
                state["error"] = c
                bench.kill_now = True
                bench.hold_grants = True
                bench.hold_dispatch = True
                gate.release_at = c + 10 + settle
                return
            if state["flush"] is not None or store.cpl_cycle is None or store in bench.inflight:
                return
            if c < store.cpl_cycle + wait:
                return
            state["flush"] = c
            if store.cpl[1]:
                if load in queue:
                    queue.remove(load)
            elif load.dispatch_cycle is not None and load.cpl_cycle is None:
                check_load_stop(bench, load)
                state["stopped"] = True
            elif load in queue:
                # the held error goes with the next instruction, which no unit receives
                queue.remove(load)
            bench.flush_now = True
            bench.hold_grants = False
            bench.hold_dispatch = False

        bench.hooks.append(trap)
        await bench.run([store, load, later], init=init, mem_init=mem)
        bench.hooks.remove(trap)
        gate.close()
        if state["error"] is None or state["flush"] is None:
            bench.error(f"round {round_}: the error or the trap was not raised: {state}")
        if load.cpl_cycle is not None and load.flushed:
            bench.error(f"round {round_}: the flushed load completed: {load}")
        stops += int(state.get("stopped", False))
        dut._log.info(f"round {round_}: error in cycle {state['error']}, store completed in "
                      f"{store.cpl_cycle}, load dispatched in {load.dispatch_cycle} with "
                      f"{len(load.written)} groups written, flush in {state['flush']}")
        if faulting and not (store.cpl and store.cpl[1]):
            bench.error(f"round {round_}: the store did not fault: {store}")
    errors[:] = []
    # the load is in the unit only if it was taken while the store's responses were due
    if stops < 6:
        bench.error(f"only {stops} of 6 register-file traps were taken at a load in the unit")
    bench.finish()


def check_load_stop(bench, load):
    """The stop point of a load stopped by a trap: the first element of its first group not
    written."""
    dut = bench.dut
    writes = execute(load, load.vrf_before, bench.memory(), bench.errors).writes
    if load.written != writes[:len(load.written)]:
        bench.error(f"writes {load.written} are not the first of {writes}: {load}")
        return
    stop = (int(dut.stop_valid_o.value), int(dut.stop_rob_o.value), int(dut.stop_vstart_o.value))
    if len(load.written) == len(writes):
        return
    nbytes = 1 << load.data_eew
    group = writes[len(load.written)] - load.vd * EGS_PER_REG
    want = (1, load.rob, max(load.vstart, group * 16 // nbytes))
    if stop != want:
        bench.error(f"cycle {bench.cycle}: stop point {stop}, expected {want}: {load}")


@cocotb.test()
async def test_tail_reset(dut):
    """Reset while the write tail holds a store with responses due, once with a younger load
    reading and once while a failed write is being resolved: nothing is offered during reset, no
    completion comes afterwards, and an access dispatched in the first cycle out of reset runs
    exactly."""
    errors = []
    bench = Bench(dut, 18, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.dispatch_prob = 1.0
    for round_ in range(4):
        failing = round_ % 2 == 1
        errors[:] = [(0x4024, 0x4025)] if failing else []
        init, mem = random_state(rng)
        bench.vrf = list(init)
        bench.mem_ram.ram.write(0, bytes(mem))
        store = Access(True, MOP_UNIT, 2, 2, 0, 16, 8, 0x4000)
        load = Access(False, MOP_UNIT, 2, 2, 2, 64, 16, 0x6000)
        bench.prepare(store, round_ % ROB_SIZE, head_delay=0)
        bench.prepare(load, (round_ + 1) % ROB_SIZE, head_delay=0)
        gate = ResponseGate(bench, store, delay=None if not failing else rng.randint(2, 8))
        queue = [store, load]
        ready = None
        for _ in range(400):
            bench.step(queue)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            if failing:
                if any(w.resp for w in bench.writes) and ready is None:
                    ready = bench.cycle + rng.randint(0, 3)
            elif gate.sent is not None and ready is None:
                ready = bench.cycle + rng.randint(5, 30)
            if ready is not None and bench.cycle >= ready:
                break
        if ready is None or store.cpl_cycle is not None:
            bench.error(f"round {round_}: the store was not left with responses due "
                        f"(completed in {store.cpl_cycle})")
        owed = len(bench.unanswered())
        gate.close()
        await bench.reset(cycles=rng.randint(1, 4), early=True)
        errors[:] = []
        dut._log.info(f"round {round_}: reset with {owed} writes unanswered, load dispatched in "
                      f"{load.dispatch_cycle}")
        out = bench.cycle
        first = Access(False, MOP_UNIT, 2, 2, 0, 16, 20, 0x4000)
        program = [first, Access(True, MOP_UNIT, 2, 2, 0, 12, 8, 0x4010),
                   Access(False, MOP_UNIT, 2, 2, 0, 16, 24, 0x4000)]
        await bench.run(program, init=bench.vrf)
        if first.dispatch_cycle != out:
            bench.error(f"round {round_}: the first access was dispatched in cycle "
                        f"{first.dispatch_cycle}, not in the first cycle out of reset")
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_tail_overlap(dut):
    """The unit takes the next memory instruction while the store's write responses are due: a
    younger load on another block is dispatched before the store completes and reads before the
    store's last write response."""
    bench = Bench(dut, 19)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.dispatch_prob = 1.0
    for round_ in range(4):
        init, mem = random_state(rng)
        store = Access(True, rng.choice((MOP_UNIT, MOP_STRIDED)), 2, 2, 0, 6, 8, 0x4000 + 0x100 * round_,
                       stride=20)
        load = Access(False, MOP_UNIT, 2, 2, 0, 8, 16, 0x6000 + 0x100 * round_)
        store.head_delay = load.head_delay = 0
        await run_with_gate(bench, [store, load], store, init, mem, delay=80)
        last_b = max((w.b_cycle for w in bench.writes if w.owner is store and w.b_cycle is not None),
                     default=None)
        if load.dispatch_cycle is None or store.cpl_cycle is None or load.dispatch_cycle > store.cpl_cycle:
            bench.error(f"round {round_}: load dispatched in cycle {load.dispatch_cycle}, after the "
                        f"store completed in {store.cpl_cycle}")
        if not load.ar_cycles or last_b is None or load.ar_cycles[0] > last_b:
            bench.error(f"round {round_}: load read first in cycle "
                        f"{load.ar_cycles[0] if load.ar_cycles else None}, after the store's last "
                        f"write response in {last_b}")
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_tail_flush_after_stop_point(dut):
    """A register-file error while a store is the oldest: the trap takes the store's stop point,
    and the flush comes up to 8 cycles later with write responses held. A store that offered its
    stop point with data left to send may send it in between, and may even have sent every write
    by the flush, but it is discarded with the flush: no completion of it follows, no write is
    offered for the first time afterwards, and every active element below the stop point is in
    memory. A store that finishes its writes first completes, and the trap goes to the next
    instruction."""
    bench = Bench(dut, 21)
    await bench.start()
    rng = bench.rng
    counts = {"stopped": 0, "handed": 0, "finished": 0}
    for round_ in range(24):
        init, mem = random_state(rng)
        bench.vrf = list(init)
        bench.mem_ram.ram.write(0, bytes(mem))
        before = bytearray(mem)
        base = 0x4000 + 0x100 * round_ + rng.choice((0, 0, 1, 2))
        store = Access(True, MOP_UNIT, 2, 2, 1, rng.choice((12, 16, 28)), 8, base)
        # with slow grants the oldest store waits for data and offers its stop point
        bench.gnt_prob = rng.choice((1.0, 0.3, 0.15))
        bench.prepare(store, round_ % ROB_SIZE, head_delay=rng.randint(4, 12))
        queue = [store]
        state = {"error": None, "stop": None, "flush": None, "sent_at_flush": None}
        for _ in range(600):
            c = bench.cycle
            started = store.dispatch_cycle is not None
            head = started and store.head_delay == 0 and bench.rob_head == store.rob
            if state["error"] is None and started and c >= store.dispatch_cycle + state.setdefault(
                    "error_after", rng.randint(4, 40)):
                bench.kill_now = True
                bench.hold_grants = True
                bench.hold_dispatch = True
                state["error"] = c
            elif state["error"] is not None and state["stop"] is None:
                # commit takes a stop point only from the oldest instruction
                if head and (int(dut.stop_valid_o.value), int(dut.stop_rob_o.value)) == (1, store.rob):
                    state["stop"] = (c, int(dut.stop_vstart_o.value))
                    bench.mem_ram.held.add("b")
                    state["flush_at"] = c + rng.randint(1, 8)
                elif store.cpl_cycle is not None:
                    state["finished"] = True
                    break
                elif c > state["error"] + 80:
                    bench.error(f"round {round_}: no stop point and no completion: {store}")
                    break
            elif state["stop"] is not None and state["flush"] is None and c >= state["flush_at"]:
                bench.flush_now = True
                state["flush"] = c
                state["sent_at_flush"] = (store.aw_sent, store.first_pass)
                bench.hold_grants = False
                bench.hold_dispatch = False
            elif state["flush"] is not None and c > state["flush"] + 3:
                bench.mem_ram.held.discard("b")
                quiet = not (int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value) or bench.unanswered())
                if quiet and c > state["flush"] + 40:
                    break
            if store.cpl_cycle is not None and state["stop"] is not None and state["flush"] is None:
                bench.error(f"round {round_}: the store completed in cycle {store.cpl_cycle}, after its "
                            f"stop point was taken and before the flush: {store}")
                break
            bench.step(queue)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
        bench.mem_ram.held.clear()
        bench.hold_grants = False
        bench.hold_dispatch = False
        if state.get("finished"):
            # the store commits, and the trap is taken at the next instruction
            for _ in range(4):
                bench.step([])
                await FallingEdge(dut.clk_i)
                bench.cycle += 1
            bench.flush_now = True
            bench.step([])
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            counts["finished"] += 1
            continue
        if state["flush"] is None:
            bench.error(f"round {round_}: the flush was not reached: {state}")
            break
        sent, total = state["sent_at_flush"]
        counts["stopped"] += 1
        counts["handed"] += int(sent >= total)
        dut._log.info(f"round {round_}: error in cycle {state['error']}, stop point {state['stop']}, "
                      f"flush in {state['flush']} with {sent} of {total} writes sent")
        check_stopped_store(bench, store, state["stop"][1], before)
        if bench.failures:
            break
    dut._log.info(f"of 24 stores, {counts['stopped']} were stopped by the trap, {counts['handed']} of them "
                  f"with every write sent by the flush, and {counts['finished']} finished first")
    if counts["stopped"] < 6:
        bench.error(f"only {counts['stopped']} of 24 traps took the store's stop point")
    bench.finish()


def check_stopped_store(bench, acc, stop, before):
    """After a trap at a store's stop point: the active elements below it hold the store's data,
    those above hold either, and nothing else changed."""
    if not acc.vstart <= stop < acc.vl:
        bench.error(f"stop point {stop} outside the body of {acc}")
        return
    mem = bench.memory()
    nbytes = 1 << acc.data_eew
    allowed = {}
    for i in active_elements(acc, acc.vrf_before):
        addr = element_address(acc, acc.vrf_before, i)
        value = elem(acc.vrf_before, acc.vd, i, nbytes)
        for k in range(nbytes):
            new = (value >> (8 * k)) & 0xFF
            allowed[(addr + k) % MEM_SIZE] = {new} if i < stop else {new, before[(addr + k) % MEM_SIZE]}
    for a in range(MEM_SIZE):
        if mem[a] not in allowed.get(a, {before[a]}):
            bench.error(f"byte {a:#x} is {mem[a]:#x}, allowed {sorted(allowed.get(a, {before[a]}))} after "
                        f"a trap at element {stop}: {acc}")
            break


# LOADS BACK TO BACK

def read_span(acc):
    """Aligned 16-byte blocks a unit-stride load reads, as an address range."""
    low = (acc.base + (acc.vstart << acc.data_eew)) & ~0xF
    return low, acc.base + (acc.vl << acc.data_eew)


def reads_of(bench, acc):
    low, high = read_span(acc)
    return [cycle for cycle, addr, _ in bench.ar_log if low <= addr < high]


async def step_until(bench, queue, done, limit=2000):
    """Runs cycles until done() holds; a test setup error if it never does."""
    for _ in range(limit):
        if done():
            return True
        bench.step(queue)
        await FallingEdge(bench.dut.clk_i)
        bench.cycle += 1
    bench.error(f"test setup: condition not reached in {limit} cycles")
    return False


class Overlap:
    """Records the first dispatch of the younger load and whether the older was still held."""

    def __init__(self, bench, older, younger):
        self.older = older
        self.younger = younger
        self.taken = None
        self.held = False
        bench.hooks.append(self.tick)

    def tick(self, c, queue):
        if self.taken is None and self.younger.dispatch_cycle is not None:
            self.taken = self.younger.dispatch_cycle
            self.held = self.older.dispatch_cycle is not None and self.older.cpl_cycle is None


def hold_answers_until_taken(bench, younger):
    """Holds read answers until the younger load has been taken, so that answers of both loads,
    errors included, arrive while both are held."""
    def tick(c, queue):
        if younger.dispatch_cycle is None:
            bench.mem_ram.held.add("r")
        else:
            bench.mem_ram.held.discard("r")
    bench.hooks.append(tick)
    return tick


@cocotb.test()
async def test_load_overlap(dut):
    """Two unit-stride loads back to back at LMUL 8, 4 and 1, aligned and not: the younger is taken
    while the older is held, its first read goes out at most two cycles after the older's last
    read, the completions come in order and both loads are exact. The cases run again with
    replays that kill and squash micro-ops of either load around the hand-over."""
    bench = Bench(dut, 40)
    await bench.start()
    bench.dispatch_prob = 1.0
    shapes = ((3, 0x4000, 0x5000), (3, 0x4003, 0x5009), (2, 0x4202, 0x4600), (0, 0x4100, 0x4800))
    for replay, lmul, first_base, second_base in [(0.0,) + s for s in shapes] + [(0.2,) + s for s in shapes]:
        bench.replay_prob = replay
        bench.gnt_prob = 0.8 if replay else 1.0
        vl = vlmax(2, lmul)
        first = Access(False, MOP_UNIT, 2, 2, lmul, vl, 8, first_base)
        second = Access(False, MOP_UNIT, 2, 2, lmul, vl, 16, second_base)
        first.head_delay = second.head_delay = 0
        watch = Overlap(bench, first, second)
        bench.ar_log = []
        await run_program(bench, [first, second])
        bench.hooks.remove(watch.tick)
        if not watch.held:
            bench.error(f"the younger load was not taken while the older was held: {second}")
        older, younger = reads_of(bench, first), reads_of(bench, second)
        if not older or not younger:
            bench.error(f"test setup: no reads seen for one of the loads: {first}, {second}")
            continue
        gap = younger[0] - older[-1]
        if gap > 2 and not replay:
            bench.error(f"the younger's first read went out {gap} cycles after the older's last: {second}")
        dut._log.info(f"LMUL {1 << lmul}, replay rate {replay}: older reads in cycles {older[0]}..{older[-1]}, younger from "
                      f"{younger[0]}, taken in {watch.taken}, completions {first.cpl_cycle} and "
                      f"{second.cpl_cycle}")
    bench.replay_prob = 0.0
    bench.finish()


@cocotb.test()
async def test_load_then_masked_load(dut):
    """vle32.v v8, then vmsne.vi v0, v8, 0 in another unit, then vle32.v v16, v0.t: the masked load is
    taken behind the first one, and its mask read waits for the compare, which needs every write
    of the first load. The first load's writes are still granted, so nothing hangs, and the
    masked load uses the compare's mask."""
    bench = Bench(dut, 41)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.dispatch_prob = 1.0
    for lmul in (0, 1, 3):
        vl = vlmax(2, lmul)
        first = Access(False, MOP_UNIT, 2, 2, lmul, vl, 8, 0x4000)
        second = Access(False, MOP_UNIT, 2, 2, lmul, vl, 16, 0x5000, masked=True)
        first.head_delay = second.head_delay = 0
        init, mem = random_state(rng)
        for i in range(vl):
            if rng.random() < 0.5:
                mem[0x4000 + 4 * i:0x4000 + 4 * i + 4] = bytes(4)
        state = {"compare": None, "refused": 0}

        def gate(rd_en, addr, wr_en):
            if (rd_en & 1 and (addr & 0x7F) < EGS_PER_REG and second.dispatch_cycle is not None
                    and int(dut.gr_rob_o.value) == second.rob and state["compare"] is None):
                state["refused"] += 1
                return False
            return True

        def compare(c, queue):
            # the compare writes v0 three cycles after the first load has completed
            if state["compare"] is None and first.cpl_cycle is not None and c >= first.cpl_cycle + 3:
                state["compare"] = c
                for eg in range(EGS_PER_REG):
                    bits = bench.vrf[eg]
                    for k in range(EG_BITS):
                        i = eg * EG_BITS + k
                        if i < vl:
                            nonzero = elem(bench.vrf, 8, i, 4) != 0
                            bits = (bits & ~(1 << k)) | (int(nonzero) << k)
                    bench.vrf[eg] = bits
                    if second.vrf_before is not None:
                        second.vrf_before[eg] = bits

        watch = Overlap(bench, first, second)
        bench.grant_gate = gate
        bench.hooks.append(compare)
        await bench.run([first, second], init=init, mem_init=mem)
        bench.hooks.remove(compare)
        bench.hooks.remove(watch.tick)
        bench.grant_gate = None
        if not watch.held:
            bench.error(f"the masked load was not taken while the first load was held: {second}")
        if state["compare"] is None or not state["refused"]:
            bench.error(f"test setup: the mask read never waited for the compare: {state}")
        dut._log.info(f"LMUL {1 << lmul}: masked load taken in {watch.taken}, first load completed in "
                      f"{first.cpl_cycle}, compare in {state['compare']}, {state['refused']} mask "
                      f"grants refused, masked load completed in {second.cpl_cycle}")


@cocotb.test()
async def test_stop_point_behind_tail(dut):
    """A store behind an older store whose writes wait in the write tail offers its own first
    unwritten element as its stop point, which the stop-point check compares in every cycle."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    for vstart in (0, 2, 9):
        init, mem = random_state(rng)
        older = Access(True, MOP_UNIT, 2, 2, 1, 28, 8, 0x4000)
        younger = Access(True, MOP_UNIT, 2, 2, 0, 16, 16, 0x6000, vstart=vstart)
        older.head_delay = younger.head_delay = 0
        offers = []

        def watch(c, queue):
            in_tail = older.cpl_cycle is None and older.first_pass and older.aw_sent >= older.first_pass
            if (in_tail and younger.dispatch_cycle is not None and int(dut.stop_valid_o.value)
                    and int(dut.stop_rob_o.value) == younger.rob):
                offers.append(c)

        bench.hooks.append(watch)
        await run_with_gate(bench, [older, younger], older, init, mem, delay=20, spacing=4)
        bench.hooks.remove(watch)
        if not offers:
            bench.error(f"test setup: no stop point offered by {younger} while {older} was in the tail")
        if bench.failures:
            break
    bench.finish()


@cocotb.test()
async def test_stop_point_high_addresses(dut):
    """Masked indexed stores whose elements lie above the 64 KiB of the bench RAM. Data reads are
    granted rarely, so the store waits with every write answered and offers stop points between
    its writes, and the stop-point check compares elements at such addresses with their writes."""
    bench = Bench(dut, 57)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 0.15
    high = []

    def watch(c, queue):
        if not int(dut.stop_valid_o.value):
            return
        acc = bench.by_rob.get(int(dut.stop_rob_o.value))
        if acc is None or not acc.store or acc.cpl_cycle is not None or acc.vrf_before is None:
            return
        stop = int(dut.stop_vstart_o.value)
        if any(element_address(acc, acc.vrf_before, i) >= MEM_SIZE
               for i in active_elements(acc, acc.vrf_before) if i < stop):
            high.append(c)

    bench.hooks.append(watch)
    for eew, sew, lmul in ((1, 0, 0), (1, 1, 1), (2, 2, 0)):
        init, mem = random_state(rng)
        store = random_access(rng, True, MOP_INDEXED, eew, sew, lmul, masked=True,
                              base=0x4fe6 & ~((1 << sew) - 1))
        index_values(rng, store, init, limit=0x10000)
        await bench.run([store], init=init, mem_init=mem)
        if bench.failures:
            break
    bench.hooks.remove(watch)
    if not high and not bench.failures:
        bench.error("test setup: no stop point offered above an element past the bench RAM")
    bench.finish()


@cocotb.test()
async def test_load_overlap_older_error(dut):
    """SLVERR on a read of the older load while the younger is held: on an active element, so the
    older traps and the younger is discarded and sent again, and on bytes of no active element, so
    the older completes and the younger reads again from its start. Both are exact."""
    errors = []
    bench = Bench(dut, 42, errors)
    await bench.start()
    rng = bench.rng
    bench.trap_flush = True
    bench.dispatch_prob = 1.0
    for name, active, error, want_trap in (("active element", None, (0x4044, 0x4045), True),
                                           ("inactive bytes", [i for i in range(24) if i != 17],
                                            (0x4044, 0x4045), False),
                                           ("unaligned, active", None, (0x4051, 0x4052), True)):
        init, mem = random_state(rng)
        base = 0x4003 if "unaligned" in name else 0x4000
        masked = active is not None
        if masked:
            set_mask(init, 24, active)
        first = Access(False, MOP_UNIT, 2, 2, 1, 24, 8, base, masked=masked)
        second = Access(False, MOP_UNIT, 2, 2, 1, 24, 16, 0x5000)
        first.head_delay = second.head_delay = 0
        errors[:] = [error]
        watch = Overlap(bench, first, second)
        hold = hold_answers_until_taken(bench, second)
        await bench.run([first, second], init=init, mem_init=mem)
        bench.hooks.remove(hold)
        bench.hooks.remove(watch.tick)
        bench.mem_ram.held.discard("r")
        if not watch.held:
            bench.error(f"{name}: the younger load was not taken while the older was held")
        trapped = bool(first.cpl and first.cpl[1])
        if trapped != want_trap:
            bench.error(f"{name}: older completion {first.cpl}, a trap expected: {want_trap}")
        dut._log.info(f"{name}: younger taken in {watch.taken}, older completion {first.cpl} in "
                      f"{first.cpl_cycle}, younger completion {second.cpl} in {second.cpl_cycle}")
    errors[:] = []
    bench.finish()


@cocotb.test()
async def test_load_overlap_younger_error(dut):
    """SLVERR on a read of the younger load while the older is held: the older completes first and
    exact, and the younger then resolves its error and traps at the faulting element."""
    errors = []
    bench = Bench(dut, 43, errors)
    await bench.start()
    rng = bench.rng
    bench.trap_flush = True
    bench.dispatch_prob = 1.0
    for younger_base, error in ((0x5000, (0x5008, 0x5009)), (0x5000, (0x5034, 0x5035)),
                                (0x5006, (0x5020, 0x5021))):
        init, mem = random_state(rng)
        first = Access(False, MOP_UNIT, 2, 2, 1, 24, 8, 0x4000)
        second = Access(False, MOP_UNIT, 2, 2, 1, 24, 16, younger_base)
        first.head_delay = second.head_delay = 0
        errors[:] = [error]
        watch = Overlap(bench, first, second)
        hold = hold_answers_until_taken(bench, second)
        await bench.run([first, second], init=init, mem_init=mem)
        bench.hooks.remove(hold)
        bench.hooks.remove(watch.tick)
        bench.mem_ram.held.discard("r")
        if not watch.held:
            bench.error(f"the younger load was not taken while the older was held: {second}")
        if not first.cpl or first.cpl[1]:
            bench.error(f"older completion {first.cpl}, expected no trap: {first}")
        if not second.cpl or not second.cpl[1]:
            bench.error(f"younger completion {second.cpl}, expected a trap: {second}")
        dut._log.info(f"younger at {younger_base:#x} with an error at {error[0]:#x}: taken in {watch.taken}, "
                      f"completions {first.cpl} in {first.cpl_cycle} and {second.cpl} in {second.cpl_cycle}")
    errors[:] = []
    bench.finish()


async def two_loads_held(bench, first, second):
    """Dispatches two loads with their answers held until both are in the unit. Returns the queue."""
    init, mem = random_state(bench.rng)
    bench.vrf = init
    bench.mem_ram.ram.write(0, bytes(mem))
    bench.prepare(first, 0, head_delay=0)
    bench.prepare(second, 1, head_delay=0)
    queue = [first, second]
    hold = hold_answers_until_taken(bench, second)
    await step_until(bench, queue, lambda: second.dispatch_cycle is not None)
    bench.hooks.remove(hold)
    bench.mem_ram.held.discard("r")
    # the older's answers arrive, and the younger's reads are still on the bus
    answered = bench.r_count
    await step_until(bench, queue, lambda: bench.r_count >= answered + 5 or first.cpl_cycle is not None)
    if first.cpl_cycle is not None or second.cpl_cycle is not None:
        bench.error(f"test setup: a load completed before the flush or reset: {first}, {second}")
    return queue


@cocotb.test()
async def test_load_overlap_flush(dut):
    """A flush with two loads held and reads of both outstanding: both are dropped with their
    answers, and the next accesses are exact."""
    bench = Bench(dut, 44)
    await bench.start()
    rng = bench.rng
    bench.dispatch_prob = 1.0
    for round_ in range(4):
        first = Access(False, MOP_UNIT, 2, 2, 1, 24, 8, 0x4000 + 0x40 * round_ + round_)
        second = Access(False, MOP_UNIT, 2, 2, 1, 32, 16, 0x5000 + 0x20 * round_, masked=round_ % 2 == 1)
        await two_loads_held(bench, first, second)
        bench.flush_now = True
        bench.step([])
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
        if not (first.flushed and second.flushed):
            bench.error(f"round {round_}: the flush did not discard both loads")
        program = [Access(False, MOP_UNIT, 2, 2, 1, 32, 24, 0x6000 + 0x10 * round_),
                   Access(True, MOP_UNIT, 2, 2, 1, 32, 4, 0x7000 + 0x8 * round_),
                   Access(False, MOP_STRIDED, 2, 2, 1, 16, 8, 0x6800, stride=12)]
        await bench.run(program, init=bench.vrf)
        if bench.rd_out or bench.wr_out:
            bench.error(f"round {round_}: {bench.rd_out} reads and {bench.wr_out} writes outstanding")
        rng.random()
    bench.finish()


@cocotb.test()
async def test_load_overlap_reset(dut):
    """Reset with two loads held and reads of both outstanding: nothing is offered during reset,
    and the next accesses are exact."""
    bench = Bench(dut, 45)
    await bench.start()
    bench.dispatch_prob = 1.0
    for round_ in range(3):
        first = Access(False, MOP_UNIT, 2, 2, 1, 24, 8, 0x4000 + round_)
        second = Access(False, MOP_UNIT, 2, 2, 1, 32, 16, 0x5800)
        await two_loads_held(bench, first, second)
        if bench.rd_out == 0:
            bench.error(f"round {round_}: no read outstanding at reset")
        await bench.reset(cycles=4)
        program = [Access(False, MOP_UNIT, 2, 2, 1, 32, 24, 0x6000 + 0x10 * round_),
                   Access(False, MOP_UNIT, 2, 2, 1, 32, 4, 0x6400)]
        await run_program(bench, program)


# ERROR ANSWER IN THE CYCLE OF A TAKE

RAM_LATENCY = 7  # cycles from a read's acceptance on AR to its answer


class AnswerLatency:
    """Holds each read answer until RAM_LATENCY cycles after the read was accepted on AR, checks
    that the RAM then offers it, and records the answers. It is added with no read outstanding,
    and it clears bench.ar_log."""

    def __init__(self, bench):
        self.bench = bench
        self.answers = []              # (cycle, error) of each answer, in order
        bench.ar_log = []
        bench.mem_ram.held.add("r")
        bench.hooks.append(self.tick)

    def tick(self, c, queue):
        bench = self.bench
        dut = bench.dut
        rvalid = int(dut.m_axi_rvalid.value)
        rready = int(dut.m_axi_rready.value)
        head = len(self.answers)
        due = head < len(bench.ar_log) and c >= bench.ar_log[head][0] + RAM_LATENCY
        if rvalid and rready:
            self.answers.append((c, (int(dut.m_axi_rresp.value) >> 1) & 1))
            if not due:
                bench.error(f"test setup: read {head} answered in cycle {c}, before its latency")
        elif due and rready:
            bench.error(f"test setup: read {head} not offered in cycle {c}, after its latency")
        # the RAM offers an answer in the cycle after the pause is lifted
        head = len(self.answers)
        if head < len(bench.ar_log) and c + 1 >= bench.ar_log[head][0] + RAM_LATENCY:
            bench.mem_ram.held.discard("r")
        else:
            bench.mem_ram.held.add("r")

    def close(self):
        self.bench.hooks.remove(self.tick)
        self.bench.mem_ram.held.discard("r")


def faulting_element(acc, byte):
    nbytes = 1 << acc.data_eew
    return next(i for i in range(acc.vl)
                if element_address(acc, None, i) <= byte < element_address(acc, None, i) + nbytes)


async def run_error_at_take(bench, program, error_byte, masked_off):
    """Runs unit-stride loads in order with every read answered RAM_LATENCY cycles after its request.
    The last but one load reads the byte at error_byte, which is answered SLVERR, and its element
    there is masked off if masked_off is set. Checks its element retries against the model and that
    none of its beats is read after it has completed. Returns the cycle in which its error answer
    is in the response stage less the cycle in which its last beat was accepted on AR, or None if
    that beat was not sent by then."""
    faulting = program[-2]
    element = faulting_element(faulting, error_byte)
    faulting.failures_before = len(bench.failures)
    bench.errors[:] = [(error_byte % MEM_SIZE, error_byte % MEM_SIZE + 1)]
    init, mem = random_state(bench.rng)
    if faulting.masked:
        set_mask(init, faulting.vl, [i for i in range(faulting.vl) if not (masked_off and i == element)])
    for acc in program:
        acc.head_delay = 0
    latency = AnswerLatency(bench)
    try:
        await bench.run(program, init=init, mem_init=mem)
        latency.close()
        return check_error_at_take(bench, latency, program, init, error_byte, element, masked_off)
    finally:
        bench.errors[:] = []


def check_error_at_take(bench, latency, program, init, error_byte, element, masked_off):
    faulting = program[-2]
    name = repr(faulting)
    kind = "masked off" if masked_off else "active"
    if faulting.expect is None:
        bench.error(f"test setup: the load never committed: {name}")
        return None
    if faulting.expect.trap == masked_off or (not masked_off and faulting.expect.vstart != element):
        bench.error(f"test setup: the model gives trap {faulting.expect.trap} at element "
                    f"{faulting.expect.vstart}, element {element} is {kind}: {name}")

    # the failed beat and the retries the specification asks for
    failed = next((k for k, (_, err) in enumerate(latency.answers) if err), None)
    if failed is None or failed >= len(bench.ar_log):
        bench.error(f"test setup: no error answer: {name}")
        return None
    block = bench.ar_log[failed][1]
    if block & ~0xF != error_byte & ~0xF:
        bench.error(f"error answer for the read of {block:#x}, expected the beat of {error_byte:#x}: "
                    f"{name}")
        return None
    want, fault = resolution(faulting, init, [(block, 4, [])],
                             lambda addr, size, _: bench.mem_ram.touches(addr, FaultRam.span(addr, size)))
    if fault != (None if masked_off else element):
        bench.error(f"test setup: the retries end at element {fault}, expected {element}: {name}")
    got = [(addr, size) for _, addr, size in bench.ar_log if size < 4]
    text = ", ".join(f"{a:#x}/{s}" for a, s in got)
    if got[:len(want)] != want:
        bench.error(f"retries [{text}], expected [{', '.join(f'{a:#x}/{s}' for a, s in want)}]: {name}")
    elif len(got) > len(want) and (fault is None or any(a & ~0xF != block for a, _ in got[len(want):])):
        # only retries of later elements of the failed beat that were already on the bus may follow
        bench.error(f"retries [{text}] go beyond the {len(want)} expected: {name}")

    # no beat of the load is read once it has completed
    low = faulting.base & ~0xF
    high = faulting.base + (faulting.vl << faulting.data_eew)
    late = [a for c, a, _ in bench.ar_log if c > faulting.cpl_cycle and low <= a < high]
    if late:
        bench.error(f"reads {[hex(a) for a in late]} of the load after its completion in cycle "
                    f"{faulting.cpl_cycle}: {name}")

    last_beat = (high - 1) & ~0xF
    last = next((c for c, a, size in bench.ar_log if a == last_beat and size == 4), None)
    answered = latency.answers[failed][0]
    faulting.error_cycle = answered
    offset = None if last is None or last > answered + 2 else answered + 1 - last
    bench.dut._log.info(f"error at {error_byte:#x} (element {element}, {kind}) "
                        f"answered in cycle {answered}, last beat sent in {last}, offset {offset}, "
                        f"{len(got)} retries, completions {[acc.cpl for acc in program]}, "
                        f"{len(bench.failures) - faulting.failures_before} errors: {name}")
    return offset


@cocotb.test()
async def test_error_answer_at_take(dut):
    """vle32.v at SEW 16 and LMUL 4 from 0x800007ea with vl 79, and vle8.v at LMUL 8 from 0x80000b63
    with vl 512, each followed by a unit-stride load that waits at dispatch. Every read is answered
    7 cycles after its request, so the error answer on the faulty byte is taken in the cycle in
    which the last read has just been formed, unmasked and with the faulty element masked off. The
    failed beat's active elements are retried inside that beat (byte by byte at an unaligned
    base), the first failing retry names the element, a clean resolution leaves the register group
    equal to memory, and the next load is exact."""
    bench = Bench(dut, 60, [])
    await bench.start()
    bench.trap_flush = True
    bench.dispatch_prob = 1.0
    bench.gnt_prob = 1.0
    cases = (
        # vsetvli e16, m4 with AVL 79, then vle32.v v16, (a0) and vle32.v v8, (a1)
        (2, 1, 2, 79, 0x800007ea, 0x800010b4, 0x800008ac),
        # vle8.v at vl 512, e8, m8
        (0, 0, 3, 512, 0x80000b63, 0x80000da6, 0x80000cef),
    )
    for eew, sew, lmul, vl, first_base, second_base, error_byte in cases:
        for masked_off in (False, True):
            first = Access(False, MOP_UNIT, eew, sew, lmul, vl, 16, first_base, masked=masked_off)
            second = Access(False, MOP_UNIT, eew, sew, lmul, vl, 8, second_base)
            offset = await run_error_at_take(bench, [first, second], error_byte, masked_off)
            if offset != 0:
                bench.error(f"test setup: the error answer is in the response stage {offset} cycles "
                            f"after the last beat was sent, expected in that cycle: {first}")
    bench.finish()


def error_sweep(eew, base, vl):
    """Faulty bytes of the beats 11 to 7 from the end of a unit-stride access, one per beat. With
    RAM_LATENCY the error answer for the beat 9 from the end is in the response stage in the cycle
    in which the last beat is sent."""
    nbytes = 1 << eew
    beats = ((base + vl * nbytes - 1) >> 4) - (base >> 4) + 1
    first_beat = base & ~0xF
    return [first_beat + 16 * (beats - back) + 9 for back in range(11, 6, -1)]


@cocotb.test()
async def test_error_answer_at_take_sweep(dut):
    """Unit-stride loads at LMUL 8 behind which the next unit-stride load waits, at EEW 8 and 32,
    aligned and unaligned, with the faulty byte on an active or a masked-off element. The faulty
    beat moves over five beats near the end, so the error answer reaches the response stage before
    the last read is formed, in the cycle in which the next load could be taken, or one or two
    cycles after it, when the next load has been taken and its reads are dropped. Each load is
    exact, and its retries are those the specification lists."""
    bench = Bench(dut, 61, [])
    await bench.start()
    bench.trap_flush = True
    bench.dispatch_prob = 1.0
    bench.gnt_prob = 1.0
    for eew in (0, 2):
        vl = vlmax(eew, 3)
        for first_base in (0x80004000, 0x80004003 if eew else 0x80004009):
            for masked_off in (False, True):
                offsets = set()
                for error_byte in error_sweep(eew, first_base, vl):
                    first = Access(False, MOP_UNIT, eew, eew, 3, vl, 16, first_base, masked=masked_off)
                    second = Access(False, MOP_UNIT, eew, eew, 3, vl, 8, 0x80006005)
                    offsets.add(await run_error_at_take(bench, [first, second], error_byte, masked_off))
                if not {0, 1} <= offsets:
                    bench.error(f"test setup: offsets {offsets} of the error answer from the last beat, "
                                f"0 and 1 expected among them: EEW {8 << eew} base {first_base:#x}")
    bench.finish()


@cocotb.test()
async def test_error_answer_at_take_promoted(dut):
    """A short load, then a unit-stride load taken behind it, then a third: the second has moved up
    and the first has completed when the second's error answer comes back, near the cycle in which
    the third could be taken. The third is not taken with it, and every load is exact."""
    bench = Bench(dut, 62, [])
    await bench.start()
    bench.trap_flush = True
    bench.dispatch_prob = 1.0
    bench.gnt_prob = 1.0
    vl = vlmax(2, 3)
    for second_base in (0x80004000, 0x80004002):
        for masked_off in (False, True):
            offsets = set()
            for error_byte in error_sweep(2, second_base, vl):
                first = Access(False, MOP_UNIT, 2, 2, 0, 16, 4, 0x80003004)
                second = Access(False, MOP_UNIT, 2, 2, 3, vl, 16, second_base, masked=masked_off)
                third = Access(False, MOP_UNIT, 2, 2, 3, vl, 8, 0x80006005)
                watch = Overlap(bench, first, second)
                offsets.add(await run_error_at_take(bench, [first, second, third], error_byte, masked_off))
                bench.hooks.remove(watch.tick)
                if not watch.held:
                    bench.error(f"test setup: the second load was not taken behind the first: {second}")
                if first.cpl_cycle is None or first.cpl_cycle >= getattr(second, "error_cycle", 0):
                    bench.error(f"test setup: the first load completed in cycle {first.cpl_cycle}, not "
                                f"before the second's error answer: {second}")
            if not {0, 1} <= offsets:
                bench.error(f"test setup: offsets {offsets} of the error answer from the last beat, "
                            f"0 and 1 expected among them: base {second_base:#x}")
    bench.finish()


@cocotb.test()
async def test_second_failed_beat_far(dut):
    """A unit-stride store whose first beat fails with the seven beats after it answered OKAY while
    draining, and whose beat 8, 9 or 11 beats later fails too once the first is retried clean. The
    OKAY marks of the first error are about beats the second one does not reach, so every later
    beat is still written."""
    errors = []
    bench = Bench(dut, 32, errors)
    await bench.start()
    rng = bench.rng
    bench.gnt_prob = 1.0
    bench.mem_ram.whole_beat = True
    base = 0x4000
    vl = 64
    for distance in (8, 9, 11):
        second = base + 16 * distance
        # the failing byte of each beat belongs to a masked-off element, so the retries are clean
        errors[:] = [(base, base + 1), (second, second + 1)]
        init, mem = random_state(rng)
        set_mask(init, vl, [i for i in range(vl) if i not in (0, 4 * distance)])
        store = Access(True, MOP_UNIT, 2, 2, 2, vl, 8, base, masked=True)
        store.head_delay = 0
        state = {"released": False}

        def shape(c, queue):
            held = bench.mem_ram.held
            mine = [w for w in bench.writes[:bench.aw_count] if w.owner is store]
            if not state["released"]:
                # the first error comes back only once eight writes are on the bus
                sent = sum(1 for w in mine if w.w_cycle is not None)
                started = store.dispatch_cycle
                if sent >= 8 or (started is not None and c > started + 200):
                    state["released"] = True
                    held.discard("b")
                else:
                    held.add("b")
            # no new write goes out while the second failed beat is unanswered
            far = [w for w in mine if w.addr == second and w.size == 4]
            if far and far[0].b_cycle is None:
                held.add("aw")
            else:
                held.discard("aw")

        bench.hooks.append(shape)
        await bench.run([store], init=init, mem_init=mem)
        bench.hooks.remove(shape)
        bench.mem_ram.held.discard("b")
        bench.mem_ram.held.discard("aw")

        writes = [w for w in bench.writes if w.owner is store]
        first_retry = next((w.b_cycle for w in writes if w.size < 4), None)
        near = [w for w in writes if w.size == 4 and base < w.addr < base + 128]
        far = [w for w in writes if w.size == 4 and w.addr == second]
        if (store.expect is None or store.expect.trap or not writes or not writes[0].resp
                or first_retry is None or len(near) != 7
                or any(w.resp or w.b_cycle > first_retry for w in near) or not far or not far[0].resp):
            log_writes(bench, writes)
            bench.error(f"test setup: distance {distance}: not two clean failed beats with the seven "
                        f"beats after the first answered OKAY before its retry: {store}")
        if bench.failures:
            break
    errors[:] = []
    bench.mem_ram.whole_beat = False
    bench.finish()
