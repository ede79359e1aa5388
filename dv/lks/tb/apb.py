from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event


class ApbRuleError(AssertionError):
    pass


@dataclass
class ApbAccess:
    write: bool
    addr: int
    data: int = 0
    strobe: int = 0xF
    start: int = None              # cycle of the setup phase
    end: int = None                # cycle of the access phase in which PREADY was high
    rdata: int = None
    slverr: bool = None
    expected: int = None           # the reference model's value at the end, for reads
    done: Event = field(default_factory=Event)


class ApbDriver:
    """APB4 manager on s_apb, stepped by the testbench's clocked loop."""

    def __init__(self, dut, fail):
        self.dut = dut
        self.fail = fail
        self.queue = deque()
        self.current = None
        self.phase = None          # setup, access
        self.on_complete = None    # called with the access in its end cycle, before the model steps
        self.idle_outputs()

    def idle_outputs(self):
        dut = self.dut
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0
        dut.s_apb_pprot.value = 0

    def abandon(self):
        """Reset: the access in flight and the queue are dropped."""
        for access in ([self.current] if self.current else []) + list(self.queue):
            access.slverr = None
            access.done.set()
        self.queue.clear()
        self.current = None
        self.phase = None
        self.idle_outputs()

    async def read(self, addr):
        access = ApbAccess(False, addr)
        self.queue.append(access)
        await access.done.wait()
        return access

    async def write(self, addr, data, strobe=0xF):
        access = ApbAccess(True, addr, data & 0xFFFFFFFF, strobe)
        self.queue.append(access)
        await access.done.wait()
        return access

    def sample(self, cycle):
        """The edge ending cycle: completes an access phase with PREADY high."""
        if self.phase != "access":
            return None
        ready = self.dut.s_apb_pready.value
        if not ready.is_resolvable:
            self.fail(f"cycle {cycle}: s_apb_pready is not resolvable")
        if not int(ready):
            return None
        access = self.current
        access.end = cycle
        access.slverr = bool(int(self.dut.s_apb_pslverr.value))
        if not access.write:
            value = self.dut.s_apb_prdata.value
            if not value.is_resolvable:
                self.fail(f"cycle {cycle}: s_apb_prdata is not resolvable at a read's end")
            access.rdata = int(value)
        if access.end - access.start != 1:
            self.fail(f"cycle {cycle}: APB access took {access.end - access.start + 1} cycles, expected 2")
        self.current = None
        self.phase = None
        if self.on_complete is not None:
            self.on_complete(access)
        return access

    def drive(self, cycle):
        """Drives the next cycle, which is cycle + 1."""
        dut = self.dut
        if self.phase == "setup":
            self.phase = "access"
            dut.s_apb_penable.value = 1
            return
        if self.phase == "access":
            return
        if not self.queue:
            self.idle_outputs()
            return
        access = self.current = self.queue.popleft()
        access.start = cycle + 1
        self.phase = "setup"
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(access.write)
        dut.s_apb_paddr.value = access.addr & 0xFFF
        dut.s_apb_pwdata.value = access.data if access.write else 0
        dut.s_apb_pstrb.value = access.strobe if access.write else 0
        dut.s_apb_pprot.value = 0

    def finish(self, access):
        access.done.set()
