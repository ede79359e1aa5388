"""Upsets in the store buffer: single-bit errors corrected by the scrub and the send, double-bit
errors reported and never forwarded or sent, an upset address treated as a partial overlap of
every read, the scrub's pace under traffic, and an upset copy of the voted state or lookup
result outvoted. Runs with +lks_upsets."""
import random

import cocotb
from cocotb.triggers import Timer

from stb_bench import StbBench, address_pool, random_store
from stb_model import FORWARD, PARTIAL, SENT

FULL = 0xF
SCRUB_LIMIT = 40     # cycles for the scrub to pass every word with margin
SCRUB_ROUND = 16     # every word is read once in this many cycles


async def committed_store(bench, store):
    await bench.cycle(store=store)
    await bench.cycle(data_store=True)
    await bench.cycle(retire_store=True, take=False)
    return bench.model.entries[-1].slot


def flip(handle, *bits):
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value


async def wait_corrected(bench, count, **inputs):
    for _ in range(SCRUB_LIMIT):
        if bench.corrected >= count:
            return
        await bench.cycle(**inputs)
    bench.fail(f"{bench.corrected} corrections seen, {count} expected")


@cocotb.test()
async def test_scrub_corrects_data(dut):
    """A flipped data bit of a held committed entry is corrected in place and counted once,
    and the send offers the original word throughout."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    slot = await committed_store(bench, (0x800, FULL, 0xCAFE_F00D))
    flip(dut.g_entry[slot].data_q, 13)
    await wait_corrected(bench, 1, take=False)
    await bench.idle(SCRUB_LIMIT, take=False)
    assert bench.corrected == 1
    await bench.drain()
    assert bench.released == [(0x800, FULL, 0xCAFE_F00D)]


@cocotb.test()
async def test_send_corrects_address(dut):
    """A flipped address bit is corrected by the send, written back and counted once."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    slot = await committed_store(bench, (0x1234, 0x6, 0x0BAD_BEEF))
    flip(dut.g_entry[slot].addr_q, 4)
    await bench.cycle(take=True)
    await bench.idle(SCRUB_LIMIT)
    assert bench.corrected == 1
    assert bench.released == [(0x1234, 0x6, 0x0BAD_BEEF)]
    await bench.drain()


@cocotb.test()
async def test_double_error(dut):
    """Two flipped bits in a committed entry's data are uncorrectable: the entry is not
    offered and the error is reported."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    slot = await committed_store(bench, (0x900, FULL, 0x5555_AAAA))
    flip(dut.g_entry[slot].data_q, 2, 30)
    await Timer(1, "ns")
    assert int(dut.ue_o.value) == 1, "double error not reported"
    assert int(dut.wr_valid_o.value) == 0, "uncorrectable entry offered for sending"


@cocotb.test()
async def test_partial_lookup_of_uncorrectable_word(dut):
    """A pending entry's data word with two flipped bits is found by the scrub only. Reads that
    overlap it partly are not forwarded from it, so they report nothing, and ue_o is high in no
    more cycles with a lookup in every cycle than without any."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    await bench.cycle(store=(0xC00, 0x3, 0x1234_5678))
    slot = bench.model.entries[-1].slot
    flip(dut.g_entry[slot].data_q, 4, 21)
    quiet = []
    for _ in range(2 * SCRUB_ROUND):
        await bench.cycle()
        quiet.append(int(dut.ue_o.value))
    looked_up = []
    for _ in range(2 * SCRUB_ROUND):
        await bench.cycle(lookup=(0xC00, FULL, bench.model.busy))
        looked_up.append(int(dut.ue_o.value))
    assert any(quiet), "the scrub never reported the uncorrectable word"
    assert bench.lookups[PARTIAL] == 2 * SCRUB_ROUND - 1, bench.lookups
    assert sum(looked_up) <= sum(quiet) + 1, \
        f"ue_o high in {sum(looked_up)} cycles of partial lookups, {sum(quiet)} without: {looked_up}"

@cocotb.test()
async def test_upset_address_is_partial(dut):
    """An entry whose address word fails its check overlaps every read partly until the scrub
    corrects it, so it can delay a read but never be missed."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    await bench.cycle(store=(0xA00, FULL, 0x1111_2222))
    await bench.cycle(store=(0xB00, FULL, 0x3333_4444))
    upset = bench.model.entries[0].slot
    every = bench.model.busy
    flip(dut.g_entry[upset].addr_q, 8)    # now reads as word 0xB00
    bench.model.bad_address.add(upset)
    await bench.cycle(lookup=(0xB00, FULL, every))
    await bench.cycle()
    assert bench.seen_lookup == (PARTIAL, every), bench.seen_lookup
    bench.model.bad_address.clear()
    await wait_corrected(bench, 1)
    await bench.cycle(lookup=(0xB00, FULL, every))
    await bench.cycle()
    assert bench.seen_lookup[0] == FORWARD
    await bench.cycle(lookup=(0xA00, 0x1, every))
    await bench.cycle()
    assert bench.seen_lookup[0] == FORWARD


@cocotb.test()
async def test_state_copy_upset(dut):
    """Random values deposited into one copy of the voted state, in random traffic, change no
    output and are repaired at the next edge."""
    rng = random.Random(29)
    bench = StbBench(dut, upsets=True)
    await bench.start()
    pool = address_pool(rng, 4)
    copies = [dut.u_state.g_copy[index].copy_q for index in range(3)]
    width = len(copies[0])
    data_due = []
    retire_due = []
    deposits = 0
    for cycle in range(1500):
        inputs = {}
        if not bench.model.full and rng.random() < 0.4:
            inputs["store"] = random_store(rng, pool)
            data_due.append(cycle + 4)
        if data_due and data_due[0] <= cycle:
            data_due.pop(0)
            inputs["data_store"] = True
            retire_due.append(cycle + rng.randint(0, 4))
        if retire_due and retire_due[0] <= cycle:
            retire_due.pop(0)
            inputs["retire_store"] = True
        inputs["take"] = rng.random() < 0.6
        inputs["b_valid"] = bench.model.first(SENT) is not None and rng.random() < 0.5
        if rng.random() < 0.5:
            inputs["lookup"] = (rng.choice(pool), rng.randint(1, 15), bench.model.busy)
        if cycle % 7 == 3:
            copy = rng.choice(copies)
            copy.value = int(copy.value) ^ (rng.getrandbits(width) or 1)
            deposits += 1
            await Timer(1, "ns")
            assert int(dut.u_state.differ_o.value) == 1, "deposit not seen in the copies"
        await bench.cycle(**inputs)
        assert int(dut.u_state.differ_o.value) == 0, "upset copy not repaired at the edge"
    dut._log.info("%d deposits, %d stores released", deposits, len(bench.released))
    assert len(bench.released) > 200


@cocotb.test()
async def test_uncorrectable_not_forwarded(dut):
    """A read whose youngest covering entry has an uncorrectable data word gets a partial overlap
    with that entry among its hits, ue_o rises in the result cycle, and once committed the entry
    is never offered for sending."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    await bench.cycle(store=(0xC00, FULL, 0x1234_5678))
    await bench.cycle(data_store=True)
    slot = bench.model.entries[-1].slot
    flip(dut.g_entry[slot].data_q, 3, 17)
    bench.model.bad_data.add(slot)
    # keep the scrub's own check of this entry out of the result cycle
    while int(dut.scrub_q.value) >> 1 == slot:
        await bench.cycle()
    await bench.cycle(lookup=(0xC00, 0x3, bench.model.busy))
    assert int(dut.ue_o.value) == 1, "uncorrectable forward candidate not reported"
    await bench.cycle()
    assert bench.seen_lookup == (PARTIAL, 1 << slot), bench.seen_lookup
    await bench.cycle(retire_store=True)
    await bench.idle(SCRUB_LIMIT)
    assert bench.released == [], "uncorrectable entry sent"


@cocotb.test()
async def test_scrub_every_cycle(dut):
    """With a store allocated in most cycles, a flipped data bit of a held entry is still found
    and corrected within one round of the scrub."""
    rng = random.Random(41)
    bench = StbBench(dut, upsets=True)
    await bench.start()
    pool = address_pool(rng, 4)
    slot = await committed_store(bench, (0xD00, FULL, 0x0F0F_3C3C))
    flip(dut.g_entry[slot].data_q, 21)
    cycles = 0
    while bench.corrected == 0:
        if cycles > SCRUB_ROUND + 1:
            bench.fail(f"flipped bit not corrected within {cycles} busy cycles")
        if bench.model.full or cycles % 6 == 5:
            await bench.cycle(stop=True, take=False)
        else:
            await bench.cycle(store=random_store(rng, pool), take=False)
        cycles += 1
    assert bench.corrected == 1
    await bench.drain()
    assert bench.released == [(0xD00, FULL, 0x0F0F_3C3C)]


@cocotb.test()
async def test_scrub_takes_written_word(dut):
    """The scrub reads an entry's word in the cycle a store is allocated into it, and checks the
    new word: a flipped bit in the entry's old contents is neither counted nor written back."""
    bench = StbBench(dut, upsets=True)
    await bench.start()
    await bench.cycle(store=(0xE00, FULL, 0x7777_0000))
    await bench.cycle(data_store=True)
    await bench.cycle(retire_store=True)
    await bench.drain()
    tail = bench.model.tail
    for _ in range(2 * SCRUB_ROUND):
        if int(dut.scrub_q.value) == 2 * tail:
            break
        await bench.cycle()
    assert int(dut.scrub_q.value) == 2 * tail
    flip(dut.g_entry[tail].data_q, 9)
    await bench.cycle(store=(0xE01, 0x3, 0x0000_5A5A))
    await bench.idle(2 * SCRUB_ROUND, take=False)
    assert bench.corrected == 0, "stale word of a rewritten entry counted"
    await bench.cycle(data_store=True)
    await bench.cycle(retire_store=True)
    await bench.drain()
    assert bench.released[-1] == (0xE01, 0x3, 0x0000_5A5A)


@cocotb.test()
async def test_lookup_copy_upset(dut):
    """A value deposited into one copy of the voted lookup result changes no output."""
    rng = random.Random(43)
    bench = StbBench(dut, upsets=True)
    await bench.start()
    pool = address_pool(rng, 3)
    copies = [dut.u_lookup.g_copy[index].copy_q for index in range(3)]
    width = len(copies[0])
    for cycle in range(400):
        inputs = {}
        if not bench.model.full and rng.random() < 0.3:
            inputs["store"] = random_store(rng, pool)
        elif rng.random() < 0.2:
            inputs["stop"] = True
        if rng.random() < 0.7:
            inputs["lookup"] = (rng.choice(pool), rng.randint(1, 15), bench.model.busy)
        await bench.cycle(**inputs)
        if cycle % 3 == 1:
            copy = rng.choice(copies)
            copy.value = int(copy.value) ^ (rng.getrandbits(width) or 1)
            await Timer(1, "ns")
            assert int(dut.u_lookup.differ_o.value) == 1, "deposit not seen in the copies"
    assert bench.lookups[FORWARD] > 20 and bench.lookups[PARTIAL] > 20, bench.lookups
