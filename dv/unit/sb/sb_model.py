"""Reference model of the scoreboard update rules and entry encoding."""

import os
import random

TAG_BITS = 3
ROB_DEPTH = 8
WRITE_PORTS = 2
UNITS = 5
ADDR_BITS = 7


def geometry(dut):
    """Register count and EGs per register of the design under test."""
    return int(dut.NREG.value), int(dut.EGS.value)


class SbModel:
    def __init__(self, nreg, egs):
        self.nreg = nreg
        self.egs = egs
        self.entry_w = egs + TAG_BITS + 2
        self.reset()

    def reset(self):
        self.valid = [0] * self.nreg
        self.tag = [0] * self.nreg
        self.ready = [[1] * self.egs for _ in range(self.nreg)]

    def step(self, ds, wbs, cpls, flush=False):
        """One clock edge.

        ds: None or (set of registers, set of EG addresses to clear, rob)
        wbs: list of (EG address, rob), one per active write port
        cpls: list of completing robs
        flush: a trap flush, which discards every writer
        """
        if flush:
            self.reset()
            return
        valid = list(self.valid)
        tag = list(self.tag)
        ready = [list(row) for row in self.ready]
        for r in range(self.nreg):
            owned = ds is not None and r in ds[0]
            completes = self.valid[r] and self.tag[r] in cpls
            for e in range(self.egs):
                addr = r * self.egs + e
                written = self.valid[r] and any(a == addr and rob == self.tag[r] for a, rob in wbs)
                bit = self.ready[r][e]
                if not owned and (completes or written):
                    bit = 1
                if ds is not None and addr in ds[1]:
                    bit = 0
                ready[r][e] = bit
            if owned:
                valid[r] = 1
                tag[r] = ds[2]
            elif completes:
                valid[r] = 0
        self.valid, self.tag, self.ready = valid, tag, ready

    # ENCODING
    def encode_reg(self, r):
        fields = [self.valid[r]] + [(self.tag[r] >> b) & 1 for b in range(TAG_BITS)] + self.ready[r]
        parity = sum(fields) & 1
        ready = sum(bit << e for e, bit in enumerate(self.ready[r]))
        body = ready | (self.tag[r] << self.egs) | (self.valid[r] << (self.egs + TAG_BITS))
        return body | (parity << (self.entry_w - 1))

    def encode(self):
        return sum(self.encode_reg(r) << (r * self.entry_w) for r in range(self.nreg))

    def decode_reg(self, r, value):
        self.ready[r] = [(value >> e) & 1 for e in range(self.egs)]
        self.tag[r] = (value >> self.egs) & ((1 << TAG_BITS) - 1)
        self.valid[r] = (value >> (self.egs + TAG_BITS)) & 1

    def ready_vector(self):
        return sum(bit << (r * self.egs + e) for r in range(self.nreg) for e, bit in enumerate(self.ready[r]))

    def busy_vector(self):
        return sum(v << r for r, v in enumerate(self.valid))

    def tag_vector(self):
        return sum(t << (r * TAG_BITS) for r, t in enumerate(self.tag))


class Traffic:
    """Random dispatch, write-back and completion traffic, biased to hit live tags."""

    def __init__(self, model, rng, ds_rate=0.35, wb_rate=0.5, cpl_rate=0.25):
        self.m = model
        self.rng = rng
        self.ds_rate = ds_rate
        self.wb_rate = wb_rate
        self.cpl_rate = cpl_rate

    def _live(self):
        return [r for r in range(self.m.nreg) if self.m.valid[r]]

    def next(self):
        rng, m = self.rng, self.m
        ds = None
        if rng.random() < self.ds_rate:
            size = rng.choice([1, 1, 2, 4, 8])
            size = min(size, m.nreg)
            base = rng.randrange(0, m.nreg, size)
            regs = set(range(base, base + size))
            egs_total = size * m.egs
            first = rng.randrange(egs_total)
            last = rng.randrange(first, egs_total)
            clr = {base * m.egs + i for i in range(first, last + 1)} if rng.random() < 0.9 else set()
            ds = (regs, clr, rng.randrange(ROB_DEPTH))
        live = self._live()
        wbs = []
        for _ in range(WRITE_PORTS):
            if rng.random() < self.wb_rate:
                if live and rng.random() < 0.8:
                    r = rng.choice(live)
                    rob = m.tag[r] if rng.random() < 0.85 else rng.randrange(ROB_DEPTH)
                else:
                    r = rng.randrange(m.nreg)
                    rob = rng.randrange(ROB_DEPTH)
                wbs.append((r * m.egs + rng.randrange(m.egs), rob))
            else:
                wbs.append(None)
        cpls = []
        for _ in range(UNITS):
            if rng.random() < self.cpl_rate:
                if live and rng.random() < 0.7:
                    cpls.append(m.tag[rng.choice(live)])
                else:
                    cpls.append(rng.randrange(ROB_DEPTH))
            else:
                cpls.append(None)
        return ds, wbs, cpls


def drive(dut, model, ds, wbs, cpls, rng, flush=False):
    """Puts one cycle of traffic on the ports; idle fields carry random values."""
    nreg, egs = model.nreg, model.egs
    dut.flush_i.value = int(flush)
    if ds is None:
        dut.ds_valid_i.value = 0
        dut.ds_regs_i.value = rng.getrandbits(nreg)
        dut.ds_clr_i.value = rng.getrandbits(nreg * egs)
        dut.ds_rob_i.value = rng.randrange(ROB_DEPTH)
    else:
        dut.ds_valid_i.value = 1
        dut.ds_regs_i.value = sum(1 << r for r in ds[0])
        dut.ds_clr_i.value = sum(1 << a for a in ds[1])
        dut.ds_rob_i.value = ds[2]
    valid = addr = rob = 0
    for p, wb in enumerate(wbs):
        if wb is None:
            a, t = rng.randrange(1 << ADDR_BITS), rng.randrange(ROB_DEPTH)
        else:
            valid |= 1 << p
            a, t = wb
        addr |= a << (p * ADDR_BITS)
        rob |= t << (p * TAG_BITS)
    dut.wb_valid_i.value = valid
    dut.wb_addr_i.value = addr
    dut.wb_rob_i.value = rob
    valid = rob = 0
    for u, c in enumerate(cpls):
        t = rng.randrange(ROB_DEPTH) if c is None else c
        if c is not None:
            valid |= 1 << u
        rob |= t << (u * TAG_BITS)
    dut.cpl_valid_i.value = valid
    dut.cpl_rob_i.value = rob


def active(wbs, cpls):
    return [w for w in wbs if w is not None], [c for c in cpls if c is not None]


def seeded_rng(name):
    seed = int(os.environ.get("RGV_SEED", "1"))
    return random.Random(f"{name}:{seed}")
