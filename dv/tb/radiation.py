import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model.rvv_model import (ACCUMULATE, COMPARES, NARROWING, REDUCTIONS, WIDE_SOURCE, WIDENING,
                             decode)
from tb.flip_record import record_flips
from tb.runner import Harness, MismatchError
from tb.streams import CSR_VSTART, Op, csr_write, reduction, set_vtype
from tb.vrf_access import (EG_BYTES, EGS_PER_REG, LANES, REGS, VLENB, WORD_BYTES, VrfAccess,
                           eg_address, encode, is_codeword)

WORD_BITS = 39
DATA_BITS = 32
CHECK_BIT_POSITIONS = tuple(range(DATA_BITS, WORD_BITS))
WORDS = REGS * EGS_PER_REG

CAUSE_VRF = 24
CAUSE_CONTROL = 25

SB_COPIES = 3
ENTRY_BITS = 9
ENTRY_PARITY = 8  # after four 2-bit pending-write counts

ALIGNED_UNITS = ("alu0", "alu1", "mul")
RECORD_CONTEXTS = 2          # WAR records: two contexts of three records each
RECORD_BITS = 3              # ROB index of a record

RESTORE_LIMIT = 64           # cycles allowed for the undo-log restore after a trap response
MID_CYCLE_DELAYS = (100, 1200)  # ps after a rising edge, before the falling edge at 1250 ps


def report_target(name, value, limit):
    print(f"TARGET {name}={value} limit={limit}", flush=True)
    assert value <= limit, f"{name} is {value} cycles, over the limit of {limit}"


def bit_mask(bits):
    mask = 0
    for bit in bits:
        mask ^= 1 << bit
    return mask


def tval_of(address, lane):
    return (address << 5) | lane


def tval_word(tval):
    """(address, lane) named by a cause 24 tval, or None when bits outside 11:5 and 1:0 are set."""
    if tval & ~((0x7F << 5) | 3):
        return None
    return (tval >> 5) & 0x7F, tval & 3


def word_location(address, lane):
    reg, eg = divmod(address, EGS_PER_REG)
    return reg, eg * EG_BYTES + lane * WORD_BYTES


def model_word(model, lane, address):
    reg, offset = word_location(address, lane)
    return int.from_bytes(model.vregs[reg][offset:offset + WORD_BYTES], "little")


# MODEL STATE

@dataclass
class ModelState:
    vregs: list
    vl: int
    vtype: int
    vstart: int
    vxrm: int
    vxsat: int


def snapshot(model):
    return ModelState([bytes(r) for r in model.vregs], model.vl, model.vtype, model.vstart,
                      model.vxrm, model.vxsat)


def restore(model, state):
    for reg in range(REGS):
        model.vregs[reg][:] = state.vregs[reg]
    model.vl, model.vtype, model.vstart = state.vl, state.vtype, state.vstart
    model.vxrm, model.vxsat = state.vxrm, state.vxsat


def is_arithmetic(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.kind == "arith"


def is_memory(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.kind in ("load", "store")


def is_reduction(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.name in REDUCTIONS


def apply_partial(model, before, op, vstart):
    """Puts the model in the state of a trap at op: older instructions done, op's elements below
    vstart written, vtype and vl as before op, and vstart set.

    Running the instruction with vl lowered to vstart writes exactly the body elements below it
    and accumulates exactly their saturation, because the model leaves tail elements alone.
    """
    restore(model, before)
    # a load below vstart reads the same memory again; a store writes the same bytes again
    if ((is_arithmetic(op.insn) or is_memory(op.insn)) and vstart > before.vstart
            and before.vtype >> 31 == 0):
        model.vl = vstart
        model.execute(op.insn, op.rs1, op.rs2)
        model.vl = before.vl
    model.vstart = vstart


# OPERANDS OF AN INSTRUCTION

@dataclass
class Group:
    role: str
    base: int
    regs: int
    eew: int                 # 1 for a mask

    def addresses(self):
        return [eg_address(self.base + r, eg) for r in range(self.regs) for eg in range(EGS_PER_REG)]

    def first_element(self, address, lane):
        """Lowest element of this group held in the word, or None when the word is outside it."""
        if not 4 * self.base <= address < 4 * (self.base + self.regs):
            return None
        byte = (address - 4 * self.base) * EG_BYTES + lane * WORD_BYTES
        return byte * 8 // self.eew


def operand_groups(insn, sew, lmul):
    """Register groups an arithmetic instruction reads, its destination included as old value."""
    d = decode(insn)
    if d is not None and d.kind in ("load", "store"):
        # loads and stores: the data group (read by a store as its source, by a load's write port as
        # the old destination), the index group and the mask
        data_eew = sew if d.name == "indexed" else d.eew
        groups = [Group("vs3" if d.kind == "store" else "vd", d.vd,
                        max(1, lmul * data_eew // sew), data_eew)]
        if d.name == "indexed":
            groups.append(Group("vs2", d.rs2, max(1, lmul * d.eew // sew), d.eew))
        if d.vm == 0:
            groups.append(Group("v0", 0, 1, 1))
        return [g for g in groups if g.base + g.regs <= REGS]
    if d is None or d.kind != "arith":
        return []
    name = d.name
    masked = d.vm == 0
    groups = []
    if name in REDUCTIONS:
        wide = name in ("vwredsum", "vwredsumu")
        groups += [Group("vs2", d.rs2, lmul, sew), Group("vs1", d.rs1, 1, 2 * sew if wide else sew),
                   Group("vd", d.vd, 1, 2 * sew if wide else sew)]
    elif name == "vmv.x.s":
        groups.append(Group("vs2", d.rs2, 1, sew))
    elif name == "vmv.s.x":
        groups.append(Group("vd", d.vd, 1, sew))
    else:
        widen = name in WIDENING or name in WIDE_SOURCE
        vs2_eew = 2 * sew if (name in NARROWING or name in WIDE_SOURCE) else sew
        if name != "vmv.v":
            groups.append(Group("vs2", d.rs2, max(1, lmul * vs2_eew // sew), vs2_eew))
        if d.form == "vv":
            groups.append(Group("vs1", d.rs1, lmul, sew))
        if name in COMPARES:
            groups.append(Group("vd", d.vd, 1, 1))
        else:
            dest_eew = 2 * sew if widen else sew
            groups.append(Group("vd", d.vd, max(1, lmul * dest_eew // sew), dest_eew))
    if masked or name == "vmerge":
        groups.append(Group("v0", 0, 1, 1))
    return [g for g in groups if g.base + g.regs <= REGS]


def sew_lmul(vtype):
    return 8 << ((vtype >> 3) & 7), 1 << (vtype & 7)


# UPSETS IN THE REGISTER FILE AND THE SCOREBOARD

@dataclass
class Upset:
    lane: int
    address: int
    mask: int
    raw_before: int
    raw_after: int
    cycle: int

    @property
    def double(self):
        return bin(self.mask).count("1") == 2

    def __str__(self):
        bits = [b for b in range(WORD_BITS) if (self.mask >> b) & 1]
        reg, offset = word_location(self.address, self.lane)
        return (f"v{reg} EG {self.address % EGS_PER_REG} lane {self.lane} (address {self.address}) "
                f"bits {bits} in cycle {self.cycle}")


class Radiation:
    """Deposits upsets through the test-access names and keeps the register-file words that hold one."""

    def __init__(self, dut, env, vrf):
        self.dut = dut
        self.env = env
        self.vrf = vrf
        self.open = {}               # (lane, address) -> Upset still in the array
        self.history = []
        self.resolved = []
        self._copies = None

    def clear(self):
        self.open.clear()

    # register-file words

    def raw(self, lane, address):
        value = self.vrf.word_handle(lane, address).value
        if not value.is_resolvable:
            raise MismatchError(f"register-file word lane {lane} address {address} is {value}")
        return int(value)

    def deposit(self, lane, address, raw):
        self.vrf.write_word(lane, address, raw & ((1 << WORD_BITS) - 1))

    def flip_word(self, lane, address, bits):
        if (lane, address) in self.open:
            raise ValueError(f"lane {lane} address {address} already holds an upset")
        before = self.raw(lane, address)
        mask = bit_mask(bits)
        self.deposit(lane, address, before ^ mask)
        upset = Upset(lane, address, mask, before, before ^ mask, self.env.cycle)
        self.open[(lane, address)] = upset
        self.history.append(upset)
        return upset

    def refresh(self):
        """Drops the words that hold a codeword again (corrected, scrubbed or overwritten)."""
        for key, upset in list(self.open.items()):
            if is_codeword(self.raw(*key)):
                del self.open[key]
                self.resolved.append(upset)

    def lookup(self, lane, address, raw):
        """The upset behind a word that is no codeword. A word that was overwritten and then brought
        back by the undo log holds its upset again, so the history is searched too and the upset is
        opened again."""
        upset = self.open.get((lane, address))
        if upset is not None and upset.raw_after == raw:
            return upset
        for earlier in reversed(self.history):
            if (earlier.lane, earlier.address, earlier.raw_after) == (lane, address, raw):
                self.open[(lane, address)] = earlier
                return earlier
        return upset

    def repair(self, lane, address, data):
        self.deposit(lane, address, encode(data))
        self.open.pop((lane, address), None)

    def state_differences(self, model, limit=8):
        """Words that differ from the model; a word may still hold exactly a deposited upset."""
        lines = []
        for address in range(WORDS):
            for lane in range(LANES):
                raw = self.raw(lane, address)
                want = model_word(model, lane, address)
                reg, offset = word_location(address, lane)
                where = f"v{reg} EG {address % EGS_PER_REG} lane {lane}"
                if is_codeword(raw):
                    if raw & 0xFFFFFFFF != want:
                        lines.append(f"{where}: expected {want:#010x} seen {raw & 0xFFFFFFFF:#010x}")
                    continue
                upset = self.lookup(lane, address, raw)
                if upset is None:
                    lines.append(f"{where}: {raw:#012x} is no codeword and no upset was deposited there")
                elif raw != upset.raw_after:
                    lines.append(f"{where}: {raw:#012x} is no codeword and differs from the deposited "
                                 f"{upset.raw_after:#012x}")
                elif raw ^ upset.mask != encode(want):
                    lines.append(f"{where}: holds the upset {upset} over {(raw ^ upset.mask) & 0xFFFFFFFF:#010x}, "
                                 f"the model holds {want:#010x}")
                if len(lines) >= limit:
                    return lines
        return lines

    # scoreboard copies

    def copy_handle(self, copy):
        if self._copies is None:
            self._copies = []
            for c in range(SB_COPIES):
                scope = self.vrf._child(self.dut.u_sb, "g_copy", c)
                self._copies.append(scope.u_copy.entry_q)
        return self._copies[copy]

    def copies(self):
        values = []
        for c in range(SB_COPIES):
            value = self.copy_handle(c).value
            if not value.is_resolvable:
                raise MismatchError(f"scoreboard copy {c} is {value}")
            values.append(int(value))
        return values

    @staticmethod
    def entry(value, reg):
        return (value >> (ENTRY_BITS * reg)) & ((1 << ENTRY_BITS) - 1)

    def voted_entry(self, reg):
        a, b, c = (self.entry(v, reg) for v in self.copies())
        return (a & b) | (a & c) | (b & c)

    def flip_copies(self, reg, flips):
        """flips: (copy, bit within the entry) pairs, deposited together. The copies are repaired
        at the next edge. A vote changed by flips in two copies can pass a read or a count of 3
        until the cause 25 trap, so the checkers are told of it until then. A second call in one time
        step reads the copies from before the first, which is then lost and fails the repair check."""
        values = self.copies()
        before = list(values)
        voted = self.voted_entry(reg)
        for copy, bit in flips:
            values[copy] ^= 1 << (ENTRY_BITS * reg + bit)
        checker = self.dut.u_sb.u_sb_chk
        a, b, c = (self.entry(v, reg) for v in values)
        if (a & b) | (a & c) | (b & c) != voted:
            checker.count_upset.value = 1
            self.dut.u_top_chk.sb_double_upset.value = 1
        for copy in {copy for copy, _ in flips}:
            record_flips(checker.u_copies, copy, values[copy] ^ before[copy])
            self.copy_handle(copy).value = values[copy]
        return values


# PROBES

class Probes:
    """Samples the detection probes at every edge; a missing probe is reported when it is needed."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.handles = {}
        for name in ("err_valid_o", "rp_squash_o"):
            try:
                self.handles[name] = getattr(dut.u_vrf, name)
            except AttributeError:
                self.handles[name] = None
        self.clear()
        env.edge_hooks.append(self._sample)

    def clear(self):
        self.err_rises = []
        self.squash_cycles = []
        self.trap_offers = []
        self._err_before = 0
        self._trap_before = 0

    def need(self, name):
        if self.handles[name] is None:
            raise MismatchError(f"probe u_vrf.{name} is not in the design, so this check cannot run")

    def _sample(self, cycle):
        err = self.handles["err_valid_o"]
        if err is not None:
            value = int(err.value) if err.value.is_resolvable else 1
            if value and not self._err_before:
                self.err_rises.append(cycle)
            self._err_before = value
        squash = self.handles["rp_squash_o"]
        if squash is not None and squash.value.is_resolvable and int(squash.value):
            self.squash_cycles.append(cycle)
        dut = self.dut
        trap = int(dut.resp_valid_o.value) and int(dut.resp_trap_o.value)
        if trap and not self._trap_before:
            self.trap_offers.append(cycle)
        self._trap_before = trap

    def detection_before(self, cycle):
        """Cycle of the detection behind the latest err_valid_o rise at or before the cycle."""
        rises = [c for c in self.err_rises if c <= cycle]
        return rises[-1] - 1 if rises else None

    def offer_of(self, taken_cycle):
        offers = [c for c in self.trap_offers if c <= taken_cycle]
        return offers[-1] if offers else taken_cycle


# INJECTION

class Injector:
    """Deposits upsets at falling edges, on a trigger, away from the edges at which flops load."""

    def __init__(self, harness):
        self.harness = harness
        self.dut = harness.dut
        self.env = harness.env
        self.actions = []
        self.sources = []
        self.checks = []
        self.log = []
        cocotb.start_soon(self._run())

    def clear(self):
        self.actions.clear()
        self.sources.clear()
        self.checks.clear()

    def at(self, trigger, action, label):
        self.actions.append((trigger, action, label))

    @property
    def idle(self):
        return not self.actions

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            if self.env.in_reset:
                continue
            checks, self.checks = self.checks, []
            for check in checks:
                check()
            for entry in list(self.actions):
                trigger, action, label = entry
                if trigger():
                    self.actions.remove(entry)
                    action()
                    self.log.append((self.env.cycle, label))
            for source in list(self.sources):
                source()

    # triggers

    def at_cycle(self, cycle):
        return lambda: self.env.cycle >= cycle

    def after_accept(self, pending, offset):
        return lambda: pending.item.accept_cycle >= 0 and self.env.cycle >= pending.item.accept_cycle + offset

    def on_write(self, address):
        """True in the cycle in which a write port writes the EG (seen before the edge that writes it)."""
        valid_handle, address_handle = self.dut.u_vrf.wp_valid_wb, self.dut.u_vrf.wp_addr_wb

        def trigger():
            valid = int(valid_handle.value)
            addresses = int(address_handle.value)
            return any((valid >> port) & 1 and (addresses >> (7 * port)) & 0x7F == address
                       for port in range(len(valid_handle.value)))
        return trigger

    def on_change(self, address):
        """True once a word of the EG differs from what it held at the first falling edge after the
        trigger was made. It reads only the register-file flops, which the netlist keeps, and fires
        half a cycle after the edge that wrote them. The first look waits for that falling edge,
        because a deposit on the netlist loads only at the next rising edge."""
        vrf = self.harness.vrf
        held = []

        def trigger():
            now = [vrf.word_handle(lane, address).value for lane in range(LANES)]
            if not held:
                held.extend(now)
                return False
            return now != held
        return trigger

    def on_return(self, address):
        """True once every word of the EG holds again what it held when the trigger was made, after
        the EG was rewritten (an undo-log write-back)."""
        vrf = self.harness.vrf
        held = [vrf.word_handle(lane, address).value for lane in range(LANES)]
        changed = []

        def trigger():
            now = [vrf.word_handle(lane, address).value for lane in range(LANES)]
            if now != held:
                changed.append(True)
                return False
            return bool(changed)
        return trigger


async def deposit_now(harness, action):
    """Runs a deposit at the next falling edge and lets it settle."""
    await FallingEdge(harness.dut.clk_i)
    result = action()
    await Timer(1, unit="ps")
    return result


# HARNESS WITH TRAP HANDLING

@dataclass
class TrapRecord:
    index: int
    text: str
    response: object
    before_vstart: int
    latency: int = None
    word: tuple = None


class RadiationHarness(Harness):
    """Harness that takes register-file and control-state traps, checks the precise state and
    restarts the way the scalar core's handler does."""

    def __init__(self, dut, seed=1, resp_ready_rate=1.0, **args):
        super().__init__(dut, seed=seed, resp_ready_rate=resp_ready_rate, **args)
        # an offer that waits while a trap is taken would have to be withdrawn, so the scalar core
        # here offers only in cycles in which the block is ready
        self.env.offer_only_when_ready = True
        self.radiation = Radiation(dut, self.env, self.vrf)
        self.probes = Probes(dut, self.env)
        self.injector = Injector(self)
        self.traps = []
        self.trap_pending = None
        self.allowed_causes = (CAUSE_VRF, CAUSE_CONTROL)
        self.index = None

    async def restart_from(self, contents):
        """Resets block and model and loads the same register contents into both."""
        self.injector.clear()
        await self.reset()
        self.radiation.clear()
        self.probes.clear()
        self.trap_pending = None
        for reg in range(REGS):
            self.model.vregs[reg][:] = contents[reg]
        self.vrf.poke_all(contents)

    def contents(self):
        return [bytes(r) for r in self.model.vregs]

    # issue with the model state kept per instruction

    def issue(self, insn, rs1=0, rs2=0, text=""):
        before = snapshot(self.model)
        pending = super().issue(insn, rs1, rs2, text)
        pending.before = before
        pending.op = Op(insn, rs1, rs2, text)
        pending.index = self.index
        return pending

    def _on_response(self, response):
        if not (response.trap and response.cause in (CAUSE_VRF, CAUSE_CONTROL)):
            super()._on_response(response)
            return
        if not self.expected:
            raise MismatchError(f"cycle {response.cycle}: trap {response} with nothing outstanding")
        pending = self.expected.popleft()
        pending.seen = response
        if response.tag != pending.tag:
            raise MismatchError(f"seed {self.seed} cycle {response.cycle}: trap {response} carries tag "
                                f"{response.tag}, but the oldest instruction without a response is "
                                f"#{pending.number} {pending.text} with tag {pending.tag}")
        if response.cause not in self.allowed_causes:
            raise MismatchError(f"seed {self.seed} cycle {response.cycle}: unexpected trap {response} at "
                                f"#{pending.number} {pending.text}, no such upset was deposited")
        if pending.expected.trap:
            raise MismatchError(f"seed {self.seed} cycle {response.cycle}: trap {response} taken at "
                                f"#{pending.number} {pending.text}, an illegal instruction, which is "
                                f"complete at dispatch and must answer with its own trap")
        self.trap_count += 1
        for younger in self.expected:
            younger.done.set()
        self.expected.clear()
        self.env.withdraw()
        self.trap_pending = pending
        pending.done.set()

    async def wait_issue_ready(self):
        # the undo log is written back after the trap response, and the port is not ready until then
        for _ in range(RESTORE_LIMIT):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.issue_ready_o.value):
                return
        raise MismatchError(f"issue_ready_o still low {RESTORE_LIMIT} cycles after a trap response")

    # running with traps

    async def run_restartable(self, ops, on_trap=None):
        """Runs ops; each register-file or control-state trap is checked and handled, and the
        trapping instruction and everything after it are sent again."""
        start = 0
        while True:
            self.trap_pending = None
            for index in range(start, len(ops)):
                self.index = index
                pending = self.issue_op(ops[index])
                if pending.expected.trap:
                    await pending.done.wait()
                if self.trap_pending is not None:
                    break
            self.index = None
            await self.drain()
            if self.trap_pending is None:
                return
            record = await self.take_trap()
            if on_trap is not None:
                on_trap(record)
            start = await self.handle_trap(record)

    async def take_trap(self):
        """Checks the trap response and the precise state; leaves the model in the trap state."""
        pending, response = self.trap_pending, self.trap_pending.seen
        self.trap_pending = None
        where = (f"seed {self.seed} cycle {response.cycle}: trap {response} at #{pending.number} "
                 f"{pending.text}, accepted in cycle {pending.item.accept_cycle}")
        if pending.index is None:
            raise MismatchError(f"{where}: the trap landed on a testbench check instruction")
        record = TrapRecord(pending.index, pending.text, response, pending.before.vstart)
        await self.wait_issue_ready()
        self.radiation.refresh()

        if response.cause == CAUSE_VRF:
            word = tval_word(response.data)
            if word is None:
                raise MismatchError(f"{where}: tval {response.data:#x} has bits outside 11:5 and 1:0")
            address, lane = word
            record.word = (lane, address)
            upset = self.radiation.lookup(lane, address, self.radiation.raw(lane, address))
            if upset is None or not upset.double:
                raise MismatchError(f"{where}: tval names lane {lane} address {address}, which holds "
                                    f"no uncorrectable upset (open: "
                                    f"{', '.join(str(u) for u in self.radiation.open.values()) or 'none'})")
            detection = self.probes.detection_before(response.cycle)
            if detection is None:
                self.probes.need("err_valid_o")
                raise MismatchError(f"{where}: u_vrf.err_valid_o never rose before the trap response")
            record.latency = self.probes.offer_of(response.cycle) - detection
        elif response.data != 0:
            raise MismatchError(f"{where}: cause 25 with tval {response.data:#x}, expected zero")

        before = pending.before
        vstart = response.vstart
        decoded = decode(pending.op.insn)
        if not (is_arithmetic(pending.op.insn) or is_memory(pending.op.insn)) or before.vstart >= before.vl:
            if vstart != before.vstart:
                raise MismatchError(f"{where}: the instruction writes nothing, so vstart must stay "
                                    f"{before.vstart}")
        elif decoded.name in REDUCTIONS:
            if vstart != 0:
                raise MismatchError(f"{where}: a reduction must report vstart 0")
        elif not before.vstart <= vstart < before.vl:
            raise MismatchError(f"{where}: vstart outside [{before.vstart}, {before.vl}), so the "
                                f"instruction had nothing left and should have completed")

        # the trapping instruction cannot have written an element that needs the bad word
        if record.word is not None:
            upset = self.radiation.open[record.word]
            if upset.cycle < pending.item.accept_cycle:
                sew, lmul = sew_lmul(before.vtype)
                for group in operand_groups(pending.op.insn, sew, lmul):
                    if group.role == "vd" and decoded.name not in ACCUMULATE:
                        continue
                    first = group.first_element(record.word[1], record.word[0])
                    if first is not None and vstart > first and decoded.name not in REDUCTIONS:
                        raise MismatchError(f"{where}: vstart {vstart} is past element {first}, which "
                                            f"reads the bad word as {group.role}")

        apply_partial(self.model, before, pending.op, vstart)
        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"{where}: register file at the trap differs from the model state after "
                                f"the older instructions and elements below vstart {vstart}:\n  "
                                + "\n  ".join(differences))
        await self.check_csrs()
        self.traps.append(record)
        self.log.info(f"{where}: precise state checked"
                      + (f", detection to response {record.latency} cycles" if record.latency is not None else ""))
        return record

    async def handle_trap(self, record):
        """Repairs the named word from the model, writes vstart back and returns the restart index."""
        if record.word is not None:
            lane, address = record.word
            self.radiation.repair(lane, address, model_word(self.model, lane, address))
        vstart = record.response.vstart
        self.issue_op(csr_write(CSR_VSTART, vstart))
        await self.drain()
        return record.index

    async def finish_radiation(self, require_clean=True):
        """Final register state and CSRs against the model."""
        await self.drain()
        self.radiation.refresh()
        if require_clean and self.radiation.open:
            raise MismatchError(f"seed {self.seed}: upsets still in the register file at the end: "
                                + "; ".join(str(u) for u in self.radiation.open.values()))
        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"seed {self.seed} cycle {self.env.cycle}: register file differs from the "
                                f"model at the end:\n  " + "\n  ".join(differences))
        await self.check_csrs()


# RANDOM UPSETS DURING A STREAM

class RandomUpsets:
    """Flips words that instructions in flight or queued will read, at random falling edges."""

    def __init__(self, harness, seed, rate=0.05, double_rate=0.15):
        self.harness = harness
        self.rng = random.Random(seed)
        self.rate = rate
        self.double_rate = double_rate
        self.singles = 0
        self.doubles = 0
        self.by_kind = {"data": 0, "check": 0, "mixed": 0}
        self.by_role = {}
        self.by_lane = [0] * LANES

    def __call__(self):
        harness = self.harness
        if self.rng.random() >= self.rate or harness.trap_pending is not None:
            return
        candidates = [p for p in harness.expected if getattr(p, "before", None) is not None
                      and is_arithmetic(p.op.insn)]
        if not candidates:
            return
        pending = self.rng.choice(candidates)
        sew, lmul = sew_lmul(pending.before.vtype)
        groups = operand_groups(pending.op.insn, sew, lmul)
        if not groups:
            return
        group = self.rng.choice(groups)
        address = self.rng.choice(group.addresses())
        lane = self.rng.randrange(LANES)
        radiation = harness.radiation
        radiation.refresh()
        if (lane, address) in radiation.open:
            return
        double = (self.rng.random() < self.double_rate
                  and not any(u.double for u in radiation.open.values()))
        kind = self.rng.choice(("data", "check", "mixed") if double else ("data", "check"))
        if kind == "data":
            bits = self.rng.sample(range(DATA_BITS), 2 if double else 1)
        elif kind == "check":
            bits = self.rng.sample(CHECK_BIT_POSITIONS, 2 if double else 1)
        else:
            bits = [self.rng.randrange(DATA_BITS), self.rng.choice(CHECK_BIT_POSITIONS)]
        radiation.flip_word(lane, address, bits)
        self.doubles += double
        self.singles += not double
        self.by_kind[kind] += 1
        self.by_role[group.role] = self.by_role.get(group.role, 0) + 1
        self.by_lane[lane] += 1


class MidCycleFlips:
    """Flips one bit of one copy between a rising edge and the falling edge after it, at a drawn rate,
    some flips followed by a second one in the very next cycle. Just after each flip the flipped bit
    must be the only difference between the copies, and just after the next rising edge the copies
    must agree. A subclass names the targets and makes the flips."""

    def __init__(self, harness, seed, rate, second_rate=0.3):
        self.harness = harness
        self.rng = random.Random(seed)
        self.rate = rate
        self.second_rate = second_rate
        self.flips = 0
        self.on_live = 0
        self.seconds = {"same": 0, "other": 0}
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        await self.task

    def fail(self, text):
        raise MismatchError(f"seed {self.harness.seed}: {text}")

    def check_counts(self, least, live_text):
        """At least least flips, half of them live, and a second flip of each kind."""
        self.harness.log.info(f"seed {self.harness.seed}: {self.flips} mid-cycle flips, {self.on_live} "
                              f"{live_text}, second flips {self.seconds}")
        assert self.flips >= least, f"only {self.flips} flips deposited"
        assert self.on_live >= self.flips // 2, f"only {self.on_live} flips {live_text}"
        assert min(self.seconds.values()) >= 1, f"second flips {self.seconds}"

    async def flip(self, target, delay, second):
        copy, mask, what = self.deposit(target)
        what += f", {delay} ps after the edge of cycle {self.harness.env.cycle}"
        if second:
            what += " (second in a row)"
        self.flips += 1

        # the copies agreed since the edge
        await Timer(1, unit="ps")
        values = self.copies()
        if any(values[copy] ^ values[other] != mask for other in range(SB_COPIES) if other != copy):
            self.fail(f"after the flip of {what} the copies differ in other bits than the flipped one")
        return what

    async def _run(self):
        clock = self.harness.dut.clk_i
        last, lead = None, False
        while self.running or last is not None:
            await RisingEdge(clock)
            await Timer(1, unit="ps")
            if last is not None:
                self.check_repaired(last[1])
            previous, second = last, lead
            last, lead = None, False
            if not self.running or self.harness.env.in_reset:
                continue
            if not second and self.rng.random() >= self.rate:
                continue
            delay = self.rng.randint(*MID_CYCLE_DELAYS)
            await Timer(delay - 1, unit="ps")
            live = self.live()
            if second:
                same = self.rng.random() < 0.5
                target = previous[0] if same else self.rng.choice(self.others(previous[0], live))
                self.seconds["same" if same else "other"] += 1
            elif not live:
                continue
            else:
                target = self.first(live)
                lead = self.rng.random() < self.second_rate
            self.on_live += target in live
            last = (target, await self.flip(target, delay, second))


class RandomCopyFlips:
    """Flips one bit of one scoreboard copy at random falling edges and checks the repair one cycle later."""

    def __init__(self, harness, seed, rate=0.2):
        self.harness = harness
        self.rng = random.Random(seed)
        self.rate = rate
        self.flips = 0

    def __call__(self):
        if self.rng.random() >= self.rate:
            return
        radiation = self.harness.radiation
        reg = self.rng.randrange(REGS)
        copy = self.rng.randrange(SB_COPIES)
        bit = self.rng.randrange(ENTRY_BITS)
        radiation.flip_copies(reg, [(copy, bit)])
        self.flips += 1
        cycle = self.harness.env.cycle

        def agree():
            values = radiation.copies()
            if not values[0] == values[1] == values[2]:
                differing = [r for r in range(REGS)
                             if len({radiation.entry(v, r) for v in values}) > 1]
                raise MismatchError(f"seed {self.harness.seed}: scoreboard copies still differ on "
                                    f"registers {differing} one cycle after a flip of copy {copy} bit "
                                    f"{bit} of v{reg} in cycle {cycle}")
        self.harness.injector.checks.append(agree)


class WarRecords:
    """Deposits into one copy of an aligned unit's WAR records. Record (context, unit) has its valid
    bit at 3 * context + unit and its ROB index at 3 * (3 * context + unit)."""

    def __init__(self, dut, unit):
        if unit == "mul":
            scope = dut.u_mul
        else:
            scope = VrfAccess._child(dut, "g_alu", ALIGNED_UNITS.index(unit)).u_alu
        war = scope.u_seq.u_context.u_war
        self.copies = [VrfAccess._child(war, "g_copy", c) for c in range(SB_COPIES)]
        self.checker = war.u_war_chk

    def values(self):
        return [(int(c.rec_valid_q.value), int(c.rec_rob_q.value)) for c in self.copies]

    def voted(self):
        (va, ra), (vb, rb), (vc, rc) = self.values()
        return (va & vb) | (va & vc) | (vb & vc), (ra & rb) | (ra & rc) | (rb & rc)

    def live(self):
        valid, _ = self.voted()
        return [k for k in range(RECORD_CONTEXTS * len(ALIGNED_UNITS)) if (valid >> k) & 1]

    def flip(self, copy, record, bit):
        """bit None flips the valid bit, otherwise that bit of the recorded ROB index."""
        handle = self.copies[copy]
        valid_bits = len(handle.rec_valid_q)
        if bit is None:
            handle.rec_valid_q.value = int(handle.rec_valid_q.value) ^ (1 << record)
            record_flips(self.checker.u_copies, copy, 1 << record)
        else:
            position = RECORD_BITS * record + bit
            handle.rec_rob_q.value = int(handle.rec_rob_q.value) ^ (1 << position)
            record_flips(self.checker.u_copies, copy, 1 << (valid_bits + position))

    def agree(self):
        values = self.values()
        return values[0] == values[1] == values[2]


class RandomWarFlips:
    """Flips one bit of one copy of an aligned unit's WAR records at random falling edges and checks
    the repair one cycle later."""

    def __init__(self, harness, seed, rate=0.1):
        self.harness = harness
        self.rng = random.Random(seed)
        self.rate = rate
        self.units = [WarRecords(harness.dut, unit) for unit in ALIGNED_UNITS]
        self.flips = 0
        self.live = 0

    def __call__(self):
        if self.rng.random() >= self.rate:
            return
        unit = self.rng.randrange(len(ALIGNED_UNITS))
        records = self.units[unit]
        record = self.rng.randrange(RECORD_CONTEXTS * len(ALIGNED_UNITS))
        copy, bit = self.rng.randrange(SB_COPIES), self.rng.choice([None] + list(range(RECORD_BITS)))
        self.live += record in records.live()
        records.flip(copy, record, bit)
        self.flips += 1
        cycle = self.harness.env.cycle

        def agree():
            if not records.agree():
                raise MismatchError(f"seed {self.harness.seed}: WAR record copies of {ALIGNED_UNITS[unit]} "
                                    f"still differ one cycle after a flip of copy {copy} record {record} "
                                    f"in cycle {cycle}")
        self.harness.injector.checks.append(agree)


# SWEEP

def sweep_ops():
    """Reads every element group of the register file, so that no upset stays unread."""
    ops = [set_vtype(32, 8)]
    for base in (0, 8, 16, 24):
        ops.append(reduction("vredsum", base, base, base))
    return ops


def register_contents(rng, fill=None):
    """Random register contents; fill(reg) may give a register's bytes instead."""
    contents = []
    for reg in range(REGS):
        chosen = fill(reg) if fill is not None else None
        contents.append(bytes(chosen) if chosen is not None else bytes(rng.getrandbits(8) for _ in range(VLENB)))
    return contents

