"""Commit unit: in-order responses, saturation and trap discards against a Python reorder buffer."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DEPTH = 8
UNITS = 5
UNIT_RDP = 3  # returns a scalar (vmv.x.s)
UNIT_NONE = 7  # complete at allocation
IDX_BITS = 3
XLEN = 32
WATCHDOG = 2000  # cycles without a response while one is owed


def rng_for(name):
    return random.Random(f"{name}:{os.environ.get('RGV_SEED', '1')}")


class Entry:
    def __init__(self, seq, index, tag, unit, done, trap, cause, data, vstart):
        self.seq = seq
        self.index = index
        self.tag = tag
        self.unit = unit
        self.done = done
        self.trap = trap
        self.cause = cause if trap else 0
        self.data = data if done else 0
        self.vstart = vstart if trap else 0
        self.sat = False
        self.completed = done  # a completion was driven (takes effect at the edge)


class Rob:
    """Reorder buffer model: program order, head and tail indices, discards on a trap."""

    def __init__(self):
        self.entries = []
        self.head = 0
        self.tail = 0

    def full(self):
        return len(self.entries) == DEPTH

    def by_index(self, index):
        for e in self.entries:
            if e.index == index:
                return e
        return None

    def offered(self):
        if self.entries and self.entries[0].done:
            return self.entries[0]
        return None


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.rob = Rob()
        self.seq = 0
        self.responses = []
        self.discarded = []
        self.sat_commits = 0
        self.traps = 0
        self.stalled_offers = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.idle()
        dut.resp_ready_i.value = 0
        for name in ("rd_err_single_i", "rd_err_double_i", "rd_guard_fail_i", "sb_fault_i"):
            getattr(dut, name).value = 0
        dut.rd_err_addr_i.value = 0
        dut.rd_err_lane_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.resp_valid_o.value == 0 and dut.busy_o.value == 0
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle(self):
        """Drives every request port inactive, with random values in the idle fields."""
        dut, rng = self.dut, self.rng
        dut.alloc_valid_i.value = 0
        dut.alloc_tag_i.value = rng.randrange(8)
        dut.alloc_unit_i.value = rng.randrange(8)
        dut.alloc_done_i.value = rng.randrange(2)
        dut.alloc_trap_i.value = rng.randrange(2)
        dut.alloc_cause_i.value = rng.randrange(32)
        dut.alloc_data_i.value = rng.getrandbits(XLEN)
        dut.alloc_vstart_i.value = rng.randrange(512)
        dut.cpl_valid_i.value = 0
        dut.cpl_rob_i.value = rng.getrandbits(UNITS * IDX_BITS)
        dut.cpl_data_i.value = rng.getrandbits(UNITS * XLEN)
        dut.sat_valid_i.value = 0
        dut.sat_rob_i.value = rng.getrandbits(UNITS * IDX_BITS)

    # STIMULUS FOR ONE CYCLE
    def drive(self, alloc_rate, cpl_rate, sat_rate, ready_rate, trap_rate):
        dut, rng, rob = self.dut, self.rng, self.rob
        self.idle()
        new = None
        if not rob.full() and rng.random() < alloc_rate:
            unit = rng.choice([0, 1, 2, 3, 4, UNIT_NONE, UNIT_NONE])
            done = unit == UNIT_NONE
            trap = done and rng.random() < trap_rate
            cause, data, vstart = rng.randrange(1, 32), rng.getrandbits(XLEN), rng.randrange(512)
            new = Entry(self.seq, rob.tail, self.seq % 8, unit, done, trap, cause, data, vstart)
            self.seq += 1
            dut.alloc_valid_i.value = 1
            dut.alloc_tag_i.value = new.tag
            dut.alloc_unit_i.value = unit
            dut.alloc_done_i.value = int(done)
            dut.alloc_trap_i.value = int(trap)
            dut.alloc_cause_i.value = cause
            dut.alloc_data_i.value = data
            dut.alloc_vstart_i.value = vstart

        # completions, out of order, at most one per unit
        completions = []
        cpl_valid, cpl_rob, cpl_data = 0, rng.getrandbits(UNITS * IDX_BITS), rng.getrandbits(UNITS * XLEN)
        for unit in range(UNITS):
            waiting = [e for e in rob.entries if e.unit == unit and not e.completed]
            if waiting and rng.random() < cpl_rate:
                e = rng.choice(waiting)
                value = rng.getrandbits(XLEN)
                cpl_valid |= 1 << unit
                cpl_rob = (cpl_rob & ~(7 << (unit * IDX_BITS))) | (e.index << (unit * IDX_BITS))
                mask = ((1 << XLEN) - 1) << (unit * XLEN)
                cpl_data = (cpl_data & ~mask) | (value << (unit * XLEN))
                completions.append((e, value if unit == UNIT_RDP else 0))
                e.completed = True
        dut.cpl_valid_i.value = cpl_valid
        dut.cpl_rob_i.value = cpl_rob
        dut.cpl_data_i.value = cpl_data
        self.cpl_driven = [cpl_valid, cpl_rob]

        # saturation reports come before or with the completion
        sats = []
        sat_valid, sat_rob = 0, rng.getrandbits(UNITS * IDX_BITS)
        for unit in range(UNITS):
            open_entries = [e for e in rob.entries if e.unit == unit and not e.done]
            if open_entries and rng.random() < sat_rate:
                e = rng.choice(open_entries)
                sat_valid |= 1 << unit
                sat_rob = (sat_rob & ~(7 << (unit * IDX_BITS))) | (e.index << (unit * IDX_BITS))
                sats.append(e)
        dut.sat_valid_i.value = sat_valid
        dut.sat_rob_i.value = sat_rob
        self.sat_driven = [sat_valid, sat_rob]

        dut.resp_ready_i.value = int(rng.random() < ready_rate)
        return new, completions, sats

    # CHECKS IN THE SAME CYCLE
    def check(self, cycle):
        dut, rob = self.dut, self.rob
        where = f"cycle {cycle}"
        assert dut.rob_empty_o.value == int(not rob.entries), f"{where}: rob_empty_o"
        assert dut.busy_o.value == int(bool(rob.entries)), f"{where}: busy_o"
        assert dut.rob_full_o.value == int(rob.full()), f"{where}: rob_full_o"
        assert dut.rob_head_o.value.to_unsigned() == rob.head, f"{where}: rob_head_o"
        assert dut.rob_tail_o.value.to_unsigned() == rob.tail, f"{where}: rob_tail_o"
        assert dut.gnt_hold_o.value == 0, f"{where}: gnt_hold_o"
        head = rob.offered()
        assert dut.resp_valid_o.value == int(head is not None), f"{where}: resp_valid_o"
        fire = head is not None and dut.resp_ready_i.value == 1
        assert dut.cmt_valid_o.value == int(fire), f"{where}: cmt_valid_o"
        assert dut.cmt_trap_o.value == int(fire and head.trap), f"{where}: cmt_trap_o"
        if head is not None:
            got = (
                dut.resp_tag_o.value.to_unsigned(),
                int(dut.resp_trap_o.value),
                dut.resp_data_o.value.to_unsigned(),
                dut.resp_cause_o.value.to_unsigned(),
                dut.resp_vstart_o.value.to_unsigned(),
            )
            want = (head.tag, int(head.trap), head.data, head.cause, head.vstart)
            assert got == want, f"{where}: response of entry {head.seq} is {got}, expected {want}"
        if fire:
            assert dut.cmt_vxsat_o.value == int(head.sat), f"{where}: cmt_vxsat_o of entry {head.seq}"
            if head.trap:
                assert dut.cmt_trap_vstart_o.value.to_unsigned() == head.vstart, f"{where}: cmt_trap_vstart_o"
        return head if fire else None

    # MODEL UPDATE AT THE EDGE
    def edge(self, committed, new, completions, sats):
        rob = self.rob
        for e in sats:
            e.sat = True
        for e, data in completions:
            e.done = True
            e.data = data
        if new is not None:
            rob.entries.append(new)
            rob.tail = (rob.tail + 1) % DEPTH
        if committed is not None:
            assert rob.entries[0] is committed
            rob.entries.pop(0)
            rob.head = (rob.head + 1) % DEPTH
            self.responses.append(committed.seq)
            self.sat_commits += committed.sat
            if committed.trap:
                self.traps += 1
                self.discarded.extend(e.seq for e in rob.entries)
                rob.entries.clear()
                rob.tail = rob.head

    async def run(self, cycles, **rates):
        dut = self.dut
        owed = 0
        for cycle in range(cycles):
            await FallingEdge(dut.clk_i)
            new, completions, sats = self.drive(**rates)
            await ReadOnly()
            committed = self.check(cycle)
            if self.rob.offered() is not None and committed is None:
                self.stalled_offers += 1
            owed = 0 if committed is not None or not self.rob.entries else owed + 1
            assert owed < WATCHDOG, "no response for too long"
            await RisingEdge(dut.clk_i)
            self.edge(committed, new, completions, sats)

    async def drain(self):
        """Stops allocation and completes everything until the buffer is empty."""
        for _ in range(WATCHDOG):
            if not self.rob.entries:
                break
            await self.run(1, alloc_rate=0, cpl_rate=0.6, sat_rate=0.1, ready_rate=0.7, trap_rate=0)
        assert not self.rob.entries, "reorder buffer did not drain"
        await FallingEdge(self.dut.clk_i)
        self.idle()
        await ReadOnly()
        self.check("after drain")

    def account(self):
        """Every allocated instruction got exactly one response or was discarded by a trap."""
        assert self.responses == sorted(self.responses), "responses out of order"
        assert len(set(self.responses)) == len(self.responses), "an entry answered twice"
        answered, dropped = set(self.responses), set(self.discarded)
        assert not answered & dropped, "a discarded entry was answered"
        assert answered | dropped == set(range(self.seq)), "an entry got no response"


@cocotb.test()
async def test_in_order_random(dut):
    """Random allocation, out-of-order completion, saturation and response backpressure."""
    bench = Bench(dut, rng_for("order"))
    await bench.start()
    await bench.run(4000, alloc_rate=0.6, cpl_rate=0.35, sat_rate=0.15, ready_rate=0.6, trap_rate=0)
    await bench.drain()
    bench.account()
    dut._log.info(f"{len(bench.responses)} responses, {bench.sat_commits} with vxsat, {bench.stalled_offers} stalled offers")
    assert len(bench.responses) > 1500 and bench.sat_commits > 50 and bench.stalled_offers > 500


@cocotb.test()
async def test_full_buffer(dut):
    """The buffer fills under a stalled response port and empties again."""
    bench = Bench(dut, rng_for("full"))
    await bench.start()
    full_cycles = 0
    for _ in range(30):
        await bench.run(60, alloc_rate=0.9, cpl_rate=0.5, sat_rate=0.1, ready_rate=0.0, trap_rate=0)
        full_cycles += bench.rob.full()
        await bench.run(60, alloc_rate=0.2, cpl_rate=0.5, sat_rate=0.1, ready_rate=0.9, trap_rate=0)
    await bench.drain()
    bench.account()
    assert full_cycles > 20, "the buffer never filled"


@cocotb.test()
async def test_traps(dut):
    """A trap response discards every younger entry, which then gets no response."""
    bench = Bench(dut, rng_for("traps"))
    await bench.start()
    await bench.run(4000, alloc_rate=0.6, cpl_rate=0.35, sat_rate=0.15, ready_rate=0.6, trap_rate=0.15)
    await bench.drain()
    bench.account()
    dut._log.info(f"{bench.traps} traps, {len(bench.discarded)} entries discarded")
    assert bench.traps > 50 and len(bench.discarded) > 100


@cocotb.test()
async def test_foreign_completion_ignored(dut):
    """A completion or saturation report from a unit other than the entry's own leaves it alone."""
    bench = Bench(dut, rng_for("foreign"))
    await bench.start()
    rng = bench.rng
    checked = 0
    for cycle in range(300):
        await FallingEdge(dut.clk_i)
        new, completions, sats = bench.drive(alloc_rate=0.5, cpl_rate=0.3, sat_rate=0.0, ready_rate=0.7, trap_rate=0)
        busy_units = {e.unit for e, _ in completions} | {e.unit for e in sats}
        targets = [e for e in bench.rob.entries if not e.completed]
        free_units = [u for u in range(UNITS) if u not in busy_units]
        if targets and free_units:
            e = rng.choice(targets)
            others = [u for u in free_units if u != e.unit]
            if others:
                u = rng.choice(others)
                shift = u * IDX_BITS
                for driven, valid_port, rob_port in (
                    (bench.cpl_driven, dut.cpl_valid_i, dut.cpl_rob_i),
                    (bench.sat_driven, dut.sat_valid_i, dut.sat_rob_i),
                ):
                    valid_port.value = driven[0] | (1 << u)
                    rob_port.value = (driven[1] & ~(7 << shift)) | (e.index << shift)
                checked += 1
        await ReadOnly()
        committed = bench.check(cycle)
        await RisingEdge(dut.clk_i)
        bench.edge(committed, new, completions, sats)
    await bench.drain()
    bench.account()
    assert checked > 50
