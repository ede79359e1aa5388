"""Unit tests of rgv_alu: dispatch bus, grants, operand reads and write-back merge
against the RVV element model in rvv_model."""
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

import rvv_model as model
from tb import unit_bench as unit
from tb.unit_bench import CHK_V0, CHK_VS1, CHK_VS2, EG_MASK, LMUL_CODE, SEW_CODE

WATCHDOG = 200  # cycles without progress before the test fails
OPND = {"vv": 0, "vx": 1, "vi": 2}


def expected_uops(ins):
    """Micro-ops of one instruction in grant order: (reads {slot: (addr, chk)}, write addr or None)."""
    sew, vl, vstart = ins["sew"], ins["vl"], ins["vstart"]
    if vl == 0 or vstart >= vl:
        return []
    op = ins["op"]
    chk = ins["chk"]
    per_eg = 128 // sew
    vv = ins["opnd"] == "vv"
    steps = []  # (first element, reads, write)
    if op in model.WIDENING:
        per = per_eg // 2
        for d in range(vstart // per, (vl - 1) // per + 1):
            reads = {0: (ins["vs2"] * 4 + (d if ins["wide_vs2"] else d // 2), (chk >> CHK_VS2) & 1)}
            if vv:
                reads[1] = (ins["vs1"] * 4 + d // 2, (chk >> CHK_VS1) & 1)
            steps.append((d * per, reads, ins["vd"] * 4 + d))
    elif op in model.NARROWING:
        for d in range(vstart // per_eg, (vl - 1) // per_eg + 1):
            for half in (0, 1):
                reads = {0: (ins["vs2"] * 4 + 2 * d + half, (chk >> CHK_VS2) & 1)}
                if vv:
                    reads[1] = (ins["vs1"] * 4 + d, (chk >> CHK_VS1) & 1)
                steps.append((d * per_eg + half * per_eg // 2, reads, ins["vd"] * 4 + d if half else None))
    else:
        first, last = vstart // per_eg, (vl - 1) // per_eg
        for d in range(first, last + 1):
            reads = {}
            if ins["masked"] or op != "MERGE":
                reads[0] = (ins["vs2"] * 4 + d, (chk >> CHK_VS2) & 1)
            if vv:
                reads[1] = (ins["vs1"] * 4 + d, (chk >> CHK_VS1) & 1)
            if op in model.COMPARES:
                base = d * per_eg
                done = (base + per_eg) % 128 == 0 or d == last
                write = ins["vd"] * 4 + base // 128 if done else None
            else:
                write = ins["vd"] * 4 + d
            steps.append((d * per_eg, reads, write))
    uops = []
    loaded = None
    for base, reads, write in steps:
        if ins["masked"] and base // 128 != loaded:
            loaded = base // 128
            uops.append(({0: (loaded, (chk >> CHK_V0) & 1)}, None))
        uops.append((reads, write))
    return uops


def expected_writes(ins):
    return sum(1 for _, write in expected_uops(ins) if write is not None)


def stop_element(ins, addr):
    """First element of destination EG addr."""
    index = addr - ins["vd"] * 4
    if ins["op"] in model.COMPARES:
        return index * 128
    dst_sew = 2 * ins["sew"] if ins["op"] in model.WIDENING else ins["sew"]
    return index * (128 // dst_sew)


class Bench:
    def __init__(self, dut, stall=0.0, gap=0.0, seed=1, kill=0.0, squash=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stall = stall
        self.gap = gap
        self.kill = kill  # chance per cycle of a kill with its squash
        self.squash = squash  # chance per cycle of a squash alone
        self.kill_plan = {}  # rob -> micro-op positions killed once in EX
        self.granted = {}  # grant cycle -> micro-op in flight
        self.hold = False  # no grants and no dispatch
        self.wbkill_at = set()  # cycles whose write-back the register file suppresses
        self.force_kill = set()  # cycles with a kill and squash
        self.kills = 0
        self.lost = 0
        self.both_lost = 0  # rewinds that took micro-ops of both contexts
        self.cycle = 0
        self.vrf = model.Vrf()
        self.ref = model.Vrf()
        self.pending_ops = {}  # cycle -> captured operand slots
        self.reservations = unit.Reservations()  # owner is the ROB index
        self.inflight = {}  # rob -> record
        self.done = []
        self.deferred = 0
        self.last_completion = None  # cycle of the unit's latest completion
        self.reader = None  # another aligned unit with an older reader of the destinations
        self.war_holds = 0  # cycles in which gr_wr_ok held a write request
        self.kill_dispatches = 0  # dispatches in a kill or squash cycle
        self.errors = []
        self.checker_failures = 0
        self.stager = unit.Stager(dut, random.Random(seed + 1000))

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def random_vrf(self):
        data = bytearray()
        for _ in range(model.NREG * model.VLEN_BYTES):
            data.append(self.rng.choice([0x00, 0x7F, 0x80, 0xFF, 0x01, self.rng.randrange(256),
                                         self.rng.randrange(256), self.rng.randrange(256)]))
        self.vrf = model.Vrf(data)
        self.ref = model.Vrf(data)

    async def reset(self):
        self.checker_failures = await unit.reset(self.dut, lambda: unit.zero_inputs(self.dut))

    @staticmethod
    def fields(ins):
        return {
            "op": model.OPCODE[ins["op"]], "masked": int(ins["masked"]), "opnd": OPND[ins["opnd"]],
            "wide_vs2": int(ins["wide_vs2"]), "vd": ins["vd"], "vs1": ins["vs1"], "vs2": ins["vs2"],
            "scalar": ins["scalar"], "sew": SEW_CODE[ins["sew"]], "lmul": LMUL_CODE[ins["lmul"]],
            "vl": ins["vl"], "vstart": ins["vstart"], "vxrm": ins["vxrm"], "chk": ins["chk"],
        }

    def drive_dispatch(self, ins, rob):
        unit.drive_dispatch(self.dut, dict(self.fields(ins), rob=rob, prod=ins["prod"]))

    def observe(self):
        """Write-back, saturation and completion outputs of this cycle."""
        dut = self.dut
        now = self.cycle
        self.check_stop()
        bmask = int(dut.wb_bmask_o.value)
        reservation = self.reservations.take(now)
        if reservation is None:
            if bmask:
                self.error(f"cycle {now}: write-back mask without a write grant")
        else:
            addr, rob = reservation
            record = self.inflight[rob]
            if addr in record["written"]:
                self.error(f"cycle {now}: {record['text']} writes EG {addr} a second time")
            data = int(dut.wb_data_o.value)
            old = self.vrf.eg(addr)
            if int(dut.rp_wbkill_i.value):
                # the register file suppresses the write, so the EG keeps its old value
                record["suppressed"] = addr
                data, bmask = old, EG_MASK
            else:
                record["written"].add(addr)
            self.vrf.put_eg(addr, unit.merge(old, data, bmask))
            record["writes"] += 1
            record["last_write"] = now
            if record["first_write"] is None:
                record["first_write"] = now
            expect = record["after"].eg(addr) if record["suppressed"] != addr else old
            if self.vrf.eg(addr) != expect:
                self.error(f"cycle {now}: {record['text']} EG {addr}: got {self.vrf.eg(addr):032x} "
                           f"expected {expect:032x}")
        if int(dut.sat_valid_o.value):
            rob = int(dut.sat_rob_o.value)
            if reservation is None or rob not in self.inflight:
                self.error(f"cycle {now}: saturation report without a write-back")
            else:
                self.inflight[rob]["sat_seen"] = True
        if int(dut.cpl_valid_o.value):
            rob = int(dut.cpl_rob_o.value)
            record = self.inflight.pop(rob, None)
            if record is None:
                self.error(f"cycle {now}: completion of rob {rob}, which is not in flight")
                return
            text = record["text"]
            older = [r for r in self.inflight.values() if r["dispatched"] < record["dispatched"]]
            if older:
                self.error(f"{text}: completed before the older {older[0]['text']}")
            record["completed"] = now
            if record["uops"]:
                self.error(f"{text}: completed with {len(record['uops'])} micro-ops not granted")
            if rob in self.reservations.owners():
                self.error(f"{text}: completed before its last write-back")
            if record["writes"] != record["expected_writes"]:
                self.error(f"{text}: {record['writes']} writes, expected {record['expected_writes']}")
            if record["expected_writes"]:
                if record["last_write"] != now:
                    self.error(f"{text}: completion at {now}, last write-back at {record['last_write']}")
            else:
                # the cycle after dispatch, or the cycle after the older instruction's completion
                start = record["dispatched"] + 1
                if self.last_completion is not None and self.last_completion >= record["dispatched"]:
                    start = max(start, self.last_completion + 1)
                if now != start:
                    self.error(f"{text}: empty instruction completed at {now}, dispatched {record['dispatched']}, "
                               f"expected {start}")
                elif now > record["dispatched"] + 1:
                    self.deferred += 1
            self.last_completion = now
            if record["sat_seen"] != record["sat"]:
                self.error(f"{text}: saturation reported {record['sat_seen']}, expected {record['sat']}")
            self.done.append(record)

    def check_stop(self):
        """The stop point names the oldest instruction held, and its first element not written."""
        dut = self.dut
        valid = int(dut.stop_valid_o.value)
        working = [r for r in self.inflight.values() if r["total"]]
        if not working:
            if valid:
                self.error(f"cycle {self.cycle}: stop point with no instruction that has work in flight")
            return
        record = min(working, key=lambda r: r["dispatched"])
        ins = record["ins"]
        dests = [write for _, write in expected_uops(ins) if write is not None]
        if record["suppressed"] is not None:
            first = record["suppressed"]
        else:
            first = next((addr for addr in dests if addr not in record["written"]), None)
        want = ins["vstart"] if first is None else max(ins["vstart"], stop_element(ins, first))
        got = unit.stop_point(dut)
        if got != (1, record["rob"], want):
            self.error(f"cycle {self.cycle}: {record['text']}: stop point {got}, expected (1, {record['rob']}, {want})")
        record["stop_seen"] = want

    def inject(self):
        """Kill and squash decision for this cycle. Returns True when one is driven."""
        dut = self.dut
        now = self.cycle
        ex = self.granted.get(now - 2)
        rd = self.granted.get(now - 1)
        planned = ex is not None and ex["index"] in self.kill_plan.get(ex["record"]["rob"], set())
        kill = unit.rewind_choice(self.rng, planned, self.kill, self.squash, forced=now in self.force_kill)
        if kill is None:
            return False
        if planned:
            self.kill_plan[ex["record"]["rob"]].discard(ex["index"])
        unit.drive_rewind(dut, kill)
        dut.gr_gnt_i.value = 0
        self.kills += 1
        lost = [entry for entry in ((ex if kill else None), rd) if entry is not None]
        for entry in lost:
            self.granted.pop(entry["cycle"])
            self.reservations.take(entry["cycle"] + 3)
        # The lost micro-ops go back to their instructions, which can be two: a younger
        # instruction restarts at its first micro-op after the older one.
        for entry in reversed(lost):
            record = entry["record"]
            record["uops"].insert(0, entry["uop"])
            record["lost"] += 1
            self.lost += 1
        if len({id(entry["record"]) for entry in lost}) == 2:
            self.both_lost += 1
        return True

    def grant(self):
        """Grant decision for the request presented in this cycle."""
        dut = self.dut
        now = self.cycle
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        self.granted.pop(now - 3, None)
        if self.inject():
            if int(dut.ds_valid_i.value):
                self.kill_dispatches += 1
            return False
        if self.hold:
            dut.gr_gnt_i.value = 0
            return False
        if not int(dut.gr_req_o.value):
            dut.gr_gnt_i.value = 0
            return False
        if int(dut.gr_first_o.value) and not int(dut.ds_valid_i.value):
            # a staged first micro-op is granted only with its dispatch
            dut.gr_gnt_i.value = 0
            return False
        request = unit.read_request(dut)
        wr_en, wr_addr, rob = request.wr_en, request.wr_addr, request.rob
        if wr_en and not int(dut.gr_wr_ok_o.value):
            # the WAR gate holds the write
            self.war_holds += 1
            dut.gr_gnt_i.value = 0
            return False
        reads = {s: (request.rd_addr[s], request.rd_chk[s]) for s in range(unit.SLOTS) if request.rd_en[s]}
        hazard = self.reservations.blocks([addr for addr, _ in reads.values()], now)
        if hazard or self.rng.random() < self.stall:
            dut.gr_gnt_i.value = 0
            return False
        dut.gr_gnt_i.value = 1
        record = self.inflight.get(rob)
        if record is None or not record["uops"]:
            self.error(f"cycle {now}: request from rob {rob} with no micro-op expected")
            return True
        record["grants"].append(now)
        index = record["total"] - len(record["uops"])
        want_reads, want_write = record["uops"].pop(0)
        self.granted[now] = {"record": record, "uop": (want_reads, want_write), "index": index, "cycle": now}
        got_write = wr_addr if wr_en else None
        if reads != want_reads or got_write != want_write:
            self.error(f"cycle {now}: {record['text']} micro-op reads {reads} write {got_write}, "
                       f"expected reads {want_reads} write {want_write}")
        if request.prod != record["ins"]["prod"]:
            self.error(f"cycle {now}: gr_prod_o differs from ds_prod_i")
        if wr_en and record["ins"].get("war") and self.reader is not None:
            index = wr_addr - 4 * record["ins"]["vd"]
            if not self.reader.passes(now, index):
                self.error(f"cycle {now}: {record['text']} writes relative EG {index} before the reader passed it")
            if record["ins"].get("first_hold") and now == record["dispatched"]:
                self.error(f"cycle {now}: {record['text']} first micro-op granted under ds_first_hold")
        slots = [self.rng.getrandbits(unit.EG_BITS) for _ in range(unit.SLOTS)]
        for slot, (addr, _) in reads.items():
            slots[slot] = self.vrf.eg(addr)
        self.pending_ops[now + unit.OPERAND_DELAY] = slots
        if wr_en:
            self.reservations.reserve(now + 3, wr_addr, rob)
        return True

    def drive_operands(self):
        slots = self.pending_ops.pop(self.cycle, None)
        if slots is None:
            slots = [self.rng.getrandbits(unit.EG_BITS) for _ in range(unit.SLOTS)]
        unit.drive_operands(self.dut, slots)

    hook = None  # called every cycle after the grant; True ends the run at once

    async def next_cycle(self):
        """Falling edge of the next cycle, with that cycle's write suppression settled."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.dut.rp_wbkill_i.value = int(self.cycle in self.wbkill_at)
        await Timer(1, unit="ps")

    async def flush(self):
        """One-cycle flush at the next falling edge: every instruction in flight is dropped."""
        dut = self.dut
        await self.next_cycle()
        self.observe()
        self.drive_operands()
        dut.ds_valid_i.value = 0
        dut.gr_gnt_i.value = 0
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        dut.flush_i.value = 1
        self.inflight.clear()
        self.granted.clear()
        self.reservations.drop_after(self.cycle)
        self.stager.dispatched()
        await self.next_cycle()
        dut.flush_i.value = 0
        self.observe()
        if int(dut.ex_busy_o.value) or int(dut.gr_req_o.value) or int(dut.stop_valid_o.value):
            self.error("unit not idle after a flush")
        # what was written stays, and later instructions start from it
        self.ref = self.vrf.copy()

    async def run(self, program):
        """Dispatches every instruction of program and waits until all have completed.

        Each cycle the dispatch is driven first, and the grant is decided a little later,
        once the request has settled, because the first micro-op is requested in the
        dispatch cycle."""
        dut = self.dut
        queue = list(program)
        next_rob = 0
        idle = 0
        while queue or self.inflight:
            await self.next_cycle()
            before = (len(queue), len(self.done))
            self.observe()
            self.drive_operands()
            dut.ds_valid_i.value = 0
            dut.ds_war_valid_i.value = 0
            dut.ds_war_rob_i.value = 0
            dut.ds_first_hold_i.value = 0
            self.stager.cycle()
            dispatch = queue and not int(dut.ex_busy_o.value) and next_rob not in self.inflight \
                and not self.hold and self.rng.random() >= self.gap
            if dispatch and not self.stager.can_dispatch(id(queue[0])):
                dispatch = False
            if queue and self.stager.staged is None:
                self.stager.stage(id(queue[0]), self.fields(queue[0]))
            elif not dispatch:
                self.stager.maybe_again()
            if dispatch:
                ins = queue.pop(0)
                self.stager.dispatched()
                if queue:
                    self.stager.stage(id(queue[0]), self.fields(queue[0]))
                after = self.ref.copy()
                sat = model.execute(after, ins)
                self.ref = after
                self.inflight[next_rob] = {
                    "ins": ins, "text": describe(ins), "uops": expected_uops(ins), "after": after,
                    "sat": sat, "sat_seen": False, "writes": 0,
                    "expected_writes": expected_writes(ins), "last_write": None,
                    "dispatched": self.cycle, "grants": [], "first_write": None, "rob": next_rob,
                    "written": set(), "suppressed": None, "lost": 0, "total": len(expected_uops(ins)),
                    "stop_seen": None,
                }
                self.drive_dispatch(ins, next_rob)
                if ins.get("war"):
                    valid, robs = self.reader.record()
                    dut.ds_war_valid_i.value = valid
                    dut.ds_war_rob_i.value = robs
                    if ins.get("cpl_at_dispatch"):
                        self.reader.cpl_at = self.cycle
                    self.reader.drive(self.cycle)
                    # the issue unit holds the first micro-op while its record does not pass
                    first = next(w for _, w in expected_uops(ins) if w is not None) - 4 * ins["vd"]
                    if not self.reader.passes(self.cycle, first):
                        ins["first_hold"] = True
                dut.ds_first_hold_i.value = int(bool(ins.get("first_hold")))
                next_rob = (next_rob + 1) % 8
            if self.reader is not None and self.reader.shown.get(self.cycle) is None:
                self.reader.drive(self.cycle)
            await Timer(1, unit="ns")
            granted = self.grant()
            if self.hook is not None and self.hook(self):
                return
            if granted or (len(queue), len(self.done)) != before:
                idle = 0
            else:
                idle += 1
                if idle > WATCHDOG:
                    self.error(f"watchdog: no progress for {WATCHDOG} cycles, in flight "
                               f"{[r['text'] for r in self.inflight.values()]}")
                    break
            if len(self.errors) > 50:
                break
        await FallingEdge(dut.clk_i)
        self.dut.ds_valid_i.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.observe()
            self.dut.gr_gnt_i.value = 0
        if self.vrf.data != self.ref.data:
            for addr in range(128):
                if self.vrf.eg(addr) != self.ref.eg(addr):
                    self.error(f"final register file differs at EG {addr}")
                    break
        failures = unit.checker_failures(dut) - self.checker_failures
        if failures:
            self.error(f"the bound checker reported {failures} failed properties")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def describe(ins):
    return (f"{ins['op']}.{ins['opnd']}{'w' if ins['wide_vs2'] else ''} sew{ins['sew']} m{ins['lmul']} "
            f"vl{ins['vl']} vstart{ins['vstart']} {'masked ' if ins['masked'] else ''}vxrm{ins['vxrm']} "
            f"vd{ins['vd']} vs2 {ins['vs2']} vs1 {ins['vs1']} x{ins['scalar']:08x}")


# INSTRUCTION GENERATION
def overlaps(base_a, size_a, base_b, size_b):
    return base_a < base_b + size_b and base_b < base_a + size_a


def pick_registers(rng, op, lmul, masked, opnd):
    """Register numbers that RVV 1.0 allows for the instruction."""
    for _ in range(1000):
        if op in model.WIDENING:
            vd = rng.randrange(0, 32, 2 * lmul)
            vs2_size = 2 * lmul if opnd.endswith("w") else lmul
            vs2 = rng.randrange(0, 32, vs2_size)
            vs1 = rng.randrange(0, 32, lmul)
            if not opnd.endswith("w") and overlaps(vd, 2 * lmul, vs2, lmul):
                continue
            if opnd.startswith("vv") and overlaps(vd, 2 * lmul, vs1, lmul):
                continue
            dst_size = 2 * lmul
        elif op in model.NARROWING:
            vd = rng.randrange(0, 32, lmul)
            vs2 = rng.randrange(0, 32, 2 * lmul)
            vs1 = rng.randrange(0, 32, lmul)
            if overlaps(vd, lmul, vs2, 2 * lmul) and vd != vs2:
                continue
            if opnd.startswith("vv") and overlaps(vd, lmul, vs1, lmul) and vd != vs1:
                continue
            dst_size = lmul
        elif op in model.COMPARES:
            vd = rng.randrange(0, 32)
            vs2 = rng.randrange(0, 32, lmul)
            vs1 = rng.randrange(0, 32, lmul)
            if overlaps(vd, 1, vs2, lmul) and vd != vs2:
                continue
            if opnd.startswith("vv") and overlaps(vd, 1, vs1, lmul) and vd != vs1:
                continue
            return vd, vs1, vs2
        else:
            vd = rng.randrange(0, 32, lmul)
            vs2 = rng.randrange(0, 32, lmul)
            vs1 = rng.randrange(0, 32, lmul)
            dst_size = lmul
        if masked and vd == 0:
            continue
        del dst_size
        return vd, vs1, vs2
    raise RuntimeError("no legal registers")


def make_ins(rng, op, sew=None, lmul=None, vl=None, vstart=None, masked=None, opnd=None, vxrm=None):
    narrow_or_wide = op in model.WIDENING or op in model.NARROWING
    if sew is None:
        sew = rng.choice([8, 16] if narrow_or_wide else [8, 16, 32])
    if lmul is None:
        lmul = rng.choice([1, 2, 4] if narrow_or_wide else [1, 2, 4, 8])
    vlmax = lmul * 512 // sew
    per_eg = 128 // sew
    if vl is None:
        vl = rng.choice([0, 1, vlmax, vlmax, vlmax - 1, per_eg, per_eg + 1, rng.randrange(vlmax + 1),
                         rng.randrange(vlmax + 1)])
    if vstart is None:
        vstart = rng.choice([0, 0, 0, 1, per_eg - 1, per_eg, rng.randrange(max(vl, 1)),
                             vl, vl + rng.randrange(3), max(vl - 1, 0)])
        vstart = min(vstart, 511)
    if masked is None:
        masked = rng.random() < 0.4
    if opnd is None:
        opnd = rng.choice(model.FORMS[op].split())
    wide_vs2 = op in model.NARROWING
    if op in model.WIDENING and rng.random() < 0.5:
        wide_vs2 = True
    vd, vs1, vs2 = pick_registers(rng, op, lmul, masked, opnd + ("w" if wide_vs2 else ""))
    if opnd == "vi":
        imm = rng.randrange(32)
        if op not in model.UIMM and imm >= 16:
            imm -= 32
        scalar = imm & 0xFFFFFFFF
    else:
        scalar = rng.choice([0, 1, 0x7F, 0x80, 0xFF, 0x7FFF, 0x8000, 0xFFFF, 0x7FFFFFFF, 0x80000000,
                             0xFFFFFFFF, rng.getrandbits(32), rng.getrandbits(32), rng.randrange(40)])
    return {
        "op": op, "sew": sew, "lmul": lmul, "vl": vl, "vstart": vstart, "masked": masked,
        "opnd": opnd, "wide_vs2": wide_vs2, "vd": vd, "vs1": vs1, "vs2": vs2, "scalar": scalar,
        "vxrm": rng.randrange(4) if vxrm is None else vxrm, "chk": rng.randrange(16),
        "prod": rng.randrange(32),
    }


# TESTS
@cocotb.test()
async def test_every_op_edges(dut):
    """Every operation, SEW and operand form at vl and vstart edges, with all four rounding modes."""
    rng = random.Random(11)
    bench = Bench(dut, seed=11)
    bench.random_vrf()
    await bench.reset()
    program = []
    for op in model.OPS:
        sews = [8, 16] if op in model.WIDENING or op in model.NARROWING else [8, 16, 32]
        lmuls = [1, 2, 4] if op in model.WIDENING or op in model.NARROWING else [1, 2, 4, 8]
        for sew in sews:
            for opnd in model.FORMS[op].split():
                for index, (lmul, edge) in enumerate(zip(lmuls * 2, ["max", "one", "partial", "start",
                                                                      "zero", "past", "max", "lastelem"])):
                    vlmax = lmul * 512 // sew
                    vl, vstart = {
                        "max": (vlmax, 0), "one": (1, 0), "partial": (vlmax - 3, 5),
                        "start": (vlmax, vlmax - 1), "zero": (0, 0), "past": (7, 7),
                        "lastelem": (vlmax, 128 // sew + 1),
                    }[edge]
                    program.append(make_ins(rng, op, sew=sew, lmul=lmul, vl=vl, vstart=vstart,
                                            masked=bool(index % 2), opnd=opnd, vxrm=index % 4))
    await bench.run(program)
    dut._log.info(f"{len(bench.done)} instructions checked")


@cocotb.test()
async def test_fixed_point_rounding(dut):
    """Averaging and clip instructions over all four rounding modes at full vl."""
    rng = random.Random(12)
    bench = Bench(dut, seed=12)
    bench.random_vrf()
    await bench.reset()
    program = []
    for op in ["AADDU", "AADD", "ASUBU", "ASUB", "NCLIPU", "NCLIP", "SADDU", "SADD", "SSUBU", "SSUB"]:
        for vxrm in range(4):
            for _ in range(4):
                ins = make_ins(rng, op, vl=None, vstart=0, vxrm=vxrm)
                ins["vl"] = ins["lmul"] * 512 // ins["sew"]
                program.append(ins)
    await bench.run(program)
    assert sum(r["sat"] for r in bench.done) > 10, "too few saturating instructions"


@cocotb.test()
async def test_random_stalls(dut):
    """Random instruction stream with random grant stalls and dispatch gaps."""
    rng = random.Random(13)
    bench = Bench(dut, stall=0.3, gap=0.3, seed=13)
    bench.random_vrf()
    await bench.reset()
    program = [make_ins(rng, rng.choice(model.OPS)) for _ in range(500)]
    await bench.run(program)
    dut._log.info(f"{len(bench.done)} instructions, {bench.deferred} deferred empty completions")


@cocotb.test()
async def test_back_to_back(dut):
    """Instructions dispatched as soon as the unit is free, many with nothing to write."""
    rng = random.Random(14)
    bench = Bench(dut, stall=0.1, gap=0.5, seed=14)
    bench.random_vrf()
    await bench.reset()
    program = []
    for _ in range(400):
        ins = make_ins(rng, rng.choice(model.OPS), lmul=1)
        if rng.random() < 0.4:
            ins["vl"] = 0
        program.append(ins)
    await bench.run(program)
    # An empty instruction behind a draining one completes after it, in the cycle after the
    # older completion, which observe checks for every completion.
    dut._log.info(f"{bench.deferred} deferred empty completions")
    assert bench.deferred > 10, f"only {bench.deferred} empty instructions waited for an older one"


@cocotb.test()
async def test_dispatch_to_write_back(dut):
    """With every request granted, the first micro-op is granted in the dispatch cycle, a
    first micro-op that writes does so three cycles after dispatch, and the next
    instruction in the unit is granted in the cycle after its predecessor's last grant, or
    in the cycle after the completion of the instruction before that, whichever is later
    (two instructions held at most)."""
    rng = random.Random(15)
    bench = Bench(dut, seed=15)
    bench.random_vrf()
    await bench.reset()
    program = []
    for op in ["ADD", "SADDU", "WADD", "NCLIP", "MSEQ", "MERGE"]:
        for masked in (False, True):
            ins = make_ins(rng, op, lmul=1, vstart=0, masked=masked)
            ins["vl"] = 128 // ins["sew"] * (1 if op in model.COMPARES else 2)
            # distinct destinations and sources that no instruction writes, so no read waits
            ins["vd"], ins["vs2"], ins["vs1"] = 8 + 2 * len(program), 2, 4
            program.append(ins)
    await bench.run(program)
    assert len(bench.done) == len(program)
    records = sorted(bench.done, key=lambda r: r["dispatched"])
    for record in records:
        text = record["text"]
        assert record["grants"][0] == record["dispatched"], \
            f"{text}: dispatched in cycle {record['dispatched']}, first grant in {record['grants'][0]}"
        uops = expected_uops(record["ins"])
        first_writer = next(index for index, (_, write) in enumerate(uops) if write is not None)
        latency = record["first_write"] - record["dispatched"]
        dut._log.info(f"{text}: dispatch to first write-back {latency} cycles, "
                      f"first write by micro-op {first_writer}")
        assert latency == 3 + first_writer, f"{text}: dispatch to first write-back {latency} cycles"
    assert any(r["first_write"] - r["dispatched"] == 3 for r in records)
    for index, newer in enumerate(records[1:], start=1):
        older = records[index - 1]
        want = older["grants"][-1] + 1
        if index >= 2:
            want = max(want, records[index - 2]["completed"] + 1)
        assert newer["grants"][0] == want, \
            f"{newer['text']}: first grant in cycle {newer['grants'][0]}, expected {want}"


@cocotb.test()
async def test_replay_random(dut):
    """Random kills and squashes on a random stream: every destination EG is written exactly once,
    results match the model, and the stop point follows the writes."""
    rng = random.Random(16)
    bench = Bench(dut, stall=0.2, gap=0.2, seed=16, kill=0.06, squash=0.06)
    bench.random_vrf()
    await bench.reset()
    program = [make_ins(rng, rng.choice(model.OPS)) for _ in range(400)]
    await bench.run(program)
    dut._log.info(f"{bench.kills} kills and squashes, {bench.lost} micro-ops replayed")
    assert bench.lost > 100, f"only {bench.lost} micro-ops replayed"


@cocotb.test()
async def test_replay_cost(dut):
    """Compares and narrowing at LMUL 8 with one kill in EX at the first, a middle, a
    mask-completing and the last source micro-op: the killed micro-op and the one behind it
    in RD are granted again, and the last grant comes exactly three cycles later than
    without the kill, wherever the kill was."""
    rng = random.Random(17)
    bench = Bench(dut, seed=17)
    bench.random_vrf()
    await bench.reset()
    cases = []
    for op, sew in (("MSLT", 8), ("MSEQ", 32), ("NCLIP", 8), ("ADD", 16)):
        lmul = 4 if op in model.NARROWING else 8
        for masked in (False, True):
            ins = make_ins(rng, op, sew=sew, lmul=lmul, vl=lmul * 512 // sew, vstart=0, masked=masked)
            total = len(expected_uops(ins))
            for position in (None, 0, total // 2, 7, total - 1):
                cases.append((dict(ins), position, total))
    spans = {}
    for ins, position, total in cases:
        # run() numbers its instructions from ROB index 0
        bench.kill_plan = {0: set() if position is None else {position}}
        start = len(bench.done)
        await bench.run([ins])
        # run() numbers instructions from rob 0, so keep the plan in step
        record = bench.done[start]
        span = record["grants"][-1] - record["grants"][0]
        key = (record["text"], ins["masked"])
        lost = record["lost"]
        if position is None:
            spans[key] = span
            assert lost == 0 and len(record["grants"]) == total
            continue
        want_lost = 1 if position == total - 1 else 2
        assert lost == want_lost, f"{record['text']}: kill at micro-op {position} lost {lost}"
        assert len(record["grants"]) == total + want_lost, \
            f"{record['text']}: {len(record['grants'])} grants for {total} micro-ops"
        assert span == spans[key] + 3, \
            f"{record['text']}: kill at micro-op {position} of {total}: span {span}, without kill {spans[key]}"


@cocotb.test()
async def test_flush(dut):
    """Flush in mid-instruction, after some writes: no later write-back, request or completion,
    and the next instructions run normally from what was written."""
    rng = random.Random(18)
    bench = Bench(dut, stall=0.2, seed=18, kill=0.03, squash=0.03)
    bench.random_vrf()
    await bench.reset()
    for trial in range(30):
        ins = make_ins(rng, rng.choice(["ADD", "MSLTU", "NCLIPU", "WADD", "MERGE"]), vstart=0)
        ins["vl"] = ins["lmul"] * 512 // ins["sew"]
        after = rng.randrange(1, 8)

        def hook(bench, after=after):
            records = list(bench.inflight.values())
            return bool(records) and len(records[0]["grants"]) >= after

        bench.hook = hook
        await bench.run([ins, make_ins(rng, "ADD")])
        bench.hook = None
        await bench.flush()
        await bench.run([make_ins(rng, rng.choice(model.OPS)) for _ in range(3)])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_suppressed_write(dut):
    """A suppressed write-back (rp_wbkill) holds the stop point at that EG after the kill that
    follows and the drain, the instruction does not complete, and a flush frees the unit."""
    rng = random.Random(19)
    bench = Bench(dut, seed=19)
    bench.random_vrf()
    await bench.reset()
    for trial in range(24):
        op = ["ADD", "WADDU", "NSRL", "MSNE"][trial % 4]
        ins = make_ins(rng, op, vstart=rng.choice([0, 3]), masked=bool(trial % 3 == 0))
        ins["vl"] = ins["lmul"] * 512 // ins["sew"]
        writes = [w for _, w in expected_uops(ins) if w is not None]
        if len(writes) < 2:
            continue
        target = rng.randrange(len(writes))
        state = {"phase": 0, "count": 0}

        def hook(bench, target=target, state=state):
            records = list(bench.inflight.values())
            if state["phase"] == 0:
                reservation = bench.reservations.get(bench.cycle + 1)
                if records and reservation is not None and reservation[1] == records[0]["rob"]:
                    if state["count"] == target:
                        # suppress the next write-back, then kill as the trap does and drain
                        bench.wbkill_at.add(bench.cycle + 1)
                        bench.force_kill.add(bench.cycle + 2)
                        state["phase"] = 1
                    state["count"] += 1
                return False
            if state["phase"] == 1:
                bench.hold = True
            state["phase"] += 1
            return state["phase"] > 10

        bench.hook = hook
        await bench.run([ins])
        bench.hook = None
        record = next(iter(bench.inflight.values()))
        assert record["suppressed"] is not None, f"{record['text']}: no write-back was suppressed"
        assert int(dut.stop_valid_o.value) == 1
        assert int(dut.stop_vstart_o.value) == max(ins["vstart"], stop_element(ins, record["suppressed"]))
        bench.hold = False
        await bench.flush()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


# BACK-TO-BACK INSTRUCTIONS
def independent(rng, count, sew=32, lmul=1, vl=None, op="ADD"):
    """Unmasked instructions at full vl that read registers none of them writes."""
    program = []
    dests = list(range(8, 32, lmul))
    for index in range(count):
        ins = make_ins(rng, op, sew=sew, lmul=lmul, vstart=0, masked=False, opnd="vv")
        ins["vl"] = lmul * 512 // sew if vl is None else vl
        ins["vd"] = dests[index % len(dests)]
        ins["vs2"], ins["vs1"] = 0, 0 if lmul >= 4 else lmul
        program.append(ins)
    return program


@cocotb.test()
async def test_no_bubble(dut):
    """Instructions of three micro-ops or more follow each other with no bubble: each first
    micro-op is granted in its dispatch cycle, the cycle after the previous instruction's last
    grant. The measured gap is logged."""
    rng = random.Random(20)
    bench = Bench(dut, seed=20)
    bench.random_vrf()
    await bench.reset()
    for lmul, sew, vl in ((1, 32, 12), (1, 32, 16), (2, 16, None), (8, 32, None)):
        start = len(bench.done)
        await bench.run(independent(rng, 6, sew=sew, lmul=lmul, vl=vl))
        records = sorted(bench.done[start:], key=lambda r: r["dispatched"])
        gaps = [newer["grants"][0] - older["grants"][-1] - 1 for older, newer in zip(records, records[1:])]
        dut._log.info(f"LMUL {lmul} SEW {sew} vl {records[0]['ins']['vl']}: "
                      f"{len(records[0]['grants'])} micro-ops each, bubbles between instructions {gaps}")
        assert gaps == [0] * len(gaps), f"bubbles {gaps}"
        for record in records:
            assert record["grants"][0] == record["dispatched"], f"{record['text']}: first grant after dispatch"
            grants = record["grants"]
            assert grants == list(range(grants[0], grants[0] + len(grants))), f"{record['text']}: grants {grants}"


@cocotb.test()
async def test_rewind_into_older(dut):
    """A kill of the older instruction's last micro-op in EX while the younger one's first is
    in RD: both are lost, the unit sequences the older again, then restarts the younger at its
    first micro-op. A squash alone rewinds only the younger, and a kill in the dispatch cycle
    leaves the new instruction waiting in the free context."""
    rng = random.Random(21)
    bench = Bench(dut, seed=21)
    bench.random_vrf()
    await bench.reset()
    for op in ("ADD", "MSLT", "NCLIP", "WADD", "ADD"):
        for masked in (False, True):
            older = make_ins(rng, op, lmul=1, vstart=0, masked=masked)
            older["vl"] = older["lmul"] * 512 // older["sew"]
            younger = make_ins(rng, rng.choice(["ADD", "MSEQ", "SADD", "NSRL"]), lmul=1, vstart=0, masked=masked)
            younger["vl"] = younger["lmul"] * 512 // younger["sew"]
            total = len(expected_uops(older))
            rob = bench_next_rob(bench)
            bench.kill_plan = {rob: {total - 1}}
            start = len(bench.done)
            await bench.run([older, younger])
            first, second = sorted(bench.done[start:], key=lambda r: r["dispatched"])
            assert first["lost"] >= 1 and second["lost"] >= 1, \
                f"{first['text']}: lost {first['lost']}, younger lost {second['lost']}"
            assert second["grants"][0] < first["grants"][-1] < second["grants"][-1], \
                f"older grants {first['grants']}, younger grants {second['grants']}"
    assert bench.both_lost >= 10, f"only {bench.both_lost} rewinds took micro-ops of both contexts"

    # random kills and squashes on short instructions, so they fall across the hand-over
    bench2 = Bench(dut, seed=22, kill=0.15, squash=0.15, stall=0.1)
    bench2.vrf, bench2.ref = bench.vrf, bench.ref
    bench2.checker_failures = bench.checker_failures
    program = []
    for _ in range(300):
        ins = make_ins(rng, rng.choice(model.OPS), lmul=1)
        if rng.random() < 0.1:
            ins["vl"] = 0
        program.append(ins)
    await bench2.run(program)
    dut._log.info(f"{bench2.both_lost} rewinds across two contexts, {bench2.kill_dispatches} dispatches "
                  f"in a kill or squash cycle")
    assert bench2.both_lost > 5 and bench2.kill_dispatches > 5


def bench_next_rob(bench):
    """ROB index that run() gives the first instruction of its next program."""
    return 0


@cocotb.test()
async def test_flush_two_held(dut):
    """A flush while the unit holds two instructions, the younger with micro-ops granted:
    both are dropped, and the unit is idle with no request, stop point or completion."""
    rng = random.Random(23)
    bench = Bench(dut, seed=23, stall=0.1)
    bench.random_vrf()
    await bench.reset()
    flushed = 0
    for trial in range(20):
        program = independent(rng, 2, sew=rng.choice([8, 16, 32]), lmul=rng.choice([1, 2]))
        after = rng.randrange(1, 3)

        def hook(bench, after=after):
            records = sorted(bench.inflight.values(), key=lambda r: r["dispatched"])
            return len(records) == 2 and len(records[1]["grants"]) >= after

        bench.hook = hook
        await bench.run(program)
        bench.hook = None
        if len(bench.inflight) == 2:
            flushed += 1
        await bench.flush()
        assert int(dut.ex_idle_o.value) == 1, "a context still held after the flush"
        await bench.run([make_ins(rng, rng.choice(model.OPS)) for _ in range(2)])
    assert flushed >= 15, f"only {flushed} flushes with two instructions held"
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_suppressed_write_older(dut):
    """A suppressed write-back of the older instruction while the younger one runs: the stop
    point stays on the older at that EG, neither instruction completes, and the flush frees
    both contexts."""
    rng = random.Random(24)
    bench = Bench(dut, seed=24)
    bench.random_vrf()
    await bench.reset()
    for trial in range(12):
        program = independent(rng, 2, sew=32, lmul=1, op=rng.choice(["ADD", "SADDU", "MERGE"]))
        state = {"phase": 0}

        def hook(bench, state=state):
            records = sorted(bench.inflight.values(), key=lambda r: r["dispatched"])
            if state["phase"] == 0:
                reservation = bench.reservations.get(bench.cycle + 1)
                if len(records) == 2 and records[1]["grants"] and reservation is not None \
                        and reservation[1] == records[0]["rob"]:
                    bench.wbkill_at.add(bench.cycle + 1)
                    bench.force_kill.add(bench.cycle + 2)
                    state["phase"] = 1
                return False
            if state["phase"] == 1:
                bench.hold = True
            state["phase"] += 1
            return state["phase"] > 10

        bench.hook = hook
        await bench.run(program)
        bench.hook = None
        records = sorted(bench.inflight.values(), key=lambda r: r["dispatched"])
        assert len(records) == 2, f"{len(records)} instructions held after a suppressed write-back"
        older = records[0]
        assert older["suppressed"] is not None, f"{older['text']}: no write-back was suppressed"
        assert unit.stop_point(dut) == (1, older["rob"], stop_element(older["ins"], older["suppressed"]))
        bench.hold = False
        await bench.flush()
        assert int(dut.ex_idle_o.value) == 1
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


# WAR GATE
@cocotb.test()
async def test_war_gate(dut):
    """A writer with a WAR record for an older reader in another aligned unit, whose position
    is scripted: each write of relative EG k is granted only once the reader publishes a
    position above k, or its finished older context, or has completed, and the first
    micro-op is held out of its dispatch cycle by ds_first_hold."""
    rng = random.Random(25)
    bench = Bench(dut, seed=25)
    bench.random_vrf()
    await bench.reset()
    other = 1 if int(dut.UNIT.value) == 0 else 0
    cases = [
        ("pos", {"start": 0, "step": 3}, {}),
        ("pos", {"start": 2, "step": 1}, {"ahead": True}),
        ("pos", {"start": 0, "step": 2}, {"first_hold": True}),
        ("other", {"cpl_at": None}, {}),
        ("other", {}, {"cpl_at_dispatch": True}),
        ("done", {}, {}),
        ("pos", {"start": 0, "step": 4, "unit": 2}, {}),
    ]
    for mode, options, flags in cases:
        options = dict(options)
        reader_unit = options.pop("unit", other)
        writer = independent(rng, 1, sew=32, lmul=2)[0]
        ahead = flags.pop("ahead", False)
        writer.update(war=True, **flags)
        reader = unit.Reader(dut, reader_unit, rob=7, mode=mode, **options)
        if mode == "other" and not flags:
            reader.cpl_at = bench.cycle + 30
        if mode == "done":
            reader.done_at = bench.cycle + 20
        bench.reader = reader
        holds = bench.war_holds
        start = len(bench.done)
        await bench.run([writer])
        record = bench.done[start]
        dut._log.info(f"{mode} {options} {flags}: grants {record['grants']}, "
                      f"{bench.war_holds - holds} cycles held by gr_wr_ok")
        if ahead:
            # a reader that stays ahead never holds the writer
            grants = record["grants"]
            assert bench.war_holds == holds and grants == list(range(grants[0], grants[0] + len(grants))), \
                "a reader ahead of the writer held it"
        elif flags.get("cpl_at_dispatch"):
            # held only in the dispatch cycle, by ds_first_hold, and cleared with the completion
            assert bench.war_holds == holds + 1 and record["grants"][0] == record["dispatched"] + 1, \
                "a record of a reader completing at dispatch held the writer"
        else:
            assert bench.war_holds > holds, "the record never held the writer"
        if flags.get("first_hold"):
            assert record["grants"][0] > record["dispatched"], "first micro-op granted under ds_first_hold"
        bench.reader = None
        unit.zero_war(dut)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_war_gate_random(dut):
    """Back-to-back writers that all hold a record of one slow reader, with random kills,
    squashes and stalls: no write passes the reader, and every result matches the model."""
    rng = random.Random(26)
    bench = Bench(dut, seed=26, kill=0.05, squash=0.05, stall=0.1)
    bench.random_vrf()
    await bench.reset()
    for trial in range(4):
        program = independent(rng, 6, sew=rng.choice([8, 16, 32]), lmul=rng.choice([1, 2]))
        for ins in program:
            ins["war"] = True
        bench.reader = unit.Reader(dut, 2, rob=7, mode="pos", start=0, step=rng.choice([2, 5]))
        holds = bench.war_holds
        await bench.run(program)
        assert bench.war_holds > holds
        bench.reader = None
        unit.zero_war(dut)
    dut._log.info(f"{bench.war_holds} cycles held by gr_wr_ok, {bench.lost} micro-ops replayed")
