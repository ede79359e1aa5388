"""Unit test of the multiply unit against a reference model of the RVV 1.0 multiply instructions."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from tb import unit_bench as unit
from tb.unit_bench import CHK_V0, CHK_VD, CHK_VS1, CHK_VS2, EG_BYTES, LMUL_CODE, NEG, NREG, SEW_CODE

VLEN_BYTES = 64
LAT = 5

MUL, MULH, MULHU, MULHSU, WMUL, WMULU, WMULSU, MACC, NMSAC, SMUL = range(10)
OP_NAMES = ["vmul", "vmulh", "vmulhu", "vmulhsu", "vwmul", "vwmulu", "vwmulsu", "vmacc", "vnmsac", "vsmul"]
WIDENING = (WMUL, WMULU, WMULSU)
ACCUMULATE = (MACC, NMSAC)
ALL_OPS = list(range(10))

OPND_VV, OPND_VX = 0, 1
RNU, RNE, RDN, ROD = 0, 1, 2, 3


# REFERENCE MODEL
def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_increment(v, d, vxrm):
    """Rounding increment of roundoff_signed(v, d), RVV 1.0 fixed-point rounding mode."""
    bit = lambda k: (v >> k) & 1
    below = v & ((1 << d) - 1)
    if vxrm == RNU:
        return bit(d - 1)
    if vxrm == RNE:
        return bit(d - 1) & int((v & ((1 << (d - 1)) - 1)) != 0 or bit(d) == 1)
    if vxrm == RDN:
        return 0
    return int(bit(d) == 0 and below != 0)


class VRegs:
    """The architectural register file as bytes, with element access by EEW."""

    def __init__(self, data=None):
        self.data = bytearray(data) if data is not None else bytearray(NREG * VLEN_BYTES)

    def copy(self):
        return VRegs(self.data)

    def get(self, reg, index, eew):
        nbytes = eew // 8
        offset = reg * VLEN_BYTES + index * nbytes
        return int.from_bytes(self.data[offset:offset + nbytes], "little")

    def put(self, reg, index, eew, value):
        nbytes = eew // 8
        offset = reg * VLEN_BYTES + index * nbytes
        self.data[offset:offset + nbytes] = (value & ((1 << eew) - 1)).to_bytes(nbytes, "little")

    def mask_bit(self, index):
        return (self.data[index // 8] >> (index % 8)) & 1

    def eg(self, address):
        return int.from_bytes(self.data[address * EG_BYTES:(address + 1) * EG_BYTES], "little")

    def set_eg(self, address, value):
        self.data[address * EG_BYTES:(address + 1) * EG_BYTES] = value.to_bytes(EG_BYTES, "little")


def execute(ins, regs):
    """Executes one instruction on a copy of regs. Returns the new registers and vxsat."""
    sew = ins["sew"]
    op = ins["op"]
    deew = 2 * sew if op in WIDENING else sew
    out = regs.copy()
    saturated = False
    results = []
    for i in range(ins["vstart"], ins["vl"]):
        if ins["masked"] and not regs.mask_bit(i):
            continue
        a = regs.get(ins["vs2"], i, sew)
        if ins["opnd"] == OPND_VV:
            b = regs.get(ins["vs1"], i, sew)
        else:
            b = ins["scalar"] & ((1 << sew) - 1)
        sa, sb = to_signed(a, sew), to_signed(b, sew)
        if op == MUL:
            r = a * b
        elif op == MULH:
            r = (sa * sb) >> sew
        elif op == MULHU:
            r = (a * b) >> sew
        elif op == MULHSU:
            r = (sa * b) >> sew
        elif op == WMUL:
            r = sa * sb
        elif op == WMULU:
            r = a * b
        elif op == WMULSU:
            r = sa * b
        elif op == MACC:
            r = a * b + regs.get(ins["vd"], i, sew)
        elif op == NMSAC:
            r = -(a * b) + regs.get(ins["vd"], i, sew)
        else:
            v = sa * sb
            r = (v >> (sew - 1)) + round_increment(v, sew - 1, ins["vxrm"])
            high, low = (1 << (sew - 1)) - 1, -(1 << (sew - 1))
            if r > high:
                r, saturated = high, True
            elif r < low:
                r, saturated = low, True
        results.append((i, r))
    for i, r in results:
        out.put(ins["vd"], i, deew, r)
    return out, saturated


def expected_uops(ins):
    """Micro-op sequence the unit requests, as the microarchitecture describes it."""
    sew = ins["sew"]
    wide = ins["op"] in WIDENING
    deew = 2 * sew if wide else sew
    per_eg = 128 // deew
    uops = []
    if ins["vl"] == 0 or ins["vstart"] >= ins["vl"]:
        return uops
    loaded = None
    chk = ins["chk"]
    for d in range(ins["vstart"] // per_eg, (ins["vl"] - 1) // per_eg + 1):
        mask_eg = d * per_eg // 128
        if ins["masked"] and mask_eg != loaded:
            uops.append({"rd_en": 1, "addr": [mask_eg, None, None], "chk": (chk >> CHK_V0) & 1, "wr_en": 0})
            loaded = mask_eg
        src = d // 2 if wide else d
        vv = ins["opnd"] == OPND_VV
        acc = ins["op"] in ACCUMULATE
        rd_en = 1 | (int(vv) << 1) | (int(acc) << 2)
        addr = [ins["vs2"] * 4 + src, ins["vs1"] * 4 + src if vv else None, ins["vd"] * 4 + d if acc else None]
        slot_chk = ((chk >> CHK_VS2) & 1) | (((chk >> CHK_VS1) & 1) << 1) | (((chk >> CHK_VD) & 1) << 2)
        uops.append({"rd_en": rd_en, "addr": addr, "chk": slot_chk & rd_en, "wr_en": 1, "wr_addr": ins["vd"] * 4 + d})
    return uops


# STIMULUS
def vlmax(sew, lmul):
    return lmul * VLEN_BYTES * 8 // sew


def groups(size, exclude_v0=False):
    return [r for r in range(0, NREG, size) if not (exclude_v0 and r == 0)]


def overlaps(a, a_size, b, b_size):
    return a < b + b_size and b < a + a_size


def make_instr(rng, op, sew, lmul, opnd=None, masked=None, vl=None, vstart=None, vxrm=None, vd=None):
    wide = op in WIDENING
    dsize = 2 * lmul if wide else lmul
    if opnd is None:
        opnd = rng.choice([OPND_VV, OPND_VX])
    if masked is None:
        masked = rng.random() < 0.4
    if vl is None:
        vl = rng.choice([vlmax(sew, lmul), rng.randint(1, vlmax(sew, lmul)), rng.randint(0, vlmax(sew, lmul))])
    if vstart is None:
        vstart = 0 if rng.random() < 0.7 else rng.randint(0, min(511, vlmax(sew, lmul)))
    if vxrm is None:
        vxrm = rng.randint(0, 3)
    for _ in range(100):
        vd_pick = vd if vd is not None else rng.choice(groups(dsize, exclude_v0=True))
        vs2 = rng.choice(groups(lmul))
        vs1 = rng.choice(groups(lmul))
        if wide and (overlaps(vd_pick, dsize, vs2, lmul) or (opnd == OPND_VV and overlaps(vd_pick, dsize, vs1, lmul))):
            continue
        break
    else:
        raise ValueError("no legal register choice")
    chk = rng.randint(0, 15) & ~(1 << CHK_VD)
    return {
        "op": op, "sew": sew, "lmul": lmul, "opnd": opnd, "masked": masked, "vl": vl, "vstart": vstart,
        "vxrm": vxrm, "vd": vd_pick, "vs1": vs1, "vs2": vs2, "scalar": rng.getrandbits(32),
        "chk": chk, "prod": rng.getrandbits(5), "wide_vs2": 0,
    }


def random_op_config(rng):
    op = rng.choice(ALL_OPS)
    if op in WIDENING:
        sew = rng.choice([8, 16])
        lmul = rng.choice([1, 2, 4])
    else:
        sew = rng.choice([8, 16, 32])
        lmul = rng.choice([1, 2, 4, 8])
    return op, sew, lmul


def fill_registers(rng, regs, extremes=0.2):
    for r in range(NREG * VLEN_BYTES // 4):
        roll = rng.random()
        if roll < extremes:
            word = rng.choice([0x80808080, 0x80008000, 0x80000000, 0x7F7F7F7F, 0x7FFF7FFF, 0x7FFFFFFF,
                               0xFFFFFFFF, 0x00000000, 0x01010101, 0xC0C0C0C0])
        else:
            word = rng.getrandbits(32)
        regs.data[4 * r:4 * r + 4] = word.to_bytes(4, "little")


# CYCLE ENGINE
class MulBench:
    """Drives the dispatch bus, grants micro-ops with random stalls, serves operands from a register array
    and merges write-backs, checking every grant and completion against the reference model."""

    def __init__(self, dut, rng, grant_rate=0.7, dispatch_rate=0.8, cycle_limit=200000, kill=0.0, squash=0.0):
        self.dut = dut
        self.kill = kill  # chance per cycle of a kill with its squash
        self.squash = squash  # chance per cycle of a squash alone
        self.kill_plan = set()  # (ROB index, micro-op position) killed once in EX1
        self.kills = 0
        self.lost = 0
        self.hook = None  # called every cycle after the grant; True ends the run at once
        self.rng = rng
        self.grant_rate = grant_rate
        self.dispatch_rate = dispatch_rate
        self.cycle_limit = cycle_limit
        self.array = VRegs()
        self.model = VRegs()
        self.cycle = 0
        self.reservations = unit.Reservations()
        self.grants = {}  # grant cycle -> micro-op record
        self.reads = {}  # grant cycle -> operand values
        self.outstanding = []
        self.current = None
        self.next_rob = 0
        self.prev_req = None
        self.completed = []
        self.uop_grant_cycles = []
        self.last_cpl = None  # cycle of the latest completion
        self.both_lost = 0  # rewinds that took micro-ops of both contexts
        self.wbkill_at = set()  # cycles whose write-back the register file suppresses
        self.force_kill = set()  # cycles with a kill and squash
        self.hold = False  # no grants and no dispatch
        self.reader = None  # another aligned unit with an older reader of the destinations
        self.war_holds = 0  # cycles in which gr_wr_ok held a write request
        self.stager = unit.Stager(dut, random.Random(rng.random()))

    def load(self, regs):
        self.array = regs.copy()
        self.model = regs.copy()

    def val(self, name):
        return int(getattr(self.dut, name).value)

    async def reset(self):
        def idle():
            self.drive_idle_dispatch()
            self.dut.gr_gnt_i.value = 0
            self.dut.ex_opd_i.value = 0
            unit.zero_rewind(self.dut)

        self.checker_failures = await unit.reset(self.dut, idle)

    def drive_idle_dispatch(self):
        self.dut.ds_valid_i.value = 0
        unit.drive_random_dispatch(self.dut, self.rng)

    @staticmethod
    def fields(ins):
        fields = {name: ins[name] for name in ("op", "opnd", "wide_vs2", "vd", "vs1", "vs2", "scalar", "vl",
                                                 "vstart", "vxrm", "chk")}
        fields.update(masked=int(ins["masked"]), sew=SEW_CODE[ins["sew"]], lmul=LMUL_CODE[ins["lmul"]])
        return fields

    def drive_dispatch(self, ins):
        unit.drive_dispatch(self.dut, dict(self.fields(ins), rob=ins["rob"], prod=ins["prod"]))

    def name(self, ins):
        form = "vv" if ins["opnd"] == OPND_VV else "vx"
        return (f"{OP_NAMES[ins['op']]}.{form} v{ins['vd']},v{ins['vs2']},v{ins['vs1']} sew{ins['sew']} "
                f"lmul{ins['lmul']} vl{ins['vl']} vstart{ins['vstart']} vm{int(not ins['masked'])} "
                f"vxrm{ins['vxrm']} rob{ins['rob']}")

    async def run(self, program):
        """Runs a list of instructions to completion. The dispatch is driven before the
        grant is decided, since the unit requests its first micro-op in the dispatch cycle."""
        dut = self.dut
        pending = list(program)
        idle_after = 0
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            n = self.cycle
            assert n < self.cycle_limit, "cycle watchdog: the unit stopped making progress"
            dut.rp_wbkill_i.value = int(n in self.wbkill_at)
            dut.ds_war_valid_i.value = 0
            dut.ds_war_rob_i.value = 0
            dut.ds_first_hold_i.value = 0
            await Timer(1, unit="ps")
            self.check_stop(n)
            self.read_stage(n)
            self.write_back(n)
            self.completion(n)
            self.drive_operands(n)
            busy = self.val("ex_busy_o")
            self.stager.cycle()
            if pending and not busy and not self.hold and self.rng.random() < self.dispatch_rate \
                    and self.stager.can_dispatch(id(pending[0])):
                self.dispatch(pending.pop(0), n)
                self.stager.dispatched()
                if pending:
                    self.stager.stage(id(pending[0]), self.fields(pending[0]))
            else:
                self.drive_idle_dispatch()
                if pending and self.stager.staged is None:
                    self.stager.stage(id(pending[0]), self.fields(pending[0]))
                else:
                    self.stager.maybe_again()
            if self.reader is not None and self.reader.shown.get(n) is None:
                self.reader.drive(n)
            await Timer(1, unit="ns")
            self.grant(n)
            if self.hook is not None and self.hook(self):
                return
            if not pending and not self.outstanding:
                idle_after += 1
                if idle_after > LAT + 3:
                    break
        assert self.val("gr_req_o") == 0 or (self.val("gr_first_o") and not self.val("ex_busy_o")), \
            "a request is left after the last instruction"
        assert self.val("ex_busy_o") == 0
        failures = unit.checker_failures(dut) - self.checker_failures
        assert failures == 0, f"the bound checker reported {failures} failed properties"

    def dispatch(self, ins, n):
        ins = dict(ins)
        ins["rob"] = self.next_rob
        self.next_rob = (self.next_rob + 1) % 8
        after, saturated = execute(ins, self.model)
        self.model = after
        entry = {
            "ins": ins, "regs": after.copy(), "sat": saturated, "uops": expected_uops(ins),
            "dispatch": n, "sat_seen": False, "older": len(self.outstanding), "granted": 0,
            "grant_cycles": [], "first_wb": None, "written": set(), "lost": 0,
        }
        self.outstanding.append(entry)
        self.current = entry
        self.drive_dispatch(ins)
        if ins.get("war"):
            valid, robs = self.reader.record()
            self.dut.ds_war_valid_i.value = valid
            self.dut.ds_war_rob_i.value = robs
            if ins.get("cpl_at_dispatch"):
                self.reader.cpl_at = n
            self.reader.drive(n)
            # the issue unit holds the first micro-op while its record does not pass
            first = next(u["wr_addr"] for u in entry["uops"] if u["wr_en"]) - 4 * ins["vd"]
            if not self.reader.passes(n, first):
                ins["first_hold"] = True
        self.dut.ds_first_hold_i.value = int(bool(ins.get("first_hold")))

    def read_stage(self, n):
        record = self.grants.get(n - 1)
        if record is None:
            return
        values = []
        for slot in range(3):
            if (record["rd_en"] >> slot) & 1:
                values.append(self.array.eg(record["addr"][slot]))
            else:
                values.append(None)
        self.reads[n - 1] = values

    def write_back(self, n):
        record = self.grants.pop(n - LAT, None)
        sat_valid = self.val("sat_valid_o")
        bmask = self.val("wb_bmask_o")
        if record is None or not record["wr_en"]:
            assert not sat_valid, f"cycle {n}: saturation report without a write-back"
            assert bmask == 0, f"cycle {n}: write-back mask without a live write grant"
            return
        data = self.val("wb_data_o")
        written = record["entry"]["written"]
        assert record["wr_addr"] not in written, f"cycle {n}: EG {record['wr_addr']} written twice by {self.name(record['entry']['ins'])}"
        written.add(record["wr_addr"])
        if record["entry"]["first_wb"] is None:
            record["entry"]["first_wb"] = n
        old = self.array.eg(record["wr_addr"])
        if self.val("rp_wbkill_i"):
            # the register file suppresses the write, so the EG keeps its old value
            written.discard(record["wr_addr"])
            record["entry"]["suppressed"] = record["wr_addr"]
            data, bmask = old, 0
        record["entry"]["last_wb"] = n
        self.array.set_eg(record["wr_addr"], unit.merge(old, data, bmask))
        self.reservations.drop_before(n)
        if sat_valid:
            assert self.val("sat_rob_o") == record["rob"], f"cycle {n}: saturation report names the wrong ROB entry"
            record["entry"]["sat_seen"] = True

    def completion(self, n):
        if not self.val("cpl_valid_o"):
            return
        assert self.outstanding, f"cycle {n}: completion with nothing outstanding"
        entry = self.outstanding.pop(0)
        ins = entry["ins"]
        assert self.val("cpl_rob_o") == ins["rob"], f"cycle {n}: completion of ROB {self.val('cpl_rob_o')}, expected {ins['rob']}"
        assert entry["granted"] == len(entry["uops"]), f"{self.name(ins)}: completed after {entry['granted']} of {len(entry['uops'])} micro-ops"
        assert not any(g["entry"] is entry for g in self.grants.values() if g["wr_en"]), f"{self.name(ins)}: completed before its last write-back"
        if not entry["uops"]:
            # the cycle after dispatch, or the cycle after the older instruction's completion
            want = entry["dispatch"] + 1
            if self.last_cpl is not None:
                want = max(want, self.last_cpl + 1)
            assert n == want, f"{self.name(ins)}: no-work completion in cycle {n}, expected {want}"
        if self.array.data != entry["regs"].data:
            for address in range(NEG):
                got, want = self.array.eg(address), entry["regs"].eg(address)
                if got != want:
                    raise AssertionError(f"{self.name(ins)}: v{address // 4} EG {address % 4} is {got:032x}, expected {want:032x}")
        assert entry["sat_seen"] == entry["sat"], f"{self.name(ins)}: vxsat report {entry['sat_seen']}, expected {entry['sat']}"
        self.completed.append(entry)
        entry["completed"] = n
        self.last_cpl = n

    def check_stop(self, n):
        """The stop point names the oldest instruction held, and its first element not written."""
        valid = self.val("stop_valid_o")
        working = [e for e in self.outstanding if e["uops"]]
        if not working:
            assert not valid, f"cycle {n}: stop point with no instruction that has work outstanding"
            return
        entry = working[0]
        ins = entry["ins"]
        deew = 2 * ins["sew"] if ins["op"] in WIDENING else ins["sew"]
        dests = [u["wr_addr"] for u in entry["uops"] if u["wr_en"]]
        first = next((a for a in dests if a not in entry["written"]), None)
        if entry.get("suppressed") is not None:
            first = entry["suppressed"]
        want = ins["vstart"] if first is None else max(ins["vstart"], (first - 4 * ins["vd"]) * (128 // deew))
        got = unit.stop_point(self.dut)
        assert got == (1, ins["rob"], want), f"cycle {n}: {self.name(ins)}: stop point {got}, expected (1, {ins['rob']}, {want})"

    def inject(self, n):
        """Kill and squash decision for this cycle. Returns True when one is driven."""
        dut = self.dut
        ex = self.grants.get(n - 2)
        rd = self.grants.get(n - 1)
        planned = ex is not None and (ex["entry"]["ins"]["rob"], ex["index"]) in self.kill_plan
        kill = unit.rewind_choice(self.rng, planned, self.kill, self.squash, forced=n in self.force_kill)
        if kill is None:
            return False
        if planned:
            self.kill_plan.discard((ex["entry"]["ins"]["rob"], ex["index"]))
        unit.drive_rewind(dut, kill)
        dut.gr_gnt_i.value = 0
        self.kills += 1
        self.prev_req = None
        if ex is not None and rd is not None and kill and ex["entry"] is not rd["entry"]:
            self.both_lost += 1
        for cycle, record in ((n - 2, ex if kill else None), (n - 1, rd)):
            if record is None:
                continue
            del self.grants[cycle]
            self.reads.pop(cycle, None)
            if record["wr_en"]:
                self.reservations.take(cycle + LAT)
            record["entry"]["granted"] -= 1
            record["entry"]["lost"] += 1
            self.lost += 1
        return True

    async def flush(self):
        """One-cycle flush: every instruction in flight is dropped and the model restarts from
        what was written."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        n = self.cycle
        self.check_stop(n)
        self.read_stage(n)
        self.write_back(n)
        self.completion(n)
        self.drive_operands(n)
        self.drive_idle_dispatch()
        dut.gr_gnt_i.value = 0
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        dut.flush_i.value = 1
        self.outstanding = []
        self.current = None
        self.prev_req = None
        self.grants = {}
        self.reservations = unit.Reservations()
        self.stager.dispatched()
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.flush_i.value = 0
        assert self.val("ex_busy_o") == 0 and self.val("gr_req_o") == 0 and self.val("stop_valid_o") == 0, \
            "unit not idle after a flush"
        assert self.val("cpl_valid_o") == 0 and self.val("wb_bmask_o") == 0, "write-back or completion after a flush"
        self.model = self.array.copy()

    def drive_operands(self, n):
        values = self.reads.pop(n - unit.OPERAND_DELAY, None)
        slots = []
        for slot in range(unit.SLOTS):
            value = values[slot] if values is not None and values[slot] is not None else self.rng.getrandbits(unit.EG_BITS)
            slots.append(value)
        unit.drive_operands(self.dut, slots)

    def grant(self, n):
        dut = self.dut
        dut.rp_kill_i.value = 0
        dut.rp_squash_i.value = 0
        if self.inject(n):
            return
        if self.hold:
            dut.gr_gnt_i.value = 0
            return
        if not self.val("gr_req_o") or (self.val("gr_first_o") and not self.val("ds_valid_i")):
            # a staged first micro-op is granted only with its dispatch
            assert self.prev_req is None, f"cycle {n}: request dropped before its grant"
            dut.gr_gnt_i.value = 0
            return
        request = unit.read_request(dut)
        fields = request._asdict()
        fields["rd_en"] = self.val("gr_rd_en_o")
        fields["addr"] = fields.pop("rd_addr")
        fields["chk"] = self.val("gr_rd_chk_o")
        del fields["rd_chk"]
        if self.prev_req is not None:
            assert fields == self.prev_req, f"cycle {n}: request changed before its grant"
        # The request belongs to the instruction its ROB index names: after a rewind into the
        # older context that is not the latest one dispatched.
        entry = next((e for e in self.outstanding if e["ins"]["rob"] == fields["rob"]), None)
        assert entry is not None, f"cycle {n}: request of ROB {fields['rob']}, which is not outstanding"
        ins = entry["ins"]
        younger = [e for e in self.outstanding if e["dispatch"] > entry["dispatch"] and e["granted"]]
        assert not younger, f"cycle {n}: {self.name(ins)} requested while a younger instruction holds grants"
        assert entry["granted"] < len(entry["uops"]), f"{self.name(ins)}: more micro-ops than destination element groups"
        want = entry["uops"][entry["granted"]]
        label = f"{self.name(ins)} micro-op {entry['granted']}"
        assert fields["rd_en"] == want["rd_en"], f"{label}: reads {fields['rd_en']:03b}, expected {want['rd_en']:03b}"
        for slot in range(3):
            if want["addr"][slot] is not None:
                assert fields["addr"][slot] == want["addr"][slot], f"{label}: slot {slot} reads EG {fields['addr'][slot]}, expected {want['addr'][slot]}"
        assert fields["chk"] == want["chk"], f"{label}: checks {fields['chk']:03b}, expected {want['chk']:03b}"
        assert fields["wr_en"] == want["wr_en"], f"{label}: write enable {fields['wr_en']}"
        if want["wr_en"]:
            assert fields["wr_addr"] == want["wr_addr"], f"{label}: writes EG {fields['wr_addr']}, expected {want['wr_addr']}"
        assert fields["rob"] == ins["rob"] and fields["prod"] == ins["prod"], f"{label}: wrong ROB index or producers"
        if fields["wr_en"] and not self.val("gr_wr_ok_o"):
            # the WAR gate holds the write
            self.war_holds += 1
            dut.gr_gnt_i.value = 0
            self.prev_req = fields
            return
        if fields["wr_en"] and ins.get("war") and self.reader is not None:
            index = fields["wr_addr"] - 4 * ins["vd"]
            assert self.reader.passes(n, index), f"cycle {n}: {label} writes relative EG {index} before the reader passed it"
        # in-pipeline rule: no read of an EG with a granted write still ahead
        ready = not self.reservations.blocks([request.rd_addr[s] for s in range(unit.SLOTS) if request.rd_en[s]], n)
        if ready and self.rng.random() < self.grant_rate:
            dut.gr_gnt_i.value = 1
            record = dict(fields)
            record["entry"] = entry
            record["index"] = entry["granted"]
            self.grants[n] = record
            entry["granted"] += 1
            entry["grant_cycles"].append(n)
            self.uop_grant_cycles.append(n)
            if fields["wr_en"]:
                self.reservations.reserve(n + LAT, fields["wr_addr"])
            self.prev_req = None
        else:
            dut.gr_gnt_i.value = 0
            self.prev_req = fields


async def start(dut, seed, **options):
    rng = random.Random(seed)
    bench = MulBench(dut, rng, **options)
    await bench.reset()
    regs = VRegs()
    fill_registers(rng, regs)
    bench.load(regs)
    return bench, rng


# TESTS
@cocotb.test()
async def test_each_operation(dut):
    """Every operation at every SEW, .vv and .vx, masked and unmasked, random LMUL and vl."""
    bench, rng = await start(dut, 1)
    program = []
    for op in ALL_OPS:
        for sew in ([8, 16] if op in WIDENING else [8, 16, 32]):
            for opnd in (OPND_VV, OPND_VX):
                for masked in (False, True):
                    lmul = rng.choice([1, 2, 4] if op in WIDENING else [1, 2, 4, 8])
                    program.append(make_instr(rng, op, sew, lmul, opnd=opnd, masked=masked, vstart=0))
    await bench.run(program)
    assert len(bench.completed) == len(program)


@cocotb.test()
async def test_lmul_and_widening(dut):
    """Every LMUL at full vl, widening at SEW 8 and 16 with LMUL 1 to 4."""
    bench, rng = await start(dut, 2)
    program = []
    for op in ALL_OPS:
        for sew in ([8, 16] if op in WIDENING else [8, 16, 32]):
            for lmul in ([1, 2, 4] if op in WIDENING else [1, 2, 4, 8]):
                program.append(make_instr(rng, op, sew, lmul, vl=vlmax(sew, lmul), vstart=0))
    await bench.run(program)
    assert len(bench.completed) == len(program)


@cocotb.test()
async def test_vl_vstart_edges(dut):
    """vl 0, vstart at or above vl, vstart and vl on and beside element group and mask group edges."""
    bench, rng = await start(dut, 3)
    program = []
    for op in (MUL, WMUL, MACC, SMUL):
        for sew in ([8, 16] if op in WIDENING else [8, 16, 32]):
            lmul = 4 if op in WIDENING else 8
            top = vlmax(sew, lmul)
            per_eg = 128 // (2 * sew if op in WIDENING else sew)
            cases = [(0, 0), (0, 5), (1, 0), (top, top - 1), (top, 0), (7, 7), (7, 9),
                     (per_eg, per_eg - 1), (per_eg + 1, per_eg), (2 * per_eg - 1, per_eg - 1),
                     (min(top, 129), 127), (min(top, 256), 128), (top, min(511, top)), (3, 500)]
            for vl, vstart in cases:
                program.append(make_instr(rng, op, sew, lmul, vl=vl, vstart=vstart, masked=rng.random() < 0.5))
    # no-work instructions behind work still in the pipeline
    for _ in range(10):
        op, sew, lmul = random_op_config(rng)
        program.append(make_instr(rng, op, sew, lmul, vstart=0))
        program.append(make_instr(rng, op, sew, lmul, vl=0, vstart=0))
        program.append(make_instr(rng, op, sew, lmul, vl=3, vstart=4))
    await bench.run(program)
    assert len(bench.completed) == len(program)


@cocotb.test()
async def test_vsmul_rounding(dut):
    """vsmul in every rounding mode and SEW on operands near the limits, with the vxsat reports."""
    bench, rng = await start(dut, 4)
    regs = VRegs()
    fill_registers(rng, regs, extremes=0.6)
    bench.load(regs)
    program = []
    for vxrm in (RNU, RNE, RDN, ROD):
        for sew in (8, 16, 32):
            for opnd in (OPND_VV, OPND_VX):
                for masked in (False, True):
                    ins = make_instr(rng, SMUL, sew, rng.choice([1, 2, 4, 8]), opnd=opnd, masked=masked, vxrm=vxrm, vstart=0)
                    if opnd == OPND_VX:
                        ins["scalar"] = rng.choice([0x80808080, 0x80008000, 0x80000000, 0x7FFFFFFF, rng.getrandbits(32)])
                    program.append(ins)
    # one lone saturating element, masked and unmasked
    for sew in (8, 16, 32):
        for masked in (False, True):
            ins = make_instr(rng, SMUL, sew, 1, opnd=OPND_VX, masked=masked, vl=vlmax(sew, 1), vstart=0)
            ins["scalar"] = 1 << (sew - 1)
            program.append(ins)
    await bench.run(program)
    saturated = sum(1 for e in bench.completed if e["sat"])
    assert 0 < saturated < len(program), f"stimulus gave {saturated} saturating vsmul of {len(program)}"


@cocotb.test()
async def test_macc_chain(dut):
    """vmacc and vnmsac into v8 repeated back to back, each reading the previous result."""
    bench, rng = await start(dut, 5, dispatch_rate=1.0, grant_rate=0.9)
    program = []
    for sew in (8, 16, 32):
        for lmul in (1, 2, 8):
            for step in range(6):
                op = MACC if step % 3 else NMSAC
                program.append(make_instr(rng, op, sew, lmul, vd=8, vl=vlmax(sew, lmul), vstart=0, masked=step == 4))
    await bench.run(program)
    assert len(bench.completed) == len(program)


@cocotb.test()
async def test_random_mix(dut):
    """Random operations, SEW, LMUL, forms, masks, vl and vstart with random grant stalls."""
    bench, rng = await start(dut, 6, grant_rate=0.6, dispatch_rate=0.7)
    program = []
    for _ in range(250):
        op, sew, lmul = random_op_config(rng)
        program.append(make_instr(rng, op, sew, lmul))
    await bench.run(program)
    assert len(bench.completed) == len(program)


@cocotb.test()
async def test_throughput(dut):
    """With every request granted, micro-ops of one instruction are granted on consecutive cycles."""
    bench, rng = await start(dut, 7, grant_rate=1.0, dispatch_rate=1.0)
    program = [make_instr(rng, MUL, 8, 8, vl=512, vstart=0, masked=False, vd=8),
               make_instr(rng, MULHU, 32, 8, vl=128, vstart=0, masked=True, vd=16)]
    await bench.run(program)
    cycles = bench.uop_grant_cycles
    first = cycles[:32]
    assert first == list(range(first[0], first[0] + 32)), f"grants of the first instruction on cycles {first}"
    second = cycles[32:]
    assert len(second) == 33 and second == list(range(second[0], second[0] + 33)), f"grants of the second instruction on cycles {second}"
    # the second instruction is dispatched in the cycle after the first's last grant and
    # granted at once, so the grants run on without a bubble
    assert second[0] == first[-1] + 1, f"first instruction's last grant in cycle {first[-1]}, second's first in {second[0]}"


@cocotb.test()
async def test_dispatch_to_write_back(dut):
    """With every request granted, the first micro-op is granted in the dispatch cycle and the
    first write-back comes five cycles after dispatch, or six behind a mask load."""
    bench, rng = await start(dut, 8, grant_rate=1.0, dispatch_rate=1.0)
    program = []
    for op in (MUL, WMUL, MACC, SMUL):
        for masked in (False, True):
            sew = 16 if op in WIDENING else 32
            # distinct destinations and sources that no instruction writes, so no read waits
            program.append(make_instr(rng, op, sew, 1, masked=masked, vl=vlmax(sew, 1), vstart=0,
                                      vd=8 + 2 * len(program)))
            program[-1]["vs2"], program[-1]["vs1"] = 2, 4
    await bench.run(program)
    assert len(bench.completed) == len(program)
    for entry in bench.completed:
        label = bench.name(entry["ins"])
        first_grant = entry["grant_cycles"][0]
        assert first_grant == entry["dispatch"], f"{label}: dispatched in cycle {entry['dispatch']}, first grant in {first_grant}"
        latency = entry["first_wb"] - entry["dispatch"]
        dut._log.info(f"{label}: dispatch to first write-back {latency} cycles")
        want = LAT + (1 if entry["ins"]["masked"] else 0)
        assert latency == want, f"{label}: dispatch to first write-back {latency} cycles, expected {want}"


@cocotb.test()
async def test_replay_random(dut):
    """Random kills and squashes on a random stream: every destination EG is written exactly once,
    results match the model, and the stop point follows the writes."""
    bench, rng = await start(dut, 9, grant_rate=0.7, dispatch_rate=0.8, kill=0.06, squash=0.06)
    program = []
    for _ in range(250):
        op, sew, lmul = random_op_config(rng)
        program.append(make_instr(rng, op, sew, lmul))
    await bench.run(program)
    assert len(bench.completed) == len(program)
    dut._log.info(f"{bench.kills} kills and squashes, {bench.lost} micro-ops replayed")
    assert bench.lost > 100, f"only {bench.lost} micro-ops replayed"


@cocotb.test()
async def test_macc_chain_replay(dut):
    """vmacc and vnmsac chains into v8 with kills in the middle of each instruction: no product
    is added twice and the chain matches the model."""
    bench, rng = await start(dut, 10, dispatch_rate=1.0, grant_rate=0.9, kill=0.04, squash=0.04)
    program = []
    for sew in (8, 16, 32):
        for lmul in (1, 2, 8):
            for step in range(6):
                op = MACC if step % 3 else NMSAC
                program.append(make_instr(rng, op, sew, lmul, vd=8, vl=vlmax(sew, lmul), vstart=0, masked=step == 4))
    for index, ins in enumerate(program):
        count = len(expected_uops(dict(ins)))
        bench.kill_plan.add((index % 8, count // 2))
    await bench.run(program)
    assert len(bench.completed) == len(program)
    killed = sum(1 for e in bench.completed if e["lost"])
    dut._log.info(f"{killed} of {len(program)} instructions lost micro-ops, {bench.lost} in all")
    assert killed >= len(program) // 2


@cocotb.test()
async def test_flush(dut):
    """Flush in mid-instruction: no later write-back, request or completion, and the next
    instructions run normally from what was written."""
    bench, rng = await start(dut, 11, kill=0.03, squash=0.03)
    for trial in range(30):
        op, sew, lmul = random_op_config(rng)
        after = rng.randrange(1, 8)

        def hook(bench, after=after):
            return bool(bench.outstanding) and bench.outstanding[0]["granted"] >= after

        bench.hook = hook
        await bench.run([make_instr(rng, op, sew, lmul, vstart=0), make_instr(rng, MUL, 8, 1)])
        bench.hook = None
        await bench.flush()
        more = []
        for _ in range(3):
            op, sew, lmul = random_op_config(rng)
            more.append(make_instr(rng, op, sew, lmul))
        await bench.run(more)


# BACK-TO-BACK INSTRUCTIONS
def independent(rng, count, op=None, sew=32, lmul=1):
    """Unmasked .vv instructions at full vl into distinct destinations."""
    program = []
    dests = list(range(8, 32, lmul))
    for index in range(count):
        program.append(make_instr(rng, MUL if op is None else op, sew, lmul, opnd=OPND_VV, masked=False,
                                  vl=vlmax(sew, lmul), vstart=0, vd=dests[index % len(dests)]))
    return program


@cocotb.test()
async def test_back_to_back_write_back(dut):
    """Two independent vmul.vv at LMUL 1: the second's first write-back comes one cycle after
    the first's last, with no bubble between their grants. A third instruction behind two of
    four micro-ops starts one cycle late, because the first is still writing back. Longer
    instructions follow each other with no bubble at all."""
    bench, rng = await start(dut, 30, grant_rate=1.0, dispatch_rate=1.0)
    program = independent(rng, 3)
    await bench.run(program)
    first, second, third = bench.completed[-3:]
    gap = second["first_wb"] - first["last_wb"]
    dut._log.info(f"vmul.vv LMUL 1: first write-back of the second {gap} cycle(s) after the last of the first")
    assert gap == 1, f"second's first write-back {gap} cycles after the first's last"
    assert second["grant_cycles"][0] == first["grant_cycles"][-1] + 1
    late = third["grant_cycles"][0] - second["grant_cycles"][-1] - 1
    dut._log.info(f"third instruction: {late} cycle(s) of bubble behind two of four micro-ops")
    assert late == 1, f"third instruction started {late} cycles late"
    for lmul in (2, 8):
        start_index = len(bench.completed)
        await bench.run(independent(rng, 4, lmul=lmul))
        done = bench.completed[start_index:]
        gaps = [b["grant_cycles"][0] - a["grant_cycles"][-1] - 1 for a, b in zip(done, done[1:])]
        dut._log.info(f"LMUL {lmul}: bubbles between instructions {gaps}")
        assert gaps == [0] * len(gaps), f"LMUL {lmul}: bubbles {gaps}"


@cocotb.test()
async def test_rewind_into_older(dut):
    """Kills of the older instruction's last micro-op while the younger one has started, and
    random kills and squashes across the hand-over: every EG is written once and the results
    match the model."""
    bench, rng = await start(dut, 31, grant_rate=1.0, dispatch_rate=1.0)
    for trial in range(12):
        op, sew, lmul = random_op_config(rng)
        older = make_instr(rng, op, sew, lmul, vl=vlmax(sew, lmul), vstart=0)
        younger = make_instr(rng, MUL, 32, 1, vl=16, vstart=0)
        count = len(expected_uops(dict(older)))
        bench.kill_plan.add((bench.next_rob, count - 1))
        await bench.run([older, younger])
    dut._log.info(f"{bench.both_lost} kills took micro-ops of both contexts")
    assert bench.both_lost >= 10, f"only {bench.both_lost} kills took micro-ops of both contexts"
    bench.kill, bench.squash, bench.grant_rate = 0.12, 0.12, 0.9
    program = []
    for _ in range(400):
        op, sew, lmul = random_op_config(rng)
        program.append(make_instr(rng, op, sew, 1, vl=None if rng.random() < 0.9 else 0))
    before = bench.both_lost
    await bench.run(program)
    dut._log.info(f"{bench.both_lost - before} more in a random stream, {bench.lost} micro-ops replayed")
    assert bench.both_lost - before > 5


@cocotb.test()
async def test_flush_two_held(dut):
    """A flush while the unit holds two instructions, the younger with micro-ops granted:
    both contexts are dropped and the unit is idle."""
    bench, rng = await start(dut, 32, grant_rate=0.9, dispatch_rate=1.0)
    flushed = 0
    for trial in range(20):
        after = rng.randrange(1, 3)

        def hook(bench, after=after):
            return len(bench.outstanding) == 2 and bench.outstanding[1]["granted"] >= after

        bench.hook = hook
        await bench.run(independent(rng, 2, lmul=rng.choice([1, 2])))
        bench.hook = None
        flushed += len(bench.outstanding) == 2
        await bench.flush()
        assert bench.val("ex_idle_o") == 1, "a context still held after the flush"
        await bench.run([make_instr(rng, *random_op_config(rng)) for _ in range(2)])
    assert flushed >= 15, f"only {flushed} flushes with two instructions held"


@cocotb.test()
async def test_suppressed_write_older(dut):
    """A suppressed write-back of the older instruction while the younger one runs: the stop
    point stays on the older at that EG, nothing completes, and the flush frees both."""
    bench, rng = await start(dut, 33, grant_rate=1.0, dispatch_rate=1.0)
    for trial in range(10):
        state = {"phase": 0}

        def hook(bench, state=state):
            n = bench.cycle
            if state["phase"] == 0:
                if len(bench.outstanding) == 2 and bench.outstanding[1]["granted"]:
                    older = bench.outstanding[0]
                    due = bench.grants.get(n + 1 - LAT)
                    if due is not None and due["entry"] is older and due["wr_en"]:
                        bench.wbkill_at.add(n + 1)
                        bench.force_kill.add(n + 2)
                        state["phase"] = 1
                return False
            if state["phase"] == 1:
                bench.hold = True
            state["phase"] += 1
            return state["phase"] > 10

        bench.hook = hook
        await bench.run(independent(rng, 2, lmul=2))
        bench.hook = None
        assert len(bench.outstanding) == 2, f"{len(bench.outstanding)} instructions held after a suppressed write"
        older = bench.outstanding[0]
        ins = older["ins"]
        assert older.get("suppressed") is not None, "no write-back was suppressed"
        want = (older["suppressed"] - 4 * ins["vd"]) * (128 // ins["sew"])
        assert unit.stop_point(dut) == (1, ins["rob"], want)
        bench.hold = False
        await bench.flush()
        assert bench.val("ex_idle_o") == 1


# WAR GATE
@cocotb.test()
async def test_war_gate(dut):
    """A writer with a WAR record for an older reader in an ALU, whose position is scripted:
    each write of relative EG k is granted only once the reader passes k, and no later."""
    bench, rng = await start(dut, 34, grant_rate=1.0, dispatch_rate=1.0)
    cases = [
        ("pos", {"start": 0, "step": 3}, {}),
        ("pos", {"start": 2, "step": 1}, {"ahead": True}),
        ("other", {}, {"cpl_at_dispatch": True}),
        ("other", {"cpl_in": 25}, {}),
        ("done", {"done_in": 15}, {}),
        ("pos", {"start": 0, "step": 2, "unit": 1}, {}),
    ]
    for mode, options, flags in cases:
        options = dict(options)
        flags = dict(flags)
        reader_unit = options.pop("unit", 0)
        cpl_in = options.pop("cpl_in", None)
        done_in = options.pop("done_in", None)
        ahead = flags.pop("ahead", False)
        writer = independent(rng, 1, lmul=2)[0]
        writer.update(war=True, **flags)
        reader = unit.Reader(dut, reader_unit, rob=7, mode=mode, **options)
        if cpl_in is not None:
            reader.cpl_at = bench.cycle + cpl_in
        if done_in is not None:
            reader.done_at = bench.cycle + done_in
        bench.reader = reader
        holds = bench.war_holds
        await bench.run([writer])
        entry = bench.completed[-1]
        grants = entry["grant_cycles"]
        dut._log.info(f"{mode} {options} {flags}: grants {grants}, {bench.war_holds - holds} cycles held by gr_wr_ok")
        if ahead:
            assert bench.war_holds == holds and grants == list(range(grants[0], grants[0] + len(grants)))
        elif flags.get("cpl_at_dispatch"):
            assert bench.war_holds == holds + 1 and grants[0] == entry["dispatch"] + 1
        else:
            assert bench.war_holds > holds, "the record never held the writer"
        bench.reader = None
        unit.zero_war(dut)
