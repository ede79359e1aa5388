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
                       MOP_INDEXED, MOP_STRIDED, elem)

EG_MASK = (1 << EG_BITS) - 1
WATCHDOG_CYCLES = 40000
MAX_OUT = 8
LAT = 3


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
    """AXI RAM that answers SLVERR for any access touching an error range."""

    def __init__(self, dut, errors):
        self.errors = errors
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, size=MEM_SIZE)
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        self.read_ar = None
        read_if = self.ram.read_if
        write_if = self.ram.write_if
        for channel in (read_if.ar_channel, read_if.r_channel, write_if.aw_channel,
                        write_if.w_channel, write_if.b_channel):
            channel.queue_occupancy_limit = 16
        ar_recv = read_if.ar_channel.recv

        async def recv_ar():
            ar = await ar_recv()
            self.read_ar = (int(ar.araddr), int(ar.arsize))
            return ar

        read_if.ar_channel.recv = recv_ar
        plain_read = read_if._read
        plain_write = write_if._write

        async def read(address, length):
            addr, size = self.read_ar
            span = (1 << size) - (addr % (1 << size))
            if self.touches(addr, span):
                raise ValueError("error range")
            return await plain_read(address, length)

        async def write(address, data):
            if self.touches(address, len(data)):
                raise ValueError("error range")
            await plain_write(address, data)

        read_if._read = read
        write_if._write = write

    def touches(self, addr, length):
        for lo, hi in self.errors:
            for k in range(length):
                if lo <= (addr + k) % MEM_SIZE < hi:
                    return True
        return False

    def pauses(self, rng, prob, burst=1, channels=("ar", "r", "aw", "w", "b")):
        read_if = self.ram.read_if
        write_if = self.ram.write_if
        table = {"ar": read_if.ar_channel, "r": read_if.r_channel, "aw": write_if.aw_channel,
                 "w": write_if.w_channel, "b": write_if.b_channel}
        for name, channel in table.items():
            channel.set_pause_generator(pause_source(rng, prob if name in channels else 0, burst))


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


class Bench:
    def __init__(self, dut, seed, errors=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = errors if errors is not None else []
        self.cycle = 0
        self.failures = []
        self.vrf = [0] * NEG
        self.grants = {}
        self.current = None
        self.ending = None
        self.head_delay = 0
        self.rd_out = 0
        self.wr_out = 0
        self.max_rd_out = 0
        self.max_wr_out = 0
        self.ar_cycles = []
        self.ar_log = []
        self.aw_log = []
        self.gnt_prob = 0.8
        self.replay_prob = 0.0
        self.rob_head = 0
        self.mem_ram = None
        self.flush_now = False
        self.wbkill_addr = None        # the register file suppresses the write-back of this EG
        self.wbkill_cycle = None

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

    async def reset(self, cycles=3):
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
        self.current = None
        self.ending = None
        self.rd_out = 0
        self.wr_out = 0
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

    def dispatch(self, acc):
        dut = self.dut
        dut.ds_valid_i.value = 1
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

    # ONE CYCLE
    def step(self, queue):
        dut = self.dut
        rng = self.rng
        c = self.cycle

        # AXI monitor: handshakes at the coming edge
        ar_hs = int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value)
        r_hs = int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
        aw_hs = int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value)
        b_hs = int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value)
        if int(dut.m_axi_awvalid.value) and self.current is not None:
            if self.current.store and self.rob_head != self.current.rob:
                self.error(f"cycle {c}: store writes while not the oldest: {self.current}")
        if ar_hs:
            self.ar_cycles.append(c)
            self.ar_log.append((c, int(dut.m_axi_araddr.value), int(dut.m_axi_arsize.value)))
            if self.wr_out:
                self.error(f"cycle {c}: read issued with {self.wr_out} writes unacknowledged")
        if aw_hs:
            self.aw_log.append((c, int(dut.m_axi_awaddr.value), int(dut.m_axi_awsize.value)))
        self.rd_out += ar_hs - r_hs
        self.wr_out += aw_hs - b_hs
        self.max_rd_out = max(self.max_rd_out, self.rd_out)
        self.max_wr_out = max(self.max_wr_out, self.wr_out)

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

        # completion
        if int(dut.cpl_valid_o.value):
            acc = self.current
            if acc is None or acc.cpl_cycle is not None:
                self.error(f"cycle {c}: completion with nothing outstanding")
            else:
                acc.cpl_cycle = c
                acc.cpl = (int(dut.cpl_rob_o.value), int(dut.cpl_trap_o.value),
                           int(dut.cpl_cause_o.value), int(dut.cpl_data_o.value),
                           int(dut.cpl_vstart_o.value))
                acc.stop_valid_at_cpl = int(dut.stop_valid_o.value)
                self.current = None
                self.ending = acc

        # flush: the current instruction is discarded with its micro-ops in RD and EX
        dut.flush_i.value = 0
        if self.flush_now:
            self.flush_now = False
            dut.flush_i.value = 1
            for age in (1, 2):
                if self.grants.get(c - age) is not None:
                    self.grants[c - age].lost = True
            if self.current is not None:
                self.current.flushed = True
            self.current = None
            self.ending = None
            dut.gr_gnt_i.value = 0
            dut.ds_valid_i.value = 0
            self.idle_bus()
            return

        # replay: kill EX, squash RD, no grant
        replay = self.replay_prob and rng.random() < self.replay_prob
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        if replay:
            dut.rp_kill_i.value = 1
            dut.rp_squash_i.value = 1
            for age in (1, 2):
                if self.grants.get(c - age) is not None:
                    self.grants[c - age].lost = True

        # grant
        gnt = 0
        if int(dut.gr_req_o.value):
            rd_en = int(dut.gr_rd_en_o.value)
            addr = int(dut.gr_rd_addr_o.value)
            acc = self.current
            # A store that faulted completes with its data reads still requested, and the unit
            # stays busy until they have been granted.
            if acc is None and int(dut.ex_busy_o.value) and self.ending is not None and self.ending.store:
                acc = self.ending
            if acc is None:
                self.error(f"cycle {c}: request with no instruction")
            elif not replay and rng.random() < self.gnt_prob:
                gnt = 1
                grant = Grant(c, acc, [(rd_en >> s) & 1 for s in range(3)],
                              [(addr >> (7 * s)) & 0x7F for s in range(3)],
                              int(dut.gr_wr_en_o.value), int(dut.gr_wr_addr_o.value))
                self.grants[c] = grant
                self.check_grant(grant, int(dut.gr_rd_chk_o.value), int(dut.gr_rob_o.value),
                                 int(dut.gr_prod_o.value))
        dut.gr_gnt_i.value = gnt

        # oldest instruction
        if self.current is not None and self.current.store:
            if self.head_delay > 0:
                self.head_delay -= 1
                self.rob_head = (self.current.rob + 1) % 8
            else:
                self.rob_head = self.current.rob
        dut.rob_head_i.value = self.rob_head

        # dispatch
        busy = int(dut.ex_busy_o.value)
        if queue and not busy and self.current is None and rng.random() < 0.7:
            acc = queue.pop(0)
            acc.dispatch_cycle = c
            self.current = acc
            self.head_delay = acc.head_delay
            self.dispatch(acc)
        else:
            dut.ds_valid_i.value = 0
            self.idle_bus()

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
        """Runs accesses one after another and checks registers, memory and completions."""
        dut = self.dut
        rng = self.rng
        if init is None:
            init = [rng.getrandbits(EG_BITS) for _ in range(NEG)]
        self.vrf = list(init)
        if mem_init is not None:
            self.mem_ram.ram.write(0, bytes(mem_init))
        for index, acc in enumerate(program):
            acc.rob = (index + rng.randrange(8)) % 8
            acc.chk = rng.getrandbits(4)
            acc.prod = rng.getrandbits(5)
            acc.written = []
            acc.seen_mask = set()
            acc.cpl_cycle = None
            acc.cpl = None
            acc.dispatch_cycle = None
            if not hasattr(acc, "head_delay"):
                acc.head_delay = rng.choice((0, 0, 0, 5))
        queue = list(program)
        start = self.cycle
        while queue or self.current is not None:
            if queue and self.current is None and not int(dut.ex_busy_o.value):
                # expected outcome of the next access from the state just before it starts
                acc = queue[0]
                acc.expect = execute(acc, self.vrf, self.memory(), self.errors)
                acc.mem_before = self.memory()
            self.step(queue)
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            for acc in program:
                if acc.cpl_cycle == self.cycle - 1:
                    self.check_access(acc)
            if self.cycle - start > WATCHDOG_CYCLES:
                self.error(f"watchdog: {WATCHDOG_CYCLES} cycles, current {self.current}")
                break
        for _ in range(4):
            self.step([])
            await FallingEdge(dut.clk_i)
            self.cycle += 1
        return self.cycle - start

    def check_access(self, acc):
        exp = acc.expect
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
            mem = self.memory()
            before = acc.mem_before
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
            for eg in range(NEG):
                if self.vrf[eg] != exp.egs[eg]:
                    self.error(f"EG {eg} is {self.vrf[eg]:032x}, expected {exp.egs[eg]:032x}: {name}")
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
        acc.rob, acc.chk, acc.prod, acc.head_delay = 0, 0, 0, 0
        acc.written, acc.seen_mask, acc.cpl_cycle, acc.cpl = [], set(), None, None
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
    acc.rob, acc.chk, acc.prod, acc.head_delay = 0, 0, 0, 0
    acc.written, acc.seen_mask, acc.cpl_cycle, acc.cpl = [], set(), None, None
    acc.dispatch_cycle = None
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
        acc.rob, acc.chk, acc.prod, acc.head_delay = 0, 0, 0, 0
        acc.written, acc.seen_mask, acc.cpl_cycle, acc.cpl = [], set(), None, None
        acc.dispatch_cycle = None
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
