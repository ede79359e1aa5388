"""Pieces shared by the unit benches of the ALU, multiply and reduction units: the dispatch
bus, the arbiter's grant and write reservations, operand delivery and the rewind inputs."""
from collections import namedtuple

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

EG_BITS = 128
EG_BYTES = EG_BITS // 8
EG_MASK = (1 << EG_BITS) - 1
NREG = 32
EGS_PER_REG = 4
NEG = NREG * EGS_PER_REG
SLOTS = 3  # operand slots of a micro-op
EGA_BITS = 7  # {register, element group}
EGA_MASK = (1 << EGA_BITS) - 1
OPERAND_DELAY = 2  # operands reach EX two cycles after the grant

SEW_CODE = {8: 0, 16: 1, 32: 2}
LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3}
CHK_VS2, CHK_VS1, CHK_VD, CHK_V0 = 0, 1, 2, 3

# dispatch bus in the order its random idle values are drawn, with their widths
DISPATCH_FIELDS = (
    ("ds_op_i", 6), ("ds_masked_i", 1), ("ds_opnd_i", 2), ("ds_wide_vs2_i", 1), ("ds_vd_i", 5),
    ("ds_vs1_i", 5), ("ds_vs2_i", 5), ("ds_scalar_i", 32), ("ds_sew_i", 2), ("ds_lmul_i", 2),
    ("ds_vl_i", 10), ("ds_vstart_i", 9), ("ds_vxrm_i", 2), ("ds_rob_i", 3), ("ds_chk_i", 4),
    ("ds_prod_i", 5),
)
# staging bus of the units that stage their first micro-op, driven a cycle or more ahead of ds_valid_i
STAGE_FIELDS = (
    ("st_op_i", 6), ("st_masked_i", 1), ("st_opnd_i", 2), ("st_wide_vs2_i", 1), ("st_vd_i", 5), ("st_vs1_i", 5),
    ("st_vs2_i", 5), ("st_scalar_i", 32), ("st_sew_i", 2), ("st_lmul_i", 2), ("st_vl_i", 10), ("st_vstart_i", 9),
    ("st_vxrm_i", 2), ("st_chk_i", 4),
)
REWIND_INPUTS = ("rp_kill_i", "rp_squash_i", "rp_wbkill_i", "flush_i")
# WAR records, the first micro-op hold, the other aligned units' positions and every unit's completions
WAR_INPUTS = ("ds_war_valid_i", "ds_war_rob_i", "ds_first_hold_i", "ex_pub_valid_i", "ex_pub_rob_i", "ex_pub_pos_i",
              "ex_pub_done_valid_i", "ex_pub_done_rob_i", "cpl_valid_i", "cpl_rob_i")

Request = namedtuple("Request", "rd_en rd_addr rd_chk wr_en wr_addr rob prod")


def merge(old, data, bmask):
    """An element group after a write-back of data under bmask."""
    return (old & ~bmask & EG_MASK) | (data & bmask)


# DISPATCH BUS
def drive_dispatch(dut, values):
    """Drives ds_valid_i and every dispatch field, given by port name without ds_ and _i."""
    dut.ds_valid_i.value = 1
    for name, _ in DISPATCH_FIELDS:
        getattr(dut, name).value = values[name[3:-2]]


def drive_random_dispatch(dut, rng):
    """Random values on the dispatch fields while nothing is dispatched."""
    for name, width in DISPATCH_FIELDS:
        getattr(dut, name).value = rng.getrandbits(width)


def zero_inputs(dut):
    for name in ("ds_valid_i",) + tuple(name for name, _ in DISPATCH_FIELDS) + ("gr_gnt_i", "ex_opd_i"):
        getattr(dut, name).value = 0
    if stages(dut):
        for name in ("st_valid_i",) + tuple(name for name, _ in STAGE_FIELDS):
            getattr(dut, name).value = 0
    zero_rewind(dut)
    zero_war(dut)


def zero_war(dut):
    """No WAR record, no first-micro-op hold, no other unit publishing and no completion."""
    for name in WAR_INPUTS:
        if hasattr(dut, name):
            getattr(dut, name).value = 0


# STAGING BUS
def stages(dut):
    return hasattr(dut, "st_valid_i")


def drive_stage(dut, values):
    """Drives st_valid_i and every staging field, given by port name without st_ and _i."""
    dut.st_valid_i.value = 1
    for name, _ in STAGE_FIELDS:
        getattr(dut, name).value = values[name[3:-2]]


def drive_random_stage(dut, rng):
    """Random values on the staging fields while nothing is staged."""
    dut.st_valid_i.value = 0
    for name, width in STAGE_FIELDS:
        getattr(dut, name).value = rng.getrandbits(width)


class Stager:
    """The issue unit's side of the staging bus: an instruction is staged at least one cycle
    before its dispatch, the next one is staged in its dispatch cycle, and now and then the
    same instruction is staged again, as after a stale decode."""

    def __init__(self, dut, rng, again_rate=0.05):
        self.dut = dut
        self.rng = rng
        self.again_rate = again_rate
        self.staged = None  # (key, fields) on the unit's staging registers
        self.ready = False  # staged before this cycle, so it can dispatch now

    def cycle(self):
        """Called once per cycle before any staging: the staged instruction becomes dispatchable."""
        self.ready = self.staged is not None
        drive_random_stage(self.dut, self.rng)

    def can_dispatch(self, key):
        return self.ready and self.staged[0] == key

    def stage(self, key, fields):
        drive_stage(self.dut, fields)
        self.staged = (key, fields)

    def maybe_again(self):
        if self.staged is not None and self.rng.random() < self.again_rate:
            drive_stage(self.dut, self.staged[1])
            self.ready = False

    def dispatched(self):
        self.staged = None
        self.ready = False


def zero_rewind(dut):
    for name in REWIND_INPUTS:
        getattr(dut, name).value = 0


async def reset(dut, idle):
    """Starts the 10 ns clock and holds reset for three cycles, with idle() driving the inputs.
    Returns the checker failures counted so far, the base of later counts."""
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    idle()
    zero_war(dut)
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    return checker_failures(dut)


def checker_failures(dut):
    """Failed properties of the unit's bound checker, its shared protocol checks included."""
    checker = next(getattr(dut, name) for name in ("u_alu_chk", "u_mul_chk", "u_rdp_chk") if hasattr(dut, name))
    return int(checker.failures.value)


# GRANT
def read_request(dut):
    """The request presented this cycle, with its operand slots split out."""
    rd_en = int(dut.gr_rd_en_o.value)
    addr = int(dut.gr_rd_addr_o.value)
    chk = int(dut.gr_rd_chk_o.value)
    return Request(
        [(rd_en >> s) & 1 for s in range(SLOTS)], [(addr >> (EGA_BITS * s)) & EGA_MASK for s in range(SLOTS)],
        [(chk >> s) & 1 for s in range(SLOTS)], int(dut.gr_wr_en_o.value), int(dut.gr_wr_addr_o.value),
        int(dut.gr_rob_o.value), int(dut.gr_prod_o.value))


class Reservations:
    """Granted writes by write-back cycle. The arbiter holds a read of an element group that a
    granted write will still change."""

    def __init__(self):
        self.by_cycle = {}  # write-back cycle -> (EG address, owner)

    def reserve(self, cycle, addr, owner=None):
        self.by_cycle[cycle] = (addr, owner)

    def get(self, cycle):
        return self.by_cycle.get(cycle)

    def take(self, cycle):
        return self.by_cycle.pop(cycle, None)

    def owners(self):
        return [owner for _, owner in self.by_cycle.values()]

    def blocks(self, addrs, now):
        later = {addr for cycle, (addr, _) in self.by_cycle.items() if cycle > now}
        return any(addr in later for addr in addrs)

    def drop_before(self, now):
        """Forgets the writes whose write-back cycle is over."""
        self.by_cycle = {c: r for c, r in self.by_cycle.items() if c > now}

    def drop_after(self, now):
        """Forgets the writes still ahead, as a flush does."""
        self.by_cycle = {c: r for c, r in self.by_cycle.items() if c <= now}


# OPERANDS
def drive_operands(dut, slots):
    word = 0
    for index, value in enumerate(slots):
        word |= value << (EG_BITS * index)
    dut.ex_opd_i.value = word


# KILL AND SQUASH
def rewind_choice(rng, planned, kill_rate, squash_rate, forced=False):
    """Kill with its squash (True), squash alone (False) or neither (None) for this cycle.
    The random draw is made every cycle, so a plan does not shift the stimulus."""
    roll = rng.random()
    if planned or forced or roll < kill_rate:
        return True
    if roll < kill_rate + squash_rate:
        return False
    return None


def drive_rewind(dut, kill):
    dut.rp_kill_i.value = int(kill)
    dut.rp_squash_i.value = 1


def stop_point(dut):
    return int(dut.stop_valid_o.value), int(dut.stop_rob_o.value), int(dut.stop_vstart_o.value)


# WAR GATE
PUB_END = 32  # published position once the last micro-op has been granted


class Reader:
    """Another aligned unit that holds an older reader (ROB index rob) of the unit's
    destination, as its ex_pub_* outputs show it. In mode "pos" it publishes rob with a
    position that starts at start and rises by one every step cycles. In mode "other" it
    publishes another instruction until cpl_at, where it reports the completion of rob. In
    mode "done" it publishes another instruction and, from done_at, rob as its finished
    older context."""

    def __init__(self, dut, unit, rob, mode="pos", start=0, step=2, cpl_at=None, done_at=None):
        self.dut = dut
        self.unit = unit
        self.rob = rob
        self.mode = mode
        self.start = start
        self.step = step
        self.cpl_at = cpl_at
        self.done_at = done_at
        self.begin = None
        self.completed = False
        self.shown = {}  # cycle -> (valid, rob, pos, done valid, done rob)

    def drive(self, cycle):
        """Drives this cycle's published position and completions of the other units."""
        if self.begin is None:
            self.begin = cycle
        other = (self.rob + 5) % 8
        if self.mode == "pos":
            pos = min(PUB_END, self.start + (cycle - self.begin) // self.step)
            shown = (1, self.rob, pos, 0, 0)
        elif self.mode == "done":
            done = self.done_at is not None and cycle >= self.done_at
            shown = (1, other, 3, int(done), self.rob if done else other)
        else:
            shown = (1, other, 0, 0, 0)
        if self.completed:
            shown = (0, 0, 0, 0, 0)
        self.shown[cycle] = shown
        valid, rob, pos, done_valid, done_rob = shown
        self.dut.ex_pub_valid_i.value = valid << self.unit
        self.dut.ex_pub_rob_i.value = rob << (3 * self.unit)
        self.dut.ex_pub_pos_i.value = pos << (6 * self.unit)
        self.dut.ex_pub_done_valid_i.value = done_valid << self.unit
        self.dut.ex_pub_done_rob_i.value = done_rob << (3 * self.unit)
        cpl = self.cpl_at is not None and cycle == self.cpl_at
        self.dut.cpl_valid_i.value = int(cpl) << self.unit
        self.dut.cpl_rob_i.value = (self.rob if cpl else 0) << (3 * self.unit)
        if cpl:
            self.completed = True

    def passes(self, cycle, index):
        """The record passes a write of relative EG index in this cycle, by the rule of the
        WAR gate: a completion seen in an earlier cycle clears it."""
        if self.cpl_at is not None and cycle > self.cpl_at:
            return True
        valid, rob, pos, done_valid, done_rob = self.shown[cycle]
        return bool((valid and rob == self.rob and pos > index) or (done_valid and done_rob == self.rob))

    def record(self):
        """ds_war_valid and ds_war_rob for the writer's dispatch."""
        return 1 << self.unit, self.rob << (3 * self.unit)
