"""Cycle-level surroundings of rgv_issue for its unit test: commit, execution units and
scoreboard stand-ins, an issue-port driver and the checks made at every allocation."""

import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly

import rvv_ref

NU = 5
NA = 3  # aligned units: ALU 0, ALU 1, multiply
ROB_DEPTH = 8
IQ_CAPACITY = 9  # 8 queue entries and the dispatch register
# fields that the staging bus carries ahead of the dispatch bus
STAGED = ("op", "masked", "opnd", "wide_vs2", "vd", "vs1", "vs2", "scalar", "rs2", "sew", "lmul", "vl", "vstart",
          "vxrm", "chk", "mop", "eew")


def mask_of(regs):
    value = 0
    for r in regs:
        value |= 1 << r
    return value


def regs_of(mask):
    return {i for i in range(128) if (mask >> i) & 1}


# INSTRUCTION ENCODERS
def opv(funct6, vm, vs2, vs1, funct3, vd):
    return (funct6 << 26) | (vm << 25) | (vs2 << 20) | (vs1 << 15) | (funct3 << 12) | (vd << 7) | 0x57


def vsetvli(rd, rs1, vtypei):
    return ((vtypei & 0x7FF) << 20) | (rs1 << 15) | (0b111 << 12) | (rd << 7) | 0x57


def vsetivli(rd, uimm, vtypei):
    return (0b11 << 30) | ((vtypei & 0x3FF) << 20) | (uimm << 15) | (0b111 << 12) | (rd << 7) | 0x57


def vsetvl(rd, rs1, rs2):
    return (0b1000000 << 25) | (rs2 << 20) | (rs1 << 15) | (0b111 << 12) | (rd << 7) | 0x57


def csr_insn(funct3, number, rs1, rd):
    return (number << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | 0x73


def mem_insn(store, nf, mew, mop, vm, rs2, rs1, width, vd):
    opcode = rvv_ref.OPC_STORE_FP if store else rvv_ref.OPC_LOAD_FP
    return ((nf << 29) | (mew << 28) | (mop << 26) | (vm << 25) | (rs2 << 20) | (rs1 << 15)
            | (width << 12) | (vd << 7) | opcode)


def vtype_bits(sew_code, lmul_code, vta=0, vma=0):
    return (vma << 7) | (vta << 6) | (sew_code << 3) | lmul_code


class Stimulus:
    """Random instruction stream over the whole subset, with illegal encodings mixed in."""

    def __init__(self, rng, count, alu_only=False):
        self.rng = rng
        self.left = count
        self.alu_only = alu_only
        self.lmul = 1
        self.sew = 8

    def _reg(self, size):
        if self.rng.random() < 0.85:
            size = max(1, min(8, size))
            return self.rng.randrange(0, 32, size)
        return self.rng.randrange(32)

    def _scalar(self):
        choice = self.rng.random()
        if choice < 0.3:
            return self.rng.randrange(16)
        if choice < 0.5:
            return 0xFFFF_FFFF - self.rng.randrange(16)
        return self.rng.getrandbits(32)

    def _vset(self):
        rng = self.rng
        if rng.random() < 0.85:
            sew_code, lmul_code = rng.randrange(3), rng.randrange(4)
            vtype = vtype_bits(sew_code, lmul_code, rng.randrange(2), rng.randrange(2))
            self.sew, self.lmul = 8 << sew_code, 1 << lmul_code
        else:
            vtype = rng.choice([0b101, 0b110, 0b111, 0b100, 0b011000, 0b100000, 1 << 8, 1 << 10,
                                rng.getrandbits(11)])
        avl = rng.choice([0, 1, rng.randrange(1, 600), 512, 513, 1 << 20, 0xFFFF_FFFF,
                          rng.randrange(1, 70)])
        rd = 0 if rng.random() < 0.3 else rng.randrange(1, 32)
        rs1 = 0 if rng.random() < 0.2 else rng.randrange(1, 32)
        kind = rng.randrange(3)
        if kind == 0:
            return vsetvli(rd, rs1, vtype), avl, 0
        if kind == 1:
            return vsetivli(rd, rng.randrange(32), vtype & 0x3FF), 0, 0
        if rng.random() < 0.1:
            vtype |= rng.choice([1 << 31, 1 << 30, 1 << 12])
        return vsetvl(rd, rs1, rng.randrange(32)), avl, vtype

    def _csr(self):
        rng = self.rng
        numbers = [rvv_ref.CSR_VSTART, rvv_ref.CSR_VXSAT, rvv_ref.CSR_VXRM, rvv_ref.CSR_VCSR,
                   rvv_ref.CSR_VL, rvv_ref.CSR_VTYPE, rvv_ref.CSR_VLENB]
        number = rng.choice(numbers) if rng.random() < 0.9 else rng.getrandbits(12)
        funct3 = rng.choice([1, 2, 3, 5, 6, 7]) if rng.random() < 0.95 else rng.choice([0, 4])
        rs1 = 0 if rng.random() < 0.35 else rng.randrange(1, 32)
        value = rng.choice([0, 1, 2, 3, 5, rng.randrange(64), rng.getrandbits(32)])
        if number == rvv_ref.CSR_VSTART and rng.random() < 0.7:
            value = rng.randrange(0, 40)
        return csr_insn(funct3, number, rs1, rng.randrange(32)), value, 0

    def _arith(self, units):
        rng = self.rng
        table_name = rng.choice(["OPI", "OPM"])
        table = rvv_ref.OPI if table_name == "OPI" else rvv_ref.OPM
        entries = [(f6, e) for f6, e in table.items() if e[2] in units]
        if not entries:
            table_name, table = "OPI", rvv_ref.OPI
            entries = [(f6, e) for f6, e in table.items() if e[2] in units]
        funct6, (name, forms, _unit, _op, shape) = rng.choice(entries)
        if rng.random() < 0.9:
            form = rng.choice(forms)
        else:
            form = rng.choice("VXI")
        if table_name == "OPI":
            funct3 = {"V": 0b000, "X": 0b100, "I": 0b011}[form]
        else:
            funct3 = {"V": 0b010, "X": 0b110, "I": 0b011}[form]
            if form == "I":
                funct3 = rng.choice([0b001, 0b101, 0b011])
        lmul = self.lmul
        dsize = 2 * lmul if shape in ("widen", "widen_w") else lmul
        s2size = 2 * lmul if shape in ("widen_w", "narrow") else lmul
        vd, vs2, vs1 = self._reg(dsize), self._reg(s2size), self._reg(lmul)
        vm = 1 if rng.random() < 0.7 else 0
        if shape == "merge" and vm == 1 and rng.random() < 0.8:
            vs2 = 0
        if shape == "scalar_move":
            vm = 1 if rng.random() < 0.9 else 0
            if rng.random() < 0.85:
                vs1 = 0 if funct3 == 0b010 else vs1
                vs2 = 0 if funct3 == 0b110 else vs2
        if vm == 0 and vd == 0 and rng.random() < 0.7:
            vd = dsize if dsize < 32 else 8
        return opv(funct6, vm, vs2, vs1, funct3, vd), self._scalar(), self._scalar()

    def _memory(self):
        rng = self.rng
        store = rng.random() < 0.4
        width = rng.choice([0b000, 0b101, 0b110]) if rng.random() < 0.92 else rng.choice([0b111, 0b001, 0b100])
        mop = rng.choice([0, 1, 2]) if rng.random() < 0.92 else 3
        nf = 0 if rng.random() < 0.95 else rng.randrange(1, 8)
        mew = 0 if rng.random() < 0.97 else 1
        vs2 = self._reg(self.lmul)
        if mop == 0:
            vs2 = 0 if rng.random() < 0.9 else rng.randrange(1, 32)
        vm = 1 if rng.random() < 0.7 else 0
        return (mem_insn(store, nf, mew, mop, vm, vs2, rng.randrange(32), width, self._reg(self.lmul)),
                rng.getrandbits(32), rng.getrandbits(32))

    def _junk(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.4:
            return opv(rng.randrange(64), rng.randrange(2), rng.randrange(32), rng.randrange(32),
                       rng.randrange(8), rng.randrange(32)), 0, 0
        if choice < 0.6:
            return opv(rng.randrange(64), 1, 0, 0, rng.choice([0b001, 0b101]), 1), 0, 0
        return rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)

    def next(self):
        if self.left == 0:
            return None
        self.left -= 1
        rng = self.rng
        choice = rng.random()
        if choice < 0.12:
            return self._vset()
        if self.alu_only:
            return self._arith({"ALU"})
        if choice < 0.20:
            return self._csr()
        if choice < 0.72:
            return self._arith({"ALU"})
        if choice < 0.84:
            return self._arith({"MUL", "RDP"})
        if choice < 0.94:
            return self._memory()
        return self._junk()


class ListStimulus:
    def __init__(self, items):
        self.items = deque(items)

    def next(self):
        return self.items.popleft() if self.items else None


class IssueEnv:
    def __init__(self, dut, consts, rng, stimulus, busy_noise=0.2, commit_rate=0.8,
                 hold=(1, 6), offer_rate=0.8, clear_cycles=70, fault_rate=0.0, pub_rate=0.7,
                 held_rate=0.0):
        self.dut = dut
        self.c = consts
        self.rng = rng
        self.stim = stimulus
        self.busy_noise = busy_noise
        self.commit_rate = commit_rate
        self.hold = hold
        self.offer_rate = offer_rate
        self.clear_left = clear_cycles
        self.ref = rvv_ref.Reference(consts)
        self.errors = []
        self.cycle = 0
        self.force_busy = None
        self.hold_commit = False
        self.fault_rate = fault_rate  # a unit instruction at the head traps (memory fault)
        self.held_rate = held_rate  # cycles with cmt_fault_held_i raised
        self.restore_left = 0  # cycles the commit stand-in keeps cmt_restore_i high
        self.err_pending = False  # an internal error waits for an instruction to trap at
        self.last_before = None

        # commit stand-in
        self.rob = deque()  # entries: dict(index, done, trap, vstart, unit)
        self.rob_tail = 0

        # units and scoreboard stand-ins
        # per unit: cycles until its sequencer is free, and outstanding completions in
        # order as [rob index, cycles left]
        self.unit_busy = [0] * NU
        self.unit_jobs = [deque() for _ in range(NU)]
        self.fly = {}  # rob index -> in-flight entry, in dispatch order
        self.pub_rate = pub_rate  # how often an aligned unit publishes a position
        self.fault_held = False  # commit stand-in holds an entry that completed with a fault
        self.own = [[0] * 32 for _ in range(ROB_DEPTH)]  # generation table model
        self.staged = None  # staging bus at its last st_valid

        # issue port
        self.offer = None
        self.pending = deque()
        self.resend = deque()
        self.next_tag = 0
        self.exhausted = False

        # counters
        self.stats = {"accepted": 0, "illegal": 0, "vset": 0, "csr": 0, "unit": 0, "trap": 0,
                      "max_pending": 0, "full_cycles": 0, "flushed": 0, "same_unit_waw": 0,
                      "alu0_follows_writer": 0, "alu1_follows_writer": 0, "fault": 0, "held": 0,
                      "per_eg_war": 0, "per_eg_waw": 0, "records": 0, "first_hold": 0,
                      "alu1_while_alu0_free": 0, "fault_held_cycles": 0}
        self.alloc_cycles = []
        self.accept_cycles = []

        # values driven this cycle
        self.drv = {}

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # DRIVE
    def drive(self):
        dut, rng = self.dut, self.rng
        d = {}
        d["rob_full"] = len(self.rob) == ROB_DEPTH
        d["rob_empty"] = len(self.rob) == 0
        d["rob_tail"] = self.rob_tail

        # commit of the oldest completed entry; a trap flushes, restores the CSRs and keeps
        # the issue port closed for a few cycles
        d["cmt_valid"] = 0
        d["cmt_vxsat"] = 0
        d["cmt_trap"] = 0
        d["cmt_vstart"] = 0
        d["cmt_state"] = None
        d["cmt_err"] = int(self.err_pending)
        head = self.rob[0] if self.rob else None
        if head is not None and not head["done"] and head["unit"] != rvv_ref.UNIT_NONE and (
                self.err_pending or (rng.random() < self.fault_rate and not self.hold_commit)):
            head["done"] = head["trap"] = True
            head["vstart"] = head["vstart"] + rng.randrange(0, 5)
            head["fault"] = True
            self.err_pending = False
        elif (head is not None and head["done"] and not self.hold_commit and self.restore_left == 0
              and rng.random() < self.commit_rate):
            if head["trap"]:
                d["cmt_trap"] = 1
                d["cmt_vstart"] = head["vstart"] & 0x1FF
                d["cmt_state"] = head["state"]
                d["cmt_csr"] = head["csr"]
            else:
                d["cmt_valid"] = 1
                d["cmt_vxsat"] = int(head["unit"] != rvv_ref.UNIT_NONE and rng.random() < 0.2)
        d["cmt_restore"] = int(d["cmt_trap"] or self.restore_left > 0)

        # completions
        cpl_valid = 0
        cpl_rob = 0
        for u in range(NU):
            jobs = self.unit_jobs[u]
            if jobs and jobs[0][1] <= 0:
                cpl_valid |= 1 << u
                cpl_rob |= jobs[0][0] << (3 * u)
        d["cpl_valid"] = cpl_valid

        busy = 0
        for u in range(NU):
            if self.unit_busy[u] > 0:
                busy |= 1 << u
            elif self.force_busy is not None:
                busy |= ((self.force_busy >> u) & 1) << u
            elif rng.random() < self.busy_noise:
                busy |= 1 << u
        d["ex_busy"] = busy
        idle = 0
        for u in range(NU):
            if not self.unit_jobs[u] and not (busy >> u) & 1:
                idle |= 1 << u
        d["ex_idle"] = idle

        # published positions of the aligned units, drawn at random: the issue unit only
        # compares them with its records
        pub = []
        for u in range(NA):
            jobs = [job[0] for job in self.unit_jobs[u]]
            rob = rng.choice(jobs) if jobs and rng.random() < 0.8 else rng.randrange(ROB_DEPTH)
            done = rng.choice(jobs) if jobs and rng.random() < 0.8 else rng.randrange(ROB_DEPTH)
            pub.append({"valid": int(rng.random() < self.pub_rate), "rob": rob, "pos": rng.randrange(33),
                        "done_valid": int(rng.random() < 0.3), "done_rob": done})
        d["pub"] = pub
        if rng.random() < 0.05:
            self.fault_held = rng.random() < self.held_rate
        d["fault_held"] = int(self.fault_held)
        self.stats["fault_held_cycles"] += d["fault_held"]

        # issue offer, held until taken
        if self.offer is None and (self.resend or not self.exhausted) and rng.random() < self.offer_rate:
            item = self.resend.popleft() if self.resend else self.stim.next()
            if item is None:
                self.exhausted = True
            else:
                insn, rs1, rs2 = item
                self.offer = (insn, rs1, rs2, self.next_tag)
                self.next_tag = (self.next_tag + 1) % 8

        dut.issue_valid_i.value = int(self.offer is not None)
        if self.offer is not None:
            dut.issue_insn_i.value = self.offer[0]
            dut.issue_rs1_i.value = self.offer[1]
            dut.issue_rs2_i.value = self.offer[2]
            dut.issue_tag_i.value = self.offer[3]
        dut.ex_busy_i.value = busy
        dut.ex_idle_i.value = idle
        dut.ex_pub_valid_i.value = sum(p["valid"] << u for u, p in enumerate(pub))
        dut.ex_pub_rob_i.value = sum(p["rob"] << (3 * u) for u, p in enumerate(pub))
        dut.ex_pub_pos_i.value = sum(p["pos"] << (6 * u) for u, p in enumerate(pub))
        dut.ex_pub_done_valid_i.value = sum(p["done_valid"] << u for u, p in enumerate(pub))
        dut.ex_pub_done_rob_i.value = sum(p["done_rob"] << (3 * u) for u, p in enumerate(pub))
        dut.cmt_fault_held_i.value = d["fault_held"]
        dut.rob_tail_i.value = self.rob_tail
        dut.rob_full_i.value = int(d["rob_full"])
        dut.rob_empty_i.value = int(d["rob_empty"])
        d["trap_hold"] = int(d["cmt_err"] or d["cmt_restore"] or rng.random() < 0.03)
        dut.trap_hold_i.value = d["trap_hold"]
        dut.cpl_valid_i.value = cpl_valid
        dut.cpl_rob_i.value = cpl_rob
        dut.cmt_valid_i.value = d["cmt_valid"]
        dut.cmt_vxsat_i.value = d["cmt_vxsat"]
        dut.cmt_trap_i.value = d["cmt_trap"]
        dut.cmt_trap_vstart_i.value = d["cmt_vstart"]
        vtype_word, vl = d["cmt_csr"] if d["cmt_state"] is not None else (0, 0)
        dut.cmt_trap_vtype_i.value = vtype_word
        dut.cmt_trap_vl_i.value = vl
        dut.cmt_restore_i.value = d["cmt_restore"]
        dut.cmt_err_i.value = d["cmt_err"]
        dut.flush_i.value = d["cmt_trap"]
        dut.vrf_clear_busy_i.value = int(self.clear_left > 0)
        self.drv = d

    # SAMPLE AND ADVANCE
    def sample(self):
        dut = self.dut
        names = ["issue_ready_o", "ds_valid_o", "ds_op_o", "ds_masked_o", "ds_opnd_o", "ds_wide_vs2_o",
                 "ds_vd_o", "ds_vs1_o", "ds_vs2_o", "ds_scalar_o", "ds_rs2_o", "ds_sew_o", "ds_lmul_o",
                 "ds_vl_o", "ds_vstart_o", "ds_vxrm_o", "ds_rob_o", "ds_chk_o", "ds_prod_o", "ds_mop_o",
                 "ds_eew_o", "alloc_valid_o", "alloc_tag_o", "alloc_unit_o", "alloc_done_o", "alloc_trap_o",
                 "alloc_cause_o", "alloc_data_o", "alloc_vstart_o", "alloc_vtype_o", "alloc_vl_o",
                 "sb_ds_valid_o", "sb_ds_regs_o",
                 "sb_ds_clr_o", "iq_busy_o", "ds_war_valid_o", "ds_war_rob_o", "ds_first_hold_o",
                 "iss_own_o", "iss_fault_o"] + ["st_valid_o"] + [f"st_{f}_o" for f in STAGED]
        s = {}
        for name in names:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                if name in ("issue_ready_o", "ds_valid_o", "alloc_valid_o", "sb_ds_valid_o", "iq_busy_o"):
                    self.error(f"{name} is not 0 or 1: {value}")
                s[name] = 0
            else:
                s[name] = int(value)
        return s

    def advance(self, s):
        d = self.drv
        # the generation table as the dispatches so far leave it, and no parity failure
        want_own = 0
        for entry in range(ROB_DEPTH):
            for reg in range(32):
                want_own |= self.own[entry][reg] << (2 * (entry * 32 + reg))
        if s["iss_own_o"] != want_own:
            self.error(f"iss_own {s['iss_own_o']:#x} differs from the model {want_own:#x}")
        if s["iss_fault_o"]:
            self.error("iss_fault raised without an upset")
        accepted = self.offer is not None and s["issue_ready_o"]
        if s["issue_ready_o"] and (self.clear_left > 0 or d["cmt_restore"]):
            self.error("issue_ready_o high while clearing, flushing or restoring")
        if s["alloc_valid_o"] and d["cmt_err"] and not d["rob_empty"]:
            self.error("allocation behind a pending error")

        if s["alloc_valid_o"]:
            if d["trap_hold"] and not d["cmt_err"]:
                self.error("allocation under trap_hold")
            self.check_alloc(s)
        elif s["ds_valid_o"] or s["sb_ds_valid_o"]:
            self.error("dispatch without allocation")
        if s["st_valid_o"] and not d["cmt_trap"]:
            self.staged = {f: s[f"st_{f}_o"] for f in STAGED}

        # completions take effect
        for u in range(NU):
            if (d["cpl_valid"] >> u) & 1:
                index = self.unit_jobs[u].popleft()[0]
                for entry in self.rob:
                    if entry["index"] == index:
                        entry["done"] = True
                self.fly.pop(index, None)

        # dispatch side effects
        if s["alloc_valid_o"]:
            self.apply_alloc(s)

        # commit
        if d["cmt_valid"]:
            entry = self.rob.popleft()
            if d["cmt_vxsat"]:
                self.ref.state.vxsat = 1
        if self.restore_left > 0:
            self.restore_left -= 1
        if d["cmt_trap"]:
            trapping = self.rob[0]
            self.rob.clear()
            # The flush discards every younger instruction in the units, the in-flight
            # table and the scoreboard, and the CSRs go back to the trapping instruction's.
            self.unit_jobs = [deque() for _ in range(NU)]
            self.unit_busy = [0] * NU
            self.fly.clear()
            self.own = [[0] * 32 for _ in range(ROB_DEPTH)]
            self.staged = None
            state = self.ref.state
            state.vill, state.vtype, state.vl = d["cmt_state"]
            state.vstart = d["cmt_vstart"]
            self.restore_left = self.rng.randint(0, 4)
            # The scalar core sends the flushed instructions again, ahead of its
            # current offer, which it withdraws. A faulting instruction is sent again too.
            again = [entry[:3] for entry in self.pending]
            if trapping.get("fault"):
                again.insert(0, trapping["insn"])
                self.stats["fault"] += 1
            if self.offer is not None:
                again.append(self.offer[:3])
                self.offer = None
            self.resend.extendleft(reversed(again))
            self.stats["flushed"] += len(self.pending)
            self.pending.clear()
            self.stats["trap"] += 1

        # issue handshake
        if accepted:
            self.pending.append(self.offer)
            self.accept_cycles.append(self.cycle)
            self.offer = None
            self.stats["accepted"] += 1
        self.stats["max_pending"] = max(self.stats["max_pending"], len(self.pending))
        if len(self.pending) == IQ_CAPACITY:
            self.stats["full_cycles"] += 1

        for u in range(NU):
            for job in self.unit_jobs[u]:
                job[1] -= 1
            if self.unit_busy[u] > 0:
                self.unit_busy[u] -= 1
        if self.clear_left > 0:
            self.clear_left -= 1
        self.cycle += 1

    def check_alloc(self, s):
        if not self.pending:
            self.error("allocation with no accepted instruction")
            return
        insn, rs1, rs2, tag = self.pending.popleft()
        state = self.ref.state
        before = {"vstart": state.vstart, "vl": state.vl, "vtype": state.vtype, "vxrm": state.vxrm}
        self.last_before = ((insn, rs1, rs2), (state.vill, state.vtype, state.vl))
        where = f"insn {insn:08x}"

        def expect(name, got, want):
            if got != want:
                self.error(f"{where}: {name} is {got:#x}, expected {want:#x}")

        expect("alloc_tag", s["alloc_tag_o"], tag)
        expect("alloc_vstart", s["alloc_vstart_o"], before["vstart"])
        expect("alloc_vtype", s["alloc_vtype_o"], (int(state.vill) << 8) | (0 if state.vill else state.vtype))
        expect("alloc_vl", s["alloc_vl_o"], state.vl)
        if self.drv["cmt_err"]:
            # held error: allocated without a unit, nothing executes
            self.last = None
            expect("alloc_done", s["alloc_done_o"], 1)
            expect("alloc_trap", s["alloc_trap_o"], 0)
            expect("alloc_unit", s["alloc_unit_o"], rvv_ref.UNIT_NONE)
            expect("ds_valid", s["ds_valid_o"], 0)
            expect("sb_ds_valid", s["sb_ds_valid_o"], 0)
            self.stats["held"] += 1
            return
        exp = self.ref.step(insn, rs1, rs2)
        self.last = exp
        expect("alloc_trap", s["alloc_trap_o"], int(exp.kind == "illegal"))
        self.alloc_cycles.append(self.cycle)
        if exp.kind != "unit":
            expect("alloc_done", s["alloc_done_o"], 1)
            expect("alloc_unit", s["alloc_unit_o"], rvv_ref.UNIT_NONE)
            expect("ds_valid", s["ds_valid_o"], 0)
            expect("sb_ds_valid", s["sb_ds_valid_o"], 0)
            expect("alloc_data", s["alloc_data_o"], exp.data)
            expect("alloc_cause", s["alloc_cause_o"], 2 if exp.kind == "illegal" else 0)
            self.stats[exp.kind] += 1
            if exp.kind == "csr" and exp.sync and not self.drv["rob_empty"]:
                self.error(f"{where}: CSR access dispatched with older instructions in flight")
            return

        self.stats["unit"] += 1
        expect("alloc_done", s["alloc_done_o"], 0)
        expect("alloc_cause", s["alloc_cause_o"], 0)
        target = s["ds_valid_o"]
        if target == 0 or target & (target - 1):
            self.error(f"{where}: ds_valid {target:#x} is not one-hot")
            return
        unit = target.bit_length() - 1
        expect("alloc_unit", s["alloc_unit_o"], unit)
        if exp.unit == "ALU":
            if unit not in (0, 1):
                self.error(f"{where}: ALU instruction sent to unit {unit}")
        elif unit != rvv_ref.UNIT_INDEX[exp.unit]:
            self.error(f"{where}: {exp.unit} instruction sent to unit {unit}")
        if (self.drv["ex_busy"] >> unit) & 1:
            self.error(f"{where}: dispatched to busy unit {unit}")

        if self.drv["fault_held"]:
            self.error(f"{where}: dispatch while an entry holds a memory fault")

        # hazards against older in-flight instructions, per the pair table
        blocked = {t: self.blocked(exp, t) for t in range(NU)}
        if blocked[unit]:
            self.error(f"{where}: dispatched to unit {unit} against a held pair: {blocked[unit]}")
        if exp.unit == "ALU":
            free = [t for t in (0, 1) if not (self.drv["ex_busy"] >> t) & 1 and not blocked[t]]
            idle = [t for t in free if (self.drv["ex_idle"] >> t) & 1]
            want = idle[0] if idle else free[0] if free else None
            if want is not None and unit != want:
                self.error(f"{where}: ALU {unit} chosen, expected ALU {want} (free {free}, idle {idle})")
            if unit == 1 and 0 in free:
                self.stats["alu1_while_alu0_free"] += 1
        writers = [e for e in self.fly.values() if e["dst"] & exp.dst]
        if writers:
            self.stats["per_eg_waw"] += 1
            if unit in (0, 1) and writers[0]["unit"] == unit:
                self.stats[f"alu{unit}_follows_writer"] += 1
            if writers[0]["unit"] == unit:
                self.stats["same_unit_waw"] += 1

        # WAR records: the youngest older per-EG reader of the destination in each
        # other aligned unit, and the first micro-op hold for a record that does not pass
        want_valid, want_rob = 0, 0
        # first destination EG within the group, from vstart at the destination EEW
        first = (before["vstart"] * (1 << ((before["vtype"] >> 3) & 3))) // 16
        hold = 0
        for u in range(NA):
            if u == unit:
                continue
            readers = [i for i, e in self.fly.items() if e["unit"] == u and e["src"] & exp.dst
                       and self.war_per_eg(e, exp)]
            if readers:
                rob = readers[-1]
                want_valid |= 1 << u
                want_rob |= rob << (3 * u)
                p = self.drv["pub"][u]
                passes = (p["valid"] and p["rob"] == rob and p["pos"] > first) or \
                         (p["done_valid"] and p["done_rob"] == rob)
                hold |= int(not passes)
        if want_valid:
            self.stats["records"] += 1
            self.stats["per_eg_war"] += 1
        expect("ds_war_valid", s["ds_war_valid_o"], want_valid)
        for u in range(NA):
            if (want_valid >> u) & 1:
                expect(f"ds_war_rob[{u}]", (s["ds_war_rob_o"] >> (3 * u)) & 7, (want_rob >> (3 * u)) & 7)
        expect("ds_first_hold", s["ds_first_hold_o"], hold)
        self.stats["first_hold"] += hold

        f = exp.fields
        expect("ds_op", s["ds_op_o"], f["op"])
        expect("ds_masked", s["ds_masked_o"], int(f["masked"]))
        expect("ds_vd", s["ds_vd_o"], f["vd"])
        expect("ds_vs1", s["ds_vs1_o"], f["vs1"])
        expect("ds_vs2", s["ds_vs2_o"], f["vs2"])
        expect("ds_wide_vs2", s["ds_wide_vs2_o"], int(f["wide_vs2"]))
        if f["scalar"] is not None:
            expect("ds_scalar", s["ds_scalar_o"], f["scalar"])
        if exp.unit == "LSU":
            expect("ds_mop", s["ds_mop_o"], f["mop"])
            expect("ds_eew", s["ds_eew_o"], f["eew"])
            if f["mop"] == 2:
                expect("ds_rs2", s["ds_rs2_o"], f["rs2"])
        else:
            expect("ds_opnd", s["ds_opnd_o"], {"V": 0, "X": 1, "I": 2}[f["form"]])
        expect("ds_sew", s["ds_sew_o"], (before["vtype"] >> 3) & 3)
        expect("ds_lmul", s["ds_lmul_o"], before["vtype"] & 3)
        expect("ds_vl", s["ds_vl_o"], before["vl"])
        expect("ds_vstart", s["ds_vstart_o"], before["vstart"])
        expect("ds_vxrm", s["ds_vxrm_o"], before["vxrm"])
        expect("ds_rob", s["ds_rob_o"], self.rob_tail)

        # operand checks: set for every group the instruction reads, also one
        # that overlaps its destination
        chk = s["ds_chk_o"]
        reads = set(exp.used) if exp.reads_vd else set(exp.used) - {"vd"}
        expect("ds_chk.v0", (chk >> 3) & 1, int(f["masked"]))
        for name, bit in (("vd", 2), ("vs1", 1), ("vs2", 0)):
            expect(f"ds_chk.{name}", (chk >> bit) & 1, int(name in reads))

        # producer units: in-flight writers of a source, without the receiving unit
        prod = 0
        for e in self.fly.values():
            if e["dst"] & exp.src and e["unit"] != unit:
                prod |= 1 << e["unit"]
        expect("ds_prod", s["ds_prod_o"], prod)

        # the staged copy that the units took ahead of dispatch
        if self.staged is None:
            self.error(f"{where}: dispatch with nothing staged")
        else:
            for name in STAGED:
                expect(f"st_{name}", self.staged[name], s[f"ds_{name}_o"])
        self.staged = None

        expect("sb_ds_valid", s["sb_ds_valid_o"], int(bool(exp.dst)))
        if exp.dst:
            # only registers with an EG to write take the tag
            expect("sb_ds_regs", s["sb_ds_regs_o"], mask_of({a // 4 for a in exp.clr}))
            expect("sb_ds_clr", s["sb_ds_clr_o"], mask_of(exp.clr))

    def war_per_eg(self, older, exp):
        """An older reader in another unit that a writer of its source may pass per EG."""
        return (older["aligned"] and exp.aligned and older["lmul"] == self.lmul_now()
                and not (older["masked"] and 0 in exp.dst))

    def lmul_now(self):
        return self.last_before[1][1] & 3

    def blocked(self, exp, target):
        """Why the instruction may not go to the target unit now, or an empty string."""
        for index, e in self.fly.items():
            if e["src"] & exp.dst and e["unit"] != target and not self.war_per_eg(e, exp):
                return f"WAR against ROB {index} in unit {e['unit']}"
        writers = [(i, e) for i, e in self.fly.items() if e["dst"] & exp.dst]
        if len(writers) > 1:
            return f"third writer of a register (ROB {[i for i, _ in writers]})"
        for index, e in writers:
            if e["dst"] != exp.dst or e["clr"] != exp.clr:
                return f"WAW against ROB {index} with other EGs"
            if not (e["aligned"] and exp.aligned) and e["unit"] != target:
                return f"WAW against ROB {index} in unit {e['unit']} outside the aligned class"
        return ""

    def apply_alloc(self, s):
        exp = self.last
        index = self.rob_tail
        insn, state = self.last_before
        if exp is None:
            # the commit stand-in turns the held error into a trap at this entry
            entry = {"index": index, "done": True, "trap": True, "vstart": s["alloc_vstart_o"],
                     "unit": rvv_ref.UNIT_NONE, "state": state, "insn": insn, "fault": True,
                     "csr": (s["alloc_vtype_o"], s["alloc_vl_o"])}
            self.err_pending = False
        else:
            entry = {"index": index, "done": exp.kind != "unit", "trap": exp.kind == "illegal",
                     "vstart": s["alloc_vstart_o"], "unit": s["alloc_unit_o"], "state": state, "insn": insn,
                     "csr": (s["alloc_vtype_o"], s["alloc_vl_o"])}
        if len(self.rob) >= ROB_DEPTH:
            self.error("allocation into a full ROB")
        self.rob.append(entry)
        self.rob_tail = (self.rob_tail + 1) % ROB_DEPTH
        if exp is None:
            return
        if exp.kind == "unit" and s["ds_valid_o"]:
            unit = s["ds_valid_o"].bit_length() - 1
            cycles = self.rng.randint(*self.hold)
            self.unit_busy[unit] = self.rng.randint(1, cycles)
            self.unit_jobs[unit].append([index, cycles])
            for entry in range(ROB_DEPTH):
                for reg in range(32):
                    if entry == index:
                        self.own[entry][reg] = int(reg in exp.dst)
                    elif reg in exp.dst:
                        self.own[entry][reg] = min(3, self.own[entry][reg] + 1)
            self.fly[index] = {"unit": unit, "dst": set(exp.dst), "src": set(exp.src),
                               "aligned": exp.aligned, "lmul": self.last_before[1][1] & 3,
                               "masked": bool(exp.fields.get("masked")), "clr": set(exp.clr)}

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.drive()
        await ReadOnly()
        s = self.sample()
        self.advance(s)
        return s

    def idle(self):
        return (self.exhausted and not self.resend and self.offer is None and not self.pending and not self.rob
                and not any(self.unit_jobs))

    async def run(self, max_cycles):
        while not self.idle():
            await self.step()
            if self.cycle > max_cycles:
                self.error("watchdog: stream did not drain")
                break
        return self.errors
