"""Cycle model of the register file's grant rules and contents, written from the microarchitecture notes."""

NUNIT = 5
NRD = 3
NWR = 2
NEG = 128
EG_BITS = 128
ROB_ENTRIES = 8
CLEAR_CYCLES = 64
LATENCY = [3, 3, 5, 3, 3]  # ALU 0, ALU 1, multiply, reduction and permute, load-store
EG_MASK = (1 << EG_BITS) - 1


class Request:
    def __init__(self, valid=0, rd_en=(0, 0, 0), rd_addr=(0, 0, 0), rd_chk=(0, 0, 0),
                 wr_en=0, wr_addr=0, rob=0, prod=0):
        self.valid = valid
        self.rd_en = list(rd_en)
        self.rd_addr = list(rd_addr)
        self.rd_chk = list(rd_chk)
        self.wr_en = wr_en
        self.wr_addr = wr_addr
        self.rob = rob
        self.prod = prod


IDLE = Request()


class VrfModel:
    def __init__(self):
        self.mem = [0] * NEG
        self.writes = {}  # (cycle, port) -> (unit, addr, rob)

    def due(self, cycle):
        return [self.writes.get((cycle, port)) for port in range(NWR)]

    def _reserved_later(self, cycle, addr):
        return any(c > cycle and w[1] == addr for (c, _), w in self.writes.items())

    def arbitrate(self, cycle, reqs, hold, clear, rob_head, ready):
        """Returns ({unit: write port or None}, {unit: [source per slot]})."""
        now = self.due(cycle)
        usable = {}
        sources = {}
        for unit, req in enumerate(reqs):
            ok = bool(req.valid)
            reads = 0
            chain = False
            src = [None] * NRD
            for slot in range(NRD):
                if not req.rd_en[slot]:
                    continue
                addr = req.rd_addr[slot]
                hits = [p for p in range(NWR) if now[p] is not None and now[p][1] == addr]
                if self._reserved_later(cycle, addr):
                    ok = False
                if hits:
                    chain = True
                    src[slot] = ("chain", hits[0])
                else:
                    reads += 1
                    src[slot] = ("array", addr)
                # sb_ready_i includes the ready bits set by this cycle's write-backs
                if req.rd_chk[slot] and not ready[addr]:
                    ok = False
            catch_up = any((req.prod >> other) & 1 and reqs[other].valid
                           for other in range(NUNIT) if other != unit)
            age = (req.rob - rob_head) % ROB_ENTRIES
            order = -age if catch_up else age
            key = (0 if chain else 1, 0 if catch_up else 1, order, unit)
            usable[unit] = (key, ok, reads)
            sources[unit] = src

        grants = {}
        if hold or clear:
            return grants, sources
        used = 0
        claimed = set()
        for unit in sorted(range(NUNIT), key=lambda u: usable[u][0]):
            _, ok, reads = usable[unit]
            req = reqs[unit]
            if not ok or used + reads > NRD:
                continue
            port = None
            if req.wr_en:
                slot_cycle = cycle + LATENCY[unit]
                free = [p for p in range(NWR)
                        if (slot_cycle, p) not in self.writes and (slot_cycle, p) not in claimed]
                if not free:
                    continue
                port = free[0]
                claimed.add((slot_cycle, port))
            used += reads
            grants[unit] = port
        return grants, sources

    def write_back(self, cycle, wb):
        """Applies the writes due in this cycle. wb maps unit to (data, mask)."""
        done = []
        staged = {}
        for port, entry in enumerate(self.due(cycle)):
            if entry is None:
                continue
            unit, addr, rob = entry
            data, mask = wb[unit]
            assert addr not in staged, "two ports write one EG in one cycle"
            staged[addr] = ((data & mask) | (self.mem[addr] & ~mask)) & EG_MASK
            done.append((port, addr, rob))
        for addr, value in staged.items():
            self.mem[addr] = value
        for port in range(NWR):
            self.writes.pop((cycle, port), None)
        return done

    def reserve(self, cycle, reqs, grants):
        for unit, port in grants.items():
            if port is not None:
                req = reqs[unit]
                self.writes[(cycle + LATENCY[unit], port)] = (unit, req.wr_addr, req.rob)
