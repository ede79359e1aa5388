"""Unit test of the store buffer against its model: directed cases and a seeded random run."""
import os
import random

import cocotb

from stb_bench import StbBench, address_pool, random_store
from stb_model import COMMITTED, CONFIRMED, DEPTH, FORWARD, MISS, PARTIAL, PENDING, SENT

FULL = 0xF


def seed():
    return int(os.environ.get("SEED") or 1)


async def fill(bench, stores):
    for store in stores:
        await bench.cycle(store=store)


async def confirm_and_commit(bench, count):
    for _ in range(count):
        await bench.cycle(data_store=True)
    for _ in range(count):
        await bench.cycle(retire_store=True, take=False)


@cocotb.test()
async def test_fill_and_release(dut):
    """Eight stores fill the buffer, are released oldest first with four sent at most, and
    free in order on B."""
    bench = StbBench(dut)
    await bench.start()
    stores = [(0x100 + i, 1 << (i % 4), 0x1111_0000 + i) for i in range(DEPTH)]
    await fill(bench, stores)
    assert int(dut.full_o.value) == 1
    await confirm_and_commit(bench, DEPTH)
    await bench.idle(6)
    assert [entry.state for entry in bench.model.entries].count(SENT) == 4
    assert int(dut.wr_valid_o.value) == 0, "a fifth store offered with four sent"
    for _ in range(DEPTH):
        await bench.cycle(b_valid=True)
        await bench.cycle()
    assert bench.released == stores
    assert bench.freed == [store[0] for store in stores]
    assert int(dut.busy_o.value) == 0


@cocotb.test()
async def test_forwarding(dut):
    """Youngest overlap decides: full cover forwards the read's lanes, a partial cover lists the
    overlapping entries, younger stores than the read are not seen, and sent entries still are."""
    bench = StbBench(dut)
    await bench.start()
    base = 0x2000
    stores = [(base, 0xF, 0xAABBCCDD), (base, 0x3, 0x00001122), (base + 1, 0xC, 0x55660000)]
    await fill(bench, stores)
    every = bench.model.busy
    cases = [
        ((base, 0xF, every), PARTIAL),
        ((base, 0x1, every), FORWARD),
        ((base, 0xC, every), FORWARD),
        ((base, 0x3, 0x1), FORWARD),          # the younger half-word store is not older
        ((base + 1, 0x4, every), FORWARD),
        ((base + 1, 0x3, every), MISS),
        ((base + 2, 0xF, every), MISS),
        ((base, 0xF, 0x0), MISS),
    ]
    for lookup, kind in cases:
        await bench.cycle(lookup=lookup)
        await bench.cycle()
        assert bench.seen_lookup[0] == kind, f"lookup {lookup}: kind {bench.seen_lookup}"
    await confirm_and_commit(bench, 3)
    await bench.cycle()
    assert bench.model.first(SENT) is not None
    await bench.cycle(lookup=(base, 0x1, every))
    await bench.cycle(b_valid=True, lookup=(base, 0x1, every))
    await bench.cycle(lookup=(base, 0x1, every))
    await bench.cycle()
    await bench.drain()
    await bench.cycle(lookup=(base, 0xF, every))
    await bench.cycle()
    assert bench.seen_lookup == (MISS, 0)


@cocotb.test()
async def test_rollback(dut):
    """A stop discards pending and confirmed entries and keeps committed and sent ones, events
    in the flagged cycle take no effect, and allocation restarts at the first discarded entry."""
    bench = StbBench(dut)
    await bench.start()
    stores = [(0x300 + i, FULL, 0x3000 + i) for i in range(6)]
    await fill(bench, stores)
    for _ in range(4):
        await bench.cycle(data_store=True)
    for _ in range(3):
        await bench.cycle(retire_store=True, take=False)
    await bench.cycle(take=True)
    await bench.cycle(take=True)
    states = [entry.state for entry in bench.model.entries]
    assert states == [SENT, SENT, COMMITTED, CONFIRMED, PENDING, PENDING], states
    # flagged cycle: a confirm and a commit that must not take effect
    await bench.cycle(data_store=True, retire_store=True, gate=True, take=False)
    await bench.cycle(stop=True, take=False)
    assert [entry.state for entry in bench.model.entries] == [SENT, SENT, COMMITTED]
    assert int(dut.used_o.value) == 3
    await bench.idle(3, run=False)
    await bench.cycle(b_valid=True, run=False)
    await bench.cycle(store=(0x400, FULL, 0x4000))
    assert bench.model.entries[-1].slot == 3
    await bench.drain()
    await confirm_and_commit(bench, 1)
    await bench.drain()
    assert bench.released == stores[:3] + [(0x400, FULL, 0x4000)]


@cocotb.test()
async def test_store_order(dut):
    """A store retirement without a confirmed entry is a store-order mismatch and commits
    nothing; a confirm and a commit in one cycle are accepted."""
    bench = StbBench(dut)
    await bench.start()
    await bench.cycle(retire_store=True, gate=True)
    await bench.cycle(store=(0x500, FULL, 1))
    await bench.cycle(retire_store=True, gate=True)
    assert bench.model.entries[0].state == PENDING
    await bench.cycle(data_store=True, retire_store=True, take=False)
    assert bench.model.entries[0].state == COMMITTED
    await bench.cycle(store=(0x501, FULL, 2))
    await bench.cycle(retire=True, data_ev=True)
    await bench.cycle(retire_store=True, gate=True, data_ev=True)
    await bench.drain()
    assert bench.released == [(0x500, FULL, 1)]


@cocotb.test()
async def test_store_parity(dut):
    """A store whose parity fails at the encoder is reported in its cycle."""
    bench = StbBench(dut)
    await bench.start()
    await bench.cycle(store=(0x600, 0x5, 0x12345678))
    await bench.cycle(store=(0x601, 0x5, 0x12345678), bad_parity=True)
    await bench.cycle()


@cocotb.test()
async def test_fatal_stops_release(dut):
    """Nothing is offered for sending while the fatal error is raised."""
    bench = StbBench(dut)
    await bench.start()
    await fill(bench, [(0x700, FULL, 7)])
    await bench.cycle(data_store=True)
    await bench.cycle(retire_store=True, take=False)
    await bench.idle(4, fatal=True, run=False)


@cocotb.test()
async def test_random(dut):
    """Seeded random traffic: stores, compare events D + 2 cycles after acceptance, retirements,
    lookups, back-pressured sends, late B responses, store-order faults and rollbacks. Every
    output is compared each cycle, and the stores released must be the committed ones, each
    once and in order."""
    rng = random.Random(seed() * 7919 + 11)
    bench = StbBench(dut)
    await bench.start()
    pool = address_pool(rng)
    model = bench.model
    data_due = []        # cycle of each accepted store's data event, in order
    retire_due = []      # confirmed stores waiting to retire
    b_due = []           # cycle each sent store may get its B
    committed = []
    rollbacks = 0
    order_faults = 0
    run_from = 0

    for cycle in range(6000):
        inputs = {}
        running = cycle >= run_from
        closing = cycle >= 5200

        # rollback: the flagged cycle, the stop, then some cycles out of run
        if running and not closing and rng.random() < 0.006:
            fault = rng.random() < 0.3 and model.order_error(True, False)
            await bench.cycle(gate=True, retire_store=fault, take=False)
            sent_before = len(bench.released)
            await bench.cycle(stop=True, take=rng.random() < 0.5)
            if len(bench.released) > sent_before:
                b_due.append(cycle + rng.randint(1, 8))
            order_faults += int(fault)
            rollbacks += 1
            data_due.clear()
            retire_due.clear()
            run_from = cycle + rng.randint(3, 12)
            continue

        if running and not closing and not model.full and rng.random() < 0.45:
            inputs["store"] = random_store(rng, pool)
            data_due.append(cycle + 4)
        if data_due and data_due[0] <= cycle:
            data_due.pop(0)
            inputs["data_store"] = True
            retire_due.append(cycle + rng.randint(0, 6))
        elif rng.random() < 0.2:
            inputs["data_ev"] = True
        if retire_due and retire_due[0] <= cycle and rng.random() < 0.7:
            retire_due.pop(0)
            inputs["retire_store"] = True
            committed.append(model.first(PENDING, CONFIRMED))
        elif rng.random() < 0.3:
            inputs["retire"] = True
        if not running:
            inputs["run"] = False
        if rng.random() < 0.5:
            older = model.busy
            for entry in model.entries[len(model.entries) - rng.randint(0, 2):]:
                older &= ~(1 << entry.slot)
            inputs["lookup"] = (rng.choice(pool), rng.randint(1, 15), older)
        inputs["take"] = rng.random() < 0.6
        if b_due and b_due[0] <= cycle:
            b_due.pop(0)
            inputs["b_valid"] = True
        sent_before = len(bench.released)
        await bench.cycle(**inputs)
        if len(bench.released) > sent_before:
            b_due.append(cycle + rng.randint(1, 8))

    for _ in range(400):
        if not model.entries:
            break
        await bench.cycle(b_valid=model.first(SENT) is not None and rng.random() < 0.7)
    assert not model.entries, "store buffer did not drain"
    assert int(dut.busy_o.value) == 0
    wanted = [(entry.waddr, entry.be, entry.data) for entry in committed]
    assert bench.released == wanted, "released stores differ from the committed ones"
    dut._log.info("random run: %d cycles, %d stores released, %d rollbacks (%d store-order), "
                  "lookups %s", bench.cycles, len(bench.released), rollbacks, order_faults,
                  bench.lookups)
    assert rollbacks > 5 and len(bench.released) > 500
    assert min(bench.lookups.values()) > 50


@cocotb.test()
async def test_older_entries_free(dut):
    """An I/O read waits only for the entries in use when it was accepted. Those clear from
    busy_o once each is freed on B or discarded by a stop, while younger stores stay busy."""
    bench = StbBench(dut)
    await bench.start()
    await fill(bench, [(0x300, FULL, 0x0101_0101), (0x301, FULL, 0x0202_0202)])
    older = int(dut.busy_o.value)
    assert older == bench.model.busy and bin(older).count("1") == 2
    await bench.cycle(data_store=True)
    await bench.cycle(data_store=True)
    await fill(bench, [(0x302, FULL, 3), (0x303, FULL, 4), (0x304, FULL, 5)])
    await bench.cycle(retire_store=True, take=False)
    await bench.cycle(retire_store=True, take=False)
    younger = bench.model.busy & ~older
    assert int(dut.busy_o.value) & older == older
    for _ in range(20):
        if not int(dut.busy_o.value) & older:
            break
        await bench.cycle(b_valid=bench.model.first(SENT) is not None)
    assert not int(dut.busy_o.value) & older, "older entries still busy after their B"
    assert int(dut.busy_o.value) & younger == younger, "younger entries freed with the older"
    assert bench.freed == [0x300, 0x301]

    # pending entries in use when the read was accepted are discarded by a stop
    older = int(dut.busy_o.value)
    await bench.cycle(stop=True)
    assert not int(dut.busy_o.value) & older
    await fill(bench, [(0x305, FULL, 6)])
    assert int(dut.busy_o.value) & older, "the rewound tail reuses a discarded entry"
