"""Cycle model of the register file's grant rules, contents, replay, scrub and trap reports, written from the microarchitecture notes."""

from secded_ref import decode, encode

NUNIT = 5
NRD = 3
NWR = 2
NEG = 128
LANES = 4
LANE_BITS = 32
LANE_MASK = (1 << LANE_BITS) - 1
EG_BITS = 128
ROB_ENTRIES = 8
CLEAR_CYCLES = 64
LATENCY = [3, 3, 5, 3, 3]  # ALU 0, ALU 1, multiply, reduction and permute, load-store
EG_MASK = (1 << EG_BITS) - 1
ALL_UNITS = (1 << NUNIT) - 1
TVAL_EG_SHIFT = 5
LOG_DEPTH = 32  # undo-log entries
EGS = 4  # element groups per register
NREG = NEG // EGS
COUNT_MAX = 3  # pending-write and generation counts are two bits


class Request:
    def __init__(self, valid=0, rd_en=(0, 0, 0), rd_addr=(0, 0, 0), rd_chk=(0, 0, 0),
                 wr_en=0, wr_addr=0, rob=0, prod=0, first=0, wr_ok=1):
        self.valid = valid
        self.rd_en = list(rd_en)
        self.rd_addr = list(rd_addr)
        self.rd_chk = list(rd_chk)
        self.wr_en = wr_en
        self.wr_addr = wr_addr
        self.rob = rob
        self.prod = prod  # driven on gr_prod, which no longer orders the grants
        self.first = first
        self.wr_ok = wr_ok  # the unit's WAR records pass the write


IDLE = Request()


class Inputs:
    """One cycle's inputs besides the write-back data."""

    def __init__(self, reqs=None, trap_hold=0, flush=0, sb_fault=0, head=0, pend=None,
                 ul_used=0, restore=None, own=None, inc=0, ds_valid=0, ds_prod=0, iss_fault=0):
        self.reqs = reqs if reqs is not None else [IDLE] * NUNIT
        self.trap_hold = trap_hold
        self.flush = flush
        self.sb_fault = sb_fault
        self.iss_fault = iss_fault
        self.head = head
        self.pend = pend if pend is not None else [0] * NEG  # stored pending-write counts
        # generation table: own[rob][reg], in-flight writers of reg that are rob or younger
        self.own = own if own is not None else [[0] * NREG for _ in range(ROB_ENTRIES)]
        self.inc = inc  # EGs this cycle's dispatch adds a pending write to, one bit each
        self.ds_valid = ds_valid  # one-hot unit receiving an instruction
        self.ds_prod = ds_prod
        self.ul_used = ul_used  # undo-log entries in use, freed ones included
        self.restore = restore or {}  # port -> (addr, [four raw words])


class Expected:
    """Outputs the model predicts for one cycle."""

    def __init__(self):
        self.gnt = 0
        self.grants = {}
        self.sources = {}
        self.due = [None] * NWR  # (unit, addr, rob) per port
        self.old = [None] * NWR  # four raw old words per port with a write due
        self.wbkill = 0
        self.kill = 0
        self.squash = 0
        self.err = 0
        self.tval = 0
        self.idle = 0
        self.clear = 0
        self.operands = []  # (unit, slot, value) registered at the end of the last RD
        self.scrub = None  # (port, addr) of a scrub write made now
        self.scrub_dropped = False
        self.rd_events = []  # (unit, port, addr, single lanes, double lanes, guard) judged in RD
        self.early_guards = []  # (unit, slot, addr) of early-chain reads failing the vote


def lanes_of(value):
    return [(value >> (LANE_BITS * lane)) & LANE_MASK for lane in range(LANES)]


def eg_of(lanes):
    value = 0
    for lane, data in enumerate(lanes):
        value |= (data & LANE_MASK) << (LANE_BITS * lane)
    return value


def encode_eg(value):
    return [encode(data) for data in lanes_of(value)]


GRANT_AGE = 8  # refused ready cycles before a unit is urgent


class VrfModel:
    def __init__(self):
        self.words = [[0] * LANES for _ in range(NEG)]  # raw stored words, check bits included
        self.writes = {}  # (cycle, port) -> (unit, addr, rob)
        self.old = {}  # port -> raw words read for the write due next cycle
        self.reads = []  # micro-ops in RD: (unit, slot, kind, port, addr, chk, own)
        self.last_inc = 0  # EGs the last cycle's dispatch added a pending write to
        self.chain = [0] * NWR
        self.operands = []
        self.events = (0, 0, 0, 0)  # kill, squash, err, tval, registered for this cycle
        self.scrub = None  # (addr, corrected EG) waiting for its write
        self.history = [0, 0]  # grants one and two cycles ago
        self.drain = 0  # units whose write-back was suppressed in the last cycle
        self.log_reserved = 0  # writes for instructions other than the oldest, counted last cycle
        self.log_refused = 0  # micro-ops that fitted but found no log credit
        self.order = list(range(NUNIT))  # grant order, highest first
        self.age = [0] * NUNIT  # ready cycles without a grant
        self.urgent = []  # urgent units, in the order they became urgent
        self.ready = [False] * NUNIT  # ranked micro-op ready in this cycle

    # CONTENTS
    @property
    def mem(self):
        """EG data as stored, errors included."""
        return [eg_of(w & LANE_MASK for w in self.words[addr]) for addr in range(NEG)]

    def due(self, cycle):
        return [self.writes.get((cycle, port)) for port in range(NWR)]

    def _reserved_later(self, cycle, addr):
        """A write to addr reserved two or more cycles ahead."""
        return any(c > cycle + 1 and w[1] == addr for (c, _), w in self.writes.items())

    def _next_ports(self, cycle, addr):
        return [p for p in range(NWR) if self.writes.get((cycle + 1, p), (None, None))[1] == addr]

    def _made_due(self, cycle, addr):
        """A write to addr due now whose old word is correctable."""
        now = self.due(cycle)
        return any(now[p] is not None and now[p][1] == addr and not self._old_bad(p) for p in range(NWR))

    @staticmethod
    def own_of(inp, req, addr):
        return 0 if req.first else inp.own[req.rob][addr // EGS]

    def write_gate(self, cycle, inp, req):
        """Every older writer of the EG has written it, writes it now or next cycle, and the WAR records pass."""
        if not req.wr_en:
            return True
        addr = req.wr_addr
        own = self.own_of(inp, req, addr)
        pend = inp.pend[addr]
        older_now = self._made_due(cycle, addr) or bool(self._next_ports(cycle, addr))
        return bool(req.wr_ok) and (pend <= own or (pend == own + 1 and older_now))

    # RESERVATIONS CANCELLED AT THE START OF A CYCLE
    def begin(self, t, flush):
        """Drops the write slots of killed and squashed micro-ops, or all of them on a flush, and returns the writes due now."""
        kill, squash, _, _ = self.events
        for (cycle, port), (unit, _, _) in list(self.writes.items()):
            if cycle <= t:
                continue
            granted = cycle - LATENCY[unit]
            if (flush or ((kill >> unit) & 1 and granted == t - 2) or (squash and granted == t - 1)
                    or (self.drain >> unit) & 1):
                del self.writes[(cycle, port)]
        return self.due(t)

    # ARBITRATION
    def _fits(self, cycle, unit, req, reads, used, claimed, credits, rob_head):
        """Returns (fits, write port, takes a credit) against what higher requests left."""
        if used + reads > NRD:
            return False, None, False
        logged = bool(req.wr_en and req.rob != rob_head)
        if logged and credits == 0:
            self.log_refused += 1
            return False, None, False
        port = None
        if req.wr_en:
            slot_cycle = cycle + LATENCY[unit]
            free = [p for p in range(NWR)
                    if (slot_cycle, p) not in self.writes and (slot_cycle, p) not in claimed]
            if not free:
                return False, None, False
            port = free[0]
        return True, port, logged

    def arbitrate(self, cycle, inp, hold):
        """Returns ({unit: write port or None}, {unit: [source per slot]}) with read ports assigned."""
        reqs = inp.reqs
        now = self.due(cycle)
        usable = {}
        sources = {}
        for unit, req in enumerate(reqs):
            ok = bool(req.valid) and self.write_gate(cycle, inp, req)
            reads = 0
            chain = False
            src = [None] * NRD
            for slot in range(NRD):
                if not req.rd_en[slot]:
                    continue
                addr = req.rd_addr[slot]
                hits = [p for p in range(NWR) if now[p] is not None and now[p][1] == addr]
                nexts = self._next_ports(cycle, addr)
                own = self.own_of(inp, req, addr)
                pend = inp.pend[addr]
                if self._reserved_later(cycle, addr):
                    ok = False
                if nexts:
                    # early chain: the port's merged word of the next cycle, read in RD
                    src[slot] = ["early", nexts[0]]
                    if not (req.rd_chk[slot] and pend == own + 1):
                        ok = False
                    continue
                if hits:
                    chain = True
                    src[slot] = ["chain", hits[0]]
                else:
                    reads += 1
                    src[slot] = ["array", None]
                # every older writer has written the EG, or the one still owing it
                # writes it now and its old word is correctable
                if req.rd_chk[slot] and not (pend <= own
                                             or (pend == own + 1 and self._made_due(cycle, addr))):
                    ok = False
            if unit in self.urgent:
                key = (-1, self.urgent.index(unit))
            else:
                key = (0 if chain else 1, self.order.index(unit))
            usable[unit] = (key, ok, reads)
            self.ready[unit] = ok and not req.first and not hold
            sources[unit] = src

        grants = {}
        if hold:
            return grants, sources
        used = 0
        claimed = set()
        # every write of an instruction other than the oldest will take a log entry
        credits = max(0, min(NUNIT, LOG_DEPTH - inp.ul_used - self.log_reserved))
        ranked = sorted((u for u in range(NUNIT) if not reqs[u].first), key=lambda u: usable[u][0])
        # a first micro-op comes last, only in its dispatch cycle
        firsts = [u for u in range(NUNIT) if reqs[u].first and (inp.ds_valid >> u) & 1]
        for unit in ranked + firsts:
            _, ok, reads = usable[unit]
            req = reqs[unit]
            if not ok:
                continue
            fit, port, logged = self._fits(cycle, unit, req, reads, used, claimed, credits,
                                           inp.head)
            if not fit:
                continue
            if port is not None:
                claimed.add((cycle + LATENCY[unit], port))
            for slot in range(NRD):
                if sources[unit][slot] is not None and sources[unit][slot][0] == "array":
                    sources[unit][slot][1] = used
                    used += 1
            grants[unit] = port
            credits -= logged
        return grants, sources

    def age_step(self, reqs, grants):
        """Ages and the urgent order after this cycle's grants (microarchitecture, Grant order):
        a ranked micro-op refused in 8 ready cycles becomes urgent until it is granted or dropped,
        behind the units urgent before it, and units that become urgent together keep the grant
        order among themselves."""
        restart = [unit in grants or not reqs[unit].valid or reqs[unit].first for unit in range(NUNIT)]
        stay = [u for u in self.urgent if not restart[u]]
        new = [u for u in range(NUNIT) if u not in self.urgent and not restart[u] and self.ready[u]
               and self.age[u] == GRANT_AGE - 1]
        for unit in range(NUNIT):
            if restart[unit]:
                self.age[unit] = 0
            elif self.ready[unit] and unit not in self.urgent:
                self.age[unit] += 1
        self.urgent = stay + sorted(new, key=self.order.index)

    def place(self, ds_valid, ds_prod):
        """Grant order at dispatch: directly above the highest-placed producer, or at the bottom."""
        for unit in range(NUNIT):
            if not (ds_valid >> unit) & 1:
                continue
            self.order.remove(unit)
            producers = [u for u in self.order if (ds_prod >> u) & 1]
            if producers:
                self.order.insert(self.order.index(producers[0]), unit)
            else:
                self.order.append(unit)

    def _old_bad(self, port):
        return any(decode(w)[2] for w in self.old.get(port, []))

    # ONE CYCLE
    def step(self, t, inp, wb):
        """Runs cycle t after begin(). wb maps a unit to (data, mask). Returns Expected."""
        out = Expected()
        kill, squash, err, tval = self.events
        out.kill, out.squash, out.err, out.tval = kill, squash, err, tval
        out.clear = int(t < CLEAR_CYCLES)
        due = self.due(t)
        out.due = list(due)
        scrub_active = self.scrub is not None
        out.idle = int(not any(c >= t for c, _ in self.writes) and not scrub_active
                       and not any(self.history))

        # scrub write at the lowest port with nothing due, dropped once the EG is rewritten
        scrub_done = False
        if scrub_active:
            addr, _ = self.scrub
            if any(entry is not None and entry[1] == addr for entry in due):
                scrub_done = True
                out.scrub_dropped = True
            else:
                free = [p for p in range(NWR) if due[p] is None]
                if free:
                    out.scrub = (free[0], addr)
                    scrub_done = True

        # grants
        hold = (inp.trap_hold or inp.flush or squash or (scrub_active and not scrub_done)
                or out.clear)
        grants, sources = self.arbitrate(t, inp, hold)
        self.age_step(inp.reqs, grants)
        out.grants = grants
        out.sources = sources
        out.gnt = sum(1 << u for u in grants)

        # read stage of last cycle's grants, before this cycle's writes land
        judged = not squash and not inp.flush
        out.operands = self.operands
        operands = []
        port_results = {}
        early_reads = []
        for unit, slot, kind, port, addr, chk, own in self.reads:
            # the guard vote allows the grant cycle's dispatch and an early chain's own write
            inc = (self.last_inc >> addr) & 1
            guard = bool(chk and inp.pend[addr] > own + inc + (kind == "early"))
            if kind == "chain":
                operands.append((unit, slot, self.chain[port]))
                continue
            if kind == "early":
                early_reads.append((unit, slot, port, addr, guard))
                continue
            words = self.words[addr]
            operands.append((unit, slot, eg_of(w & LANE_MASK for w in words)))
            results = [decode(w) for w in words]
            single = [lane for lane in range(LANES) if results[lane][1]]
            double = [lane for lane in range(LANES) if results[lane][2]]
            fixed = eg_of(r[3] for r in results)
            port_results[port] = (unit, addr, single, double, guard, fixed)
        self.operands = operands

        # writes of this cycle
        landing = {}
        chain = list(self.chain)
        merged_now = {}
        fails = []
        for port, entry in enumerate(due):
            if entry is None:
                continue
            unit, addr, _ = entry
            data, mask = wb[unit]
            old = self.old[port]
            out.old[port] = list(old)
            results = [decode(w) for w in old]
            fixed = eg_of(r[3] for r in results)
            merged = ((data & mask) | (fixed & ~mask)) & EG_MASK
            chain[port] = merged
            merged_now[port] = merged
            # a write with every bit enabled needs no old word
            fail = [lane for lane in range(LANES) if results[lane][2] and mask != EG_MASK]
            if (self.drain >> unit) & 1:
                # a later write of a unit whose write-back was just suppressed
                out.wbkill |= 1 << unit
            elif fail:
                out.wbkill |= 1 << unit
                fails.append((port, addr, fail[0]))
            else:
                assert addr not in landing, f"cycle {t}: two writes of EG {addr}"
                landing[addr] = encode_eg(merged)
        if out.scrub is not None:
            port, addr = out.scrub
            data = self.scrub[1]
            assert addr not in landing, f"cycle {t}: scrub meets a write of EG {addr}"
            landing[addr] = encode_eg(data)
            chain[port] = data
        for port, (addr, words) in inp.restore.items():
            assert addr not in landing, f"cycle {t}: restore meets a write of EG {addr}"
            landing[addr] = list(words)
        for addr, words in landing.items():
            self.words[addr] = list(words)
        self.chain = chain
        for unit, slot, port, addr, guard in early_reads:
            operands.append((unit, slot, merged_now[port]))

        # old words for the writes due next cycle, after this cycle's writes
        self.old = {}
        for port, entry in enumerate(self.due(t + 1)):
            if entry is not None:
                self.old[port] = list(self.words[entry[1]])

        # events reported next cycle
        replay = 0
        double_ports = []
        fixed_pick = None
        for port in sorted(port_results):
            unit, addr, single, double, guard, fixed = port_results[port]
            if not judged:
                continue
            out.rd_events.append((unit, port, addr, single, double, guard))
            if single or guard:
                replay |= 1 << unit
            if double:
                double_ports.append((addr, double[0]))
            if single and fixed_pick is None:
                fixed_pick = (addr, fixed)
        for unit, slot, port, addr, guard in early_reads:
            if judged and guard:
                out.early_guards.append((unit, slot, addr))
                replay |= 1 << unit
        uncorrectable = bool(double_ports or fails)
        fatal = uncorrectable or bool(inp.sb_fault) or bool(inp.iss_fault)
        next_kill = ALL_UNITS if fatal else replay
        next_squash = int(fatal or replay != 0)
        next_tval = tval
        if double_ports:
            next_tval = (double_ports[0][0] << TVAL_EG_SHIFT) | double_ports[0][1]
        elif fails:
            next_tval = (fails[0][1] << TVAL_EG_SHIFT) | fails[0][2]
        self.events = (next_kill, next_squash, int(uncorrectable), next_tval)

        if scrub_active and scrub_done:
            self.scrub = None
        if inp.flush:
            self.scrub = None
        elif fixed_pick is not None and not fatal and not scrub_active:
            self.scrub = fixed_pick

        # reservations and reads of this cycle's grants
        reads = []
        for unit, port in grants.items():
            req = inp.reqs[unit]
            if port is not None:
                self.writes[(t + LATENCY[unit], port)] = (unit, req.wr_addr, req.rob)
            for slot in range(NRD):
                if req.rd_en[slot]:
                    kind, which = sources[unit][slot]
                    reads.append((unit, slot, kind, which, req.rd_addr[slot],
                                  int(req.rd_chk[slot] and kind != "chain"),
                                  self.own_of(inp, req, req.rd_addr[slot])))
        self.reads = reads
        self.last_inc = inp.inc
        for port in range(NWR):
            self.writes.pop((t, port), None)
        # judged against this cycle's head, including slots a kill or squash cancels next cycle
        self.log_reserved = sum(1 for _, _, rob in self.writes.values() if rob != inp.head)
        self.history = [out.gnt, self.history[0]]
        self.place(inp.ds_valid, inp.ds_prod)
        self.drain = 0 if inp.flush else out.wbkill
        return out
