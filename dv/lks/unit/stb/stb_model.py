"""Store-buffer model from the interface specification (Store buffer, Forwarding, Recovery) and the
microarchitecture's placement of entries: eight slots filled in turn from the tail, and a stop
moves the tail back to the oldest discarded entry."""
from dataclasses import dataclass

DEPTH = 8
SENT_LIMIT = 4

FREE, PENDING, CONFIRMED, COMMITTED, SENT = range(5)
MISS, FORWARD, PARTIAL = range(3)


@dataclass
class Entry:
    slot: int
    waddr: int
    be: int
    data: int
    state: int = PENDING


@dataclass
class Lookup:
    kind: int
    hits: int
    data: int


def lanes(be):
    return sum(0xFF << (8 * lane) for lane in range(4) if be >> lane & 1)


class StbModel:
    def __init__(self):
        self.entries = []          # in age order, oldest first
        self.tail = 0
        self.bad_address = set()   # slots whose address word fails its check
        self.bad_data = set()      # slots whose data word is uncorrectable

    # STATUS
    @property
    def used(self):
        return len(self.entries)

    @property
    def full(self):
        return self.used == DEPTH

    @property
    def busy(self):
        return sum(1 << entry.slot for entry in self.entries)

    def first(self, *states):
        return next((entry for entry in self.entries if entry.state in states), None)

    def sent_count(self):
        return sum(entry.state == SENT for entry in self.entries)

    def offered(self, fatal=False):
        """The oldest committed entry, if it may be sent this cycle."""
        entry = self.first(COMMITTED)
        if entry is None or fatal or self.sent_count() >= SENT_LIMIT or entry.slot in self.bad_data:
            return None
        return entry

    def order_error(self, retire_store, data_store):
        """A store retirement finds no entry that is confirmed, or confirmed in this cycle."""
        if not retire_store:
            return False
        target = self.first(PENDING, CONFIRMED)
        if target is None:
            return True
        if target.state == CONFIRMED:
            return False
        return not (data_store and target is self.first(PENDING))

    def lookup(self, waddr, be, older):
        """Only entries allocated before the read take part; the youngest overlap decides. An
        uncorrectable data word is never forwarded and counts as a partial overlap."""
        hits = 0
        youngest = None
        bad = False
        for entry in self.entries:
            if not older >> entry.slot & 1:
                continue
            if entry.slot in self.bad_address:
                hits |= 1 << entry.slot
                bad = True
            elif entry.waddr == waddr and entry.be & be:
                hits |= 1 << entry.slot
                youngest = entry
        if not hits:
            return Lookup(MISS, 0, 0)
        if not bad and youngest.be & be == be and youngest.slot not in self.bad_data:
            return Lookup(FORWARD, hits, youngest.data & lanes(be))
        return Lookup(PARTIAL, hits, None)

    # ONE CYCLE
    def step(self, store=None, data_store=False, retire_store=False, gate=False, stop=False,
             run=True, take=False, b_valid=False, fatal=False):
        """Applies one cycle's inputs; returns the entries sent and freed in it."""
        events = not gate and not stop
        room = not self.full
        confirm = self.first(PENDING) if data_store else None
        commit = None
        if retire_store and events and not self.order_error(retire_store, data_store):
            commit = self.first(PENDING, CONFIRMED)
        sent = self.offered(fatal) if take else None
        freed = self.first(SENT) if b_valid else None

        if confirm is not None and events:
            confirm.state = CONFIRMED
        if commit is not None:
            commit.state = COMMITTED
        if sent is not None:
            sent.state = SENT
        if freed is not None:
            self.entries.remove(freed)
        if stop:
            dropped = [entry for entry in self.entries if entry.state in (PENDING, CONFIRMED)]
            if dropped:
                self.tail = dropped[0].slot
            self.entries = [entry for entry in self.entries if entry not in dropped]
        elif store is not None and run and room:
            waddr, be, data = store
            self.entries.append(Entry(self.tail, waddr, be, data))
            self.tail = (self.tail + 1) % DEPTH
        return sent, freed
