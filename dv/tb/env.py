import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

CLOCK_PERIOD_NS = 2.5
CLEAR_CYCLES = 64

AXI_MANAGER_VALIDS = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")
AXI_MANAGER_READIES = ("m_axi_bready", "m_axi_rready")


class WatchdogError(AssertionError):
    pass


class PortRuleError(AssertionError):
    pass


@dataclass
class IssueItem:
    insn: int
    rs1: int
    rs2: int
    tag: int
    accepted: Event = field(default_factory=Event)
    accept_cycle: int = -1
    offer_cycle: int = -1


@dataclass
class PortResponse:
    tag: int
    trap: bool
    data: int
    cause: int
    vstart: int
    cycle: int

    def fields(self):
        return (self.tag, self.trap, self.data, self.cause, self.vstart)

    def __str__(self):
        if self.trap:
            return (f"tag {self.tag} trap cause {self.cause} tval {self.data:#010x} "
                    f"vstart {self.vstart}")
        return f"tag {self.tag} data {self.data:#010x}"


def _int(signal, name):
    value = signal.value
    if not value.is_resolvable:
        raise PortRuleError(f"{name} is not resolvable: {value}")
    return int(value)


class Env:
    """Clock, reset, issue driver and response monitor of rgv_top."""

    def __init__(self, dut, seed=1, resp_ready_rate=1.0, max_cycles=400_000, stall_cycles=3_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.resp_ready_rate = resp_ready_rate
        self.resp_ready_hold = None          # None: random at resp_ready_rate
        self.max_cycles = max_cycles
        self.stall_cycles = stall_cycles
        self.check_axi_idle = True
        self.busy_lag = 1                    # cycles busy_o may stay high after the last response
        self.offer_only_when_ready = False   # raise issue_valid_i only in cycles with issue_ready_o high

        self.cycle = 0
        self.release_cycle = None
        self.in_reset = True
        self.pending = deque()
        self.offered = None
        self.outstanding = 0
        self.idle_samples = 0
        self.last_progress = 0
        self.accepted_count = 0
        self.response_count = 0
        self.on_response = None
        self.edge_hooks = []
        self._previous_response = None
        self._rst_low_before = False
        self._response_event = Event()
        self._loop = None

    # START AND RESET

    def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.issue_valid_i.value = 0
        dut.issue_insn_i.value = 0
        dut.issue_rs1_i.value = 0
        dut.issue_rs2_i.value = 0
        dut.issue_tag_i.value = 0
        dut.resp_ready_i.value = 0
        self._tie_axi()
        Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start()
        self._loop = cocotb.start_soon(self._clocked())

    def _tie_axi(self):
        # the AXI port is idle in this design state; the subordinate side stays quiet
        dut = self.dut
        for name, value in (("m_axi_awready", 1), ("m_axi_wready", 1), ("m_axi_arready", 1),
                            ("m_axi_bvalid", 0), ("m_axi_bid", 0), ("m_axi_bresp", 0),
                            ("m_axi_rvalid", 0), ("m_axi_rid", 0), ("m_axi_rdata", 0),
                            ("m_axi_rresp", 0), ("m_axi_rlast", 0)):
            getattr(dut, name).value = value

    async def reset(self, cycles=5, wait_ready=True):
        """Asserts rst_ni away from the clock edge and releases it just after an edge."""
        await RisingEdge(self.dut.clk_i)
        await Timer(CLOCK_PERIOD_NS * 0.3, unit="ns")
        self.dut.rst_ni.value = 0
        self._enter_reset()
        self._rst_low_before = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        self.last_progress = self.cycle
        if wait_ready:
            await self.wait_ready()

    def _enter_reset(self):
        self.in_reset = True
        self.dut.issue_valid_i.value = 0
        self.dut.resp_ready_i.value = 0
        self.pending.clear()
        self.offered = None
        self.outstanding = 0
        self._previous_response = None

    async def wait_ready(self, limit=CLEAR_CYCLES + 40):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.dut.issue_ready_o.value.is_resolvable and int(self.dut.issue_ready_o.value):
                return self.cycle
        raise WatchdogError(f"issue_ready_o still low {limit} cycles after reset release")

    # ISSUE SIDE

    def submit(self, insn, rs1=0, rs2=0, tag=0):
        item = IssueItem(insn & 0xFFFFFFFF, rs1 & 0xFFFFFFFF, rs2 & 0xFFFFFFFF, tag & 7)
        self.pending.append(item)
        return item

    def withdraw(self):
        """Drops the offered and queued instructions, as the scalar core may after a trap response."""
        dropped = ([self.offered] if self.offered is not None else []) + list(self.pending)
        self.offered = None
        self.pending.clear()
        return dropped

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_response(self):
        self._response_event.clear()
        await self._response_event.wait()

    async def wait_idle(self, ready_limit=CLEAR_CYCLES + 40):
        """Waits until every offered instruction was accepted and answered, busy_o is low and the
        issue port is ready again."""
        not_ready = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            if (self.pending or self.offered is not None or self.outstanding
                    or int(self.dut.busy_o.value) or int(self.dut.resp_valid_o.value)):
                not_ready = 0
                continue

            # After a trap response busy_o is low while the undo log is still written back, and the
            # register file reads as unrestored until issue_ready_o rises again.
            if _int(self.dut.issue_ready_o, "issue_ready_o"):
                return
            not_ready += 1
            if not_ready > ready_limit:
                raise WatchdogError(f"cycle {self.cycle}: issue_ready_o low for {ready_limit} cycles "
                                    f"with every instruction answered")

    # CLOCKED LOOP

    async def _clocked(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                raise WatchdogError(f"cycle watchdog: test ran past {self.max_cycles} cycles")

            if self.in_reset:
                self._check_reset_outputs()
                continue

            # the outputs sampled here were driven before this edge, so they are judged
            # against the counts before this edge's handshakes
            self._check_busy()
            progress = self._sample_response()
            progress |= self._sample_issue()
            if self.check_axi_idle:
                self._check_axi_idle()
            for hook in list(self.edge_hooks):
                hook(self.cycle)

            if progress or (self.offered is None and self.outstanding == 0):
                self.last_progress = self.cycle
            elif self.cycle - self.last_progress > self.stall_cycles:
                raise WatchdogError(
                    f"cycle watchdog: no handshake for {self.stall_cycles} cycles at cycle {self.cycle} "
                    f"with {self.outstanding} instructions waiting for a response"
                    + (f" and insn {self.offered.insn:#010x} offered" if self.offered else ""))

            self._drive_resp_ready()
            if self.offer_only_when_ready:
                await self._drive_issue_when_ready()
            else:
                self._drive_issue()

    def _sample_issue(self):
        if self.offered is None:
            return False
        if not _int(self.dut.issue_ready_o, "issue_ready_o"):
            return False
        item = self.offered
        self.offered = None
        item.accept_cycle = self.cycle
        self.outstanding += 1
        self.accepted_count += 1
        item.accepted.set()
        return True

    def _sample_response(self):
        dut = self.dut
        if not _int(dut.resp_valid_o, "resp_valid_o"):
            if self._previous_response is not None:
                raise PortRuleError(f"cycle {self.cycle}: resp_valid_o dropped before the response "
                                    f"({self._previous_response}) was taken")
            return False
        response = PortResponse(
            tag=_int(dut.resp_tag_o, "resp_tag_o"),
            trap=bool(_int(dut.resp_trap_o, "resp_trap_o")),
            data=_int(dut.resp_data_o, "resp_data_o"),
            cause=_int(dut.resp_cause_o, "resp_cause_o"),
            vstart=_int(dut.resp_vstart_o, "resp_vstart_o"),
            cycle=self.cycle)
        if self._previous_response is not None and self._previous_response.fields() != response.fields():
            raise PortRuleError(f"cycle {self.cycle}: response changed while waiting: "
                                f"{self._previous_response} became {response}")
        if self.outstanding == 0:
            raise PortRuleError(f"cycle {self.cycle}: response {response} with no instruction outstanding")
        if not int(dut.resp_ready_i.value):
            self._previous_response = response
            return False

        self._previous_response = None
        self.response_count += 1
        # a trap discards every younger accepted instruction
        self.outstanding = 0 if response.trap else self.outstanding - 1
        if self.on_response is not None:
            self.on_response(response)
        self._response_event.set()
        return True

    def _check_busy(self):
        busy = _int(self.dut.busy_o, "busy_o")
        if self.outstanding and not busy and not int(self.dut.resp_valid_o.value):
            raise PortRuleError(f"cycle {self.cycle}: busy_o low with {self.outstanding} "
                                f"accepted instructions and no response offered")
        if self.outstanding == 0 and busy:
            self.idle_samples += 1
            if self.idle_samples > self.busy_lag:
                raise PortRuleError(f"cycle {self.cycle}: busy_o high with every accepted "
                                    f"instruction answered")
        else:
            self.idle_samples = 0

    def _check_axi_idle(self):
        for name in AXI_MANAGER_VALIDS:
            if int(getattr(self.dut, name).value):
                raise PortRuleError(f"cycle {self.cycle}: {name} raised, but no load-store "
                                    f"instruction executes in the design")

    def _check_reset_outputs(self):
        # the first edge after rst_ni falls may still show the outputs from before
        rst_low = self.dut.rst_ni.value.is_resolvable and not int(self.dut.rst_ni.value)
        held, self._rst_low_before = self._rst_low_before, rst_low
        if not (rst_low and held):
            return
        for name in ("issue_ready_o", "resp_valid_o", "busy_o") + AXI_MANAGER_VALIDS + AXI_MANAGER_READIES:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                raise PortRuleError(f"cycle {self.cycle}: {name} is {value} while rst_ni is low")

    def _drive_issue(self):
        dut = self.dut
        if self.offered is None and self.pending:
            self.offered = self.pending.popleft()
            self.offered.offer_cycle = self.cycle
            dut.issue_insn_i.value = self.offered.insn
            dut.issue_rs1_i.value = self.offered.rs1
            dut.issue_rs2_i.value = self.offered.rs2
            dut.issue_tag_i.value = self.offered.tag
        dut.issue_valid_i.value = 1 if self.offered is not None else 0

    async def _drive_issue_when_ready(self):
        # issue_ready_o comes from registered state, so the value after the edge holds for the cycle
        await ReadOnly()
        value = self.dut.issue_ready_o.value
        ready = value.is_resolvable and int(value)
        await Timer(1, unit="ps")
        if ready or self.offered is not None:
            self._drive_issue()
        else:
            self.dut.issue_valid_i.value = 0

    def _drive_resp_ready(self):
        if self.resp_ready_hold is not None:
            ready = self.resp_ready_hold
        else:
            ready = 1 if self.rng.random() < self.resp_ready_rate else 0
        self.dut.resp_ready_i.value = ready
