from collections import deque

from ..model.core import CoreOutputs

MAX_OUTSTANDING = 4


class StreamCore:
    """A synthetic core for throughput figures: it keeps a stream of fetches, loads or stores
    going at the highest rate the core contract allows, and retires each store in the cycle
    after its acceptance. It is a pure function of its inputs, like the core model."""

    def __init__(self, fetch=False, load=False, store=False, fetch_base=0x80000000, data_base=0x80004000,
                 forward=False):
        self.fetch = fetch
        self.load = load
        self.store = store
        self.forward = forward         # each store is followed by a load of the same word
        self.fetch_base = fetch_base
        self.data_base = data_base
        self.cycle_number = 0
        self._out = CoreOutputs()
        self._idle()

    def _idle(self):
        self.running = False
        self.fetch_addr = self.fetch_base
        self.data_addr = self.data_base
        self.fetches = 0
        self.datas = deque()
        self.retire = deque()
        self.count = 0
        self.next_is_load = False

    @property
    def outputs(self):
        return self._out

    def cycle(self, inputs):
        out = self._out
        if inputs.rs_restart:
            self._idle()
            if inputs.rs_resume:
                self.running = True
                self.fetch_addr = inputs.rs_pc
        elif self.running:
            if out.ireq_valid and inputs.ireq_ready:
                self.fetches += 1
                self.fetch_addr = (self.fetch_addr + 4) & 0xFFFFFFFF
            if inputs.irsp_valid:
                self.fetches -= 1
            if out.dreq_valid and inputs.dreq_ready:
                self.datas.append(out.dreq_we)
                if out.dreq_we:
                    self.retire.append(out.dreq_addr)
                if self.forward:
                    self.next_is_load = bool(out.dreq_we)
                if not (self.forward and out.dreq_we):
                    self.data_addr = (self.data_addr + 4) & 0xFFFFFFFF
            if inputs.drsp_valid and self.datas:
                self.datas.popleft()
        self.cycle_number += 1
        self._out = self._drive()
        return self._out

    def _drive(self):
        out = CoreOutputs()
        if not self.running:
            return out
        if self.fetch and self.fetches < MAX_OUTSTANDING:
            out.ireq_valid = True
            out.ireq_addr = self.fetch_addr
        if len(self.datas) < MAX_OUTSTANDING:
            store = self.store and not self.next_is_load
            if store or self.load or self.next_is_load:
                out.dreq_valid = True
                out.dreq_addr = self.data_addr
                out.dreq_we = store
                out.dreq_be = 0xF
                out.dreq_wdata = (0x5A000000 | self.data_addr) & 0xFFFFFFFF if store else 0
        if self.retire:
            self.retire.popleft()
            pc = (0x80002000 + 4 * self.count) & 0xFFFFFFFF
            self.count += 1
            out.rt_valid = True
            out.rt_pc = pc
            out.rt_insn = 0x00A5A023
            out.rt_npc = (pc + 4) & 0xFFFFFFFF
            out.rt_store = True
        return out
