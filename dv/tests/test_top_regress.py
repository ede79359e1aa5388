import os
import random
import re
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from model.memory import SparseMemory
from model.rvv_model import (CAUSE_ILLEGAL, CAUSE_LOAD_FAULT, CAUSE_LOAD_MISALIGNED, CAUSE_STORE_FAULT,
                             CAUSE_STORE_MISALIGNED, REDUCTIONS, RvvModel, decode)
from tb.axi_mem import BEAT_BYTES, access_plan
from tb.radiation import (CAUSE_VRF, CHECK_BIT_POSITIONS, DATA_BITS, Group, RadiationHarness,
                          RandomCopyFlips, RandomWarFlips, TrapRecord, model_word, operand_groups, restore,
                          sew_lmul, sweep_ops, tval_word)
from tb.runner import Harness, MismatchError, seed_from_environment
from tb.streams import (CSR_VSTART, CSRRWI, Op, StreamGenerator, csr_insn, csr_write, memory_op,
                        set_vtype)
from tb.vrf_access import EG_BYTES, LANES, REGS

WINDOW = 0x0020_0000
WINDOW_BYTES = 0x1_0000
FIRST_SEED = int(os.environ.get("REGRESS_FIRST", 1))
SEEDS = int(os.environ.get("REGRESS_SEEDS", 30))
TRACE = os.environ.get("REGRESS_TRACE") == "1"          # log every instruction as it is sent
LENGTH = int(os.environ.get("REGRESS_LENGTH", 250))
DENSE_FIRST = int(os.environ.get("REGRESS_DENSE_FIRST", 101))
DENSE_SEEDS = int(os.environ.get("REGRESS_DENSE_SEEDS", 8))
ACCESS_FAULTS = (CAUSE_LOAD_FAULT, CAUSE_STORE_FAULT)
MISALIGNED = (CAUSE_LOAD_MISALIGNED, CAUSE_STORE_MISALIGNED)


def salted(seed):
    return seed + 1000 * (seed_from_environment() - 1)


def is_memory(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.group == "lsu"


def is_indexed(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.group == "lsu" and decoded.name == "indexed"


def is_writer(insn):
    decoded = decode(insn)
    return decoded is not None and decoded.kind in ("arith", "load", "store")


def memory_groups(insn, sew, lmul):
    """Register groups a load or store reads: data of a store, index, mask, old destination of a load."""
    d = decode(insn)
    if d is None or d.group != "lsu":
        return []
    groups = []
    if d.name == "indexed":
        data_eew, data_regs = sew, lmul
        groups.append(Group("vs2", d.rs2, max(1, d.eew * lmul // sew), d.eew))
    else:
        data_eew, data_regs = d.eew, max(1, d.eew * lmul // sew)
    groups.append(Group("vs3" if d.kind == "store" else "vd", d.vd, data_regs, data_eew))
    if d.vm == 0:
        groups.append(Group("v0", 0, 1, 1))
    return [g for g in groups if g.regs <= 8 and g.base % g.regs == 0 and g.base + g.regs <= REGS]


def reading_elements(decoded, group, first, rs1, vl):
    """Destination elements [low, high) that read the source elements held in one word from first on."""
    low, high = first, first + max(1, 32 // group.eew)
    if group.role == "vs2" and decoded.name in ("vslideup", "vslidedown"):
        offset = decoded.rs1 if decoded.form == "vi" else rs1 & 0xFFFF_FFFF
        if decoded.name == "vslideup":
            low, high = low + offset, high + offset
        else:
            low, high = max(0, low - offset), max(0, high - offset)
    return low, min(high, vl)


def blocks_access(pending, decoded, before, address, element):
    """The bad word's element group holds the store data, index or mask of an access at or below the
    element, so that access is never made and its fault never met (interface specification, Traps)."""
    if decoded is None or decoded.kind not in ("load", "store"):
        return False
    sew, lmul = sew_lmul(before.vtype)
    for group in memory_groups(pending.op.insn, sew, lmul):
        if group.role == "vd" or not 4 * group.base <= address < 4 * (group.base + group.regs):
            continue
        eg = address - 4 * group.base
        first = eg * EG_BYTES * 8 // group.eew
        reach = element
        if group.role == "vs3" and decoded.name == "unit":
            # a beat is sent only with every data group it touches
            width = group.eew // 8
            base = pending.op.rs1 & 0xFFFF_FFFF
            beat_end = (base + (element + 1) * width - 1) | (BEAT_BYTES - 1)
            reach = (beat_end - base) // width
        if max(first, before.vstart) <= reach:
            return True
    return False


def split_store(pending):
    """A unit-stride store whose elements can span two beats."""
    plan = getattr(pending, "plan", None)
    return plan is not None and plan.store and plan.mode == "unit" and pending.op.rs1 % plan.width != 0


def written_bytes(plan, below=None):
    """Byte address to the set of values the plan's store elements write there."""
    values = {}
    for element in plan.elements:
        if below is not None and element.index >= below:
            continue
        for k, address in enumerate(element.byte_addresses()):
            values.setdefault(address, set()).add(element.data[k])
    return values


def conflicts(plan, below=None):
    """Bytes that two elements of one store write with different values, in an order left free."""
    return {address: values for address, values in written_bytes(plan, below).items() if len(values) > 1}


class JournalMemory(SparseMemory):
    """The model's memory, with an undo journal so that a trap can take back younger stores."""

    def __init__(self):
        super().__init__()
        self.journal = []

    def write(self, addr, data):
        self.journal.append((addr, self.read(addr, len(data))))
        super().write(addr, data)

    def mark(self):
        return len(self.journal)

    def undo_to(self, mark):
        while len(self.journal) > mark:
            address, old = self.journal.pop()
            SparseMemory.write(self, address, old)

    def forget(self):
        self.journal.clear()

    def put(self, address, data):
        SparseMemory.write(self, address, data)


# UPSETS ON EVERY KIND OF OPERAND

class OperandUpsets:
    """Flips a word that an instruction in flight or queued reads, arithmetic or memory, at random edges."""

    def __init__(self, harness, seed, rate, double_rate, memory_operands=True, split_stores=True):
        self.harness = harness
        self.memory_operands = memory_operands
        self.split_stores = split_stores
        self.rng = random.Random(seed)
        self.rate = rate
        self.double_rate = double_rate
        self.singles = 0
        self.doubles = 0
        self.by_role = {}

    def __call__(self):
        harness, rng = self.harness, self.rng
        if rng.random() >= self.rate or harness.trap_pending is not None or harness.env.in_reset:
            return
        memory_in_flight = [p for p in harness.expected if is_memory(p.op.insn)]
        if not self.memory_operands and any(is_indexed(p.op.insn) for p in memory_in_flight):
            return
        candidates = [p for p in harness.expected
                      if getattr(p, "before", None) is not None and p.index is not None
                      and is_writer(p.op.insn) and (self.memory_operands or not is_memory(p.op.insn))]
        if not candidates:
            return
        pending = rng.choice(candidates)
        sew, lmul = sew_lmul(pending.before.vtype)
        groups = operand_groups(pending.op.insn, sew, lmul) + memory_groups(pending.op.insn, sew, lmul)
        if not groups:
            return
        group = rng.choice(groups)
        address = rng.choice(group.addresses())
        lane = rng.randrange(LANES)
        radiation = harness.radiation
        radiation.refresh()
        if (lane, address) in radiation.open:
            return
        double = rng.random() < self.double_rate and not any(u.double for u in radiation.open.values())
        if double and not self.split_stores and any(split_store(p) for p in harness.expected):
            double = False
        if double and not self.memory_operands and memory_in_flight:
            double = False
        kind = rng.choice(("data", "check", "mixed") if double else ("data", "check"))
        if kind == "data":
            bits = rng.sample(range(DATA_BITS), 2 if double else 1)
        elif kind == "check":
            bits = rng.sample(CHECK_BIT_POSITIONS, 2 if double else 1)
        else:
            bits = [rng.randrange(DATA_BITS), rng.choice(CHECK_BIT_POSITIONS)]
        radiation.flip_word(lane, address, bits)
        self.doubles += double
        self.singles += not double
        self.by_role[group.role] = self.by_role.get(group.role, 0) + 1


# HARNESS

class RegressHarness(RadiationHarness):
    """Scalar-core model for the random regression: it takes every kind of trap, checks the state
    the specification gives for it and restarts the way a handler does."""

    def __init__(self, dut, seed, rng):
        super().__init__(dut, seed=seed, resp_ready_rate=rng.choice((1.0, 0.8, 0.5, 0.3)),
                         model=RvvModel(mem=JournalMemory()))
        self.env.offer_only_when_ready = rng.random() < 0.5
        self.allowed_causes = (CAUSE_VRF,)
        self.rng = rng
        self.loose = {}
        self.unit_faults = True
        self.split_faults = True
        self.memory_upsets = True
        self.signature = None
        self.recent = deque(maxlen=40)
        self.counts = {"access fault": 0, "misaligned": 0, "illegal": 0, "upset trap": 0, "resets": 0,
                       "faults placed": 0, "conflicting stores": 0, "scrubbed": 0}

    @property
    def memory(self):
        return self.model.mem

    def report_on_failure(self):
        """Wraps the clocked checks so that a failure in any of them also prints the recent history."""
        self.axi.monitor.trace = deque(maxlen=40)

        def wrap(check):
            def wrapped(*args):
                try:
                    return check(*args)
                except AssertionError as failure:
                    self.dump()
                    self.judge_failure(failure)
                    raise
            return wrapped
        self.env.edge_hooks[:] = [wrap(hook) for hook in self.env.edge_hooks]
        self.env.on_response = wrap(self.env.on_response)

    def judge_failure(self, failure):
        """A known-failure case must fail with its own message; another one is turned into an error."""
        if self.signature is not None and not re.search(self.signature, str(failure)):
            raise RuntimeError(f"seed {self.seed} was expected to fail on '{self.signature}' and failed "
                               f"otherwise: {failure}") from failure

    def dump(self):
        lines = [f"seed {self.seed}: the last instructions sent, oldest first:"] + list(self.recent)
        lines.append("the last upsets deposited:")
        lines += [str(upset) for upset in self.radiation.history[-8:]]
        lines.append(f"replays (rp_squash_o) in cycles {self.probes.squash_cycles[-8:]}")
        lines.append("the last AXI transfers, oldest first:")
        for cycle, channel, txn in self.axi.monitor.trace:
            lines.append(f"cycle {cycle} {channel}" + (f" {txn.describe()} resp {txn.resp}" if txn else ""))
        self.log.error("\n  ".join(lines))

    def issue(self, insn, rs1=0, rs2=0, text=""):
        plan = access_plan(self.model, insn, rs1, rs2, text)
        mark = self.memory.mark()
        state = (f"vtype {self.model.vtype:#x} vl {self.model.vl} vstart {self.model.vstart}"
                 + (f" faults {sorted(hex(a) for a in self.model.fault_addresses)}"
                    if self.model.fault_addresses and is_memory(insn) else ""))
        pending = super().issue(insn, rs1, rs2, text)
        pending.plan = plan
        pending.mark = mark
        line = f"cycle {self.env.cycle} #{pending.number} {pending.text} ({state}) -> {pending.expected}"
        self.recent.append(line)
        if TRACE:
            self.log.info(line)
        return pending

    def _on_response(self, response):
        if not (response.trap and response.cause == CAUSE_VRF):
            Harness._on_response(self, response)
            return
        if not self.expected:
            raise MismatchError(f"cycle {response.cycle}: trap {response} with nothing outstanding")
        pending = self.expected.popleft()
        pending.seen = response
        where = f"seed {self.seed} cycle {response.cycle}: trap {response} at #{pending.number} {pending.text}"
        if response.tag != pending.tag:
            raise MismatchError(f"{where}: tag {response.tag}, the oldest instruction carries {pending.tag}")
        if pending.expected.trap and pending.expected.cause == CAUSE_ILLEGAL:
            raise MismatchError(f"{where}: an illegal instruction must answer with its own trap")
        if not self.radiation.history:
            raise MismatchError(f"{where}: no upset was deposited")
        self.trap_count += 1
        for younger in self.expected:
            younger.done.set()
        self.expected.clear()
        self.env.withdraw()
        self.trap_pending = pending
        pending.done.set()

    # memory checks

    def check_memory(self, where, loose=None):
        allowed = dict(self.loose)
        for address, values in (loose or {}).items():
            allowed.setdefault(address, set()).update(values)
        self.axi.check(f"{where}", loose=allowed)
        # bytes whose value the block may choose are taken over by the model
        for address in allowed:
            self.memory.put(address, self.axi.system.read(address, 1))
        self.loose.clear()

    async def settle(self):
        """Waits until the block is idle; the journal is no longer needed then."""
        await self.drain()
        if self.trap_pending is None:
            self.memory.forget()

    # traps predicted by the model

    async def take_predicted_trap(self, pending):
        response = pending.seen
        where = (f"seed {self.seed} cycle {response.cycle}: trap cause {response.cause} at "
                 f"#{pending.number} {pending.text}")
        await self.settle()
        if self.trap_pending is not None:
            return
        self.radiation.refresh()
        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"{where}: register file differs from the model at the trap:\n  "
                                + "\n  ".join(differences))
        loose = {}
        plan = pending.plan
        if plan is not None and plan.store:
            loose = conflicts(plan, response.vstart)
            if response.cause == CAUSE_STORE_FAULT:
                # writes of later elements already on the bus may have been performed, and at an
                # unaligned base so may the bytes of the faulting element in the beat before
                split = plan.mode == "unit" and pending.op.rs1 % plan.width != 0
                for element in plan.elements:
                    if element.index > response.vstart or (split and element.index == response.vstart):
                        for k, address in enumerate(element.byte_addresses()):
                            loose.setdefault(address, set()).add(element.data[k])
        self.check_memory(where, loose)
        if response.cause in ACCESS_FAULTS:
            self.counts["access fault"] += 1
        elif response.cause in MISALIGNED:
            self.counts["misaligned"] += 1
        else:
            self.counts["illegal"] += 1
        if self.rng.random() < 0.3:
            await self.check_csrs()

    # traps of upsets, which the model cannot foresee

    async def take_upset_trap(self):
        pending, response = self.trap_pending, self.trap_pending.seen
        self.trap_pending = None
        where = (f"seed {self.seed} cycle {response.cycle}: trap {response} at #{pending.number} "
                 f"{pending.text}, accepted in cycle {pending.item.accept_cycle}")
        if pending.index is None:
            raise MismatchError(f"{where}: the trap landed on a testbench check instruction")
        record = TrapRecord(pending.index, pending.text, response, pending.before.vstart)
        await self.wait_issue_ready()
        self.radiation.refresh()

        word = tval_word(response.data)
        if word is None:
            raise MismatchError(f"{where}: tval {response.data:#x} has bits outside 11:5 and 1:0")
        address, lane = word
        record.word = (lane, address)
        upset = self.radiation.lookup(lane, address, self.radiation.raw(lane, address))
        if upset is None or not upset.double:
            raise MismatchError(f"{where}: tval names lane {lane} address {address}, which holds no "
                                f"uncorrectable upset")

        before = pending.before
        vstart = response.vstart
        decoded = decode(pending.op.insn)
        want = pending.expected
        if (want.trap and want.cause in MISALIGNED + ACCESS_FAULTS and want.vstart <= vstart
                and not blocks_access(pending, decoded, before, address, want.vstart)):
            raise MismatchError(f"{where}: the model takes cause {want.cause} at element {want.vstart} "
                                f"(tval {want.data:#010x}), which is not past the stop point, and an "
                                f"earlier memory fault wins over a register-file error")
        writes = (decoded is not None and decoded.kind in ("arith", "load", "store")
                  and before.vtype >> 31 == 0 and before.vstart < before.vl)
        if not writes:
            if vstart != before.vstart:
                raise MismatchError(f"{where}: the instruction writes nothing, so vstart must stay "
                                    f"{before.vstart}")
        elif decoded.name in REDUCTIONS:
            if vstart != 0:
                raise MismatchError(f"{where}: a reduction must report vstart 0")
        elif not before.vstart <= vstart < before.vl:
            raise MismatchError(f"{where}: vstart outside [{before.vstart}, {before.vl})")

        # no element that needs the bad word may have been written
        if upset.cycle < pending.item.accept_cycle and writes and decoded.name not in REDUCTIONS:
            sew, lmul = sew_lmul(before.vtype)
            groups = operand_groups(pending.op.insn, sew, lmul) + memory_groups(pending.op.insn, sew, lmul)
            for group in groups:
                if group.role == "vd" and decoded.name not in ("vmacc", "vnmsac"):
                    continue
                first = group.first_element(address, lane)
                if first is None:
                    continue
                low, high = reading_elements(decoded, group, first, pending.op.rs1, before.vl)
                needed = max(low, before.vstart)
                if needed < high and vstart > needed:
                    raise MismatchError(f"{where}: vstart {vstart} is past element {needed}, which reads "
                                        f"the bad word as {group.role}")

        # the model goes back to the state before the instruction and does its elements below vstart
        restore(self.model, before)
        self.memory.undo_to(pending.mark)
        loose = {}
        if writes and vstart > before.vstart and decoded.name not in REDUCTIONS:
            self.model.vl = vstart
            partial = self.model.execute(pending.op.insn, pending.op.rs1, pending.op.rs2)
            self.model.vl = before.vl
            if partial.trap:
                raise MismatchError(f"{where}: the elements below vstart {vstart} trap in the model "
                                    f"with {partial}")
            if pending.plan is not None and pending.plan.store:
                loose = conflicts(pending.plan, vstart)
        self.model.vstart = vstart
        if pending.plan is not None and pending.plan.store:
            split = split_store(pending)
            self.check_store_stop(where, pending.plan, vstart, split)
            if split:
                # at an unaligned base the bytes of the element at vstart in a beat already
                # sent may have been written with its own data
                for element in pending.plan.elements:
                    if element.index == vstart:
                        for k, address in enumerate(element.byte_addresses()):
                            loose.setdefault(address, set()).add(element.data[k])

        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"{where}: register file at the trap differs from the model state after "
                                f"the older instructions and elements below vstart {vstart}:\n  "
                                + "\n  ".join(differences))
        self.check_memory(where, loose)
        await self.check_csrs()
        self.traps.append(record)
        self.counts["upset trap"] += 1
        self.log.info(f"{where}: precise state checked")
        return record

    def check_store_stop(self, where, plan, vstart, split):
        """No byte of an element at or above vstart may have been written at a register-file trap,
        except, for a store at an unaligned base, bytes of the element at vstart with its own data."""
        below = written_bytes(plan, vstart)
        for element in plan.elements:
            if element.index < vstart:
                continue
            for k, address in enumerate(element.byte_addresses()):
                if address in below:
                    continue
                seen = self.axi.system.read(address, 1)[0]
                if split and element.index == vstart and seen == element.data[k]:
                    continue
                if seen != self.memory.read(address, 1)[0]:
                    kind = "its own data" if seen == element.data[k] else "a value that is not its data"
                    raise MismatchError(f"{where}: byte {address:#010x} of element {element.index}, at or "
                                        f"above vstart, was written with {seen:#04x}, {kind}")

    # reset

    async def reset_in_traffic(self, gen):
        """Resets with the traffic as it is, then offers a vset and a load for the first ready cycle."""
        monitor = self.axi.monitor
        self.log.info(f"seed {self.seed}: reset at cycle {self.env.cycle} with {len(self.expected)} "
                      f"instructions in flight, {len(monitor.reads)} reads and "
                      f"{monitor.aw_count - monitor.b_count} writes outstanding")
        await self.reset(wait_ready=False)
        self.counts["resets"] += 1
        self.radiation.clear()
        self.probes.clear()
        self.trap_pending = None
        self.loose.clear()
        self.memory.forget()
        self.model.fault_addresses.clear()

        ready = self.first_high("issue_ready_o")
        first_reads = self.first_high("m_axi_arvalid")

        vd = self.rng.randrange(1, 32)
        first = [set_vtype(8, 1), memory_op(False, "unit", 8, vd, WINDOW + self.rng.randrange(0, 0x1000))]
        self.index = None
        pendings = [self.issue_op(op) for op in first]
        await self.settle()
        if not ready or pendings[0].item.accept_cycle != ready[0]:
            raise MismatchError(f"seed {self.seed}: the first instruction after reset was accepted in cycle "
                                f"{pendings[0].item.accept_cycle}, issue_ready_o rose in "
                                f"{ready[0] if ready else 'no cycle'}")
        if not first_reads:
            raise MismatchError(f"seed {self.seed}: the load after reset sent no read")
        self.log.info(f"seed {self.seed}: first instruction accepted in cycle {ready[0]}, first read "
                      f"address in cycle {first_reads[0]}")
        self.radiation.refresh()
        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"seed {self.seed}: register file after reset and one load differs:\n  "
                                + "\n  ".join(differences))
        self.check_memory("after reset")
        self.randomize_vrf()
        restore_vtype = set_vtype(32, 1, avl=7) if gen.vill else set_vtype(gen.sew, gen.lmul, avl=gen.vl)
        if gen.vill:
            gen.vill, gen.sew, gen.lmul, gen.vl = False, 32, 1, 7
        return restore_vtype

    # access faults placed on the next load or store

    def place_fault(self, op):
        plan = access_plan(self.model, op.insn, op.rs1, op.rs2, op.text)
        if plan is None or not plan.elements:
            return
        decoded = decode(op.insn)
        if plan.mode == "unit" and not self.unit_faults:
            return
        if plan.mode == "unit" and op.rs1 % plan.width and not self.split_faults:
            return
        self.model.fault_addresses.clear()
        if plan.mode == "unit" and decoded.vm == 0 and self.rng.random() < 0.25:
            # an error on a beat whose bytes belong to no active element
            active = {address for element in plan.elements for address in element.byte_addresses()}
            low, high = plan.body
            inactive = [a for a in range(low, high) if a not in active]
            if inactive:
                self.model.fault_addresses.add(self.rng.choice(inactive))
                self.counts["faults placed"] += 1
            return
        element = self.rng.choice(plan.elements)
        self.model.fault_addresses.add(self.rng.choice(element.byte_addresses()))
        self.counts["faults placed"] += 1

    # the run

    async def run_regression(self, gen, length, resets, fault_rate, lookahead):
        ops = gen.stream(1)
        index = 0
        generated = 1
        swept = False
        while True:
            if self.trap_pending is not None:
                await self.drain()
                record = await self.take_upset_trap()
                lane, address = record.word
                self.radiation.repair(lane, address, model_word(self.model, lane, address))
                index = record.index
                ops.insert(index, csr_write(CSR_VSTART, record.response.vstart))
                continue

            if index >= len(ops):
                if generated < length:
                    chunk = gen.chunk()
                    generated += len(chunk)
                    ops.extend(chunk)
                elif not swept:
                    # a trap taken while settling puts its restart at the end, so the sweep waits
                    await self.settle()
                    if self.trap_pending is not None:
                        continue
                    swept = True
                    self.injector.sources.clear()
                    self.model.fault_addresses.clear()
                    ops.extend(sweep_ops())
                else:
                    await self.settle()
                    if self.trap_pending is None:
                        return
                    continue

            if resets and index >= resets[0]:
                resets.pop(0)
                await self.wait_for_traffic()
                restore_vtype = await self.reset_in_traffic(gen)
                del ops[index:]
                ops.append(restore_vtype)
                continue

            op = ops[index]
            if is_memory(op.insn) and not self.memory_upsets and self.upsets_in_the_way(op):
                await self.settle()
                if self.trap_pending is not None:
                    continue
                self.scrub_open_upsets()
            if is_memory(op.insn) and not swept:
                unaligned = (decode(op.insn).name == "unit" and op.rs1 % 4 and self.model.fault_addresses
                             and not self.split_faults)
                if self.rng.random() < fault_rate or unaligned:
                    await self.settle()
                    if self.trap_pending is not None:
                        continue
                    self.check_memory(f"before #{self.issued}")
                    self.model.fault_addresses.clear()
                    if not unaligned:
                        self.place_fault(op)

            while len(self.expected) >= lookahead and self.trap_pending is None:
                await RisingEdge(self.dut.clk_i)
            if self.trap_pending is not None:
                continue

            self.index = index
            pending = self.issue_op(op)
            self.index = None
            plan = pending.plan
            conflicting = plan is not None and plan.store and conflicts(plan)
            if not (pending.expected.trap or conflicting):
                index += 1
                continue

            await pending.done.wait()
            if pending.seen is None or (pending.seen.trap and pending.seen.cause == CAUSE_VRF):
                continue
            if pending.seen.trap:
                await self.take_predicted_trap(pending)
                if self.trap_pending is not None:
                    continue
                cause = pending.seen.cause
                if cause in ACCESS_FAULTS:
                    # the handler clears the error and returns to the instruction, which resumes at vstart
                    self.model.fault_addresses.clear()
                    continue
                if cause in MISALIGNED:
                    # the handler skips the access
                    ops.insert(index + 1, Op(csr_insn(CSRRWI, 0, CSR_VSTART, 0), text="csrwi vstart, 0"))
                index += 1
                continue

            # a store whose elements overlap with different data leaves a value of the block's choice
            self.counts["conflicting stores"] += 1
            await self.settle()
            if self.trap_pending is not None:
                continue
            self.loose.update(conflicts(plan))
            self.check_memory(f"after #{pending.number} {pending.text}")
            index += 1

    def upsets_in_the_way(self, op):
        self.radiation.refresh()
        if is_indexed(op.insn):
            return bool(self.radiation.open)
        return any(upset.double for upset in self.radiation.open.values())

    def scrub_open_upsets(self):
        """Rewrites every word that holds an upset with its model value; the block must be idle."""
        for (lane, address) in list(self.radiation.open):
            self.radiation.repair(lane, address, model_word(self.model, lane, address))
        self.counts["scrubbed"] += 1

    async def wait_for_traffic(self, limit=200):
        monitor = self.axi.monitor
        delay = self.rng.randrange(0, 40)
        for cycle in range(limit):
            if cycle >= delay and (monitor.reads or monitor.aw_count > monitor.b_count):
                return
            if cycle >= delay and self.rng.random() < 0.02:
                return
            await RisingEdge(self.dut.clk_i)

    async def finish_regression(self):
        await self.settle()
        self.radiation.refresh()
        if self.radiation.open:
            raise MismatchError(f"seed {self.seed}: upsets still in the register file at the end: "
                                + "; ".join(str(u) for u in self.radiation.open.values()))
        differences = self.radiation.state_differences(self.model)
        if differences:
            raise MismatchError(f"seed {self.seed} cycle {self.env.cycle}: register file differs from the "
                                f"model at the end:\n  " + "\n  ".join(differences))
        self.check_memory("end of run")
        await self.check_csrs()


# TEST

async def regression(dut, seed, unit_faults=True, split_faults=True, memory_operands=True, split_stores=True,
                     signature=None, dense=False):
    rng = random.Random(f"regress {seed}")
    harness = RegressHarness(dut, seed, rng)
    harness.signature = signature
    harness.unit_faults = unit_faults
    harness.split_faults = split_faults
    harness.memory_upsets = memory_operands
    await harness.start()
    max_latency = rng.choice((0, 3, 10, 30))
    pause_rate = rng.choice((0.0, 0.2, 0.5))
    harness.axi.set_traffic(max_latency, pause_rate)
    harness.axi.preload(WINDOW, rng.randbytes(WINDOW_BYTES))
    harness.memory.forget()

    upsets = OperandUpsets(harness, seed, rate=rng.choice((0.0, 0.01, 0.03)), double_rate=0.2,
                           memory_operands=memory_operands, split_stores=split_stores)
    flips = RandomCopyFlips(harness, seed + 1, rate=rng.choice((0.0, 0.05, 0.2)))
    # drawn on a generator of its own, so that the streams of earlier seeds stay as they were
    war_flips = RandomWarFlips(harness, seed + 2, rate=0.05)
    harness.injector.sources += [upsets, flips, war_flips]
    harness.report_on_failure()
    resets = sorted(rng.sample(range(20, 200), rng.choice((0, 1, 1, 2))))
    fault_rate = rng.choice((0.0, 0.1, 0.25))
    lookahead = rng.choice((2, 4, 8, 16))
    gen = StreamGenerator(seed, illegal_rate=0.02, wild_rate=0.02, mixed=True,
                          memory=(WINDOW, WINDOW_BYTES), memory_rate=rng.choice((0.2, 0.35, 0.5)),
                          dense=dense)
    harness.log.info(f"seed {seed}: {'dependency-dense stream, ' if dense else ''}resp_ready_i rate "
                     f"{harness.env.resp_ready_rate}, offers only when "
                     f"ready {harness.env.offer_only_when_ready}, AXI latency up to {max_latency}, pause "
                     f"rate {pause_rate}, upset rate {upsets.rate}, copy flip rate {flips.rate}, resets "
                     f"before {resets}, fault rate {fault_rate}, lookahead {lookahead}")
    try:
        await harness.run_regression(gen, LENGTH, resets, fault_rate, lookahead)
        await harness.finish_regression()
    except AssertionError as failure:
        harness.dump()
        harness.judge_failure(failure)
        raise
    harness.log.info(f"seed {seed}: {harness.issued} instructions, {harness.env.cycle} cycles, "
                     f"{upsets.singles} single and {upsets.doubles} double upsets {upsets.by_role}, "
                     f"{flips.flips} copy flips, {war_flips.flips} WAR record flips ({war_flips.live} on "
                     f"live records), {harness.counts}")


# kinds of stimulus; the default seeds leave out those that meet a known design fault, and
# REGRESS_ENABLE turns them on
KINDS = ("unit_faults", "split_faults", "memory_operands", "split_stores")
DEFAULT = KINDS
ENABLED = DEFAULT + tuple(name for name in os.environ.get("REGRESS_ENABLE", "").split(",") if name)


@cocotb.test()
@cocotb.parametrize(seed=tuple(range(FIRST_SEED, FIRST_SEED + SEEDS)))
async def random_regression(dut, seed):
    await regression(dut, salted(seed), **{name: name in ENABLED for name in KINDS})


# streams that keep returning to a few register groups, with every other stimulus as above
@cocotb.test()
@cocotb.parametrize(seed=tuple(range(DENSE_FIRST, DENSE_FIRST + DENSE_SEEDS)))
async def dense_regression(dut, seed):
    await regression(dut, salted(seed), dense=True, **{name: name in ENABLED for name in KINDS})


# KNOWN FAILURES
# Seeds that fail on a design fault of the known-issues list, each with the stimulus that meets it.
# Names are kept to ten characters, so that they appear in the results file.
# The case passes only when the run fails with the fault's own message, so a fix or another fault
# fails it.

MEMORY_UPSETS = ("memory_operands", "split_stores")
FULL_MIX = ("unit_faults", "memory_operands", "split_stores")
KNOWN_FAILURES = {
    # a load whose last write-back is suppressed for an uncorrectable old word still completes
    "suppressed": (4, MEMORY_UPSETS, r"at #\d+ vmsle\.vi v0, .*register file at the trap differs"),
    # a read offered before the trap response of its own load is accepted after the response
    "late_read": (2, MEMORY_UPSETS, r"read addr 0x0020a300 size 4 belongs to no load in flight"),
    # a store that has sent every write when a register-file error is found traps with vstart equal to vl
    "vstart_vl": (9, FULL_MIX, r"vstart 64 at #\d+ vse16\.v .*vstart outside \[0, 64\)"),
    # a register-file trap stops an unaligned store with part of the element at vstart written
    "split_stop": (15, FULL_MIX,
                   r"vstart 239 at #\d+ vse16\.v .*element 239, at or above vstart, was written"),
    # a data error of a store wins over an access fault on an earlier beat, whose retry is lost
    "retry_lost": (19, FULL_MIX + ("split_faults",),
                   r"vstart 56 at #\d+ vse8\.v .*element 72, at or above vstart, was written"),
    # a strided load restarted after an access fault leaves elements below the next fault unwritten
    "unwritten": (16, MEMORY_UPSETS,
                  r"trap cause 5 at #\d+ vlse32.*register file differs from the model at the trap"),
}


@cocotb.test()
@cocotb.parametrize(case=tuple(KNOWN_FAILURES))
async def known_failure(dut, case):
    seed, enabled, signature = KNOWN_FAILURES[case]
    dut._log.info(f"known failure {case}: seed {seed} with {', '.join(enabled)}")
    await regression(dut, seed, signature=signature, **{name: name in enabled for name in KINDS})
