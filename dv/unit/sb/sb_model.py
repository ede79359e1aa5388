"""Reference model of the scoreboard's pending-write counts and entry encoding."""

import os
import random

COUNT_BITS = 2
COUNT_MAX = 3
WRITE_PORTS = 2
ADDR_BITS = 7


def geometry(dut):
    """Register count and EGs per register of the design under test."""
    return int(dut.NREG.value), int(dut.EGS.value)


class SbModel:
    def __init__(self, nreg, egs):
        self.nreg = nreg
        self.egs = egs
        self.entry_w = egs * COUNT_BITS + 1
        self.reset()

    def reset(self):
        self.pend = [[0] * self.egs for _ in range(self.nreg)]

    def step(self, inc, wbs, flush=False):
        """One clock edge.

        inc: None, or the set of EG addresses a dispatch adds a pending write to
        wbs: list of EG addresses reported written, one per active write port
        flush: a trap flush, which returns every count to 0
        """
        if flush:
            self.reset()
            return
        for r in range(self.nreg):
            for e in range(self.egs):
                addr = r * self.egs + e
                count = self.pend[r][e]
                if inc is not None and addr in inc:
                    count += 1
                count -= sum(1 for a in wbs if a == addr)
                self.pend[r][e] = min(max(count, 0), COUNT_MAX)

    # ENCODING
    def encode_reg(self, r):
        body = sum(c << (e * COUNT_BITS) for e, c in enumerate(self.pend[r]))
        parity = bin(body).count("1") & 1
        return body | (parity << (self.entry_w - 1))

    def encode(self):
        return sum(self.encode_reg(r) << (r * self.entry_w) for r in range(self.nreg))

    def decode_reg(self, r, value):
        self.pend[r] = [(value >> (e * COUNT_BITS)) & COUNT_MAX for e in range(self.egs)]

    def pend_vector(self):
        return sum(
            c << ((r * self.egs + e) * COUNT_BITS) for r in range(self.nreg) for e, c in enumerate(self.pend[r])
        )


class Traffic:
    """Random dispatch and write-back traffic that keeps the counts of a correct state.

    Writers are tracked as the sets of EGs they still owe, so a write-back is
    reported only for an owed EG and no EG has more than two writers owing it,
    as the dispatch rules guarantee. A small share of write-backs and dispatches
    break this on purpose (stray_rate) to reach the saturation at 0 and 3.
    """

    def __init__(self, model, rng, ds_rate=0.3, wb_rate=0.6, stray_rate=0.0):
        self.m = model
        self.rng = rng
        self.ds_rate = ds_rate
        self.wb_rate = wb_rate
        self.stray_rate = stray_rate
        self.owed = []  # one set of EG addresses per writer still owing writes

    def reset(self):
        self.owed = []

    def _owers(self, addr):
        return sum(1 for w in self.owed if addr in w)

    def next(self):
        rng, m = self.rng, self.m
        inc = None
        if rng.random() < self.ds_rate:
            size = min(rng.choice([1, 1, 2, 4, 8]), m.nreg)
            base = rng.randrange(0, m.nreg, size)
            egs_total = size * m.egs
            first = rng.randrange(egs_total)
            last = rng.randrange(first, egs_total)
            cand = {base * m.egs + i for i in range(first, last + 1)}
            stray = rng.random() < self.stray_rate
            if stray or all(self._owers(a) < 2 for a in cand):
                inc = cand
        wbs = []
        taken = set()
        for _ in range(WRITE_PORTS):
            if rng.random() >= self.wb_rate:
                wbs.append(None)
                continue
            if rng.random() < self.stray_rate:
                wbs.append(rng.randrange(m.nreg * m.egs))
                continue
            # the oldest writer owing an EG writes it, one write per EG per cycle
            choices = [(i, a) for i, w in enumerate(self.owed) for a in sorted(w) if a not in taken]
            choices = [(i, a) for i, a in choices if not any(a in self.owed[j] for j in range(i))]
            if not choices:
                wbs.append(None)
                continue
            i, a = rng.choice(choices)
            taken.add(a)
            wbs.append(a)
        return inc, wbs

    def commit(self, inc, wbs):
        """Advances the writer records past one edge."""
        for a in wbs:
            if a is None:
                continue
            for w in self.owed:
                if a in w:
                    w.discard(a)
                    break
        self.owed = [w for w in self.owed if w]
        if inc is not None:
            self.owed.append(set(inc))


def drive(dut, model, inc, wbs, rng, flush=False):
    """Puts one cycle of traffic on the ports; idle fields carry random values."""
    nreg, egs = model.nreg, model.egs
    dut.flush_i.value = int(flush)
    if inc is None:
        dut.ds_valid_i.value = 0
        dut.ds_inc_i.value = rng.getrandbits(nreg * egs)
    else:
        dut.ds_valid_i.value = 1
        dut.ds_inc_i.value = sum(1 << a for a in inc)
    valid = addr = 0
    for p, wb in enumerate(wbs):
        if wb is None:
            a = rng.randrange(1 << ADDR_BITS)
        else:
            valid |= 1 << p
            a = wb
        addr |= a << (p * ADDR_BITS)
    dut.wb_valid_i.value = valid
    dut.wb_addr_i.value = addr


def active(wbs):
    return [w for w in wbs if w is not None]


def seeded_rng(name):
    seed = int(os.environ.get("RGV_SEED", "1"))
    return random.Random(f"{name}:{seed}")
