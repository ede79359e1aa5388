"""Drives the store buffer one cycle at a time and compares every output with stb_model."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from stb_model import (COMMITTED, DEPTH, FORWARD, MISS, PARTIAL, SENT, StbModel)

CLOCK_NS = 10
WORD_MASK = (1 << 30) - 1


def store_parity(waddr, be, data):
    return (bin(waddr).count("1") + bin(be).count("1") + bin(data).count("1")) & 1


class StbBench:
    def __init__(self, dut, upsets=False):
        self.dut = dut
        self.model = StbModel()
        self.upsets = upsets        # corrections and check failures are expected
        self.cycles = 0
        self.expect_lookup = None
        self.released = []          # (waddr, be, data) in the order taken
        self.freed = []
        self.corrected = 0
        self.lookups = {MISS: 0, FORWARD: 0, PARTIAL: 0}
        self.seen_lookup = None

    async def start(self):
        dut = self.dut
        for name in ("axi_st_valid_i", "axi_st_waddr_i", "axi_st_be_i", "axi_st_data_i",
                     "axi_st_parity_i", "cmp_data_ev_i", "cmp_data_we_i", "cmp_retire_ev_i",
                     "cmp_rt_store_i", "rec_src_any_i", "rec_run_i", "rec_stop_i", "rec_fatal_i",
                     "axi_lu_valid_i", "axi_lu_waddr_i", "axi_lu_be_i", "axi_lu_older_i",
                     "axi_wr_take_i", "axi_b_valid_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def fail(self, text):
        raise AssertionError(f"cycle {self.cycles}: {text}")

    def expect(self, name, seen, wanted):
        if seen != wanted:
            self.fail(f"{name} is {seen:#x}, model says {wanted:#x}")

    async def cycle(self, store=None, data_ev=False, data_store=False, retire=False,
                    retire_store=False, gate=False, stop=False, run=True, take=None,
                    b_valid=False, fatal=False, lookup=None, bad_parity=False):
        """One clock cycle from a falling edge to the next. store is (waddr, be, data) and
        lookup is (waddr, be, older). take defaults to taking whatever is offered."""
        dut = self.dut
        model = self.model
        offered = model.offered(fatal)
        if take is None:
            take = offered is not None
        take = take and offered is not None

        # INPUTS
        dut.axi_st_valid_i.value = int(store is not None)
        if store is not None:
            waddr, be, data = store
            dut.axi_st_waddr_i.value = waddr
            dut.axi_st_be_i.value = be
            dut.axi_st_data_i.value = data
            dut.axi_st_parity_i.value = store_parity(waddr, be, data) ^ int(bad_parity)
        dut.cmp_data_ev_i.value = int(data_ev or data_store)
        dut.cmp_data_we_i.value = int(data_store)
        dut.cmp_retire_ev_i.value = int(retire or retire_store)
        dut.cmp_rt_store_i.value = int(retire_store)
        dut.rec_src_any_i.value = int(gate)
        dut.rec_stop_i.value = int(stop)
        dut.rec_run_i.value = int(run and not stop)
        dut.rec_fatal_i.value = int(fatal)
        dut.axi_lu_valid_i.value = int(lookup is not None)
        if lookup is not None:
            dut.axi_lu_waddr_i.value, dut.axi_lu_be_i.value, dut.axi_lu_older_i.value = lookup
        dut.axi_wr_take_i.value = int(take)
        dut.axi_b_valid_i.value = int(b_valid)
        await Timer(1, "ns")

        # OUTPUTS
        self.expect("used_o", int(dut.used_o.value), model.used)
        self.expect("busy_o", int(dut.busy_o.value), model.busy)
        self.expect("full_o", int(dut.full_o.value), int(model.full))
        self.expect("wr_valid_o", int(dut.wr_valid_o.value), int(offered is not None))
        if offered is not None:
            self.expect("wr_waddr_o", int(dut.wr_waddr_o.value), offered.waddr)
            self.expect("wr_be_o", int(dut.wr_be_o.value), offered.be)
            self.expect("wr_data_o", int(dut.wr_data_o.value), offered.data)
        self.expect("order_err_o", int(dut.order_err_o.value),
                    int(model.order_error(retire_store, data_store)))
        self.expect("parity_err_o", int(dut.parity_err_o.value), int(bad_parity))
        if b_valid:
            oldest = model.first(SENT)
            self.expect("b_addr_o", int(dut.b_addr_o.value), oldest.waddr << 2)
        self.check_lookup()
        if self.upsets:
            self.corrected += int(dut.corrected_o.value)
        else:
            self.expect("ue_o", int(dut.ue_o.value), 0)
            self.expect("corrected_o", int(dut.corrected_o.value), 0)

        # MODEL
        self.expect_lookup = model.lookup(*lookup) if lookup is not None else None
        sent, freed = model.step(store=store, data_store=data_store, retire_store=retire_store,
                                 gate=gate, stop=stop, run=run and not stop, take=take,
                                 b_valid=b_valid, fatal=fatal)
        if sent is not None:
            self.released.append((sent.waddr, sent.be, sent.data))
        if freed is not None:
            self.freed.append(freed.waddr)
        self.cycles += 1
        await FallingEdge(dut.clk_i)

    def check_lookup(self):
        dut = self.dut
        wanted = self.expect_lookup
        self.seen_lookup = None
        if wanted is None:
            self.expect("lu_valid_o", int(dut.lu_valid_o.value), 0)
            return
        self.expect("lu_valid_o", int(dut.lu_valid_o.value), 1)
        kind = int(dut.lu_kind_o.value)
        hits = int(dut.lu_hits_o.value)
        self.seen_lookup = (kind, hits)
        self.lookups[wanted.kind] += 1
        self.expect("lu_kind_o", kind, wanted.kind)
        self.expect("lu_hits_o", hits, wanted.hits)
        if wanted.kind == FORWARD:
            self.expect("lu_data_o", int(dut.lu_data_o.value), wanted.data)

    async def idle(self, cycles, **inputs):
        for _ in range(cycles):
            await self.cycle(**inputs)

    async def drain(self, limit=200):
        """Takes and frees every committed and sent entry."""
        for _ in range(limit):
            if not any(entry.state in (COMMITTED, SENT) for entry in self.model.entries):
                return
            await self.cycle(b_valid=self.model.first(SENT) is not None)
        self.fail("store buffer did not drain")


def random_store(rng, pool):
    return (rng.choice(pool), rng.randint(1, 15), rng.getrandbits(32))


def address_pool(rng, size=6):
    return [rng.getrandbits(30) & WORD_MASK for _ in range(size)]


__all__ = ["StbBench", "random_store", "address_pool", "DEPTH", "random"]
