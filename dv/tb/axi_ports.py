from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge


class ByteView:
    """The slice interface that cocotbext-axi's Memory expects, over a SparseMemory."""

    def __init__(self, memory):
        self.memory = memory

    def __len__(self):
        return 1 << 32

    def __getitem__(self, key):
        return self.memory.read(key.start, key.stop - key.start)

    def __setitem__(self, key, data):
        self.memory.write(key.start, bytes(data))


class DelayedResponses:
    """Holds each response of a cocotbext-axi RAM port until the owner's edge count reaches its due
    edge. Put before AxiRamRead or AxiRamWrite in the bases, and name the response channel."""

    def __init__(self, owner, bus, clock, reset, mem):
        self.owner = owner
        self.delayed = deque()
        self.wake = Event()
        self._respond_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._respond_cr is not None:
                self._respond_cr.cancel()
                self._respond_cr = None
            self.delayed.clear()
        elif self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    def _hold(self, response, write=False):
        self.delayed.append((self.owner.edges + self.owner.latency(write=write), response))
        self.wake.set()

    def _response_channel(self):
        raise NotImplementedError

    async def _respond(self):
        while True:
            while not self.delayed:
                self.wake.clear()
                await self.wake.wait()
            due, response = self.delayed[0]
            while self.owner.edges < due:
                await RisingEdge(self.clock)
            self.delayed.popleft()
            await self._response_channel().send(response)
