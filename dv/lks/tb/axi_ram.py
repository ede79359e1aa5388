import random
from collections import deque
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from dv.tb.axi_ports import ByteView, DelayedResponses

from dv.model import memory as model_memory

WORD_BYTES = 4
PAGE_BITS = model_memory.PAGE_BITS
PAGE_SIZE = model_memory.PAGE_SIZE
MAX_READS = 8
MAX_READS_PER_ID = 4
REQUEST_HISTORY = 16       # accepted reads kept per ARID for the window of their acceptance cycle
MAX_WRITES = 4
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

IO_BASE = 0x02100000       # the I/O device, always decoded
IO_SIZE = 0x1000
CLINT_BASE = 0x02000000
CLINT_SIZE = 0x10000
CLINT_MTIMECMP = CLINT_BASE + 0x4000
CLINT_MTIME = CLINT_BASE + 0xBFF8

ID_FETCH = 0
ID_DATA = 1
PROT_FETCH = 0b100
PROT_DATA = 0b000


class AxiRuleError(AssertionError):
    pass


def _pauses(rng, rate):
    while True:
        yield rng.random() < rate


# MEMORY CONTENTS

class SparseMemory(model_memory.SparseMemory):
    """The model's byte memory, with word access and the comparisons the testbench needs."""

    def read_word(self, addr):
        return int.from_bytes(self.read(addr & ~3, 4), "little")

    def write_word(self, addr, data, strobe=0xF):
        for lane in range(4):
            if strobe >> lane & 1:
                self.write((addr & ~3) + lane, bytes([data >> (8 * lane) & 0xFF]))

    def copy(self):
        other = SparseMemory()
        other.pages = {page: bytearray(data) for page, data in self.pages.items()}
        return other

    def differences(self, other, limit=8, skip=()):
        """Words in which self differs from other: (addr, self word, other word)."""
        found = []
        zero = bytes(PAGE_SIZE)
        for page in sorted(set(self.pages) | set(other.pages)):
            mine, theirs = self.pages.get(page, zero), other.pages.get(page, zero)
            if mine == theirs:
                continue
            for offset in range(0, PAGE_SIZE, 4):
                addr = page << PAGE_BITS | offset
                if mine[offset:offset + 4] != theirs[offset:offset + 4] and addr not in skip:
                    found.append((addr, int.from_bytes(mine[offset:offset + 4], "little"),
                                  int.from_bytes(theirs[offset:offset + 4], "little")))
                    if len(found) >= limit:
                        return found
        return found


# I/O DEVICE

IO_COUNTER = 0x0      # read returns the count and advances it
IO_FIFO = 0x4         # read pops the next value, zero once empty
IO_LOG = 0x8          # writes are logged, read returns their number
IO_IRQ = 0xC          # bit 0 drives the external interrupt line
IO_SCRATCH = 0x10


class IoDevice:
    """A device whose reads have side effects, so a repeated or lost read changes what the program sees."""

    def __init__(self, fifo=None, irq_line=None):
        self.counter = 0
        self.fifo = deque(fifo if fifo is not None else (0x1000 + 7 * k for k in range(64)))
        self.log = []
        self.irq = 0
        self.scratch = 0
        self.reads = []            # (offset, value) in the order performed
        self.irq_line = irq_line   # callable taking the new line level

    def read(self, offset):
        offset &= 0xFFC
        if offset == IO_COUNTER:
            value = self.counter
            self.counter = (self.counter + 1) & 0xFFFFFFFF
        elif offset == IO_FIFO:
            value = self.fifo.popleft() if self.fifo else 0
        elif offset == IO_LOG:
            value = len(self.log)
        elif offset == IO_IRQ:
            value = self.irq
        elif offset == IO_SCRATCH:
            value = self.scratch
        else:
            value = 0
        self.reads.append((offset, value))
        return value

    def write(self, offset, data, strobe=0xF):
        offset &= 0xFFC
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        if offset == IO_LOG:
            self.log.append(data & mask)
        elif offset == IO_IRQ:
            self.irq = data & 1
            if self.irq_line is not None:
                self.irq_line(self.irq)
        elif offset == IO_SCRATCH:
            self.scratch = (self.scratch & ~mask) | (data & mask)
        elif offset == IO_COUNTER:
            self.counter = data & 0xFFFFFFFF


@dataclass
class Window:
    base: int = 0
    mask: int = 0
    enabled: bool = False

    def contains(self, addr):
        return self.enabled and (addr & self.mask & ~3) == (self.base & self.mask & ~3)


# SUBORDINATE

class _ReadPort(DelayedResponses, AxiRamRead):
    def _response_channel(self):
        return self.r_channel

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            r = self.r_channel._transaction_obj()
            r.rid = int(ar.arid)
            r.rlast = 1
            r.rresp, r.rdata = self.owner.read(int(ar.araddr))
            self._hold(r)


class _WritePort(DelayedResponses, AxiRamWrite):
    def _response_channel(self):
        return self.b_channel

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            w = await self.w_channel.recv()
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = self.owner.write(int(aw.awaddr), int(w.wdata), int(w.wstrb))
            self._hold(b, write=True)


class AxiRam:
    """RAM and I/O device on the m_axi port, with latency, backpressure and error responses."""

    def __init__(self, dut, seed=1, latency=(0, 0), write_latency=None, pause_rate=0.0):
        self.dut = dut
        self.rng = random.Random(f"ram-{seed}")
        self.memory = SparseMemory()
        self.window = Window()
        self.io = IoDevice()
        self.slverr = set()        # word addresses answered with SLVERR
        self.decerr = set()        # word addresses answered with DECERR
        self.read_latency = latency
        self.write_latency = write_latency
        self.pause_rate = pause_rate
        self.edges = 0
        self.msip = 0
        self.msip_line = None      # callable taking the software interrupt level
        self.mtimecmp = 0
        self.read_port = None
        self.write_port = None

    def attach(self):
        """Starts the subordinate; call with the block in reset."""
        bus = AxiBus.from_prefix(self.dut, "m_axi")
        view = ByteView(self.memory)
        self.write_port = _WritePort(self, bus.write, self.dut.clk_i, self.dut.rst_ni, view)
        self.read_port = _ReadPort(self, bus.read, self.dut.clk_i, self.dut.rst_ni, view)
        for port in (self.write_port, self.read_port):
            port.log.setLevel("WARNING")
        for channel in self.channels():
            channel.log.setLevel("WARNING")
        self.set_traffic(self.read_latency, self.pause_rate, self.write_latency)
        cocotb.start_soon(self._count_edges())

    def channels(self):
        return (self.write_port.aw_channel, self.write_port.w_channel, self.write_port.b_channel,
                self.read_port.ar_channel, self.read_port.r_channel)

    def set_traffic(self, latency=(0, 0), pause_rate=0.0, write_latency=None, channels=None):
        """Latency bounds in cycles beyond the shortest answer, and the chance of a pause on each
        channel in each cycle (channels: names among aw, w, b, ar, r, default all)."""
        self.read_latency = latency
        self.write_latency = write_latency
        self.pause_rate = pause_rate
        if self.read_port is None:
            return
        names = ("aw", "w", "b", "ar", "r")
        for number, (name, channel) in enumerate(zip(names, self.channels())):
            if pause_rate > 0 and (channels is None or name in channels):
                channel.set_pause_generator(_pauses(random.Random(self.rng.getrandbits(32) + number), pause_rate))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def hold(self, name, held=True):
        """Holds one channel's ready (AR, AW, W) or valid (R, B) low until released."""
        channel = dict(zip(("aw", "w", "b", "ar", "r"), self.channels()))[name]
        channel.clear_pause_generator()
        channel.pause = held

    def latency(self, write=False):
        bounds = self.write_latency if write and self.write_latency is not None else self.read_latency
        return self.rng.randint(*bounds)

    async def _count_edges(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edges += 1

    # ACCESSES

    def error_of(self, addr):
        word = addr & ~3
        if word in self.decerr:
            return AxiResp.DECERR
        if word in self.slverr:
            return AxiResp.SLVERR
        return AxiResp.OKAY

    def read(self, addr):
        resp = self.error_of(addr)
        if resp != AxiResp.OKAY:
            return resp, 0
        if CLINT_BASE <= addr < CLINT_BASE + CLINT_SIZE:
            return resp, self._clint_read(addr & ~3)
        if IO_BASE <= addr < IO_BASE + IO_SIZE:
            return resp, self.io.read(addr - IO_BASE)
        return resp, self.memory.read_word(addr)

    def write(self, addr, data, strobe):
        resp = self.error_of(addr)
        if resp != AxiResp.OKAY:
            return resp
        if CLINT_BASE <= addr < CLINT_BASE + CLINT_SIZE:
            self._clint_write(addr & ~3, data, strobe)
        elif IO_BASE <= addr < IO_BASE + IO_SIZE:
            self.io.write(addr - IO_BASE, data, strobe)
        else:
            self.memory.write_word(addr, data, strobe)
        return resp


    # CLINT: msip drives the software interrupt line, mtime counts clock cycles

    def _clint_read(self, addr):
        if addr == CLINT_BASE:
            return self.msip
        if addr in (CLINT_MTIMECMP, CLINT_MTIMECMP + 4):
            return self.mtimecmp >> (8 * (addr - CLINT_MTIMECMP)) & 0xFFFFFFFF
        if addr in (CLINT_MTIME, CLINT_MTIME + 4):
            return self.edges >> (8 * (addr - CLINT_MTIME)) & 0xFFFFFFFF
        return 0

    def _clint_write(self, addr, data, strobe):
        if strobe & 1 and addr == CLINT_BASE:
            self.msip = data & 1
            if self.msip_line is not None:
                self.msip_line(self.msip)
        elif addr in (CLINT_MTIMECMP, CLINT_MTIMECMP + 4):
            shift = 8 * (addr - CLINT_MTIMECMP)
            self.mtimecmp = (self.mtimecmp & ~(0xFFFFFFFF << shift)) | (data & 0xFFFFFFFF) << shift


# MONITOR

@dataclass
class Read:
    cycle: int
    id: int
    addr: int
    io: bool
    size: int = 2
    r_cycle: int = None
    resp: int = None


@dataclass
class Store:
    addr: int
    strobe: int
    data: int
    aw_cycle: int
    w_cycle: int
    b_cycle: int = None
    resp: int = None

    def key(self):
        mask = sum(0xFF << (8 * lane) for lane in range(4) if self.strobe >> lane & 1)
        return (self.addr, self.strobe, self.data & mask)


class AxiMonitor:
    """Checks the manager side of m_axi and records reads and the ordered list of stores."""

    def __init__(self, dut, window, fail):
        self.dut = dut
        self.window = window
        self.fail = fail
        self.on_io_read = None
        self.on_io_read_checks = []
        self.on_bus_error = None
        self.reset()

    def reset(self):
        self.requests = {ID_FETCH: deque(), ID_DATA: deque()}   # (word address, Window) of accepted reads
        self.offer_io = False      # the AR on offer is an I/O read
        self.reads = []
        self.outstanding = {ID_FETCH: deque(), ID_DATA: deque()}
        self.stores = []
        self.aw_queue = deque()
        self.w_queue = deque()
        self.unanswered = deque()
        self.held = {}             # channel -> payload offered and not yet taken
        self.ar_busy = 0           # cycles with an AR handshake
        self.ar_cycles = []
        self.ar_offers = []
        self.ar_offered = []       # (cycle, ARID, ARADDR) of each first cycle on AR
        self.r_cycles = []

    def accepted(self, arid, addr, window):
        """A read request taken from the main core, with the window of its acceptance cycle."""
        queue = self.requests[arid]
        queue.append((addr & ~3, replace(window)))
        if len(queue) > REQUEST_HISTORY:
            queue.popleft()

    def _classify(self, arid, addr):
        # A read is an I/O read by the window of its request's acceptance cycle, which a write
        # of the window registers may have changed before the read reaches AR.
        queue = self.requests.get(arid, ())
        for index, (word, window) in enumerate(queue):
            if word == addr & ~3:
                del queue[index]
                return window.contains(addr)
        return self.window.contains(addr)

    def _value(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            return None
        return int(value)

    def _payload(self, channel, names):
        return tuple(self._value(f"m_axi_{channel}{name}") for name in names)

    def sample(self, cycle, in_reset):
        if in_reset:
            for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                if self._value(f"m_axi_{name}") != 0:
                    self.fail(f"cycle {cycle}: m_axi_{name} not low during reset")
            self.held.clear()
            return
        for name in ("rready", "bready"):
            if self._value(f"m_axi_{name}") != 1:
                self.fail(f"cycle {cycle}: m_axi_{name} low out of reset")

        fire = {}
        payloads = {"ar": ("id", "addr", "len", "size", "burst", "prot"),
                    "aw": ("id", "addr", "len", "size", "burst", "prot"),
                    "w": ("data", "strb", "last")}
        for channel, names in payloads.items():
            valid = self._value(f"m_axi_{channel}valid")
            ready = self._value(f"m_axi_{channel}ready")
            if valid is None:
                self.fail(f"cycle {cycle}: m_axi_{channel}valid is not resolvable")
            payload = self._payload(channel, names) if valid else None
            if channel in self.held:
                if not valid:
                    self.fail(f"cycle {cycle}: {channel.upper()} withdrawn before its handshake")
                if payload != self.held[channel]:
                    self.fail(f"cycle {cycle}: {channel.upper()} payload changed from {self.held[channel]} to "
                              f"{payload} while waiting for ready")
            fire[channel] = bool(valid and ready)
            if channel == "ar" and valid and "ar" not in self.held:
                self._on_ar_offer(cycle, payload[1], payload[0])
            if valid and not ready:
                self.held[channel] = payload
            else:
                self.held.pop(channel, None)
            if valid and None in payload:
                self.fail(f"cycle {cycle}: {channel.upper()} payload not resolvable: {payload}")

        for channel in ("r", "b"):
            fire[channel] = bool(self._value(f"m_axi_{channel}valid") and self._value(f"m_axi_{channel}ready"))
        if fire["r"]:
            self._on_r(cycle)
        if fire["b"]:
            self._on_b(cycle)
        if fire["ar"]:
            self._on_ar(cycle, dict(zip(payloads["ar"], self._payload("ar", payloads["ar"]))))
        if fire["aw"]:
            self._on_aw(cycle, dict(zip(payloads["aw"], self._payload("aw", payloads["aw"]))))
        if fire["w"]:
            self._on_w(cycle, dict(zip(payloads["w"], self._payload("w", payloads["w"]))))
        self._pair(cycle)

    def _check_write_beat(self, cycle, fields):
        if fields["len"] != 0 or fields["size"] != 2 or fields["burst"] != 1 or fields["addr"] & 3:
            self.fail(f"cycle {cycle}: AW is not a single aligned word beat: {fields}")

    def _check_read_beat(self, cycle, fields):
        # an I/O load goes out at its lowest enabled byte with the size of its enabled bytes
        size, addr = fields["size"], fields["addr"]
        narrow = fields["id"] == ID_DATA and size in (0, 1) and self.offer_io
        if fields["len"] != 0 or fields["burst"] != 1 or size not in (0, 1, 2) or addr & ((1 << size) - 1) \
                or (size != 2 and not narrow):
            self.fail(f"cycle {cycle}: AR is not a single beat of an aligned word, or of an aligned byte or "
                      f"halfword of an I/O load: {fields}")

    def _on_ar(self, cycle, fields):
        self._check_read_beat(cycle, fields)
        expected_prot = {ID_FETCH: PROT_FETCH, ID_DATA: PROT_DATA}[fields["id"]]
        if fields["prot"] != expected_prot:
            self.fail(f"cycle {cycle}: ARPROT {fields['prot']:#o} with ARID {fields['id']}")
        read = Read(cycle, fields["id"], fields["addr"], self.offer_io, fields["size"])
        self.reads.append(read)
        self.ar_cycles.append(cycle)
        queue = self.outstanding[read.id]
        queue.append(read)
        if len(queue) > MAX_READS_PER_ID:
            self.fail(f"cycle {cycle}: {len(queue)} reads outstanding with ARID {read.id}")
        if sum(len(q) for q in self.outstanding.values()) > MAX_READS:
            self.fail(f"cycle {cycle}: more than {MAX_READS} reads outstanding")

    def _on_ar_offer(self, cycle, addr, arid):
        # an I/O read is open from its first cycle on AR, since ARVALID cannot be taken back
        self.ar_offers.append(cycle)
        self.ar_offered.append((cycle, arid, addr))
        self.offer_io = self._classify(arid, addr)
        if self.offer_io:
            if self.on_io_read is not None:
                self.on_io_read(cycle, addr)
            for check in self.on_io_read_checks:
                check(cycle, addr)

    def _on_r(self, cycle):
        rid = self._value("m_axi_rid")
        if rid not in self.outstanding or not self.outstanding[rid]:
            self.fail(f"cycle {cycle}: R beat with RID {rid} and no read outstanding")
        if self._value("m_axi_rlast") != 1:
            self.fail(f"cycle {cycle}: RLAST low on a single-beat read")
        read = self.outstanding[rid].popleft()
        read.r_cycle = cycle
        read.resp = self._value("m_axi_rresp")
        self.r_cycles.append(cycle)

    def _on_aw(self, cycle, fields):
        self._check_write_beat(cycle, fields)
        if fields["id"] != 0 or fields["prot"] != 0:
            self.fail(f"cycle {cycle}: AWID {fields['id']} AWPROT {fields['prot']}")
        self.aw_queue.append((cycle, fields["addr"]))

    def _on_w(self, cycle, fields):
        if fields["last"] != 1 or fields["strb"] == 0:
            self.fail(f"cycle {cycle}: W beat with WLAST {fields['last']} WSTRB {fields['strb']:#x}")
        self.w_queue.append((cycle, fields["data"], fields["strb"]))

    def _pair(self, cycle):
        while self.aw_queue and self.w_queue:
            aw_cycle, addr = self.aw_queue.popleft()
            w_cycle, data, strobe = self.w_queue.popleft()
            store = Store(addr, strobe, data, aw_cycle, w_cycle)
            self.stores.append(store)
            self.unanswered.append(store)
        if len(self.unanswered) + max(len(self.aw_queue), len(self.w_queue)) > MAX_WRITES:
            self.fail(f"cycle {cycle}: more than {MAX_WRITES} writes outstanding")

    def _on_b(self, cycle):
        if not self.unanswered:
            self.fail(f"cycle {cycle}: B response with no write outstanding")
        store = self.unanswered.popleft()
        store.b_cycle = cycle
        store.resp = self._value("m_axi_bresp")
        if self._value("m_axi_bid") != 0:
            self.fail(f"cycle {cycle}: BID {self._value('m_axi_bid')}")
        if store.resp and self.on_bus_error is not None:
            self.on_bus_error(cycle, store)

    def describe(self):
        reads = {rid: [(hex(read.addr), read.cycle) for read in queue] for rid, queue in self.outstanding.items()}
        return (f"reads outstanding {reads}, writes unanswered {[(hex(s.addr), s.aw_cycle) for s in self.unanswered]}, "
                f"AW {len(self.aw_queue)} W {len(self.w_queue)} unpaired")

    def idle(self):
        return not (self.unanswered or self.aw_queue or self.w_queue
                    or any(self.outstanding.values()))

    def store_keys(self):
        return [store.key() for store in self.stores]


# CYCLE-EXACT SUBORDINATE

class DirectRam(AxiRam):
    """The same memory, device and error map as AxiRam, driven directly on the port: with
    latency 0 the R beat is offered in the cycle after the AR handshake and B in the cycle
    after the later of AW and W, which the throughput figures need."""

    def attach(self):
        dut = self.dut
        self.held = set()
        self.pause_channels = None
        for name, value in (("arready", 1), ("awready", 1), ("wready", 1), ("rvalid", 0), ("bvalid", 0),
                            ("rid", 0), ("rdata", 0), ("rresp", 0), ("rlast", 0), ("bid", 0), ("bresp", 0)):
            getattr(dut, f"m_axi_{name}").value = value
        cocotb.start_soon(self._run())

    def set_traffic(self, latency=(0, 0), pause_rate=0.0, write_latency=None, channels=None):
        self.read_latency = latency
        self.write_latency = write_latency
        self.pause_rate = pause_rate
        self.pause_channels = channels

    def hold(self, name, held=True):
        if held:
            self.held.add(name)
        else:
            self.held.discard(name)

    def _paused(self, name):
        if name in self.held:
            return True
        if self.pause_rate and (self.pause_channels is None or name in self.pause_channels):
            return self.rng.random() < self.pause_rate
        return False

    async def _run(self):
        dut = self.dut
        reads, writes = deque(), deque()
        addresses, beats = deque(), deque()
        r_offer = b_offer = None
        ready = {"ar": 1, "aw": 1, "w": 1}
        while True:
            await RisingEdge(dut.clk_i)
            self.edges += 1
            edge = self.edges
            if not (dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value)):
                reads.clear(), writes.clear(), addresses.clear(), beats.clear()
                r_offer = b_offer = None
                await Timer(1, unit="ps")
                dut.m_axi_rvalid.value = 0
                dut.m_axi_bvalid.value = 0
                continue

            # handshakes of the cycle that ends at this edge
            if ready["ar"] and int(dut.m_axi_arvalid.value):
                resp, data = self.read(int(dut.m_axi_araddr.value))
                reads.append((edge + self.latency(), int(dut.m_axi_arid.value), resp, data))
            if ready["aw"] and int(dut.m_axi_awvalid.value):
                addresses.append((int(dut.m_axi_awaddr.value), int(dut.m_axi_awid.value)))
            if ready["w"] and int(dut.m_axi_wvalid.value):
                beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value)))
            while addresses and beats:
                (addr, awid), (data, strobe) = addresses.popleft(), beats.popleft()
                writes.append((edge + self.latency(write=True), awid, self.write(addr, data, strobe)))
            if r_offer is not None and int(dut.m_axi_rready.value):
                r_offer = None
            if b_offer is not None and int(dut.m_axi_bready.value):
                b_offer = None

            # the next cycle
            if r_offer is None and reads and reads[0][0] <= edge and not self._paused("r"):
                r_offer = reads.popleft()[1:]
            if b_offer is None and writes and writes[0][0] <= edge and not self._paused("b"):
                b_offer = writes.popleft()[1:]
            for name in ready:
                ready[name] = 0 if self._paused(name) else 1
            await Timer(1, unit="ps")
            for name, value in ready.items():
                getattr(dut, f"m_axi_{name}ready").value = value
            dut.m_axi_rvalid.value = int(r_offer is not None)
            if r_offer is not None:
                dut.m_axi_rid.value, dut.m_axi_rresp.value, dut.m_axi_rdata.value = r_offer
                dut.m_axi_rlast.value = 1
            dut.m_axi_bvalid.value = int(b_offer is not None)
            if b_offer is not None:
                dut.m_axi_bid.value, dut.m_axi_bresp.value = b_offer
