"""Commit unit: in-order responses, saturation and illegal-instruction traps against a Python
reorder buffer, cycle by cycle."""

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
OLD_BITS = 156
WATCHDOG = 2000  # cycles without a response while one is owed


def rng_for(name):
    return random.Random(f"{name}:{os.environ.get('RGV_SEED', '1')}")


def quiet_radiation(dut, rng):
    """Every radiation and trap-control input inactive, with random values in the idle fields."""
    dut.err_valid_i.value = 0
    dut.err_tval_i.value = rng.getrandbits(XLEN)
    dut.sb_fault_i.value = 0
    dut.vrf_idle_i.value = 1
    dut.stop_valid_i.value = 0
    dut.stop_rob_i.value = rng.getrandbits(UNITS * IDX_BITS)
    dut.stop_vstart_i.value = rng.getrandbits(UNITS * 9)
    dut.wr_valid_i.value = 0
    dut.wr_addr_i.value = rng.getrandbits(14)
    dut.wr_rob_i.value = rng.getrandbits(6)
    dut.wr_old_i.value = rng.getrandbits(2 * OLD_BITS)
    dut.cpl_trap_i.value = 0
    dut.cpl_cause_i.value = rng.randrange(32)
    dut.cpl_vstart_i.value = rng.randrange(512)


class Entry:
    def __init__(self, seq, index, tag, unit, done, trap, cause, data, vstart, vtype=0, vl=0):
        self.seq = seq
        self.index = index
        self.tag = tag
        self.unit = unit
        self.done = done
        self.trap = trap
        self.cause = cause if trap else 0
        self.data = data if done else 0
        self.vstart = vstart if trap else 0
        self.vtype = vtype
        self.vl = vl
        self.sat = False
        self.completed = done  # a completion was driven (takes effect at the edge)


class Rob:
    """Reorder buffer model: program order, head and tail indices, and the trap state.

    A head that carries a trap is taken first: in the next cycle the flush and the CSR
    restore pulse, younger entries are gone and the trap response is offered. The issue
    port stays closed (cmt_restore_o) until the response is taken and the undo log,
    empty here, has been written back two cycles after the pulse."""

    def __init__(self):
        self.entries = []
        self.head = 0
        self.tail = 0
        self.taken = False
        self.undo = False
        self.started = False
        self.busy = False
        self.pulse = None  # entry whose flush pulses this cycle

    def full(self):
        return len(self.entries) == DEPTH

    def restore(self):
        return self.taken or self.undo

    def offered(self):
        if self.entries and self.entries[0].done and (not self.entries[0].trap or self.taken):
            return self.entries[0]
        return None

    def take_now(self):
        return bool(not self.taken and not self.undo and self.entries and self.entries[0].done
                    and self.entries[0].trap)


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
        dut.alloc_vtype_i.value = rng.getrandbits(9)
        dut.alloc_vl_i.value = rng.randrange(1024)
        dut.cpl_valid_i.value = 0
        dut.cpl_rob_i.value = rng.getrandbits(UNITS * IDX_BITS)
        dut.cpl_data_i.value = rng.getrandbits(UNITS * XLEN)
        dut.sat_valid_i.value = 0
        dut.sat_rob_i.value = rng.getrandbits(UNITS * IDX_BITS)
        quiet_radiation(dut, rng)

    # STIMULUS FOR ONE CYCLE
    def drive(self, alloc_rate, cpl_rate, sat_rate, ready_rate, trap_rate):
        dut, rng, rob = self.dut, self.rng, self.rob
        self.idle()
        new = None
        # the issue unit allocates nothing while a trap closes the port
        if not rob.full() and not rob.restore() and rng.random() < alloc_rate:
            unit = rng.choice([0, 1, 2, 3, 4, UNIT_NONE, UNIT_NONE])
            done = unit == UNIT_NONE
            trap = done and rng.random() < trap_rate
            cause, data, vstart = rng.randrange(1, 32), rng.getrandbits(XLEN), rng.randrange(512)
            vtype, vl = rng.getrandbits(9), rng.randrange(1024)
            new = Entry(self.seq, rob.tail, self.seq % 8, unit, done, trap, cause, data, vstart, vtype, vl)
            self.seq += 1
            dut.alloc_valid_i.value = 1
            dut.alloc_tag_i.value = new.tag
            dut.alloc_unit_i.value = unit
            dut.alloc_done_i.value = int(done)
            dut.alloc_trap_i.value = int(trap)
            dut.alloc_cause_i.value = cause
            dut.alloc_data_i.value = data
            dut.alloc_vstart_i.value = vstart
            dut.alloc_vtype_i.value = vtype
            dut.alloc_vl_i.value = vl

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
        assert dut.trap_hold_o.value == int(rob.undo), f"{where}: trap_hold_o"
        assert dut.cmt_restore_o.value == int(rob.restore()), f"{where}: cmt_restore_o"
        assert dut.cmt_err_o.value == 0, f"{where}: cmt_err_o"
        assert dut.ul_restore_o.value == 0, f"{where}: ul_restore_o with an empty undo log"
        pulse = rob.pulse
        assert dut.flush_o.value == int(pulse is not None), f"{where}: flush_o"
        assert dut.cmt_trap_o.value == int(pulse is not None), f"{where}: cmt_trap_o"
        if pulse is not None:
            got = (dut.cmt_trap_vstart_o.value.to_unsigned(), dut.cmt_trap_vtype_o.value.to_unsigned(),
                   dut.cmt_trap_vl_o.value.to_unsigned())
            want = (pulse.vstart, pulse.vtype, pulse.vl)
            assert got == want, f"{where}: CSR restore {got}, expected {want}"
        head = rob.offered()
        assert dut.resp_valid_o.value == int(head is not None), f"{where}: resp_valid_o"
        fire = head is not None and dut.resp_ready_i.value == 1
        assert dut.cmt_valid_o.value == int(fire), f"{where}: cmt_valid_o"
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
        return head if fire else None

    # MODEL UPDATE AT THE EDGE
    def edge(self, committed, new, completions, sats):
        rob = self.rob
        take = rob.take_now()
        start = rob.undo and not rob.started and rob.pulse is None
        last = rob.busy
        for e in sats:
            e.sat = True
        for e, data in completions:
            e.done = True
            e.data = data
        if new is not None:
            rob.entries.append(new)
            rob.tail = (rob.tail + 1) % DEPTH
        rob.pulse = None
        if take:
            trapping = rob.entries[0]
            self.traps += 1
            self.discarded.extend(e.seq for e in rob.entries[1:])
            rob.entries = [trapping]
            rob.tail = (rob.head + 1) % DEPTH
            rob.taken = rob.undo = True
            rob.started = rob.busy = False
            rob.pulse = trapping
        else:
            if last:
                rob.undo = rob.started = rob.busy = False
            elif start:
                rob.started = rob.busy = True
        if committed is not None:
            assert rob.entries[0] is committed
            rob.entries.pop(0)
            rob.head = (rob.head + 1) % DEPTH
            self.responses.append(committed.seq)
            self.sat_commits += committed.sat
            if committed.trap:
                rob.taken = False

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
            if not self.rob.entries and not self.rob.restore():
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


# TRAP SEQUENCE WITH STAND-IN UNITS AND REGISTER FILE

from trap_env import CAUSE_CTRL, CAUSE_VRF, ELEMS_PER_EG, UNIT_LSU, TrapEnv, UL_DEPTH  # noqa: E402


async def trap_env(dut, name, **knobs):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    env = TrapEnv(dut, rng_for(name), **knobs)
    await env.reset()
    return env


def random_spec(rng):
    if rng.random() < 0.15:
        return {"unit": UNIT_NONE}
    return {"unit": rng.choice([0, 1, 2, 3]), "egs": rng.randrange(2, 9)}


def unfinished(insn, left=2):
    return insn.unit in (0, 1, 2, 3) and len(insn.targets) - insn.granted >= left


async def wait_for(env, condition, limit=300):
    for _ in range(limit):
        if condition():
            return True
        await env.step()
    return False


def check_error_trap(env, insn, cause, tval):
    """The trap response and CSR restore of an internal error at insn."""
    r = env.trap_of(insn)
    assert r is not None, f"{insn} got no response"
    _, trap, data, got_cause, vstart, _ = r
    want_vstart = insn.vstart + (0 if insn.unit == UNIT_NONE else ELEMS_PER_EG * insn.written)
    assert (trap, got_cause, data, vstart) == (1, cause, tval, want_vstart), (
        f"{insn}: response {(trap, got_cause, data, vstart)}, expected {(1, cause, tval, want_vstart)}")
    assert not insn.completed or insn.unit == UNIT_NONE, f"{insn} trapped after it completed"
    pulses = [p for p in env.pulses if p[4] is insn]
    assert len(pulses) == 1, f"{insn}: {len(pulses)} flush pulses"
    _, p_vstart, p_vtype, p_vl, _ = pulses[0]
    assert (p_vstart, p_vtype, p_vl) == (want_vstart, insn.vtype, insn.vl), f"{insn}: CSR restore values"
    for i in env.all:
        if i.seq < insn.seq and i.seq not in env.discarded:
            o = env.trap_of(i)
            assert o is not None and o[5] < r[5], f"{i} older than the trap is not answered before it"


async def error_rounds(dut, name, cause, rounds):
    env = await trap_env(dut, name)
    latencies = []
    for _ in range(rounds):
        for _ in range(4):
            env.plan = [random_spec(env.rng) for _ in range(8)]
            env.plan.insert(0, {"unit": env.rng.choice([0, 2, 3]), "egs": 8})
            ok = await wait_for(env, lambda: env.rob and unfinished(env.rob[0]) and env.rob[0].granted >= 1
                                and len(env.rob) >= 2, limit=150)
            if ok:
                break
        assert ok, "no unfinished oldest instruction to trap at"
        head = env.rob[0]
        # hold the oldest back for a while, so younger writers fill the undo log
        env.frozen = {head.unit}
        await wait_for(env, lambda: sum(e.valid for e in env.buffer) >= 4, limit=40)
        tval = env.rng.getrandbits(32) if cause == CAUSE_VRF else 0
        env.inject = (cause, tval)
        await env.step()
        assert int(dut.trap_hold_o.value) == 1, "grants not held in the error cycle"
        detected = env.errors_at[-1][0] - 1  # err_valid follows detection by one cycle
        env.frozen = set()
        await env.settle()
        check_error_trap(env, head, cause, tval)
        latency = env.trap_of(head)[5] - detected
        latencies.append(latency)
        assert latency <= 8, f"trap response {latency} cycles after detection"
    env.check_all()
    dut._log.info(f"trap latencies from detection {sorted(latencies)}, {len(env.restored)} EGs written back")
    return env


@cocotb.test()
async def test_error_at_unfinished_head(dut):
    """Cause 24 traps at the oldest unfinished instruction with its unit's stop_vstart,
    within 8 cycles of detection, and the undo log puts back every younger write."""
    env = await error_rounds(dut, "unfinished", CAUSE_VRF, 16)
    assert len(env.restored) > 20, "too few undo-log write-backs to judge"


@cocotb.test()
async def test_ctrl_error(dut):
    """A scoreboard fault traps with cause 25 and tval 0 at the oldest unfinished instruction."""
    await error_rounds(dut, "ctrl", CAUSE_CTRL, 8)


@cocotb.test()
async def test_error_at_complete_head(dut):
    """A complete oldest instruction commits normally and the trap is taken at the next one."""
    env = await trap_env(dut, "complete", ready_rate=0.0)
    for _ in range(6):
        env.ready_rate = 0.0
        env.plan = [{"unit": 0, "egs": 2}, {"unit": 2, "egs": 8}] + [random_spec(env.rng) for _ in range(4)]
        ok = await wait_for(env, lambda: len(env.rob) >= 2 and env.rob[0].completed and unfinished(env.rob[1]))
        assert ok, "no complete head with an unfinished successor"
        first, second = env.rob[0], env.rob[1]
        tval = env.rng.getrandbits(32)
        env.inject = (CAUSE_VRF, tval)
        await env.run(3)
        assert env.trap_of(first) is None, "the complete head answered while the port stalled"
        env.ready_rate = 1.0
        await env.settle()
        r = env.trap_of(first)
        assert r is not None and r[1] == 0, "the complete head did not commit normally"
        check_error_trap(env, second, CAUSE_VRF, tval)
    env.check_all()


@cocotb.test()
async def test_error_with_empty_rob(dut):
    """An error with nothing in flight is held, grants stay off, and the next instruction
    traps at its own vstart without being dispatched."""
    env = await trap_env(dut, "empty")
    for round_index in range(4):
        await env.run(5)
        tval = env.rng.getrandbits(32)
        cause = CAUSE_VRF if round_index % 2 == 0 else CAUSE_CTRL
        env.inject = (cause, tval)
        await env.step()
        for _ in range(6):
            await env.step()
            assert int(dut.cmt_err_o.value) == 1 and int(dut.trap_hold_o.value) == 1, "error not held"
            assert int(dut.resp_valid_o.value) == 0 and not env.rob
        env.plan = [{"unit": 1, "egs": 4, "vstart": 3 + round_index}, {"unit": 0, "egs": 3}]
        await env.settle()
        held, after = env.all[-2], env.all[-1]
        assert held.held and not after.held
        check_error_trap(env, held, cause, tval if cause == CAUSE_VRF else 0)
        assert env.trap_of(held)[5] - held.alloc_cycle <= 3, "held error not taken at once"
        r = env.trap_of(after)
        assert r is not None and r[1] == 0, "the instruction after the held trap did not run"
    env.check_all()


async def watch_fault_held(dut, seen):
    """fault_held_o rises in the cycle after a load-store completion with a fault and stays
    high until the flush that its trap issues."""
    held = 0
    flush_before = 0
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        # the inputs are driven on the falling edge, so they are the ones this edge took,
        # and flush_o is already the value after it
        if flush_before:
            held = 0
        elif (int(dut.cpl_valid_i.value) >> UNIT_LSU) & 1 and int(dut.cpl_trap_i.value):
            held = 1
        got = int(dut.fault_held_o.value)
        if got != held:
            seen["errors"].append(f"fault_held_o {got}, expected {held}")
        seen["cycles"] += got
        flush_before = int(dut.flush_o.value)


@cocotb.test()
async def test_memory_fault(dut):
    """A load-store fault marks its entry and traps with the fault's cause, tval and vstart,
    at once when it is the oldest and only after the older instructions otherwise. The
    commit unit holds fault_held_o from the fault's completion until its flush."""
    env = await trap_env(dut, "memfault")
    seen = {"errors": [], "cycles": 0}
    cocotb.start_soon(watch_fault_held(dut, seen))
    at_head = behind = 0
    for round_index in range(8):
        fault = (env.rng.choice([4, 5, 6, 7]), env.rng.getrandbits(32), env.rng.randrange(64))
        lsu = {"unit": UNIT_LSU, "cycles": 1 + round_index % 3, "fault": fault}
        if round_index % 2:
            env.plan = [{"unit": 2, "egs": 8}, lsu] + [random_spec(env.rng) for _ in range(4)]
        else:
            env.plan = [lsu] + [random_spec(env.rng) for _ in range(4)]
        await env.settle()
        insn = [i for i in env.all if i.unit == UNIT_LSU][-1]
        r = env.trap_of(insn)
        assert r is not None and (r[1], r[3], r[2], r[4]) == (1,) + fault, f"{insn}: response {r}"
        older = [i for i in env.all if i.seq < insn.seq and env.trap_of(i) is not None
                 and env.trap_of(i)[5] > insn.done_cycle]
        if round_index % 2:
            behind += bool(older)
        else:
            at_head += 1
        for i in env.all:
            if i.seq > insn.seq and i.alloc_cycle < r[5]:
                assert i.seq in env.discarded, f"{i} younger than the fault was kept"
    env.check_all()
    assert at_head == 4 and behind >= 3, f"{at_head} faults at the head, {behind} behind an older instruction"
    assert not seen["errors"], seen["errors"][:5]
    assert seen["cycles"] > 8, f"fault_held_o was high for {seen['cycles']} cycles"


@cocotb.test()
async def test_undo_log_full(dut):
    """Younger writers fill the log to its depth behind a stalled oldest instruction, a grant
    that finds no entry waits for it, and a trap there writes the whole log back."""
    env = await trap_env(dut, "full", grant_rate=0.9)
    env.frozen = {0}
    env.plan = [{"unit": 0, "egs": 2}, {"unit": 2, "egs": 16}, {"unit": 1, "egs": 16}, {"unit": 3, "egs": 16}]
    await env.run(80)
    assert env.max_used == UL_DEPTH, f"the log held only {env.max_used} entries"
    assert env.refused > 10, f"only {env.refused} grants waited for an undo-log entry"
    # the younger writers completed what fitted; release the oldest
    env.frozen = set()
    env.plan = [{"unit": 2, "egs": 8}, {"unit": 1, "egs": 8}, {"unit": 3, "egs": 8}]
    await env.settle(limit=800)
    # fill again behind a stuck oldest instruction and trap there
    env.frozen = {0}
    env.plan = [{"unit": 0, "egs": 4}, {"unit": 2, "egs": 16}, {"unit": 1, "egs": 16}, {"unit": 3, "egs": 16}]
    await env.run(80)
    head = env.rob[0]
    env.inject = (CAUSE_VRF, 0x55)
    await env.step()
    await env.settle()
    check_error_trap(env, head, CAUSE_VRF, 0x55)
    env.check_all()
    dut._log.info(f"log held up to {env.max_used} entries, {env.refused} grants waited, occupancy checked in "
                  f"{env.used_checked} cycles, {len(env.restored)} EGs written back")
    assert len(env.restored) >= 30
