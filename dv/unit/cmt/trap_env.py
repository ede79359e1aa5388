"""Stand-in execution units, register file and issue unit around rgv_cmt for the trap tests.

The stand-ins follow the signal contract of the radiation interfaces: units write their
destination EGs in order through two write ports at their own latency, get no grant while
trap_hold_o is high, and report how far they got with stop_valid/stop_vstart. A write granted
to an instruction other than the oldest takes an undo-log credit: the entries in use
(ul_used_o) and such writes already reserved must leave an entry free. Every write shows the raw
old value on wr_old, and the undo log's write-back goes into the same register file, whose
final content is compared with the program-order result of the surviving instructions."""

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DEPTH = 8
UNITS = 5
UNIT_LSU = 4
UNIT_NONE = 7
LATENCY = {0: 3, 1: 3, 2: 5, 3: 3}
NEG = 128
OLD_BITS = 156
ELEMS_PER_EG = 4
UL_DEPTH = 32
CAUSE_VRF = 24
CAUSE_CTRL = 25


class Insn:
    def __init__(self, seq, index, tag, unit, vstart, vtype, vl):
        self.seq = seq
        self.index = index
        self.tag = tag
        self.unit = unit
        self.vstart = vstart
        self.vtype = vtype
        self.vl = vl
        self.data = 0
        self.targets = []  # EG addresses written, in order
        self.granted = 0
        self.written = 0
        self.completed = False
        self.done_cycle = None
        self.held = False  # allocated behind a held error, never dispatched
        self.fault = None  # (cause, tval, vstart) of a load-store completion
        self.lsu_left = 0
        self.writes = []  # (address, new value)

    def finished(self):
        return self.written == len(self.targets)

    def __repr__(self):
        return f"insn {self.seq} (rob {self.index}, unit {self.unit})"


class LogEntry:
    def __init__(self, writer, addr, old):
        self.writer = writer
        self.addr = addr
        self.old = old
        self.valid = True


class TrapEnv:
    def __init__(self, dut, rng, grant_rate=0.7, ready_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.grant_rate = grant_rate
        self.ready_rate = ready_rate
        self.cycle = 0
        self.seq = 0
        self.rob = []
        self.tail = 0
        self.units = [None] * UNITS
        self.pipe = []  # [due cycle, insn, address]
        self.frozen = set()  # units that get no grant
        self.plan = []  # specs allocated in order
        self.stopped = False
        self.regfile = [rng.getrandbits(OLD_BITS) for _ in range(NEG)]
        self.initial = list(self.regfile)
        self.all = []
        self.responses = []  # (insn, trap, data, cause, vstart, cycle)
        self.discarded = set()
        self.pulses = []  # (cycle, vstart, vtype, vl, trapping insn)
        self.errors_at = []  # (cycle, cause, tval)
        self.inject = None  # (cause, tval) for the next cycle
        self.trapping = None
        self.logged = []  # every logged write, in push order
        self.buffer = []  # undo log model: live and freed entries not yet reclaimed
        self.restored = []  # (cycle, port, address, old)
        self.refused = 0  # grants withheld for want of an undo-log entry
        self.used_checked = 0
        self.max_used = 0
        self.epoch = 0  # traps ended so far

    # START
    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        dut.resp_ready_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle_inputs(self):
        dut, rng = self.dut, self.rng
        dut.alloc_valid_i.value = 0
        dut.alloc_tag_i.value = 0
        dut.alloc_unit_i.value = UNIT_NONE
        dut.alloc_done_i.value = 0
        dut.alloc_trap_i.value = 0
        dut.alloc_cause_i.value = 0
        dut.alloc_data_i.value = 0
        dut.alloc_vstart_i.value = 0
        dut.alloc_vtype_i.value = 0
        dut.alloc_vl_i.value = 0
        dut.cpl_valid_i.value = 0
        dut.cpl_rob_i.value = 0
        dut.cpl_data_i.value = 0
        dut.sat_valid_i.value = 0
        dut.sat_rob_i.value = 0
        dut.err_valid_i.value = 0
        dut.err_tval_i.value = rng.getrandbits(32)
        dut.sb_fault_i.value = 0
        dut.vrf_idle_i.value = 1
        dut.stop_valid_i.value = 0
        dut.stop_rob_i.value = 0
        dut.stop_vstart_i.value = 0
        dut.wr_valid_i.value = 0
        dut.wr_addr_i.value = 0
        dut.wr_rob_i.value = 0
        dut.wr_old_i.value = 0
        dut.cpl_trap_i.value = 0
        dut.cpl_cause_i.value = 0
        dut.cpl_vstart_i.value = 0

    # STAND-IN ISSUE UNIT
    def busy_targets(self):
        taken = set()
        for insn in self.rob:
            if not insn.finished():
                taken.update(insn.targets[insn.written:])
        for _, insn, addr in self.pipe:
            taken.add(addr)
        return taken

    def make_insn(self, spec, held):
        dut = self.dut
        unit = UNIT_NONE if held else spec.get("unit", UNIT_NONE)
        insn = Insn(self.seq, self.tail, self.seq % 8, unit, spec.get("vstart", self.rng.randrange(8)),
                    self.rng.getrandbits(9), self.rng.randrange(1, 513))
        insn.held = held
        self.seq += 1
        if unit == UNIT_NONE:
            insn.data = 0 if held else spec.get("data", self.rng.getrandbits(32))
            insn.completed = True
        elif unit == UNIT_LSU:
            insn.fault = spec.get("fault")
            insn.lsu_left = spec.get("cycles", 4)
        else:
            free = sorted(set(range(NEG)) - self.busy_targets())
            count = min(spec.get("egs", 4), len(free))
            insn.targets = self.rng.sample(free, count)
        dut.alloc_valid_i.value = 1
        dut.alloc_tag_i.value = insn.tag
        dut.alloc_unit_i.value = unit
        dut.alloc_done_i.value = int(unit == UNIT_NONE)
        dut.alloc_trap_i.value = 0
        dut.alloc_cause_i.value = 0
        dut.alloc_data_i.value = insn.data
        dut.alloc_vstart_i.value = insn.vstart
        dut.alloc_vtype_i.value = insn.vtype
        dut.alloc_vl_i.value = insn.vl
        return insn

    def allocate(self):
        dut = self.dut
        if not self.plan or self.stopped or len(self.rob) == DEPTH:
            return None
        if int(dut.cmt_restore_o.value):
            return None
        err = int(dut.cmt_err_o.value)
        if err and self.rob:
            return None
        spec = self.plan[0]
        unit = spec.get("unit", UNIT_NONE)
        if not err and unit != UNIT_NONE and self.units[unit] is not None:
            return None
        self.plan.pop(0)
        insn = self.make_insn(spec, held=bool(err))
        if err:
            self.stopped = True
        return insn

    # ONE CYCLE
    async def step(self):
        dut, rng = self.dut, self.rng
        await FallingEdge(dut.clk_i)
        self.idle_inputs()
        head = self.rob[0] if self.rob else None

        # writes in this cycle
        due = [entry for entry in self.pipe if entry[0] == self.cycle]
        assert len(due) <= 2
        valid = addr_word = rob_word = old_word = 0
        for port, (_, insn, addr) in enumerate(due):
            valid |= 1 << port
            addr_word |= addr << (7 * port)
            rob_word |= insn.index << (3 * port)
            old_word |= self.regfile[addr] << (OLD_BITS * port)
        dut.wr_valid_i.value = valid
        dut.wr_addr_i.value = addr_word
        dut.wr_rob_i.value = rob_word
        dut.wr_old_i.value = old_word
        dut.vrf_idle_i.value = int(not self.pipe)

        # unit reports
        cpl_valid = cpl_rob = stop_valid = stop_rob = stop_vstart = 0
        cpl_data = 0
        completing = []
        for u, insn in enumerate(self.units):
            if insn is None:
                continue
            if u == UNIT_LSU:
                done = insn.lsu_left <= 0
            else:
                done = insn.finished() and not any(e[1] is insn for e in self.pipe)
            if done:
                cpl_valid |= 1 << u
                cpl_rob |= insn.index << (3 * u)
                completing.append(insn)
                if u == UNIT_LSU and insn.fault is not None:
                    cause, tval, vstart = insn.fault
                    dut.cpl_trap_i.value = 1
                    dut.cpl_cause_i.value = cause
                    dut.cpl_vstart_i.value = vstart
                    cpl_data |= tval << (32 * u)
            else:
                stop_valid |= 1 << u
                stop_rob |= insn.index << (3 * u)
                stop_vstart |= (insn.vstart + ELEMS_PER_EG * insn.written) << (9 * u)
        dut.cpl_valid_i.value = cpl_valid
        dut.cpl_rob_i.value = cpl_rob
        dut.cpl_data_i.value = cpl_data
        dut.stop_valid_i.value = stop_valid
        dut.stop_rob_i.value = stop_rob
        dut.stop_vstart_i.value = stop_vstart

        # errors
        if self.inject is not None:
            cause, tval = self.inject
            if cause == CAUSE_VRF:
                dut.err_valid_i.value = 1
                dut.err_tval_i.value = tval
            else:
                dut.sb_fault_i.value = 1
            self.errors_at.append((self.cycle, cause, tval if cause == CAUSE_VRF else 0))
            self.inject = None

        new = self.allocate()
        dut.resp_ready_i.value = int(rng.random() < self.ready_rate)

        await ReadOnly()
        self.check_same_cycle(due, head)
        hold = int(dut.trap_hold_o.value)
        used = dut.ul_used_o.value.to_unsigned()
        fire = int(dut.resp_valid_o.value) and int(dut.resp_ready_i.value)
        response = None
        if fire:
            response = (int(dut.resp_trap_o.value), dut.resp_data_o.value.to_unsigned(),
                        dut.resp_cause_o.value.to_unsigned(), dut.resp_vstart_o.value.to_unsigned())
        flush = int(dut.flush_o.value)
        assert int(dut.cmt_trap_o.value) == flush
        if flush:
            self.pulses.append((self.cycle, dut.cmt_trap_vstart_o.value.to_unsigned(),
                                dut.cmt_trap_vtype_o.value.to_unsigned(), dut.cmt_trap_vl_o.value.to_unsigned(),
                                head))
        restores = []
        ul = dut.ul_restore_o.value.to_unsigned()
        for port in range(2):
            if (ul >> port) & 1:
                addr = (dut.ul_restore_addr_o.value.to_unsigned() >> (7 * port)) & 0x7F
                bits = str(dut.ul_restore_old_o.value)  # the idle port may carry unwritten data
                field = bits[len(bits) - OLD_BITS * (port + 1):len(bits) - OLD_BITS * port]
                old = int(field, 2)
                restores.append((port, addr, old))
        restoring = int(dut.cmt_restore_o.value)

        # grants of the stand-in register file
        grants = []
        if not hold:
            ports = {}
            for entry in self.pipe:
                ports[entry[0]] = ports.get(entry[0], 0) + 1
            # writes in the pipe land in the log unless their writer is the oldest by then
            reserved = sum(1 for _, insn, _ in self.pipe if insn is not head)
            credits = UL_DEPTH - used - reserved
            for u in range(4):
                insn = self.units[u]
                if insn is None or u in self.frozen or insn.granted == len(insn.targets):
                    continue
                if rng.random() >= self.grant_rate:
                    continue
                at = self.cycle + LATENCY[u]
                if ports.get(at, 0) >= 2:
                    continue
                if insn is not head:
                    if credits <= 0:
                        self.refused += 1
                        continue
                    credits -= 1
                ports[at] = ports.get(at, 0) + 1
                grants.append((at, insn, insn.targets[insn.granted]))
                insn.granted += 1

        await RisingEdge(dut.clk_i)

        # UNDO LOG MODEL
        # the oldest instruction for the log stays the trapping one until the write-back ends
        log_head = self.trapping if self.trapping is not None else head
        start_valid = [e.valid for e in self.buffer]
        if not restoring:
            reclaimed = 0
            while reclaimed < 2 and self.buffer and not self.buffer[0].valid:
                self.buffer.pop(0)
                start_valid.pop(0)
                reclaimed += 1
        for e, was_valid in zip(list(self.buffer), start_valid):
            if was_valid and e.writer is log_head:
                e.valid = False
        for _, insn, addr in due:
            new_value = self.rng.getrandbits(OLD_BITS)
            if insn is not log_head:
                entry = LogEntry(insn, addr, self.regfile[addr])
                entry.epoch = self.epoch
                self.logged.append(entry)
                self.buffer.append(entry)
            self.regfile[addr] = new_value
            insn.writes.append((addr, new_value))
            insn.written += 1
        self.max_used = max(self.max_used, len(self.buffer))
        assert len(self.buffer) <= UL_DEPTH, "undo log overflow in the model"
        self.pipe = [e for e in self.pipe if e[0] != self.cycle] + grants
        for port, addr, old in restores:
            self.restored.append((self.cycle, port, addr, old, self.epoch))
            self.regfile[addr] = old
        for insn in completing:
            insn.completed = True
            insn.done_cycle = self.cycle
            self.units[insn.unit] = None
        for u in range(UNITS):
            insn = self.units[u]
            if u == UNIT_LSU and insn is not None and not hold:
                insn.lsu_left -= 1
        if new is not None:
            new.alloc_cycle = self.cycle
            self.rob.append(new)
            self.all.append(new)
            self.tail = (self.tail + 1) % DEPTH
            if new.unit != UNIT_NONE:
                self.units[new.unit] = new
        if flush:
            self.trapping = self.rob[0]
            for insn in self.rob[1:]:
                self.discarded.add(insn.seq)
            self.rob = self.rob[:1]
            self.tail = (self.rob[0].index + 1) % DEPTH
            self.units = [None] * UNITS
            self.stopped = False
        if response is not None:
            insn = self.rob.pop(0)
            self.responses.append((insn,) + response + (self.cycle,))
        if self.trapping is not None and not restoring and not flush and self.trapping not in self.rob:
            self.trapping = None
            self.buffer = []
            self.epoch += 1
        self.cycle += 1

    def check_same_cycle(self, due, head):
        dut = self.dut
        where = f"cycle {self.cycle}"
        # occupancy against the model, outside a trap: live and freed entries not yet reclaimed
        if not int(dut.cmt_restore_o.value) and self.trapping is None:
            used = dut.ul_used_o.value.to_unsigned()
            assert used == len(self.buffer), f"{where}: ul_used_o {used}, {len(self.buffer)} entries held"
            self.used_checked += 1
        assert int(dut.rob_empty_o.value) == int(not self.rob), f"{where}: rob_empty_o"

    # RUNNING
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, limit=400):
        """Runs until every planned instruction is answered or discarded and the trap has ended."""
        for _ in range(limit):
            if (not self.plan and not self.rob and not self.pipe and self.trapping is None
                    and not int(self.dut.cmt_restore_o.value) and not int(self.dut.cmt_err_o.value)):
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: did not settle ({len(self.rob)} entries, plan {len(self.plan)})")

    # FINAL CHECKS
    def check_all(self):
        answered = [r[0].seq for r in self.responses]
        assert answered == sorted(answered), "responses out of order"
        assert not set(answered) & self.discarded, "a discarded instruction was answered"
        assert set(answered) | self.discarded == {i.seq for i in self.all}, "an instruction got no response"

        # register file: program-order result of every instruction that was not discarded
        golden = list(self.initial)
        for insn in self.all:
            if insn.seq not in self.discarded:
                for addr, value in insn.writes:
                    golden[addr] = value
        wrong = [a for a in range(NEG) if golden[a] != self.regfile[a]]
        assert not wrong, f"register file differs from program order at EGs {wrong[:8]}"

        # undo log write-back of each trap: newest first, only entries of discarded writers
        for epoch in range(self.epoch + 1):
            self.check_write_back(epoch)
        per_cycle = {}
        for cycle, _, _, _, _ in self.restored:
            per_cycle[cycle] = per_cycle.get(cycle, 0) + 1
        assert all(n <= 2 for n in per_cycle.values())

    def check_write_back(self, epoch):
        expect = [e for e in reversed(self.logged) if e.writer.seq in self.discarded and e.epoch == epoch]
        got = [(addr, old) for _, _, addr, old, when in self.restored if when == epoch]
        position = 0
        for addr, old in got:
            while position < len(expect) and (expect[position].addr, expect[position].old) != (addr, old):
                skipped = expect[position]
                following = expect[position + 1] if position + 1 < len(expect) else None
                assert following is not None and following.addr == skipped.addr, (
                    f"undo write-back skipped a live entry for EG {skipped.addr}")
                position += 1
            assert position < len(expect), f"undo write-back of EG {addr} that the model does not hold"
            position += 1
        assert position == len(expect), "undo write-back stopped early"

    def trap_of(self, insn):
        for r in self.responses:
            if r[0] is insn:
                return r
        return None
