"""Sweep of the issue unit's decisions against the reference model: every OP-V encoding,
load and store field, CSR access and vset form under a sweep of vector states.

RGV_SWEEP=full runs every case; otherwise a fixed, evenly spread subset runs, with every
state set-up kept."""

import os
import time
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import rvv_ref
import sweep_cases
from model.rvv_model import RvvModel

CONSTS = rvv_ref.read_defines()
FULL = os.environ.get("RGV_SWEEP", "ci") == "full"
ROB_DEPTH = 8
NU = 5
UNIT_NONE = 7
GROUP_UNITS = {"alu": 0b00011, "mul": 0b00100, "rdp": 0b01000, "lsu": 0b10000}
GROUP_OF_UNIT = {0: "alu", 1: "alu", 2: "mul", 3: "rdp", 4: "lsu"}
MAX_ERRORS = 40

CONSTANT_INPUTS = {"ex_busy_i": 0, "trap_hold_i": 0, "cmt_err_i": 0, "vrf_clear_busy_i": 0, "ex_idle_i": 0x1F,
                   "ex_pub_valid_i": 0, "ex_pub_rob_i": 0, "ex_pub_pos_i": 0, "ex_pub_done_valid_i": 0,
                   "ex_pub_done_rob_i": 0, "cmt_fault_held_i": 0}


class NullMemory:
    """Memory for the model's loads and stores: reads zero and forgets writes."""

    def read(self, address, count):
        return bytes(count)

    def write(self, address, data):
        pass


class Entry:
    def __init__(self, index, unit, trap, sat, vtype, vl, vstart):
        self.index = index
        self.unit = unit
        self.done = unit == UNIT_NONE
        self.trap = trap
        self.sat = sat
        self.vtype = vtype
        self.vl = vl
        self.vstart = vstart


class SweepBench:
    """Issue port driver with commit, unit and scoreboard stand-ins. Every unit takes an
    instruction at once and completes it in the next cycle, commit takes one entry per
    cycle, and an illegal instruction's trap flushes and restores like the commit unit.
    Each allocation is checked against the model, which runs the same instruction in the
    same order."""

    def __init__(self, dut):
        self.dut = dut
        self.model = RvvModel(mem=NullMemory())
        self.errors = []
        self.cycle = 0
        self.to_send = deque()
        self.offer = None
        self.accepted = deque()
        self.rob = deque()
        self.rob_tail = 0
        self.jobs = [deque() for _ in range(NU)]
        self.restore_left = 0
        self.requeue = False
        self.driven = {}
        self.stats = {"alloc": 0, "illegal": 0, "unit": 0, "cfg": 0, "flushed": 0,
                      "empty_body": 0}

    def error(self, item, text):
        if len(self.errors) < MAX_ERRORS:
            self.errors.append(f"cycle {self.cycle}: {item[3]} ({item[0]:#010x}): {text}")

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def reset(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        for name, value in CONSTANT_INPUTS.items():
            getattr(dut, name).value = value
        for name in ("issue_valid_i", "issue_insn_i", "issue_rs1_i", "issue_rs2_i", "issue_tag_i",
                     "rob_tail_i", "rob_full_i", "cpl_valid_i", "cpl_rob_i", "cmt_valid_i", "cmt_vxsat_i",
                     "cmt_trap_i", "cmt_trap_vstart_i", "cmt_trap_vtype_i", "cmt_trap_vl_i", "cmt_restore_i",
                     "flush_i"):
            self.drive(name, 0)
        self.drive("rob_empty_i", 1)
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # ONE CYCLE

    def drive_cycle(self):
        rob_full = len(self.rob) == ROB_DEPTH
        rob_empty = not self.rob

        # after a flush the scalar core sends the discarded instructions again, in order
        if self.requeue:
            self.requeue = False
            again = list(self.accepted) + ([self.offer] if self.offer is not None else [])
            self.stats["flushed"] += len(self.accepted)
            self.accepted.clear()
            self.offer = None
            self.to_send.extendleft(reversed(again))

        cmt_valid = cmt_vxsat = trap = 0
        head = self.rob[0] if self.rob else None
        if self.restore_left:
            self.restore_left -= 1
            restore = 1
        else:
            restore = 0
            if head is not None and head.done:
                if head.trap:
                    trap = restore = 1
                    self.drive("cmt_trap_vstart_i", head.vstart)
                    self.drive("cmt_trap_vtype_i", head.vtype)
                    self.drive("cmt_trap_vl_i", head.vl)
                    self.rob.clear()
                    self.restore_left = 1
                    self.requeue = True
                else:
                    cmt_valid = 1
                    cmt_vxsat = int(head.sat)
                    self.rob.popleft()

        cpl_valid = cpl_rob = 0
        for unit, jobs in enumerate(self.jobs):
            if jobs:
                entry = jobs.popleft()
                entry.done = True
                cpl_valid |= 1 << unit
                cpl_rob |= entry.index << (3 * unit)

        if self.offer is None and self.to_send:
            self.offer = self.to_send.popleft()
        if self.offer is not None:
            self.drive("issue_insn_i", self.offer[0])
            self.drive("issue_rs1_i", self.offer[1])
            self.drive("issue_rs2_i", self.offer[2])
        self.drive("issue_valid_i", int(self.offer is not None))
        self.drive("rob_tail_i", self.rob_tail)
        self.drive("rob_full_i", int(rob_full))
        self.drive("rob_empty_i", int(rob_empty))
        self.drive("cpl_valid_i", cpl_valid)
        self.drive("cpl_rob_i", cpl_rob)
        self.drive("cmt_valid_i", cmt_valid)
        self.drive("cmt_vxsat_i", cmt_vxsat)
        self.drive("cmt_trap_i", trap)
        self.drive("flush_i", trap)
        self.drive("cmt_restore_i", restore)

    def sample_cycle(self):
        dut = self.dut
        if int(dut.alloc_valid_o.value):
            if not self.accepted:
                self.errors.append(f"cycle {self.cycle}: allocation with nothing accepted")
            else:
                self.check_alloc(self.accepted.popleft())
        if self.offer is not None and int(dut.issue_ready_o.value):
            self.accepted.append(self.offer)
            self.offer = None

    # CHECK OF ONE ALLOCATION

    def check_alloc(self, item):
        dut = self.dut
        model = self.model
        insn, rs1, rs2, _ = item
        self.stats["alloc"] += 1
        group = model.classify(insn)
        before = (model.vstart, model.vl, model.vtype, model.vxsat)
        vtype_word = ((model.vtype >> 31) << 8) | (model.vtype & 0xFF)
        if group == "lsu":
            # indices read as zero, so no access of the sweep faults
            for register in model.vregs:
                register[:] = bytes(len(register))
        response = model.execute(insn, rs1, rs2)

        trap = int(dut.alloc_trap_o.value)
        done = int(dut.alloc_done_o.value)
        data = int(dut.alloc_data_o.value)
        ds_valid = int(dut.ds_valid_o.value)
        seen = {"trap": trap, "done": done, "ds_valid": ds_valid}

        def expect(name, got, want):
            if got != want:
                self.error(item, f"{name} {got:#x}, expected {want:#x} (seen {seen})")

        expect("alloc_vstart", int(dut.alloc_vstart_o.value), before[0])
        expect("alloc_vl", int(dut.alloc_vl_o.value), before[1])
        expect("alloc_vtype", int(dut.alloc_vtype_o.value), vtype_word)

        unit = UNIT_NONE
        sat = False
        if response.trap:
            if response.cause != 2:
                self.error(item, f"the model raised cause {response.cause}; the sweep allows no memory fault")
            self.stats["illegal"] += 1
            expect("alloc_trap", trap, 1)
            expect("alloc_cause", int(dut.alloc_cause_o.value), 2)
            expect("alloc_data", data, insn)
            expect("ds_valid", ds_valid, 0)
        elif group == "cfg":
            self.stats["cfg"] += 1
            expect("alloc_trap", trap, 0)
            expect("alloc_done", done, 1)
            expect("ds_valid", ds_valid, 0)
            expect("alloc_data", data, response.data & 0xFFFF_FFFF)
        else:
            self.stats["unit"] += 1
            expect("alloc_trap", trap, 0)
            expect("alloc_done", done, 0)
            if ds_valid == 0 or ds_valid & (ds_valid - 1) or not ds_valid & GROUP_UNITS[group]:
                self.error(item, f"ds_valid {ds_valid:#07b}, expected one unit of {group}")
            else:
                unit = ds_valid.bit_length() - 1
                expect("alloc_unit", int(dut.alloc_unit_o.value), unit)
                expect("ds_vl", int(dut.ds_vl_o.value), before[1])
                expect("ds_vstart", int(dut.ds_vstart_o.value), before[0])
                expect("ds_sew", int(dut.ds_sew_o.value), (before[2] >> 3) & 7)
                expect("ds_lmul", int(dut.ds_lmul_o.value), before[2] & 7)
                if before[1] == 0 or before[0] >= before[1]:
                    self.stats["empty_body"] += 1
                    expect("sb_ds_clr (no body element)", int(dut.sb_ds_clr_o.value), 0)
                    expect("sb_ds_regs (no body element)", int(dut.sb_ds_regs_o.value), 0)
            sat = model.vxsat == 1 and before[3] == 0

        entry = Entry(self.rob_tail, unit, bool(trap), sat, int(dut.alloc_vtype_o.value),
                      int(dut.alloc_vl_o.value), int(dut.alloc_vstart_o.value))
        if unit != UNIT_NONE:
            self.jobs[unit].append(entry)
        self.rob.append(entry)
        self.rob_tail = (self.rob_tail + 1) % ROB_DEPTH

    # RUN

    def idle(self):
        return not (self.to_send or self.offer is not None or self.accepted or self.rob
                    or any(self.jobs) or self.restore_left or self.requeue)

    async def run(self, items, watchdog):
        self.to_send.extend(items)
        limit = self.cycle + watchdog
        while not self.idle():
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.drive_cycle()
            await ReadOnly()
            self.sample_cycle()
            if self.cycle > limit:
                self.errors.append(f"cycle {self.cycle}: watchdog, {len(self.to_send)} instructions unsent")
                break
            if len(self.errors) >= MAX_ERRORS:
                break


@cocotb.test()
async def test_issue_sweep(dut):
    """Every section of the sweep in order, against one model."""
    bench = SweepBench(dut)
    await bench.reset()
    for name, cases, stride in sweep_cases.sections(FULL):
        chosen = sweep_cases.select(cases, stride)
        items = [item for case in chosen for item in case.items]
        start, cycles, before = time.time(), bench.cycle, dict(bench.stats)
        await bench.run(items, watchdog=12 * len(items) + 1000)
        counts = {key: bench.stats[key] - before[key] for key in bench.stats}
        dut._log.info(f"{name}: {len(chosen)} of {len(cases)} cases, {len(items)} instructions, "
                      f"{bench.cycle - cycles} cycles, {time.time() - start:.1f} s, {counts}")
        if bench.errors:
            break
    assert not bench.errors, "\n".join(bench.errors)
    # the sweep must reach every kind of decision
    for key in ("illegal", "unit", "cfg", "empty_body", "flushed"):
        assert bench.stats[key] > 0, f"no {key} case was reached: {bench.stats}"
