import random
from collections import Counter, deque
from dataclasses import dataclass, field
from functools import cached_property

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from model.memory import PAGE_SIZE, SparseMemory
from model.rvv_model import CAUSE_ILLEGAL, decode
from tb.axi_ports import ByteView, DelayedResponses

BEAT_BYTES = 16
MAX_READS = 8
MAX_WRITES = 8
BURST_INCR = 1
SIZE_OF_WIDTH = {1: 0, 2: 1, 4: 2}
MEMORY_CAUSES = (4, 5, 6, 7)


class AxiRuleError(AssertionError):
    pass


class MemoryMismatch(AssertionError):
    pass


def _signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def _pauses(rng, rate):
    while True:
        yield rng.random() < rate


# ACCESS PLAN OF ONE INSTRUCTION

@dataclass
class Element:
    index: int
    address: int
    width: int
    data: bytes = None             # stores: the bytes to be written
    error: bool = False            # a transaction holding it ended with an error
    accessed: bool = False
    retried: bool = False          # unit-stride: fetched alone after an error on its beat
    whole_ok: bool = False         # an element transaction ended with OKAY
    ok_beats: set = field(default_factory=set)
    retried_bytes: set = field(default_factory=set)   # unaligned unit-stride: bytes retried alone
    ok_bytes: set = field(default_factory=set)

    @property
    def ok(self):
        if self.whole_ok or self.ok_beats >= set(self.beats):
            return True
        return all(address in self.ok_bytes or address & ~(BEAT_BYTES - 1) in self.ok_beats
                   for address in self.byte_addresses())

    def byte_addresses(self):
        return [(self.address + k) & 0xFFFFFFFF for k in range(self.width)]

    @cached_property
    def beats(self):
        return tuple(sorted({address & ~(BEAT_BYTES - 1) for address in self.byte_addresses()}))

    def bytes_in(self, beat):
        """(lane, k) for every byte k of the element that lies in the beat."""
        return [(address - beat, k) for k, address in enumerate(self.byte_addresses())
                if address & ~(BEAT_BYTES - 1) == beat]

    def strobe_in(self, beat):
        strobe = 0
        for lane, _ in self.bytes_in(beat):
            strobe |= 1 << lane
        return strobe


@dataclass
class Plan:
    text: str
    store: bool
    mode: str                      # unit, strided, indexed
    width: int
    elements: list
    body: tuple                    # unit-stride: bytes of the elements vstart..vl-1

    def beat_elements(self, beat):
        return [e for e in self.elements if beat in e.beats]


def access_plan(model, insn, rs1, rs2, text=""):
    """Every active element of a load or store, from the model state before it executes."""
    decoded = decode(insn)
    if decoded is None or decoded.group != "lsu" or model.vill:
        return None
    store = decoded.kind == "store"
    data_eew = model.sew if decoded.name == "indexed" else decoded.eew
    width = data_eew // 8
    stride = _signed32(rs2)
    elements = []
    try:
        for index in range(model.vstart, model.vl):
            if decoded.vm == 0 and not model.mask_bit(0, index):
                continue
            if decoded.name == "unit":
                address = rs1 + index * width
            elif decoded.name == "strided":
                address = rs1 + index * stride
            else:
                address = rs1 + model.element(decoded.rs2, index, decoded.eew)
            address &= 0xFFFFFFFF
            data = model.element(decoded.vd, index, data_eew).to_bytes(width, "little") if store else None
            elements.append(Element(index, address, width, data))
    except IndexError:
        # a register group past v31 is illegal and the model answers it as such
        return None
    body = (rs1 + model.vstart * width, rs1 + max(model.vl, model.vstart) * width)
    return Plan(text or f"insn {insn:#010x}", store, decoded.name, width, elements, body)


# TRANSACTIONS AND INSTRUCTIONS IN FLIGHT

@dataclass
class Transaction:
    write: bool
    address: int
    size: int
    cycle: int
    strobe: int = 0
    data: bytes = b""
    record: object = None
    beat: int = None               # unit-stride beat, None for an element transaction
    elements: list = field(default_factory=list)
    resp: int = None

    @property
    def span(self):
        count = 1 << self.size
        low = self.address & ~(count - 1)
        return low, count

    def describe(self):
        kind = "write" if self.write else "read"
        text = f"{kind} addr {self.address:#010x} size {self.size}"
        if self.write:
            text += f" strb {self.strobe:#06x}"
        return text


class Record:
    def __init__(self, seq, plan, pending):
        self.seq = seq
        self.plan = plan
        self.pending = pending
        self.transactions = []
        self.beats_issued = set()
        self.error_beats = set()
        self.reread = False                # an older load's error answer dropped this load's reads
        self.finished = False
        self.unacked = Counter()
        if plan.store:
            for element in plan.elements:
                self.unacked.update(element.byte_addresses())

        # stores: ordering against younger reads and resolution of failed writes
        self.sent_all = None               # cycle in which every write had been sent once
        self.failed_bytes = set()          # bytes of failed writes not written since
        self.decided = None                # cycle an element transaction failed, so the store traps
        self.first_error = None            # cycle of the first error response
        self.drain_error = None            # cycle of the latest error response
        self.drain_writes = 0              # write addresses accepted up to that error
        self.tail = False                  # the first error came after every write was sent
        self.tail_failed = []              # tail: failed beats in the order they were sent
        self.tail_resent = []              # tail: failed beats sent again whole, in order
        self.tail_retried = 0              # tail: position of the latest failed beat with a retry

    @property
    def number(self):
        return getattr(self.pending, "number", self.seq)

    @property
    def discarded(self):
        return self.pending.done.is_set() and self.pending.seen is None

    @property
    def answered(self):
        return self.pending.seen is not None

    def name(self):
        return f"#{self.number} {self.plan.text}"

    def writes_sent(self):
        """Every active element's bytes have gone out in at least one write."""
        plan = self.plan
        if plan.mode == "unit":
            return all(beat in self.beats_issued for element in plan.elements for beat in element.beats)
        return all(e.accessed for e in plan.elements)


class AxiMonitor:
    """Checks every transaction on the m_axi port against the access plans of the instructions in flight."""

    def __init__(self, dut, head=lambda: None, log=None, seed=0):
        self.dut = dut
        self.head = head
        self.log = log or dut._log
        self.seed = seed
        self.records = []
        self.sequence = 0
        self.trace = None              # list of (cycle, channel, transaction) when enabled
        self.discarded_reads = 0
        self.reset()

    def reset(self):
        self.records.clear()
        self.reads = deque()
        self.writes = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.aw_count = self.w_count = self.b_count = 0
        self.ar_offer_start = None     # cycle the read address now on AR was first offered
        self.ar_offer = None           # (addr, size) of that read
        self.ar_blockers = []          # (cycle, store, reason) for each cycle of that offer
        self.aw_offer_start = None
        self.retired_loads = deque(maxlen=MAX_READS)

    def announce(self, plan, pending):
        record = Record(self.sequence, plan, pending)
        self.sequence += 1
        self.records.append(record)
        return record

    def fail(self, cycle, message):
        raise AxiRuleError(f"seed {self.seed} cycle {cycle}: {message}")

    # SAMPLING

    def _bit(self, cycle, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            self.fail(cycle, f"{name} is not resolvable: {value}")
        return int(value)

    def _field(self, name):
        value = getattr(self.dut, name).value
        return int(value) if value.is_resolvable else None

    def sample(self, cycle):
        fire = {}
        for channel, manager_side in (("ar", True), ("aw", True), ("w", True), ("r", False), ("b", False)):
            valid = self._bit(cycle, f"m_axi_{channel}valid")
            ready = self._bit(cycle, f"m_axi_{channel}ready")
            fire[channel] = bool(valid and ready)

        self._track_ar_offer(cycle, fire["ar"])
        if self._field("m_axi_awvalid") and self.aw_offer_start is None:
            self.aw_offer_start = cycle

        if fire["r"]:
            self._on_r(cycle)
        if fire["b"]:
            self._on_b(cycle)
        if fire["ar"]:
            self._on_ar(cycle)
        if fire["aw"]:
            self._on_aw(cycle)
        if fire["w"]:
            self._on_w(cycle)
        self._pair_writes(cycle)
        self._check_offered(cycle)
        self._retire(cycle)

    # READS

    def _address_fields(self, cycle, prefix):
        fields = {name: self._field(f"m_axi_{prefix}{name}") for name in ("id", "addr", "len", "size", "burst")}
        for name, value in fields.items():
            if value is None:
                self.fail(cycle, f"m_axi_{prefix}{name} is not resolvable at the handshake")
        if fields["id"] != 0:
            self.fail(cycle, f"{prefix}id {fields['id']}, every transaction uses ID 0")
        if fields["len"] != 0:
            self.fail(cycle, f"{prefix}len {fields['len']}, every transaction is a single beat")
        if fields["burst"] != BURST_INCR:
            self.fail(cycle, f"{prefix}burst {fields['burst']}, expected INCR")
        if fields["size"] not in (0, 1, 2, 4):
            self.fail(cycle, f"{prefix}size {fields['size']} at {fields['addr']:#010x}")
        return fields["addr"], fields["size"]

    def _on_ar(self, cycle):
        address, size = self._address_fields(cycle, "ar")
        txn = Transaction(False, address, size, cycle)
        record = self._match_read(cycle, txn)
        if record is not None:
            self._check_read_order(cycle, txn, record)
            self._check_read_offer(cycle, txn, record)
        self.ar_offer_start = None
        self.ar_offer = None
        self.ar_blockers = []
        self.reads.append(txn)
        if len(self.reads) > MAX_READS:
            self.fail(cycle, f"{len(self.reads)} reads outstanding, at most {MAX_READS} are allowed")
        if self.trace is not None:
            self.trace.append((cycle, "ar", txn))

    def _on_r(self, cycle):
        if not self.reads:
            self.fail(cycle, "read data with no read outstanding")
        last = self._field("m_axi_rlast")
        if last != 1:
            self.fail(cycle, f"rlast {last} on a single-beat read")
        txn = self.reads.popleft()
        resp = self._field("m_axi_rresp")
        self._complete(txn, resp)
        if resp and txn.record is not None:
            # a younger load held beside the failing one reads again from its start
            for record in self.records:
                if record.seq > txn.record.seq and not record.plan.store and not record.finished:
                    record.reread = True
        if self.trace is not None:
            self.trace.append((cycle, "r", txn))

    def _match_read(self, cycle, txn):
        reasons = []
        for record in self.records:
            if record.finished or record.plan.store:
                continue
            reason = self._match(record, txn)
            if reason is None:
                if record.discarded:
                    self.discarded_reads += 1
                return record
            reasons.append(f"{record.name()}: {reason}")
        # A read offered on AR before its load's response must stay offered until taken,
        # so it may be accepted after the load has ended. Its data is dropped.
        for record in self.retired_loads:
            if self.ar_offer_start is not None and self.ar_offer_start <= record.retired \
                    and self._match(record, txn) is None:
                record.transactions.remove(txn)
                txn.record = None
                self.discarded_reads += 1
                return None
        self.fail(cycle, f"{txn.describe()} belongs to no load in flight"
                  + ("".join(f"\n  {reason}" for reason in reasons) if reasons else ""))

    def _check_read_order(self, cycle, txn, record):
        low, count = txn.span
        read_bytes = {(low + k) & 0xFFFFFFFF for k in range(count)}
        for older in self.records:
            if older.seq >= record.seq:
                break
            # a store that will trap holds no younger read back (see _store_blocks)
            if not older.plan.store or older.finished or older.decided is not None:
                continue
            clash = read_bytes & {address for address, left in older.unacked.items() if left > 0}
            if clash:
                self.fail(cycle, f"{txn.describe()} of {record.name()} overlaps bytes "
                                 f"{min(clash):#010x}.. that the older store {older.name()} has "
                                 f"not yet written")

    def _track_ar_offer(self, cycle, fire):
        """Keeps, for each cycle of the read now offered on AR, the stores that may not be passed."""
        if not self._field("m_axi_arvalid"):
            if self.ar_offer is not None:
                self.fail(cycle, f"read at {self.ar_offer[0]:#010x} withdrawn from AR before it was "
                                 f"accepted")
            return
        offer = (self._field("m_axi_araddr"), self._field("m_axi_arsize"))
        if None in offer:
            self.fail(cycle, "araddr or arsize is not resolvable while arvalid is high")
        if self.ar_offer_start is None:
            self.ar_offer_start = cycle
        elif self.ar_offer is not None and offer != self.ar_offer:
            self.fail(cycle, f"read on AR changed from {self.ar_offer[0]:#010x} size {self.ar_offer[1]} "
                             f"to {offer[0]:#010x} size {offer[1]} before it was accepted")
        self.ar_offer = None if fire else offer
        block = offer[0] & ~(BEAT_BYTES - 1)
        for store in self.records:
            if not store.plan.store or store.finished:
                continue
            reason = self._store_blocks(store, block, cycle)
            if reason is not None:
                self.ar_blockers.append((cycle, store, reason))

    def _store_blocks(self, store, block, cycle):
        """Why no younger read of the 16-byte block may be offered now, or None."""
        if store.sent_all is None and store.writes_sent():
            # a store with no active element sends nothing
            store.sent_all = cycle
        if store.sent_all is None:
            return "has not sent each of its writes once"
        for txn in store.transactions:
            if txn.resp is None and txn.strobe and txn.address & ~(BEAT_BYTES - 1) == block:
                return f"has its {txn.describe()} unanswered"
        # A store whose element transaction failed will trap, and the trap discards every younger
        # load, so a read of such a load is never seen and its failed bytes do not hold it back.
        if store.decided is None and any(a & ~(BEAT_BYTES - 1) == block for a in store.failed_bytes):
            return "has a failed write to the block not yet resolved"
        return None

    def _check_read_offer(self, cycle, txn, record):
        for offered, store, reason in self.ar_blockers:
            if store.seq < record.seq:
                self.fail(cycle, f"{txn.describe()} of {record.name()} was offered in cycle {offered}, "
                                 f"while the older store {store.name()} {reason} (block "
                                 f"{txn.address & ~(BEAT_BYTES - 1):#010x})")

    # WRITES

    def _on_aw(self, cycle):
        address, size = self._address_fields(cycle, "aw")
        self.aw_count += 1
        self.aw_queue.append((address, size, cycle))
        if self.trace is not None:
            self.trace.append((cycle, "aw", None))
        self._check_store_turn(cycle, "write address")
        offered, self.aw_offer_start = self.aw_offer_start, None
        store = self._writing_store()
        if (store.drain_error is not None and offered is not None and offered > store.drain_error
                and self.b_count < store.drain_writes):
            self.fail(cycle, f"write at {address:#010x} of {store.name()} first offered in cycle {offered}, "
                             f"after the error response of cycle {store.drain_error} and before the "
                             f"writes then on the bus were answered")
        if store.tail and store.decided is not None and offered is not None and offered > store.decided:
            self.fail(cycle, f"write at {address:#010x} of {store.name()} first offered in cycle {offered}, "
                             f"after its retry was answered with an error in cycle {store.decided}")
        if self.aw_count - self.b_count > MAX_WRITES:
            self.fail(cycle, f"{self.aw_count - self.b_count} writes outstanding, at most {MAX_WRITES} "
                             f"are allowed")

    def _on_w(self, cycle):
        last = self._field("m_axi_wlast")
        if last != 1:
            self.fail(cycle, f"wlast {last} on a single-beat write")
        strobe, data = self._field("m_axi_wstrb"), self._field("m_axi_wdata")
        if strobe is None or data is None:
            self.fail(cycle, "wstrb or wdata is not resolvable at the handshake")
        self.w_count += 1
        self.w_queue.append((strobe, data.to_bytes(BEAT_BYTES, "little"), cycle))
        if self.trace is not None:
            self.trace.append((cycle, "wd", None))
        self._check_store_turn(cycle, "write data")
        if self.w_count - self.b_count > MAX_WRITES:
            self.fail(cycle, f"{self.w_count - self.b_count} write beats outstanding, at most "
                             f"{MAX_WRITES} are allowed")

    def _writing_store(self):
        for record in self.records:
            if record.plan.store and not record.finished and not record.discarded:
                return record
        return None

    def _check_store_turn(self, cycle, what):
        store = self._writing_store()
        if store is None:
            self.fail(cycle, f"{what} handshake with no store in flight")
        head = self.head()
        if head is not store.pending:
            older = (f"the older instruction #{head.number} {head.text} has no response" if head is not None
                     else "it is not waiting for a response")
            self.fail(cycle, f"{what} of store {store.name()} while {older}")

    def _pair_writes(self, cycle):
        while self.aw_queue and self.w_queue:
            address, size, aw_cycle = self.aw_queue.popleft()
            strobe, data, _ = self.w_queue.popleft()
            txn = Transaction(True, address, size, aw_cycle, strobe, data)
            store = self._writing_store()
            if store is None:
                self.fail(cycle, f"{txn.describe()} with no store in flight")
            reason = self._match(store, txn)
            if reason is not None:
                self.fail(cycle, f"{txn.describe()} does not fit store {store.name()}: {reason}")
            if store.tail and txn.cycle > store.first_error:
                self._check_tail_write(cycle, store, txn)
            if store.sent_all is None and store.writes_sent():
                store.sent_all = cycle
            self.writes.append(txn)
            if self.trace is not None:
                self.trace.append((cycle, "w", txn))

    def _check_tail_write(self, cycle, store, txn):
        """A store whose first error came after its last write was sent: its failed beats are taken
        in the order they were sent, the first by element retries, each later one sent again whole
        once before its elements are retried, and nothing else is sent again. Resends and retries
        are each kept in send order, but a resend may go out before an earlier beat's retries."""
        beat = txn.address & ~(BEAT_BYTES - 1)
        where = f"{txn.describe()} of {store.name()}, after an error response to a store with every write sent"
        if store.plan.mode != "unit":
            self.fail(cycle, f"{where}: a strided or indexed store sends nothing again")
        if beat not in store.tail_failed:
            self.fail(cycle, f"{where}: beat {beat:#010x} was not answered with an error")
        position = store.tail_failed.index(beat)
        if txn.beat is not None:
            if position == 0:
                self.fail(cycle, f"{where}: the first failed beat is resolved by element retries, "
                                 f"not sent again whole")
            if beat in store.tail_resent:
                self.fail(cycle, f"{where}: failed beat {beat:#010x} sent again whole a second time")
            if store.tail_resent and position < store.tail_failed.index(store.tail_resent[-1]):
                self.fail(cycle, f"{where}: failed beat {beat:#010x} sent again after the later-sent "
                                 f"failed beat {store.tail_resent[-1]:#010x}")
            store.tail_resent.append(beat)
            return
        if position < store.tail_retried:
            self.fail(cycle, f"{where}: retried after an element of the later-sent failed beat "
                             f"{store.tail_failed[store.tail_retried]:#010x}")
        if position > 0 and beat not in store.tail_resent:
            self.fail(cycle, f"{where}: an element of the later failed beat {beat:#010x} retried before "
                             f"the beat was sent again whole")
        store.tail_retried = position

    def _on_b(self, cycle):
        if not self.writes:
            if self.b_count >= self.aw_count:
                self.fail(cycle, "write response with no write outstanding")
            self.fail(cycle, "write response before the write data of its transaction")
        self.b_count += 1
        txn = self.writes.popleft()
        resp = self._field("m_axi_bresp")
        self._complete(txn, resp)
        self._resolve_write(cycle, txn, resp)
        if self.trace is not None:
            self.trace.append((cycle, "b", txn))

    def _resolve_write(self, cycle, txn, resp):
        store = txn.record
        if store is None:
            return
        written = {txn.address & ~(BEAT_BYTES - 1) | lane for lane in range(BEAT_BYTES) if txn.strobe >> lane & 1}
        if resp == 0:
            store.failed_bytes -= written
            return
        store.failed_bytes |= written
        if txn.beat is None and store.decided is None:
            store.decided = cycle
        if store.first_error is None:
            store.first_error = cycle
            store.tail = store.sent_all is not None
        if store.tail and txn.cycle <= store.first_error and txn.beat is not None:
            store.tail_failed.append(txn.beat)
        store.drain_error = cycle
        store.drain_writes = self.aw_count

    # MATCHING

    def _match(self, record, txn):
        """Binds the transaction to the record's beat or element, or says why it does not fit."""
        plan = record.plan
        if plan.mode == "unit" and txn.size == 4:
            return self._match_beat(record, txn)
        if plan.mode == "unit" and plan.width > 1 and plan.body[0] % plan.width:
            return self._match_byte_retry(record, txn)
        if txn.size != SIZE_OF_WIDTH[plan.width]:
            return f"size {txn.size}, the element width is {plan.width} bytes"
        if txn.address % plan.width:
            return f"address not aligned to the {plan.width}-byte element"
        candidates = [e for e in plan.elements if e.address == txn.address]
        if plan.mode == "unit":
            candidates = [e for e in candidates
                          if not e.retried and any(beat in record.error_beats for beat in e.beats)]
            if not candidates:
                return "an element transaction of a unit-stride access without an error on its beat"
        else:
            # one transaction per active element, also where a zero stride puts them at one address
            candidates = [e for e in candidates if not e.accessed]
        if not candidates:
            return "no active element left at this address"
        if txn.write:
            beat = txn.address & ~(BEAT_BYTES - 1)
            fitting = [e for e in candidates if self._write_fits(txn, [e], beat) is None]
            if not fitting:
                return self._write_fits(txn, [candidates[0]], beat)
            candidates = fitting
        element = candidates[0]
        element.accessed = True
        element.retried = plan.mode == "unit"
        txn.elements = [element]
        txn.record = record
        record.transactions.append(txn)
        return None

    def _match_byte_retry(self, record, txn):
        """An element at an unaligned address is retried one byte at a time over its bytes in a failed beat."""
        plan = record.plan
        if txn.size != 0:
            return (f"size {txn.size}: an element at an address that is not a multiple of its width "
                    f"is retried one byte at a time")
        beat = txn.address & ~(BEAT_BYTES - 1)
        if beat not in record.error_beats:
            return "a byte retry of a unit-stride access without an error on its beat"
        candidates = [e for e in plan.elements
                      if txn.address in e.byte_addresses() and txn.address not in e.retried_bytes]
        if not candidates:
            return "no active element byte left to retry at this address"
        element = candidates[0]
        if txn.write:
            lane = txn.address - beat
            k = element.byte_addresses().index(txn.address)
            if txn.strobe != 1 << lane:
                return f"wstrb {txn.strobe:#06x}, the byte needs {1 << lane:#06x}"
            if txn.data[lane] != element.data[k]:
                return (f"byte {k} of element {element.index} written as {txn.data[lane]:#04x}, "
                        f"expected {element.data[k]:#04x}")
        element.accessed = True
        element.retried_bytes.add(txn.address)
        txn.elements = [element]
        txn.record = record
        record.transactions.append(txn)
        return None

    def _match_beat(self, record, txn):
        plan = record.plan
        if txn.address % BEAT_BYTES:
            return "a unit-stride beat must be 16-byte aligned"
        if txn.address in record.beats_issued and txn.write:
            # a store writes a beat again only when its latest write was answered with an error
            latest = [t for t in record.transactions if t.beat == txn.address][-1]
            if latest.resp is None:
                return f"beat written again while its write of cycle {latest.cycle} is unanswered"
            if latest.resp == 0:
                return f"beat written again after its write of cycle {latest.cycle} was answered OKAY"
        elif txn.address in record.beats_issued:
            # a load reads a beat again only after an error on it, or when it was on the bus after
            # a failed beat and its data was not kept
            if not record.reread and not any(beat <= txn.address for beat in record.error_beats):
                return "beat already issued"
        elements = plan.beat_elements(txn.address)
        low, high = plan.body
        if not elements and not (txn.address < high and low < txn.address + BEAT_BYTES):
            return "beat holds no element of the instruction"
        if txn.write:
            reason = self._write_fits(txn, elements, txn.address)
            if reason is not None:
                return reason
        record.beats_issued.add(txn.address)
        for element in elements:
            element.accessed = True
        txn.beat = txn.address
        txn.elements = elements
        txn.record = record
        record.transactions.append(txn)
        return None

    @staticmethod
    def _write_fits(txn, elements, beat):
        """Strobes and data of the beat against the bytes of the elements that lie in it."""
        strobe = 0
        for element in elements:
            strobe |= element.strobe_in(beat)
        if txn.strobe != strobe:
            return f"wstrb {txn.strobe:#06x}, the active elements need {strobe:#06x}"
        for element in elements:
            pairs = element.bytes_in(beat)
            seen = bytes(txn.data[lane] for lane, _ in pairs)
            want = bytes(element.data[k] for _, k in pairs)
            if seen != want:
                return (f"element {element.index} at {element.address:#010x} written as {seen.hex()} "
                        f"in beat {beat:#010x}, expected {want.hex()}")
        return None

    def _complete(self, txn, resp):
        txn.resp = resp
        record = txn.record
        if record is None:
            return
        for element in txn.elements:
            if txn.beat is None and txn.size == 0 and element.width > 1:
                if resp == 0:
                    element.ok_bytes.add(txn.address)
                else:
                    element.error = True
            elif txn.beat is None:
                if resp == 0:
                    element.whole_ok = True
                else:
                    element.error = True
            elif resp == 0:
                element.ok_beats.add(txn.beat)
        if resp != 0 and txn.beat is not None:
            record.error_beats.add(txn.beat)
        if txn.write and txn.beat is None and txn.size == 0:
            record.unacked.subtract([txn.address])
        elif txn.write and txn.beat is None:
            for element in txn.elements:
                record.unacked.subtract(element.byte_addresses())
        elif txn.write and resp == 0:
            for element in txn.elements:
                record.unacked.subtract([address for address in element.byte_addresses()
                                         if address & ~(BEAT_BYTES - 1) == txn.beat])

    # RESPONSES

    def _check_offered(self, cycle):
        if not int(self.dut.resp_valid_o.value):
            return
        # A response taken at this edge belongs to the instruction that the harness has just
        # removed from its queue, so the head is already the next one. _judge checks the taken one.
        if int(self.dut.resp_ready_i.value):
            return
        head = self.head()
        trap = int(self.dut.resp_trap_o.value)
        for record in self.records:
            # a load that traps drops the data of its reads still on the bus
            if record.pending is head and not record.finished and (record.plan.store or not trap):
                busy = [t for t in record.transactions if t.resp is None]
                if busy:
                    self.fail(cycle, f"response of {record.name()} offered with its "
                                     f"{busy[0].describe()} still outstanding")

    def _retire(self, cycle):
        for record in self.records:
            if record.finished:
                continue
            if record.answered:
                record.finished = True
                self._judge(cycle, record, record.pending.seen)
            elif record.discarded:
                record.finished = True
            if record.finished and not record.plan.store and (record.discarded or record.pending.seen.trap):
                record.retired = cycle
                self.retired_loads.append(record)
        while self.records and self.records[0].finished:
            self.records.pop(0)

    def _judge(self, cycle, record, response):
        plan = record.plan
        outstanding = [t for t in record.transactions if t.resp is None]
        if outstanding and (plan.store or not response.trap):
            self.fail(cycle, f"response of {record.name()} taken with its {outstanding[0].describe()} "
                             f"still outstanding")
        if response.trap and response.cause == CAUSE_ILLEGAL:
            if record.transactions:
                self.fail(cycle, f"{record.name()} trapped as illegal after accessing memory")
            return
        if response.trap and response.cause not in MEMORY_CAUSES:
            return
        limit = response.vstart if response.trap else None
        done = [e for e in plan.elements if limit is None or e.index < limit]
        for element in done:
            if not element.ok:
                self.fail(cycle, f"{record.name()} answered "
                                 f"{'with trap at vstart ' + str(limit) if limit is not None else 'without trap'}"
                                 f", but element {element.index} at {element.address:#010x} was "
                                 f"{'not' if not element.accessed else 'not successfully'} "
                                 f"{'written' if plan.store else 'read'}")
        if not response.trap:
            return
        faulting = [e for e in plan.elements if e.index == response.vstart]
        if response.cause in (4, 6):
            for element in faulting:
                if element.accessed:
                    self.fail(cycle, f"{record.name()} accessed the misaligned element {element.index}")
            if plan.store:
                late = [e for e in plan.elements if e.index >= response.vstart and e.accessed]
                if late:
                    self.fail(cycle, f"{record.name()} wrote element {late[0].index} at or above its "
                                     f"misaligned element {response.vstart}")
        else:
            for element in faulting:
                if not element.error:
                    self.fail(cycle, f"{record.name()} reports an access fault at element "
                                     f"{element.index}, which got no error response")


# SUBORDINATE

class _ReadPort(DelayedResponses, AxiRamRead):
    def _response_channel(self):
        return self.r_channel

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            address, size = int(ar.araddr), int(ar.arsize)
            r = self.r_channel._transaction_obj()
            r.rid = int(ar.arid)
            r.rlast = 1
            count = 1 << size
            if self.owner.faults(address & ~(count - 1), count):
                r.rresp = AxiResp.SLVERR
                r.rdata = 0
            else:
                r.rresp = AxiResp.OKAY
                r.rdata = int.from_bytes(self.read(address & ~(BEAT_BYTES - 1), BEAT_BYTES), "little")
            self._hold(r)


class _WritePort(DelayedResponses, AxiRamWrite):
    def _response_channel(self):
        return self.b_channel

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            w = await self.w_channel.recv()
            address, size = int(aw.awaddr), int(aw.awsize)
            strobe = int(w.wstrb)
            data = int(w.wdata).to_bytes(BEAT_BYTES, "little")
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            count = 1 << size
            if self.owner.faults(address & ~(count - 1), count):
                b.bresp = AxiResp.SLVERR
            else:
                b.bresp = AxiResp.OKAY
                base = address & ~(BEAT_BYTES - 1)
                for lane in range(BEAT_BYTES):
                    if strobe >> lane & 1:
                        self.write(base + lane, data[lane:lane + 1])
            self._hold(b, write=True)


class _ScalarPort:
    """Scalar-core view: reads and writes the reference memory and queues its writes for the RAM."""

    def __init__(self, owner):
        self.owner = owner

    def read(self, address, count):
        return self.owner.reference.read(address, count)

    def write(self, address, data):
        self.owner.reference.write(address, data)
        self.owner.scalar_writes.append((address, bytes(data)))


# THE MEMORY SYSTEM

class AxiMemory:
    """RAM on the m_axi port with its monitor.

    The RAM holds the design's memory. The reference model runs ahead in program order on its own
    memory, which starts as the same image, and the two are compared byte for byte.
    """

    def __init__(self, dut, env, model, seed=1, head=lambda: None, max_latency=0, pause_rate=0.0):
        self.dut = dut
        self.env = env
        self.model = model
        self.reference = model.mem
        self.system = SparseMemory()
        self.rng = random.Random(seed * 7919 + 17)
        self.max_latency = max_latency
        self.min_latency = 0
        self.write_latency = None          # (min, max) for write responses, else as for reads
        self.pause_rate = pause_rate
        self.monitor = AxiMonitor(dut, head=head, seed=seed)
        self.scalar_writes = []
        self.edges = 0
        self.read_port = None
        self.write_port = None

    def attach(self):
        """Starts the RAM on the ports with the current image; call with the block in reset."""
        self.copy_reference()
        bus = AxiBus.from_prefix(self.dut, "m_axi")
        view = ByteView(self.system)
        self.write_port = _WritePort(self, bus.write, self.dut.clk_i, self.dut.rst_ni, view)
        self.read_port = _ReadPort(self, bus.read, self.dut.clk_i, self.dut.rst_ni, view)
        for port in (self.write_port, self.read_port):
            port.log.setLevel("WARNING")
        for channel in (self.write_port.aw_channel, self.write_port.w_channel, self.write_port.b_channel,
                        self.read_port.ar_channel, self.read_port.r_channel):
            channel.log.setLevel("WARNING")
        self.set_traffic(self.max_latency, self.pause_rate)
        cocotb.start_soon(self._count_edges())
        self.env.edge_hooks.append(self.monitor.sample)

    def set_traffic(self, max_latency, pause_rate, min_latency=0, write_latency=None):
        """Latency bounds in cycles and the chance of a pause on each channel in each cycle.
        write_latency, a (min, max) pair, gives write responses bounds of their own."""
        self.max_latency = max_latency
        self.min_latency = min(min_latency, max_latency)
        self.write_latency = None if write_latency is None else (min(write_latency), max(write_latency))
        self.pause_rate = pause_rate
        if self.read_port is None:
            return
        channels = (self.write_port.aw_channel, self.write_port.w_channel, self.write_port.b_channel,
                    self.read_port.ar_channel, self.read_port.r_channel)
        for number, channel in enumerate(channels):
            if pause_rate > 0:
                channel.set_pause_generator(_pauses(random.Random(self.rng.getrandbits(32) + number),
                                                    pause_rate))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def latency(self, write=False):
        if write and self.write_latency is not None:
            return self.rng.randint(*self.write_latency)
        return self.rng.randint(self.min_latency, self.max_latency) if self.max_latency else 0

    def faults(self, address, count):
        addresses = self.model.fault_addresses
        return any((address + k) & 0xFFFFFFFF in addresses for k in range(count))

    async def _count_edges(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edges += 1

    # INSTRUCTIONS

    def plan(self, insn, rs1, rs2, text=""):
        return access_plan(self.model, insn, rs1, rs2, text)

    def announce(self, plan, pending):
        return self.monitor.announce(plan, pending)

    def after_reset(self):
        """Forgets the transactions abandoned by reset; stores cut short leave the RAM as it is."""
        self.monitor.reset()
        self.copy_system()

    # MEMORY CONTENTS

    def copy_reference(self):
        self.system.pages = {page: bytearray(data) for page, data in self.reference.pages.items()}

    def copy_system(self):
        self.reference.pages.clear()
        self.reference.pages.update({page: bytearray(data) for page, data in self.system.pages.items()})

    def preload(self, address, data):
        self.reference.write(address, data)
        self.system.write(address, data)

    def scalar_port(self):
        return _ScalarPort(self)

    def flush_scalar_writes(self):
        for address, data in self.scalar_writes:
            self.system.write(address, data)
        self.scalar_writes.clear()

    def differences(self, limit=8, loose=None):
        """Bytes in which the RAM differs from the reference; loose maps addresses to allowed values."""
        lines = []
        zero = bytes(PAGE_SIZE)
        for page in sorted(set(self.reference.pages) | set(self.system.pages)):
            want = self.reference.pages.get(page, zero)
            seen = self.system.pages.get(page, zero)
            if want == seen:
                continue
            for offset in range(PAGE_SIZE):
                if want[offset] == seen[offset]:
                    continue
                address = page * PAGE_SIZE + offset
                if loose is not None and seen[offset] in loose.get(address, ()):
                    continue
                lines.append(f"byte {address:#010x}: expected {want[offset]:#04x} seen {seen[offset]:#04x}")
                if len(lines) >= limit:
                    return lines
        return lines

    def check(self, where="end of test", loose=None):
        lines = self.differences(loose=loose)
        if lines:
            raise MemoryMismatch(f"seed {self.monitor.seed} cycle {self.env.cycle}: memory differs from "
                                 f"the model at {where}:\n  " + "\n  ".join(lines))
