"""Unit test of the reduction and permute unit against an RVV 1.0 reference model kept here."""
import os
import random
import re
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tb import unit_bench as unit
from tb.unit_bench import CHK_V0, CHK_VS1, CHK_VS2, EG_BITS, EG_MASK, EGS_PER_REG, NEG, NREG

VLEN = 512
XLEN_MASK = 0xFFFF_FFFF
WATCHDOG_CYCLES = 20000


def _read_codes():
    """Operation codes from the shared constants file."""
    here = os.path.dirname(os.path.abspath(__file__))
    path = os.path.join(here, "..", "..", "..", "rtl", "rgv_defines.vh")
    codes = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*localparam \[5:0\] RGV_RDP_(\w+) = 6'd(\d+);", line)
            if match:
                codes[match.group(1)] = int(match.group(2))
    return codes


CODES = _read_codes()
REDSUM = CODES["REDSUM"]
REDMAXU = CODES["REDMAXU"]
REDMAX = CODES["REDMAX"]
REDMINU = CODES["REDMINU"]
REDMIN = CODES["REDMIN"]
WREDSUMU = CODES["WREDSUMU"]
WREDSUM = CODES["WREDSUM"]
SLIDEUP = CODES["SLIDEUP"]
SLIDEDOWN = CODES["SLIDEDOWN"]
MVXS = CODES["MVXS"]
MVSX = CODES["MVSX"]
RED_OPS = (REDSUM, REDMAXU, REDMAX, REDMINU, REDMIN, WREDSUMU, WREDSUM)
WIDE_OPS = (WREDSUMU, WREDSUM)
NAMES = {code: name.lower() for name, code in CODES.items()}


def sew_bits(sew):
    return 8 << sew


def per_eg(sew):
    """Elements per element group."""
    return 16 >> sew


def vlmax(sew, lmul):
    return (1 << lmul) * VLEN // sew_bits(sew)


def to_signed(value, width):
    return value - (1 << width) if (value >> (width - 1)) & 1 else value


# REFERENCE MODEL (RVV 1.0)

class VecState:
    """Vector register file as 128 element groups, element 0 of a register in its low bits."""

    def __init__(self, egs):
        self.egs = list(egs)

    def copy(self):
        return VecState(self.egs)

    def elem(self, reg, index, width):
        bit = index * width
        eg = reg * EGS_PER_REG + bit // EG_BITS
        return (self.egs[eg] >> (bit % EG_BITS)) & ((1 << width) - 1)

    def set_elem(self, reg, index, width, value):
        bit = index * width
        eg = reg * EGS_PER_REG + bit // EG_BITS
        shift = bit % EG_BITS
        field = ((1 << width) - 1) << shift
        self.egs[eg] = (self.egs[eg] & ~field) | ((value << shift) & field)

    def mask(self, index):
        return (self.egs[index // EG_BITS] >> (index % EG_BITS)) & 1


def reference(ins, state):
    """Executes one instruction on state and returns its scalar result."""
    sew = sew_bits(ins.sew)
    limit = vlmax(ins.sew, ins.lmul)
    source = state.copy()

    def active(i):
        return (not ins.masked) or source.mask(i)

    if ins.op in RED_OPS:
        if ins.vl == 0:
            return 0
        width = 2 * sew if ins.op in WIDE_OPS else sew
        acc = source.elem(ins.vs1, 0, width)
        elems = [source.elem(ins.vs2, i, sew) for i in range(ins.vl) if active(i)]
        if ins.op == REDSUM:
            acc = (acc + sum(elems)) % (1 << sew)
        elif ins.op == WREDSUMU:
            acc = (acc + sum(elems)) % (1 << width)
        elif ins.op == WREDSUM:
            acc = (to_signed(acc, width) + sum(to_signed(e, sew) for e in elems)) % (1 << width)
        elif ins.op == REDMAXU:
            acc = max([acc] + elems)
        elif ins.op == REDMINU:
            acc = min([acc] + elems)
        elif ins.op == REDMAX:
            acc = max([to_signed(acc, sew)] + [to_signed(e, sew) for e in elems]) % (1 << sew)
        elif ins.op == REDMIN:
            acc = min([to_signed(acc, sew)] + [to_signed(e, sew) for e in elems]) % (1 << sew)
        state.set_elem(ins.vd, 0, width, acc)
        return 0
    if ins.op == SLIDEUP:
        for i in range(max(ins.vstart, ins.scalar), ins.vl):
            if active(i):
                state.set_elem(ins.vd, i, sew, source.elem(ins.vs2, i - ins.scalar, sew))
        return 0
    if ins.op == SLIDEDOWN:
        for i in range(ins.vstart, ins.vl):
            if active(i):
                index = i + ins.scalar
                value = source.elem(ins.vs2, index, sew) if index < limit else 0
                state.set_elem(ins.vd, i, sew, value)
        return 0
    if ins.op == MVXS:
        return to_signed(source.elem(ins.vs2, 0, sew), sew) & XLEN_MASK
    if ins.op == MVSX:
        if ins.vstart < ins.vl:
            state.set_elem(ins.vd, 0, sew, ins.scalar & ((1 << sew) - 1))
        return 0
    raise ValueError(ins.op)


# EXPECTED MICRO-OP TRAFFIC

def body_groups(ins):
    """Destination element groups that hold a written body element of a slide."""
    e = per_eg(ins.sew)
    low = max(ins.vstart, ins.scalar) if ins.op == SLIDEUP else ins.vstart
    if low >= ins.vl:
        return []
    return list(range(low // e, (ins.vl - 1) // e + 1))


def expected_writes(ins):
    if ins.op in RED_OPS:
        return [ins.vd * EGS_PER_REG] if ins.vl > 0 else []
    if ins.op == MVSX:
        return [ins.vd * EGS_PER_REG] if ins.vstart < ins.vl else []
    if ins.op == MVXS:
        return []
    return [ins.vd * EGS_PER_REG + d for d in body_groups(ins)]


def slide_sources(ins, dest):
    """Source groups of vs2 that a slide destination group may need."""
    e = per_eg(ins.sew)
    groups = EGS_PER_REG << ins.lmul
    quot = ins.scalar // e
    if ins.op == SLIDEUP:
        wanted = (dest - quot - 1, dest - quot)
    else:
        wanted = (dest + quot, dest + quot + 1)
    return {ins.vs2 * EGS_PER_REG + s for s in wanted if 0 <= s < groups}


class Insn:
    def __init__(self, op, sew, lmul, vl, vd=0, vs1=0, vs2=0, scalar=0, masked=False, vstart=0):
        self.op = op
        self.sew = sew
        self.lmul = lmul
        self.vl = vl
        self.vd = vd
        self.vs1 = vs1
        self.vs2 = vs2
        self.scalar = scalar
        self.masked = masked
        self.vstart = vstart
        self.rob = 0
        self.chk = 0
        self.prod = 0
        self.dispatch_cycle = None
        self.grants = []
        self.cpl_cycle = None
        self.cpl_data = None
        self.expect_data = 0
        self.written = []
        self.lost = 0
        self.first_grant = None

    def __repr__(self):
        return (f"{NAMES[self.op]} sew={sew_bits(self.sew)} lmul={1 << self.lmul} vl={self.vl} "
                f"vstart={self.vstart} vd=v{self.vd} vs1=v{self.vs1} vs2=v{self.vs2} "
                f"x={self.scalar:#x} masked={int(self.masked)}")


class Grant:
    def __init__(self, cycle, ins, rd_en, rd_addr, rd_chk, wr_en, wr_addr):
        self.cycle = cycle
        self.ins = ins
        self.rd_en = rd_en
        self.rd_addr = rd_addr
        self.rd_chk = rd_chk
        self.wr_en = wr_en
        self.wr_addr = wr_addr
        self.operands = None

    def reads(self):
        return [(slot, self.rd_addr[slot]) for slot in range(3) if self.rd_en[slot]]


# TESTBENCH

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.vrf = [0] * NEG
        self.grants = {}
        self.kill = 0.0  # chance per cycle of a kill with its squash
        self.squash = 0.0  # chance per cycle of a squash alone
        self.kill_plan = set()  # (instruction, grant position) killed once in EX
        self.flush_when = None  # called each cycle; True drives a flush
        self.kills = 0
        self.lost = 0
        self.busy_log = {}
        self.cpl_log = {}
        self.by_rob = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        dut.rst_ni.value = 0
        dut.ds_valid_i.value = 0
        dut.gr_gnt_i.value = 0
        unit.zero_rewind(dut)
        self.idle_bus()
        dut.ex_opd_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def idle_bus(self):
        unit.drive_random_dispatch(self.dut, self.rng)

    def drive_dispatch(self, ins):
        # the operand form and rounding mode mean nothing to this unit, so they are random
        opnd = self.rng.choice((1, 2))
        vxrm = self.rng.getrandbits(2)
        unit.drive_dispatch(self.dut, {
            "op": ins.op, "masked": int(ins.masked), "opnd": opnd, "wide_vs2": 0, "vd": ins.vd,
            "vs1": ins.vs1, "vs2": ins.vs2, "scalar": ins.scalar, "sew": ins.sew, "lmul": ins.lmul,
            "vl": ins.vl, "vstart": ins.vstart, "vxrm": vxrm, "rob": ins.rob, "chk": ins.chk,
            "prod": ins.prod,
        })

    async def run(self, program, gnt_prob=0.7, gap_prob=0.3, init=None):
        """Runs a list of instructions and checks the register file and every micro-op."""
        dut = self.dut
        rng = self.rng
        if init is None:
            init = [rng.getrandbits(EG_BITS) for _ in range(NEG)]
        self.vrf = list(init)
        expected = VecState(init)
        for index, ins in enumerate(program):
            ins.rob = index % 8
            ins.chk = rng.getrandbits(4)
            ins.prod = rng.getrandbits(5)
            ins.expect_data = reference(ins, expected)
        queue = deque(program)
        start = self.cycle
        last_activity = self.cycle
        while True:
            self.step(queue, gnt_prob, gap_prob)
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            busy = any(i.cpl_cycle is None for i in program)
            if queue or busy or self.grants_pending():
                last_activity = self.cycle
            elif self.cycle - last_activity > 5:
                break
            if self.cycle - start > WATCHDOG_CYCLES:
                self.error(f"watchdog: program not finished after {WATCHDOG_CYCLES} cycles")
                break
        for ins in program:
            self.check_instruction(ins)
        for eg in range(NEG):
            if self.vrf[eg] != expected.egs[eg]:
                self.error(f"EG {eg} (v{eg // 4}[{eg % 4}]) is {self.vrf[eg]:032x}, "
                           f"expected {expected.egs[eg]:032x}")
                for ins in program:
                    self.error(f"  in program: {ins}")
                break
        return self.cycle - start

    def grants_pending(self):
        return any(c >= self.cycle - 3 for c in self.grants)

    def step(self, queue, gnt_prob, gap_prob):
        """One cycle, at the falling edge: every output comes from a flop."""
        dut = self.dut
        rng = self.rng
        c = self.cycle

        # write-back of the micro-op granted three cycles ago
        self.check_stop()
        grant = self.grants.get(c - 3)
        if grant is None or not grant.wr_en:
            if int(dut.wb_bmask_o.value):
                self.error(f"cycle {c}: write-back mask without a live write grant")
        else:
            data = int(dut.wb_data_o.value)
            bmask = int(dut.wb_bmask_o.value)
            if grant.wr_addr in grant.ins.written:
                self.error(f"cycle {c}: EG {grant.wr_addr} written twice: {grant.ins}")
            grant.ins.written.append(grant.wr_addr)
            old = self.vrf[grant.wr_addr]
            self.vrf[grant.wr_addr] = unit.merge(old, data, bmask)

        # register-file read of the micro-op granted last cycle
        grant = self.grants.get(c - 1)
        if grant is not None:
            grant.operands = [self.vrf[grant.rd_addr[s]] if grant.rd_en[s] else rng.getrandbits(EG_BITS)
                              for s in range(3)]

        # operands of the micro-op granted two cycles ago
        grant = self.grants.get(c - unit.OPERAND_DELAY)
        operands = grant.operands if grant is not None else [rng.getrandbits(EG_BITS) for _ in range(unit.SLOTS)]
        unit.drive_operands(dut, operands)

        # completion
        if int(dut.cpl_valid_o.value):
            rob = int(dut.cpl_rob_o.value)
            ins = self.by_rob.get(rob)
            self.cpl_log[c] = rob
            if ins is None or ins.cpl_cycle is not None:
                self.error(f"cycle {c}: completion of ROB {rob}, which has no outstanding instruction")
            else:
                ins.cpl_cycle = c
                ins.cpl_data = int(dut.cpl_data_o.value)

        # flush, kill and squash, then grant
        busy = int(dut.ex_busy_o.value)
        self.busy_log[c] = busy
        gnt = 0
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        dut.flush_i.value = 0
        if self.flush_when is not None and self.flush_when(self):
            dut.flush_i.value = 1
            dut.gr_gnt_i.value = 0
            dut.ds_valid_i.value = 0
            self.idle_bus()
            for ins in self.by_rob.values():
                if ins.cpl_cycle is None:
                    ins.cpl_cycle = "flushed"
            for cycle in [g for g in self.grants if g > c - 3]:
                del self.grants[cycle]
            return
        if self.inject():
            dut.gr_gnt_i.value = 0
        elif int(dut.gr_req_o.value):
            rd_en, rd_addr, rd_chk, wr_en, wr_addr, rob, prod = unit.read_request(dut)
            ins = self.by_rob.get(rob)
            if ins is None or ins.cpl_cycle is not None:
                self.error(f"cycle {c}: request for ROB {rob}, which has no outstanding instruction")
            elif rng.random() < gnt_prob:
                gnt = 1
                if prod != ins.prod:
                    self.error(f"cycle {c}: gr_prod {prod:#x}, dispatched {ins.prod:#x}")
                previous = self.grants.get(c - 1)
                for s in range(3):
                    if rd_en[s] and previous is not None and previous.wr_en and \
                            previous.wr_addr == rd_addr[s]:
                        self.error(f"cycle {c}: reads EG {rd_addr[s]}, written by the micro-op "
                                   f"granted one cycle earlier")
                grant = Grant(c, ins, rd_en, rd_addr, rd_chk, wr_en, wr_addr)
                grant.index = len(ins.grants)
                if ins.first_grant is None:
                    ins.first_grant = c
                self.grants[c] = grant
                ins.grants.append(grant)
        dut.gr_gnt_i.value = gnt

        # dispatch
        if queue and not busy and rng.random() >= gap_prob:
            ins = queue.popleft()
            holder = self.by_rob.get(ins.rob)
            if holder is not None and holder.cpl_cycle is None:
                raise RuntimeError("testbench reused a ROB index before completion")
            self.by_rob[ins.rob] = ins
            ins.dispatch_cycle = c
            self.drive_dispatch(ins)
        else:
            dut.ds_valid_i.value = 0
            self.idle_bus()

    def check_stop(self):
        """The stop point names the oldest instruction with work in flight, and its first element
        not written (0 for a reduction)."""
        dut = self.dut
        c = self.cycle
        held = [i for i in self.by_rob.values()
                if i.cpl_cycle is None and i.dispatch_cycle is not None and i.dispatch_cycle < c and has_work(i)]
        valid = int(dut.stop_valid_o.value)
        if not held:
            if valid:
                self.error(f"cycle {c}: stop point with no instruction that has work in flight")
            return
        ins = min(held, key=lambda i: i.dispatch_cycle)
        if ins.op in RED_OPS:
            want = 0
        else:
            first = next((a for a in expected_writes(ins) if a not in ins.written), None)
            want = ins.vstart if first is None else max(ins.vstart, (first - ins.vd * EGS_PER_REG) * per_eg(ins.sew))
        got = unit.stop_point(dut)
        if got != (1, ins.rob, want):
            self.error(f"cycle {c}: stop point {got}, expected (1, {ins.rob}, {want}): {ins}")

    def inject(self):
        """Kill and squash decision for this cycle. Returns True when one is driven."""
        dut = self.dut
        c = self.cycle
        ex = self.grants.get(c - 2)
        rd = self.grants.get(c - 1)
        planned = ex is not None and (id(ex.ins), ex.index) in self.kill_plan
        kill = unit.rewind_choice(self.rng, planned, self.kill, self.squash)
        if kill is None:
            return False
        if planned:
            self.kill_plan.discard((id(ex.ins), ex.index))
        unit.drive_rewind(dut, kill)
        self.kills += 1
        for grant in ((ex if kill else None), rd):
            if grant is None:
                continue
            del self.grants[grant.cycle]
            grant.ins.grants.remove(grant)
            grant.ins.lost += 1
            self.lost += 1
        return True

    # PER-INSTRUCTION CHECKS

    def check_instruction(self, ins):
        name = repr(ins)
        if ins.dispatch_cycle is None:
            self.error(f"never dispatched: {name}")
            return
        if ins.cpl_cycle is None:
            self.error(f"never completed: {name}")
            return
        if ins.op == MVXS and ins.cpl_data != ins.expect_data:
            self.error(f"vmv.x.s returned {ins.cpl_data:#x}, expected {ins.expect_data:#x}: {name}")
        elif ins.op != MVXS and ins.cpl_data != 0:
            self.error(f"completion data {ins.cpl_data:#x} for an instruction without a result: {name}")
        self.check_traffic(ins, name)
        self.check_timing(ins, name)

    def check_traffic(self, ins, name):
        v0_egs = set(range(EGS_PER_REG))
        vs2_egs = set(range(ins.vs2 * EGS_PER_REG, (ins.vs2 + (1 << ins.lmul)) * EGS_PER_REG))
        vs1_eg = ins.vs1 * EGS_PER_REG
        e = per_eg(ins.sew)
        mask_eg = None
        mask_loads = 0
        mask_needed = set()
        data_uops = []
        for g in ins.grants:
            reads = g.reads()
            if g.rd_en[2]:
                self.error(f"reads operand slot 2: {name}")
            is_mask_load = (ins.masked and not g.wr_en and len(reads) == 1 and reads[0][0] == 0
                            and reads[0][1] in v0_egs and ins.op in RED_OPS + (SLIDEUP, SLIDEDOWN))
            if is_mask_load:
                if g.rd_chk[0] != (ins.chk >> CHK_V0) & 1:
                    self.error(f"mask load check bit wrong: {name}")
                mask_eg = reads[0][1]
                mask_loads += 1
                continue
            data_uops.append(g)
            for slot, addr in reads:
                if addr in vs2_egs:
                    want = (ins.chk >> CHK_VS2) & 1
                elif addr == vs1_eg and ins.op in RED_OPS and slot == 1:
                    want = (ins.chk >> CHK_VS1) & 1
                else:
                    self.error(f"read of EG {addr} in slot {slot}, outside the sources: {name}")
                    continue
                if g.rd_chk[slot] != want:
                    self.error(f"read check bit of slot {slot} is {g.rd_chk[slot]}, expected {want}: {name}")
            if ins.masked and ins.op in RED_OPS + (SLIDEUP, SLIDEDOWN) and not \
                    (ins.op in RED_OPS and g.wr_en):
                if ins.op in RED_OPS:
                    first = (reads[0][1] - ins.vs2 * EGS_PER_REG) * e if reads else None
                else:
                    first = (g.wr_addr - ins.vd * EGS_PER_REG) * e
                if first is not None and mask_eg != first // EG_BITS:
                    self.error(f"micro-op at element {first} ran with mask EG {mask_eg} loaded: {name}")
                if first is not None:
                    mask_needed.add(first // EG_BITS)
        if mask_loads != len(mask_needed):
            self.error(f"{mask_loads} mask loads for {len(mask_needed)} mask groups: {name}")
        writes = [g.wr_addr for g in data_uops if g.wr_en]
        if writes != expected_writes(ins):
            self.error(f"writes {writes}, expected {expected_writes(ins)}: {name}")
        if ins.op in RED_OPS:
            groups = -(-ins.vl // e)
            sources = [g for g in data_uops if not g.wr_en]
            want = [[(0, ins.vs2 * EGS_PER_REG + j)] + ([(1, vs1_eg)] if j == 0 else [])
                    for j in range(groups)]
            if [g.reads() for g in sources] != want:
                self.error(f"source reads {[g.reads() for g in sources]}, expected {want}: {name}")
            if data_uops and data_uops[-1].wr_en and data_uops[-1].reads():
                self.error(f"the result write also reads: {name}")
            if any(g.wr_en for g in data_uops[:-1]):
                self.error(f"a write before the last source group: {name}")
        elif ins.op in (SLIDEUP, SLIDEDOWN):
            for g in data_uops:
                dest = g.wr_addr - ins.vd * EGS_PER_REG
                extra = {a for _, a in g.reads()} - slide_sources(ins, dest)
                if extra:
                    self.error(f"destination group {dest} reads {sorted(extra)}, not a source: {name}")
                if len(g.reads()) > 2:
                    self.error(f"more than two reads: {name}")
        elif ins.op == MVXS:
            if [g.reads() for g in data_uops] != [[(0, ins.vs2 * EGS_PER_REG)]] or \
                    any(g.wr_en for g in data_uops):
                self.error(f"vmv.x.s micro-ops {[g.reads() for g in data_uops]}: {name}")
        elif ins.op == MVSX:
            if any(g.reads() for g in data_uops):
                self.error(f"vmv.s.x reads: {name}")

    def check_timing(self, ins, name):
        d = ins.dispatch_cycle
        c = ins.cpl_cycle
        if ins.grants:
            last = ins.grants[-1].cycle
            write_grants = [g.cycle for g in ins.grants if g.wr_en]
            if write_grants:
                if c != write_grants[-1] + 3:
                    self.error(f"completion in cycle {c}, last write-back in {write_grants[-1] + 3}: {name}")
            elif not last + 2 <= c <= last + 4:
                self.error(f"completion in cycle {c}, last read granted in {last}: {name}")
            if any(g.cycle > c for g in ins.grants):
                self.error(f"grant after completion: {name}")
            if not all(self.busy_log.get(t, 0) for t in range(d + 1, last + 3)):
                self.error(f"ex_busy low before the last micro-op has left EX: {name}")
            if self.busy_log.get(last + 3, 1):
                self.error(f"ex_busy still high after the last micro-op has left EX: {name}")
        else:
            if expected_writes(ins) or ins.op == MVXS:
                self.error(f"no micro-op: {name}")
            collided = self.cpl_log.get(d + 1) not in (None, ins.rob)
            if not (c == d + 1 or (c == d + 2 and collided)):
                self.error(f"completion in cycle {c} after dispatch in cycle {d}: {name}")
            if not self.busy_log.get(d + 1, 0) or self.busy_log.get(d + 2, 1):
                self.error(f"ex_busy not high for exactly one cycle: {name}")

    def finish(self):
        failures = unit.checker_failures(self.dut)
        if failures:
            self.error(f"{failures} checker assertion failures")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def has_work(ins):
    """The instruction has micro-ops."""
    if ins.op in RED_OPS:
        return ins.vl > 0
    return ins.op == MVXS or bool(expected_writes(ins))


# PROGRAM GENERATION

def pick_group(rng, lmul, avoid):
    size = 1 << lmul
    choices = [r for r in range(0, NREG, size) if not avoid & set(range(r, r + size))]
    return rng.choice(choices)


def reduction(rng, op, sew, lmul, vl, masked):
    vs2 = pick_group(rng, lmul, {0})
    vs1 = rng.choice([r for r in range(1, NREG) if not vs2 <= r < vs2 + (1 << lmul)])
    vd = rng.randrange(NREG)
    return Insn(op, sew, lmul, vl, vd=vd, vs1=vs1, vs2=vs2, masked=masked)


def slide(rng, op, sew, lmul, vl, offset, masked, vstart):
    vs2 = pick_group(rng, lmul, {0})
    if op == SLIDEDOWN and rng.random() < 0.3:
        vd = vs2
    else:
        vd = pick_group(rng, lmul, {0} | set(range(vs2, vs2 + (1 << lmul))))
    return Insn(op, sew, lmul, vl, vd=vd, vs2=vs2, scalar=offset, masked=masked,
                vstart=min(vstart, 511))


def vl_edges(rng, sew, lmul):
    top = vlmax(sew, lmul)
    e = per_eg(sew)
    values = {0, 1, top, top - 1, min(e + 1, top), rng.randint(1, top)}
    if top > e:
        values.add(rng.randrange(e + 1, top))
    return sorted(values)


def random_insn(rng):
    kind = rng.random()
    sew = rng.randrange(3)
    lmul = rng.randrange(4)
    top = vlmax(sew, lmul)
    vl = rng.choice((0, 1, top, rng.randint(1, top), rng.randint(1, top)))
    if kind < 0.4:
        ops = RED_OPS if sew < 2 and lmul < 3 else RED_OPS[:5]
        return reduction(rng, rng.choice(ops), sew, lmul, vl, rng.random() < 0.5)
    if kind < 0.8:
        offset = rng.choice((0, 1, rng.randrange(top), top, rng.getrandbits(32)))
        vstart = rng.choice((0, 0, rng.randrange(max(vl, 1) + 2)))
        return slide(rng, rng.choice((SLIDEUP, SLIDEDOWN)), sew, lmul, vl, offset,
                     rng.random() < 0.5, vstart)
    op = rng.choice((MVXS, MVSX))
    return Insn(op, sew, lmul, vl, vd=rng.randrange(NREG), vs2=rng.randrange(NREG),
                scalar=rng.getrandbits(32), vstart=rng.choice((0, 0, 1, rng.randrange(512))))


async def run_batches(bench, program, batch=12, **kwargs):
    for start in range(0, len(program), batch):
        await bench.run(program[start:start + batch], **kwargs)
        if bench.errors:
            break


# TESTS

@cocotb.test()
async def test_reductions(dut):
    """Every reduction at each SEW and LMUL, masked and unmasked, at the vl edges."""
    bench = Bench(dut, 11)
    await bench.reset()
    rng = bench.rng
    program = []
    for op in RED_OPS:
        for sew in (0, 1) if op in WIDE_OPS else (0, 1, 2):
            for lmul in (0, 1, 2) if op in WIDE_OPS else (0, 1, 2, 3):
                for masked in (False, True):
                    for vl in vl_edges(rng, sew, lmul):
                        program.append(reduction(rng, op, sew, lmul, vl, masked))
    rng.shuffle(program)
    await run_batches(bench, program)
    bench.finish()


@cocotb.test()
async def test_reduction_masks(dut):
    """Reductions under all-zero and all-one masks and with extreme element values."""
    bench = Bench(dut, 12)
    await bench.reset()
    rng = bench.rng
    for fill in (0, EG_MASK, 0x5555_5555_5555_5555_5555_5555_5555_5555):
        for pattern in (0, EG_MASK, 0x8080_8080_8080_8080_8080_8080_8080_8080,
                        0x7F7F_7F7F_7F7F_7F7F_7F7F_7F7F_7F7F_7F7F):
            init = [pattern] * NEG
            init[0:4] = [fill] * 4
            program = []
            for op in RED_OPS:
                for sew in (0, 1) if op in WIDE_OPS else (0, 1, 2):
                    lmul = rng.randrange(3)
                    program.append(reduction(rng, op, sew, lmul, vlmax(sew, lmul), True))
            await bench.run(program, init=init)
    bench.finish()


@cocotb.test()
async def test_slides(dut):
    """Slides up and down at each SEW and LMUL over the offset edges, with vstart and masks."""
    bench = Bench(dut, 21)
    await bench.reset()
    rng = bench.rng
    program = []
    for op in (SLIDEUP, SLIDEDOWN):
        for sew in range(3):
            for lmul in range(4):
                top = vlmax(sew, lmul)
                e = per_eg(sew)
                offsets = [0, 1, e - 1, e, e + 1, top - 1, top, top + 1, 1023, 1024,
                           0x8000_0003, XLEN_MASK]
                for offset in offsets:
                    for variant in range(2):
                        vl = rng.choice((top, top, rng.randint(1, top), 1))
                        vstart = 0 if variant == 0 else rng.randrange(vl + 1)
                        masked = rng.random() < 0.5
                        program.append(slide(rng, op, sew, lmul, vl, offset, masked, vstart))
    rng.shuffle(program)
    await run_batches(bench, program)
    bench.finish()


@cocotb.test()
async def test_slide_edges(dut):
    """Slides that write nothing: vl 0, vstart at or past vl, offset at or past vl."""
    bench = Bench(dut, 22)
    await bench.reset()
    rng = bench.rng
    program = []
    for op in (SLIDEUP, SLIDEDOWN):
        for sew in range(3):
            lmul = rng.randrange(4)
            top = vlmax(sew, lmul)
            vl = rng.randint(1, top)
            program.append(slide(rng, op, sew, lmul, 0, 1, False, 0))
            program.append(slide(rng, op, sew, lmul, vl, 0, True, vl))
            program.append(slide(rng, op, sew, lmul, vl, 0, False, min(vl + 3, 511)))
            program.append(slide(rng, op, sew, lmul, vl, vl, False, 0))
            program.append(slide(rng, op, sew, lmul, vl, vl - 1, True, 0))
    await run_batches(bench, program, gap_prob=0.0)
    bench.finish()


@cocotb.test()
async def test_moves(dut):
    """vmv.x.s and vmv.s.x at each SEW, with vl 0 and vstart not zero."""
    bench = Bench(dut, 31)
    await bench.reset()
    rng = bench.rng
    program = []
    for sew in range(3):
        for lmul in range(4):
            top = vlmax(sew, lmul)
            for vl in (0, 1, top, rng.randint(1, top)):
                for vstart in (0, 1, rng.randrange(512)):
                    program.append(Insn(MVXS, sew, lmul, vl, vs2=rng.randrange(NREG), vstart=vstart))
                    program.append(Insn(MVSX, sew, lmul, vl, vd=rng.randrange(NREG),
                                        scalar=rng.getrandbits(32), vstart=vstart))
    rng.shuffle(program)
    await run_batches(bench, program)
    bench.finish()


@cocotb.test()
async def test_back_to_back(dut):
    """Random instructions dispatched as soon as the unit is free, under several grant rates."""
    bench = Bench(dut, 41)
    await bench.reset()
    rng = bench.rng
    for gnt_prob in (1.0, 0.5, 0.2, 0.9):
        program = [random_insn(rng) for _ in range(120)]
        await run_batches(bench, program, batch=40, gnt_prob=gnt_prob, gap_prob=0.0)
    bench.finish()


@cocotb.test()
async def test_full_rate(dut):
    """With every request granted, source groups and slide groups issue one per cycle."""
    bench = Bench(dut, 51)
    await bench.reset()
    rng = bench.rng
    program = []
    for sew in range(3):
        for lmul in range(4):
            top = vlmax(sew, lmul)
            program.append(reduction(rng, REDSUM, sew, lmul, top, False))
            program.append(slide(rng, SLIDEDOWN, sew, lmul, top, rng.randrange(top), False, 0))
            program.append(slide(rng, SLIDEUP, sew, lmul, top, rng.randrange(top), False, 0))
    await bench.run(program, gnt_prob=1.0, gap_prob=0.0)
    for ins in program:
        cycles = [g.cycle for g in ins.grants if not (ins.op in RED_OPS and g.wr_en)]
        if cycles != list(range(cycles[0], cycles[0] + len(cycles))):
            bench.error(f"grants not in consecutive cycles ({cycles}): {ins}")
    bench.finish()


@cocotb.test()
async def test_replay_random(dut):
    """Random kills and squashes on random instructions: every destination EG is written exactly
    once, results and scalar results match the model, and the stop point follows the writes."""
    bench = Bench(dut, 61)
    await bench.reset()
    bench.kill = 0.06
    bench.squash = 0.06
    rng = bench.rng
    for gnt_prob in (1.0, 0.6):
        program = [random_insn(rng) for _ in range(150)]
        await run_batches(bench, program, batch=8, gnt_prob=gnt_prob, gap_prob=0.1)
    dut._log.info(f"{bench.kills} kills and squashes, {bench.lost} micro-ops replayed")
    if bench.lost < 100:
        bench.error(f"only {bench.lost} micro-ops replayed")
    bench.finish()


@cocotb.test()
async def test_reduction_replay_cost(dut):
    """Reductions and slides at LMUL 8 with one kill in EX at the first, a middle and the last
    source group: the killed micro-op and the one behind it are granted again, nothing is added
    twice, and the last grant comes a fixed three cycles later wherever the kill was."""
    bench = Bench(dut, 62)
    await bench.reset()
    rng = bench.rng
    for op, sew, masked in ((REDSUM, 0, False), (REDMAXU, 2, True), (REDMIN, 1, False),
                            (SLIDEDOWN, 0, False), (SLIDEUP, 2, True)):
        if op in RED_OPS:
            base = reduction(rng, op, sew, 3, vlmax(sew, 3), masked)
        else:
            base = slide(rng, op, sew, 3, vlmax(sew, 3), 5, masked, 0)
        spans = None
        count = None
        for position in (None, 0, 9, "last"):
            ins = Insn(base.op, base.sew, base.lmul, base.vl, vd=base.vd, vs1=base.vs1, vs2=base.vs2,
                       scalar=base.scalar, masked=base.masked, vstart=base.vstart)
            sources = [None] if count is None else list(range(count))
            if position is not None:
                index = count - 1 if position == "last" else position
                bench.kill_plan = {(id(ins), index)}
            await bench.run([ins], gnt_prob=1.0, gap_prob=0.0)
            if ins.op in RED_OPS:
                # the last source group, not the result write
                groups = [g for g in ins.grants if not g.wr_en]
            else:
                groups = ins.grants
            span = groups[-1].cycle - ins.first_grant
            if position is None:
                spans, count = span, len(groups)
                continue
            want = 1 if position == "last" else 2
            if ins.lost != want:
                bench.error(f"kill at group {position} lost {ins.lost} micro-ops: {ins}")
            if span != spans + 3:
                bench.error(f"kill at group {position}: span {span}, without kill {spans}: {ins}")
            del sources
    bench.finish()


@cocotb.test()
async def test_flush(dut):
    """Flush in mid-instruction: no later write-back, request or completion, what was written
    matches the model, and the next instructions run normally."""
    bench = Bench(dut, 63)
    await bench.reset()
    rng = bench.rng
    for trial in range(20):
        op = rng.choice((SLIDEUP, SLIDEDOWN, REDSUM))
        if op in RED_OPS:
            ins = reduction(rng, op, rng.randrange(3), 3, 0, False)
            ins.vl = vlmax(ins.sew, 3)
        else:
            ins = slide(rng, op, rng.randrange(3), 3, 0, rng.randrange(20), rng.random() < 0.5, 0)
            ins.vl = vlmax(ins.sew, 3)
        ins.rob = trial % 8
        ins.chk = rng.getrandbits(4)
        init = list(bench.vrf) if trial else [rng.getrandbits(EG_BITS) for _ in range(NEG)]
        bench.vrf = list(init)
        model = VecState(init)
        reference(ins, model)
        after = rng.randrange(1, 12)
        bench.flush_when = lambda b, ins=ins, after=after: ins.cpl_cycle is None and len(ins.grants) >= after
        queue = deque([ins])
        for _ in range(200):
            bench.step(queue, 0.8, 0.0)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            if ins.cpl_cycle is not None:
                break
        bench.flush_when = None
        for _ in range(6):
            bench.step(deque(), 0.8, 0.0)
            await FallingEdge(dut.clk_i)
            bench.cycle += 1
            if int(dut.ex_busy_o.value) or int(dut.gr_req_o.value) or int(dut.stop_valid_o.value):
                bench.error(f"unit not idle after a flush: {ins}")
        for eg in set(ins.written):
            if bench.vrf[eg] != model.egs[eg]:
                bench.error(f"EG {eg} written before the flush is {bench.vrf[eg]:032x}, "
                            f"expected {model.egs[eg]:032x}: {ins}")
        await bench.run([random_insn(rng) for _ in range(3)], init=list(bench.vrf))
    bench.finish()
