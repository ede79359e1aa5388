import os

import cocotb

from vrf_bench import Bench, bits_of, read_req, write_req
from vrf_model import (ALL_UNITS, CLEAR_CYCLES, EG_BITS, EG_MASK, IDLE, LANES, LATENCY, NEG, NRD,
                       NREG, NUNIT, ROB_ENTRIES, Request, encode_eg)

ALU0, ALU1, MUL, RDP, LSU = range(5)


def only(**units):
    """Request list with the given units (alu0=..., mul=...) and the rest idle."""
    names = {"alu0": ALU0, "alu1": ALU1, "mul": MUL, "rdp": RDP, "lsu": LSU}
    reqs = [IDLE] * NUNIT
    for name, req in units.items():
        reqs[names[name]] = req
    return reqs


def operand(dut, unit, slot):
    return bits_of(dut.opd_o, (unit * NRD + slot) * EG_BITS, EG_BITS)


async def started(dut, seed):
    bench = Bench(dut, seed)
    await bench.reset()
    await bench.finish_clear()
    return bench


async def write(bench, unit, addr, data, mask=EG_MASK, rob=0):
    """Grants one write of a unit now and plans its write-back data."""
    reqs = [IDLE] * NUNIT
    reqs[unit] = write_req(addr, rob=rob)
    bench.wb_plan[(bench.t + LATENCY[unit], unit)] = (data, mask)
    gnt = await bench.cycle(reqs)
    assert gnt == 1 << unit


def pend_at(counts):
    """Scoreboard counts, zero except {EG: count}."""
    pend = [0] * NEG
    for addr, count in counts.items():
        pend[addr] = count
    return pend


def own_at(entries):
    """Generation table, zero except {(rob, reg): count}."""
    own = [[0] * NREG for _ in range(ROB_ENTRIES)]
    for (rob, reg), count in entries.items():
        own[rob][reg] = count
    return own


NO_PEND = [0] * NEG
NO_OWN = own_at({})


@cocotb.test()
async def clear_sweep(dut):
    """Clear takes 64 cycles, grants nothing meanwhile and leaves zero codewords."""
    bench = Bench(dut, 1)
    await bench.reset()
    for _ in range(CLEAR_CYCLES):
        gnt = await bench.cycle(only(alu0=read_req([5]), alu1=write_req(6)))
        assert gnt == 0
    assert bench.wp_log == []
    gnt = await bench.cycle(only(alu0=read_req([5]), alu1=write_req(6, rob=1)))
    assert gnt == 0b00011
    bench.check_array()
    for lane in range(4):
        for addr in (0, 1, 63, 126, 127):
            assert bench.read_word(lane, addr) == 0


@cocotb.test()
async def read_after_write(dut):
    bench = await started(dut, 2)
    data = bench.rng.getrandbits(EG_BITS)
    await write(bench, ALU0, 9, data)
    await bench.idle(3)
    gnt = await bench.cycle(only(alu1=read_req([9], chk=(1, 0, 0))))
    assert gnt == 0b00010
    await bench.idle(2)
    assert operand(dut, ALU1, 0) == data
    assert bench.opd_checks >= 1


@cocotb.test()
async def chain_forwarding(dut):
    """A consumer granted in the producer's write cycle reads the chain register, using no read port."""
    bench = await started(dut, 3)
    data = bench.rng.getrandbits(EG_BITS)
    # one older writer owes EG 9, which the consumer (ROB 1) does not write
    pend = pend_at({9: 1})
    await write(bench, ALU0, 9, data)
    consumer = read_req([9], chk=(1, 0, 0), rob=1)
    gnt = await bench.cycle(only(alu1=consumer), pend=pend)
    assert gnt == 0, "read granted while its write is two cycles ahead"
    three_reads = read_req([1, 2, 3], rob=2)
    # two writers still owe EG 9, so the write of the next cycle is no early chain for it
    gnt = await bench.cycle(only(alu1=consumer, rdp=three_reads), pend=pend_at({9: 2}))
    assert gnt == 0b01000
    gnt = await bench.cycle(only(alu1=consumer, rdp=three_reads), pend=pend)
    assert gnt == 0b01010
    assert bench.last.sources[ALU1][0][0] == "chain"
    await bench.idle(2)
    assert operand(dut, ALU1, 0) == data

    # one cycle late there is no chain register and the count rules
    await write(bench, ALU0, 11, data ^ EG_MASK)
    await bench.idle(2)
    late = read_req([11], chk=(1, 0, 0), rob=1)
    await bench.cycle(pend=pend_at({11: 1}))
    gnt = await bench.cycle(only(alu1=late))
    assert gnt == 0
    gnt = await bench.cycle(only(alu1=late), pend=NO_PEND)
    assert gnt == 0b00010
    await bench.idle(2)
    assert operand(dut, ALU1, 0) == data ^ EG_MASK


@cocotb.test()
async def stall_while_write_reserved(dut):
    """Unchecked reads wait for a multiply write five cycles ahead, then chain from it."""
    bench = await started(dut, 4)
    data = bench.rng.getrandbits(EG_BITS)
    await write(bench, MUL, 20, data)
    for _ in range(4):
        gnt = await bench.cycle(only(alu0=read_req([21, 20], rob=1)))
        assert gnt == 0
    gnt = await bench.cycle(only(alu0=read_req([21, 20], rob=1)))
    assert gnt == 0b00001
    await bench.idle(2)
    assert operand(dut, ALU0, 1) == data


@cocotb.test()
async def write_port_conflicts(dut):
    bench = await started(dut, 5)
    # three writes for one cycle: the two dispatched first win
    for unit in (RDP, ALU1, ALU0):
        await bench.cycle(ds_valid=1 << unit)
    gnt = await bench.cycle(only(alu0=write_req(30, rob=2), alu1=write_req(31, rob=1),
                                 rdp=write_req(32, rob=0)))
    assert gnt == 0b01010
    await bench.idle(4)
    # a multiply write holds one port of the cycle the ALUs aim at two cycles later
    gnt = await bench.cycle(only(mul=write_req(40, rob=3)), ds_valid=1 << ALU0)
    assert gnt == 0b00100
    await bench.cycle(ds_valid=1 << ALU1)
    gnt = await bench.cycle(only(alu0=write_req(41, rob=4), alu1=write_req(42, rob=5)))
    assert gnt == 0b00001
    gnt = await bench.cycle(only(alu1=write_req(42, rob=5)))
    assert gnt == 0b00010
    await bench.idle(6)
    landed = {addr for _, _, addr in bench.wp_log}
    assert {30, 31, 32, 40, 41, 42} - landed == {30}
    bench.check_array()


@cocotb.test()
async def merge_and_bypass(dut):
    """Masked writes keep the old bits, also when the old word is still being written."""
    bench = await started(dut, 6)
    rng = bench.rng
    base = rng.getrandbits(EG_BITS)
    await write(bench, ALU0, 50, base)
    await bench.idle(4)

    # same port, back to back
    d1, m1, d2, m2 = (rng.getrandbits(EG_BITS) for _ in range(4))
    await write(bench, ALU0, 50, d1, m1)
    await write(bench, ALU0, 50, d2, m2)
    await bench.idle(4)
    expected = (d2 & m2) | (((d1 & m1) | (base & ~m1)) & ~m2)
    assert bench.model.mem[50] == expected
    gnt = await bench.cycle(only(alu1=read_req([50])))
    assert gnt == 0b00010
    await bench.idle(2)
    assert operand(dut, ALU1, 0) == expected

    # other port: the reduction unit stands higher and takes port 0, so ALU 1 lands on port 1
    d3, m3, d4, m4 = (rng.getrandbits(EG_BITS) for _ in range(4))
    await bench.cycle(ds_valid=1 << ALU1)
    await write(bench, ALU0, 60, d3, m3, rob=0)
    start = bench.t
    bench.wb_plan[(start + 3, ALU1)] = (d4, m4)
    gnt = await bench.cycle(only(alu1=write_req(60, rob=2), rdp=write_req(61, rob=1)))
    assert gnt == 0b01010
    await bench.idle(5)
    assert (start + 3, 1, 60) in bench.wp_log
    old60 = 0  # cleared by the sweep
    expected = (d4 & m4) | (((d3 & m3) | (old60 & ~m3)) & ~m4)
    assert bench.model.mem[60] == expected
    bench.check_array()


@cocotb.test()
async def priority_rules(dut):
    bench = await started(dut, 7)
    three = lambda base, rob, prod=0: read_req([base, base + 1, base + 2], rob=rob, prod=prod)

    # reset order by unit index, then the unit receiving an instruction goes to the bottom
    gnt = await bench.cycle(only(alu0=three(0, 7), alu1=three(3, 0), rdp=three(6, 6)), head=6)
    assert gnt == 0b00001
    gnt = await bench.cycle(only(alu0=three(0, 7), alu1=three(3, 0)), head=6, ds_valid=0b00001)
    assert gnt == 0b00001
    gnt = await bench.cycle(only(alu0=three(0, 7), alu1=three(3, 0)), head=6)
    assert gnt == 0b00010

    # gr_prod and ROB indices no longer order the grants
    gnt = await bench.cycle(only(alu0=three(0, 0, prod=0b00010), alu1=three(3, 1)))
    assert gnt == 0b00010
    # a chain reader goes first, even when youngest
    await write(bench, LSU, 70, bench.rng.getrandbits(EG_BITS), rob=7)
    await bench.idle(2)
    gnt = await bench.cycle(only(alu0=three(80, 0), alu1=read_req([90], rob=1),
                                 rdp=read_req([70, 71, 72], rob=5)))
    assert gnt == 0b01010
    await bench.idle(3)


@cocotb.test()
async def grant_hold(dut):
    bench = await started(dut, 8)
    for _ in range(3):
        gnt = await bench.cycle(only(alu0=read_req([4]), mul=write_req(5)), hold=1)
        assert gnt == 0
    gnt = await bench.cycle(only(alu0=read_req([4]), mul=write_req(5, rob=1)))
    assert gnt == 0b00101
    await bench.idle(6)


async def seed_values(bench, addrs):
    """Writes a random full EG to each address and lets the writes land."""
    values = {}
    for addr in addrs:
        values[addr] = bench.rng.getrandbits(EG_BITS)
        await write(bench, ALU0, addr, values[addr])
    await bench.idle(LATENCY[ALU0] + 1)
    return values


@cocotb.test()
async def single_error_replay(dut):
    """A correctable word kills its reader, squashes RD, cancels their writes and is scrubbed."""
    bench = await started(dut, 9)
    values = await seed_values(bench, [40, 50])
    bench.flip(2, 40, [5])

    # the multiply write is older and lives, the killed and squashed writes are cancelled
    t0 = bench.t
    gnt = await bench.cycle(only(alu0=read_req([40], rob=1, wr_addr=41), mul=write_req(45, rob=0)))
    assert gnt == 0b00101
    gnt = await bench.cycle(only(alu1=read_req([50], rob=2, wr_addr=51)))
    assert gnt == 0b00010
    gnt = await bench.cycle(only(rdp=read_req([52], rob=3)))
    assert gnt == 0, "grant in the cycle of the kill"
    kill_cycle = bench.t - 1
    assert kill_cycle == t0 + 2
    assert bench.last.kill == 1 << ALU0 and bench.last.squash and not bench.last.err
    # nothing is due, so the scrub goes out in the kill cycle itself
    assert bench.last.scrub == (0, 40)
    await bench.idle(6)
    landed = {addr for t, _, addr in bench.wp_log if t >= t0}
    assert 41 not in landed and 51 not in landed and 45 in landed
    assert [bench.read_word(lane, 40) for lane in range(LANES)] == encode_eg(values[40])

    # the operand that carried the error was raw
    assert bench.model.mem[40] == values[40]
    bench.check_array()


@cocotb.test()
async def scrub_waits_for_a_port(dut):
    """With both ports busy the scrub waits, and grants are held until it is made."""
    bench = await started(dut, 12)
    values = await seed_values(bench, [40])
    bench.flip(0, 40, [33])  # a check bit
    gnt = await bench.cycle(only(mul=write_req(60, rob=0)))
    assert gnt == 0b00100
    gnt = await bench.cycle(only(alu1=write_req(61, rob=1), rdp=write_req(62, rob=2)))
    assert gnt == 0b01010
    # the reader; the load-store write granted with it is not killed and lands with the multiply
    gnt = await bench.cycle(only(alu0=read_req([40], rob=3), lsu=write_req(63, rob=4)))
    assert gnt == 0b10001
    t_read = bench.t - 1
    waiting = only(alu1=read_req([40], rob=5))
    got = []
    for _ in range(6):
        got.append(await bench.cycle(waiting))
    scrubs = [(t, exp.scrub) for t, exp in bench.log if exp.scrub is not None]
    assert scrubs == [(t_read + 4, (0, 40))], scrubs
    # granted at +1 and squashed, kill at +2, ports full at +2 and +3, scrub and grant at +4
    assert got[:4] == [0b00010, 0, 0, 0b00010], got
    await bench.idle(3)
    assert operand(dut, ALU1, 0) == values[40]
    bench.check_array()


@cocotb.test()
async def scrub_dropped_by_a_write(dut):
    """An instruction write to the EG before the scrub makes the scrub unnecessary."""
    bench = await started(dut, 13)
    await seed_values(bench, [40])
    bench.flip(3, 40, [17])
    # both ports busy in the kill cycle, then a write of EG 40 granted beside its reader
    gnt = await bench.cycle(only(rdp=write_req(70, rob=1), lsu=write_req(71, rob=2)))
    assert gnt == 0b11000
    bench.wb_plan[(bench.t + LATENCY[ALU1], ALU1)] = (0x1234, 0xFFFF)
    gnt = await bench.cycle(only(alu0=read_req([40], rob=0), alu1=write_req(40, rob=3)))
    assert gnt == 0b00011
    await bench.idle(6)
    assert any(exp.scrub_dropped for _, exp in bench.log)
    assert not any(exp.scrub for _, exp in bench.log)
    bench.check_array()


@cocotb.test()
async def guard_failure(dut):
    """A checked read whose count in RD is above its grant count and dispatch replays without a scrub; an unchecked one does not vote."""
    bench = await started(dut, 10)
    gnt = await bench.cycle(only(alu0=read_req([50, 51], chk=(1, 0, 0), rob=0, wr_addr=52),
                                 alu1=read_req([53], rob=1)))
    assert gnt == 0b00011
    pend = pend_at({50: 1})
    await bench.cycle(only(rdp=read_req([54], rob=2, wr_addr=55)), pend=pend)
    await bench.cycle(only(rdp=read_req([54], rob=2, wr_addr=55)))
    exp = bench.last
    assert exp.kill == 1 << ALU0 and exp.squash and exp.gnt == 0
    gnt = await bench.cycle(only(rdp=read_req([54], rob=2, wr_addr=55)), pend=NO_PEND)
    assert gnt == 0b01000, "no scrub follows a failed vote, so grants resume"
    await bench.idle(5)
    assert not any(exp.scrub for _, exp in bench.log)
    assert 52 not in {addr for _, _, addr in bench.wp_log}

    gnt = await bench.cycle(only(alu0=read_req([50, 51], chk=(0, 1, 0))))
    assert gnt == 1
    await bench.idle(3, pend=pend)
    assert bench.events("squash") == [t for t, exp in bench.log if exp.kill][:1]
    assert len(bench.events("kill")) == 1

    # a dispatch in the grant cycle adds a pending write at the EG, which the vote allows
    gnt = await bench.cycle(only(alu0=read_req([50], chk=(1, 0, 0), rob=3)), pend=NO_PEND, inc=1 << 50)
    assert gnt == 1
    await bench.idle(3, pend=pend)
    assert len(bench.events("kill")) == 1, "a dispatch in the grant cycle failed the vote"
    # the count the read was granted on is allowed too
    own = own_at({(3, 12): 1})
    gnt = await bench.cycle(only(alu0=read_req([50], chk=(1, 0, 0), rob=3)), pend=pend, own=own)
    assert gnt == 1
    await bench.idle(3)
    assert len(bench.events("kill")) == 1, "a read granted on its own count failed the vote"
    await bench.idle(1, pend=NO_PEND, own=NO_OWN)


@cocotb.test()
async def double_error_in_rd(dut):
    """An uncorrectable operand word kills every unit with its tval. It outranks a single error."""
    bench = await started(dut, 14)
    await seed_values(bench, [41, 42])
    bench.flip(1, 41, [3, 7])
    gnt = await bench.cycle(only(alu0=read_req([41], rob=0, wr_addr=43), mul=write_req(44, rob=1)))
    assert gnt == 0b00101
    await bench.idle(2)
    exp = bench.last
    assert exp.err and exp.kill == ALL_UNITS and exp.squash
    assert exp.tval == (41 << 5) | 1
    await bench.idle(5)
    assert 44 not in {addr for t, _, addr in bench.wp_log if t > bench.t - 8}

    # single and double in one cycle: the double wins and nothing is scrubbed
    bench.flip(3, 42, [0])
    gnt = await bench.cycle(only(alu0=read_req([42, 41], rob=2), alu1=read_req([41], rob=3)))
    assert gnt == 0b00011
    await bench.idle(2)
    exp = bench.last
    assert exp.err and exp.kill == ALL_UNITS and exp.tval == (41 << 5) | 1
    await bench.idle(4)
    assert not any(exp.scrub for _, exp in bench.log)

    # a scoreboard fault kills every unit without a register-file report
    gnt = await bench.cycle(only(alu0=read_req([50], rob=4, wr_addr=51)))
    assert gnt == 1
    await bench.cycle(sb_fault=1, hold=1)
    await bench.cycle()
    exp = bench.last
    assert exp.kill == ALL_UNITS and exp.squash and not exp.err
    await bench.idle(5)
    assert 51 not in {addr for t, _, addr in bench.wp_log if t > bench.t - 8}
    bench.check_array()


@cocotb.test()
async def double_error_in_old_word(dut):
    """An uncorrectable old word suppresses a masked write and traps; a full write only logs it raw."""
    bench = await started(dut, 15)
    values = await seed_values(bench, [60, 61, 62])

    # masked write over a bad lane, and the unit's next write already past EX
    bench.flip(2, 60, [1, 30])
    raw60 = list(bench.model.words[60])
    raw63 = list(bench.model.words[63])
    bench.wb_plan[(bench.t + LATENCY[MUL], MUL)] = (bench.rng.getrandbits(EG_BITS), 0xFF << 64)
    gnt = await bench.cycle(only(mul=write_req(60, rob=5)))
    assert gnt == 0b00100
    gnt = await bench.cycle(only(mul=write_req(63, rob=5)))
    assert gnt == 0b00100
    await bench.idle(LATENCY[MUL] - 2)
    await bench.cycle()
    exp = bench.last
    assert exp.wbkill == 1 << MUL and exp.due[0] == (MUL, 60, 5) and exp.old[0] == raw60
    await bench.cycle()
    exp = bench.last
    assert exp.err and exp.kill == ALL_UNITS and exp.tval == (60 << 5) | 2
    assert exp.wbkill == 1 << MUL and exp.due[0] == (MUL, 63, 5), "the next write was not dropped"
    await bench.cycle()
    assert not bench.last.err and not bench.last.wbkill
    assert bench.model.words[60] == raw60, "the suppressed write changed the array"
    assert bench.model.words[63] == raw63, "the dropped write changed the array"

    # every bit written: logged raw, nothing raised
    bench.flip(0, 61, [2, 9])
    raw61 = list(bench.model.words[61])
    data = bench.rng.getrandbits(EG_BITS)
    await write(bench, ALU0, 61, data, mask=EG_MASK, rob=1)
    await bench.idle(LATENCY[ALU0])
    exp = bench.last
    assert exp.due[0] == (ALU0, 61, 1) and exp.old[0] == raw61 and not exp.wbkill
    await bench.idle(2)
    assert not bench.last.err and bench.model.mem[61] == data

    # the bad lane fully written but another lane merged: the write still needs its old word
    bench.flip(3, 62, [4, 5])
    raw62 = list(bench.model.words[62])
    mask = (0xFFFFFFFF << 96) | 0xFFFF
    await write(bench, ALU0, 62, data, mask=mask, rob=2)
    await bench.idle(LATENCY[ALU0])
    assert bench.last.wbkill == 1 << ALU0
    await bench.cycle()
    exp = bench.last
    assert exp.err and exp.tval == (62 << 5) | 3
    await bench.idle(2)
    assert bench.model.words[62] == raw62
    bench.check_array()


@cocotb.test()
async def undo_log_report(dut):
    """Every instruction write reports its EG, writer and raw old words, the bypassed value included."""
    bench = await started(dut, 16)
    values = await seed_values(bench, [20])
    bench.flip(1, 20, [11])
    raw = list(bench.model.words[20])
    d1, m1 = bench.rng.getrandbits(EG_BITS), bench.rng.getrandbits(EG_BITS)
    await write(bench, ALU0, 20, d1, m1, rob=3)
    await write(bench, ALU0, 20, 0, 0, rob=4)
    await bench.idle(LATENCY[ALU0] - 1)
    exp = bench.last
    assert exp.due[0] == (ALU0, 20, 3) and exp.old[0] == raw
    await bench.idle(1)
    exp = bench.last
    first = (d1 & m1) | (values[20] & ~m1)
    assert exp.due[0] == (ALU0, 20, 4) and exp.old[0] == encode_eg(first)
    await bench.idle(3)
    bench.check_array()


@cocotb.test()
async def undo_log_restore(dut):
    """Restored raw words go into the array unchanged, errors included, and a read then replays."""
    bench = await started(dut, 17)
    await seed_values(bench, [30, 31])
    words30 = encode_eg(bench.rng.getrandbits(EG_BITS))
    words31 = encode_eg(bench.rng.getrandbits(EG_BITS))
    words31[2] ^= 1 << 20
    await bench.cycle(hold=1)
    await bench.cycle(hold=1, restore={0: (30, words30), 1: (31, words31)})
    await bench.cycle(hold=1)
    assert bench.model.words[30] == words30 and bench.model.words[31] == words31
    bench.check_array()
    gnt = await bench.cycle(only(alu0=read_req([31], rob=0)))
    assert gnt == 1
    await bench.idle(3)
    assert any(exp.scrub == (0, 31) for _, exp in bench.log)
    bench.check_array()


@cocotb.test()
async def undo_log_credits(dut):
    """Writes of instructions other than the oldest take one undo-log credit each, counted
    against the entries in use and the writes already reserved; the oldest needs none."""
    bench = await started(dut, 18)
    # one entry left: the older of two younger writers takes it, the oldest and a read go too
    gnt = await bench.cycle(only(mul=write_req(9, rob=2), alu0=write_req(10, rob=3),
                                 alu1=write_req(11, rob=4), rdp=read_req([12], rob=5)),
                            head=2, ul_used=31)
    assert gnt == 0b01101
    # two entries left, one of them reserved by the last write of rob 3
    gnt = await bench.cycle(only(alu1=write_req(11, rob=4), lsu=write_req(13, rob=5)),
                            head=2, ul_used=30)
    assert gnt == 0b00010
    # both left entries are reserved now
    gnt = await bench.cycle(only(alu1=write_req(14, rob=4), mul=write_req(15, rob=2)),
                            head=2, ul_used=30)
    assert gnt == 0b00100
    # the reserved writes land one by one and enter the log's count instead
    gnt = await bench.cycle(only(alu1=write_req(14, rob=4)), head=2, ul_used=30)
    assert gnt == 0
    gnt = await bench.cycle(only(alu1=write_req(14, rob=4)), head=2, ul_used=31)
    assert gnt == 0
    # the log freed an entry and nothing is reserved for it any more
    gnt = await bench.cycle(only(alu1=write_req(14, rob=4)), head=2, ul_used=31)
    assert gnt == 0b00010
    # an overfull count (outside the design's range) grants no logged write at all
    gnt = await bench.cycle(only(alu1=write_req(17, rob=4), alu0=read_req([18], rob=5)),
                            head=2, ul_used=40)
    assert gnt == 0b00001
    await bench.idle(6, head=2)
    # with room, two younger writers share the two ports of their latency
    gnt = await bench.cycle(only(alu0=write_req(19, rob=5), alu1=write_req(20, rob=4),
                                 mul=write_req(21, rob=6)), head=2, ul_used=0)
    assert gnt == 0b00111
    await bench.idle(6, head=2)
    assert bench.model.log_refused == 6
    bench.check_array()


@cocotb.test()
async def hold_and_flush(dut):
    """trap_hold_i stops grants while reservations drain. flush_i drops every reservation."""
    bench = await started(dut, 19)
    gnt = await bench.cycle(only(mul=write_req(5, rob=0), alu0=write_req(6, rob=1)))
    assert gnt == 0b00101
    for _ in range(LATENCY[MUL]):
        gnt = await bench.cycle(only(alu1=read_req([7], rob=2)), hold=1)
        assert gnt == 0
    assert {5, 6} <= {addr for _, _, addr in bench.wp_log}

    t0 = bench.t
    gnt = await bench.cycle(only(mul=write_req(8, rob=3), alu0=write_req(9, rob=4)))
    assert gnt == 0b00101
    await bench.cycle(hold=1)
    await bench.cycle(hold=1, flush=1)
    assert not bench.last.idle
    await bench.cycle(hold=1)
    assert bench.last.idle
    await bench.idle(4)
    assert not {8, 9} & {addr for t, _, addr in bench.wp_log if t >= t0}


@cocotb.test()
async def idle_report(dut):
    """vrf_idle_o falls with a grant and rises once nothing is reserved, in RD or in EX."""
    bench = await started(dut, 20)
    await bench.cycle()
    assert bench.last.idle
    gnt = await bench.cycle(only(alu0=read_req([3], rob=0)))
    assert gnt == 1 and bench.last.idle
    seen = []
    for _ in range(3):
        await bench.cycle()
        seen.append(bench.last.idle)
    assert seen == [0, 0, 1]
    gnt = await bench.cycle(only(mul=write_req(4, rob=0)))
    seen = []
    for _ in range(6):
        await bench.cycle()
        seen.append(bench.last.idle)
    assert seen == [0, 0, 0, 0, 0, 1]

@cocotb.test()
async def order_placement(dut):
    """At dispatch a unit goes directly above its highest-placed producer, or to the bottom."""
    bench = await started(dut, 21)
    three = lambda base, rob: read_req([base, base + 1, base + 2], rob=rob)
    await bench.cycle(ds_valid=1 << ALU0)
    gnt = await bench.cycle(only(alu0=three(0, 0), alu1=three(3, 1)))
    assert gnt == 1 << ALU1
    await bench.cycle(ds_valid=1 << RDP, ds_prod=1 << ALU0)
    gnt = await bench.cycle(only(alu0=three(0, 0), rdp=three(6, 2), lsu=three(9, 3)))
    assert gnt == 1 << LSU
    gnt = await bench.cycle(only(alu0=three(0, 0), rdp=three(6, 2)))
    assert gnt == 1 << RDP
    # producers ALU 0 and RDP: RDP stands higher, so ALU 1 goes directly above it
    await bench.cycle(ds_valid=1 << ALU1, ds_prod=(1 << ALU0) | (1 << RDP))
    gnt = await bench.cycle(only(alu1=three(3, 4), rdp=three(6, 2), lsu=three(9, 3)))
    assert gnt == 1 << LSU
    gnt = await bench.cycle(only(alu1=three(3, 4), rdp=three(6, 2), mul=three(12, 5)))
    assert gnt == 1 << MUL
    gnt = await bench.cycle(only(alu1=three(3, 4), rdp=three(6, 2)))
    assert gnt == 1 << ALU1


def first(req):
    req.first = 1
    return req


@cocotb.test()
async def first_micro_op(dut):
    """A first micro-op is granted last, from what the others left, and only with its dispatch."""
    bench = await started(dut, 22)
    # loses: the multiply unit's three reads take every port
    gnt = await bench.cycle(only(mul=read_req([1, 2, 3], rob=1),
                                 alu0=first(read_req([4], rob=2, wr_addr=30))),
                            ds_valid=1 << ALU0)
    assert gnt == 1 << MUL
    # wins the port that is left, even above the unit in the order
    gnt = await bench.cycle(only(mul=read_req([1, 2], rob=1),
                                 alu0=first(read_req([4], rob=2, wr_addr=30))),
                            ds_valid=1 << ALU0)
    assert gnt == (1 << MUL) | (1 << ALU0)
    assert bench.last.sources[ALU0][0] == ["array", 2]
    # both write ports at its latency taken by ordinary requests
    gnt = await bench.cycle(only(alu1=write_req(40, rob=1), lsu=write_req(41, rob=3),
                                 alu0=first(write_req(42, rob=2))), ds_valid=1 << ALU0)
    assert gnt == (1 << ALU1) | (1 << LSU)
    await bench.idle(4)
    # no dispatch: no grant, no reservation and no log credit taken
    gnt = await bench.cycle(only(alu1=first(write_req(44, rob=3))), head=2, ul_used=31)
    assert gnt == 0
    gnt = await bench.cycle(only(alu0=write_req(45, rob=4)), head=2, ul_used=31)
    assert gnt == 1 << ALU0
    await bench.idle(4)
    assert all(addr != 44 for _, _, addr in bench.wp_log)


@cocotb.test()
async def early_chain(dut):
    """A read one count short, with the write to its EG reserved for the next cycle, takes that cycle's merged word in RD."""
    bench = await started(dut, 23)
    values = await seed_values(bench, [32])
    data, mask = bench.rng.getrandbits(EG_BITS), bench.rng.getrandbits(EG_BITS)
    # vmacc into v8 (ROB 1) in the multiply unit, then a second vmacc into v8 (ROB 2)
    bench.wb_plan[(bench.t + LATENCY[MUL], MUL)] = (data, mask)
    gnt = await bench.cycle(only(mul=write_req(32, rob=1)))
    assert gnt == 1 << MUL
    pend = pend_at({32: 2})
    own = own_at({(1, 8): 2, (2, 8): 1})
    second = read_req([4, 5, 32], chk=(1, 1, 1), rob=2, wr_addr=32)
    for _ in range(LATENCY[MUL] - 2):
        gnt = await bench.cycle(only(alu0=second), pend=pend, own=own)
        assert gnt == 0, "read granted while the older write is two or more cycles ahead"
    # the older write lands next cycle: the early chain, with no read port taken for it
    gnt = await bench.cycle(only(alu0=second, mul=read_req([60], rob=1)), pend=pend, own=own)
    assert gnt == (1 << ALU0) | (1 << MUL)
    assert bench.last.sources[ALU0][2][0] == "early"
    merged = (data & mask) | (values[32] & ~mask)
    await bench.idle(2, pend=pend_at({32: 2}))
    assert operand(dut, ALU0, 2) == merged
    assert not bench.events("kill"), "the early chain failed the guard vote"
    await bench.idle(LATENCY[ALU0], pend=NO_PEND, own=NO_OWN)

    # an unchecked read, or a read that is not one count short, waits for the chain register
    await write(bench, ALU1, 40, 7, rob=3)
    await bench.idle(1)
    pend = pend_at({40: 1})
    own = own_at({(4, 10): 1})
    gnt = await bench.cycle(only(rdp=read_req([40], rob=4), alu0=read_req([40], chk=(1, 0, 0), rob=4)),
                            pend=pend, own=own)
    assert gnt == 0
    gnt = await bench.cycle(only(rdp=read_req([40], rob=4)), pend=pend, own=own)
    assert gnt == 1 << RDP and bench.last.sources[RDP][0][0] == "chain"
    await bench.idle(3, pend=NO_PEND, own=NO_OWN)


@cocotb.test()
async def early_chain_guard(dut):
    """An early-chain read whose count in RD exceeds its grant count, dispatch and early write replays its unit."""
    bench = await started(dut, 28)
    await write(bench, ALU1, 40, 7, rob=3)
    await bench.idle(1)
    gnt = await bench.cycle(only(alu0=read_req([40], chk=(1, 0, 0), rob=4)), pend=pend_at({40: 1}))
    assert gnt == 1 << ALU0 and bench.last.sources[ALU0][0][0] == "early"
    await bench.cycle(pend=pend_at({40: 2}))
    assert bench.last.early_guards == [(ALU0, 0, 40)]
    await bench.cycle(pend=NO_PEND)
    assert bench.last.kill == 1 << ALU0 and bench.last.squash
    await bench.idle(3)


@cocotb.test()
async def write_gate(dut):
    """A write waits for every older writer of its EG, and for the unit's WAR records."""
    bench = await started(dut, 29)
    younger = write_req(20, rob=5)
    # two writers owe EG 20, the requester (ROB 5) counts one of them
    own = own_at({(5, 5): 1, (4, 5): 2})
    gnt = await bench.cycle(only(alu1=younger), pend=pend_at({20: 2}), own=own)
    assert gnt == 0
    # the older write is reserved: still two cycles ahead, then next cycle
    await write(bench, MUL, 20, 3, rob=4)
    for _ in range(LATENCY[MUL] - 2):
        gnt = await bench.cycle(only(alu1=younger))
        assert gnt == 0
    gnt = await bench.cycle(only(alu1=write_req(20, rob=5, wr_ok=0)))
    assert gnt == 0, "granted against the unit's WAR records"
    gnt = await bench.cycle(only(alu1=younger))
    assert gnt == 1 << ALU1, "not granted on the older write due now"
    await bench.idle(LATENCY[ALU1] + 1, pend=NO_PEND, own=NO_OWN)
    assert [addr for _, _, addr in bench.wp_log].count(20) == 2
    # a request without a write ignores gr_wr_ok, and a first micro-op counts no own entry
    gnt = await bench.cycle(only(alu0=read_req([3], rob=6, wr_ok=0)))
    assert gnt == 1 << ALU0
    gnt = await bench.cycle(only(alu0=first(write_req(24, rob=7))), pend=pend_at({24: 1}),
                            own=own_at({(7, 6): 3}), ds_valid=1 << ALU0)
    assert gnt == 0
    await bench.idle(3, pend=NO_PEND, own=NO_OWN)


@cocotb.test()
async def generation_table_fault(dut):
    """A generation-table fault kills every unit, as a scoreboard fault does."""
    bench = await started(dut, 30)
    gnt = await bench.cycle(only(alu0=read_req([50], rob=4, wr_addr=51)))
    assert gnt == 1
    await bench.cycle(iss_fault=1, hold=1)
    await bench.cycle()
    exp = bench.last
    assert exp.kill == ALL_UNITS and exp.squash and not exp.err
    await bench.idle(5)
    assert 51 not in {addr for _, _, addr in bench.wp_log}


@cocotb.test()
async def chain_refused_with_two_owing(dut):
    """With two older writers owing the EG, the chain register serves unchecked reads only."""
    bench = await started(dut, 24)
    await write(bench, ALU0, 9, 7, rob=1)
    await bench.idle(2, pend=pend_at({9: 2}))
    gnt = await bench.cycle(only(alu1=read_req([9], chk=(1, 0, 0), rob=3),
                                 rdp=read_req([9], rob=3)))
    assert gnt == 1 << RDP
    assert bench.last.sources[RDP][0][0] == "chain"
    await bench.idle(3, pend=NO_PEND)


@cocotb.test()
async def due_write_over_bad_old_word(dut):
    """A due write whose old word is uncorrectable makes no checked read ready, because it may be suppressed."""
    bench = await started(dut, 25)
    await seed_values(bench, [9])
    consumer = read_req([9], chk=(1, 0, 0), rob=3)
    bench.flip(1, 9, [3, 17])
    await write(bench, ALU0, 9, 5, mask=0xFFFF, rob=1)
    await bench.idle(LATENCY[ALU0] - 1, pend=pend_at({9: 1}))
    gnt = await bench.cycle(only(alu1=consumer, alu0=write_req(9, rob=3)))
    assert gnt == 0, "a read or write was granted off a write that was then suppressed"
    assert bench.last.wbkill == 1 << ALU0
    await bench.cycle()
    assert bench.last.err
    await bench.idle(3, pend=NO_PEND)


@cocotb.test()
async def own_count_read(dut):
    """A checked read is ready when the EG's count is at most the reader's own generation count, and passes RD on it."""
    bench = await started(dut, 26)
    # v8 EG 1 has one pending write, of ROB 4 itself; v9 EG 1 has one of an older writer
    pend = pend_at({33: 1, 37: 1})
    own = own_at({(4, 8): 1})
    gnt = await bench.cycle(only(mul=read_req([33], chk=(1, 0, 0), rob=6)), pend=pend, own=own)
    assert gnt == 0
    gnt = await bench.cycle(only(mul=read_req([33], chk=(1, 0, 0), rob=4)))
    assert gnt == 1 << MUL
    await bench.idle(2)
    assert not bench.events("kill") and not bench.events("squash"), "a read on its own count failed the vote"
    gnt = await bench.cycle(only(mul=read_req([33, 37], chk=(1, 1, 0), rob=4)))
    assert gnt == 0
    await bench.idle(LATENCY[MUL] + 1, pend=NO_PEND, own=NO_OWN)


@cocotb.test()
async def first_micro_op_reads_own_destination(dut):
    """A first micro-op reading its own destination in its dispatch cycle is granted on the older writers' counts and passes RD."""
    bench = await started(dut, 27)
    # vmacc.vv v8, v1, v2: the dispatch adds a pending write to every EG of v8
    macc = first(read_req([4, 8, 32], chk=(1, 1, 1), rob=2, wr_addr=32))
    own = own_at({(2, 8): 3})  # a stale entry, which a first micro-op does not read
    gnt = await bench.cycle(only(mul=macc), ds_valid=1 << MUL, inc=0xF << 32, own=own)
    assert gnt == 1 << MUL
    await bench.idle(2, pend=pend_at({eg: 1 for eg in range(32, 36)}), own=own_at({(2, 8): 1}))
    assert not bench.events("kill") and not bench.events("squash"), "a false guard-vote replay"
    await bench.idle(LATENCY[MUL], pend=NO_PEND, own=NO_OWN)


def random_request(rng, pool):
    def pick():
        return rng.choice(pool) if rng.random() < 0.85 else rng.randrange(NEG)

    if rng.random() < 0.35:
        return IDLE
    en = [int(rng.random() < 0.5) for _ in range(NRD)]
    return Request(valid=1, rd_en=en, rd_addr=[pick() for _ in range(NRD)],
                   rd_chk=[int(rng.random() < 0.5) for _ in range(NRD)],
                   wr_en=int(rng.random() < 0.6), wr_addr=pick(),
                   prod=sum(int(rng.random() < 0.15) << u for u in range(NUNIT)),
                   wr_ok=int(rng.random() < 0.9))


def random_counts(rng, pool, busy):
    """Scoreboard counts and a generation table, mostly small, on the EGs the requests use."""
    pend = [0] * NEG
    for addr in pool:
        pend[addr] = rng.choice([0, 0, 1, 1, 2]) if rng.random() < busy else 0
    own = [[rng.choice([0, 0, 1, 1, 2, 3]) for _ in range(NREG)] for _ in range(ROB_ENTRIES)]
    inc = sum(1 << addr for addr in pool if rng.random() < 0.1)
    return pend, own, inc


def legal_writes(bench, reqs):
    """Drops write requests that would give one EG two writes in one cycle, which dispatch rules out."""
    landing = {}
    for (cycle, _), entry in bench.model.writes.items():
        landing.setdefault(cycle, set()).add(entry[1])
    for unit, req in enumerate(reqs):
        if req.valid and req.wr_en:
            cycle = bench.t + LATENCY[unit]
            if req.wr_addr in landing.get(cycle, set()):
                req.wr_en = 0
            else:
                landing.setdefault(cycle, set()).add(req.wr_addr)


@cocotb.test()
async def random_traffic(dut):
    """Random requests from all units against the model, with every output checked each cycle."""
    bench = await started(dut, int(os.environ.get("SEED", "11")))
    rng = bench.rng
    pool = rng.sample(range(NEG), 8)
    grants = 0
    early = 0
    for _ in range(3000):
        reqs = [random_request(rng, pool) for _ in range(NUNIT)]
        robs = rng.sample(range(8), NUNIT)
        for unit, req in enumerate(reqs):
            if req.valid:
                req.rob = robs[unit]
                req.first = int(rng.random() < 0.15)
        legal_writes(bench, reqs)
        pend, own, inc = random_counts(rng, pool, 0.5)
        ds_valid = 1 << rng.randrange(NUNIT) if rng.random() < 0.3 else 0
        ds_prod = rng.randrange(1 << NUNIT) & ~ds_valid
        gnt = await bench.cycle(reqs, hold=int(rng.random() < 0.05), head=rng.randrange(8),
                                pend=pend, own=own, inc=inc if ds_valid else 0,
                                ds_valid=ds_valid, ds_prod=ds_prod,
                                iss_fault=int(rng.random() < 0.002))
        early += sum(1 for srcs in bench.last.sources.values() for src in srcs
                     if src is not None and src[0] == "early")
        grants += bin(gnt).count("1")
    await bench.idle(8)
    bench.check_array()
    kills = len(bench.events("kill"))
    dut._log.info("%d grants, %d operands checked, %d port writes, %d early-chain sources, %d kills",
                  grants, bench.opd_checks, len(bench.wp_log), early, kills)
    assert grants > 1000 and bench.opd_checks > 1000 and len(bench.wp_log) > 500
    assert early > 20 and kills > 20


@cocotb.test()
async def random_upsets(dut):
    """Random traffic with upsets, holds, flushes, scoreboard faults and a short undo log, all against the model."""
    bench = await started(dut, int(os.environ.get("SEED", "11")) + 100)
    rng = bench.rng
    pool = rng.sample(range(NEG), 8)
    repairs = {}  # cycle -> [(lane, addr, bits, word after the flip)]
    grants = 0
    log_used = 0
    for _ in range(3000):
        # the undo log's occupancy drifts, and spends long stretches near its depth
        if rng.random() < 0.2:
            log_used = rng.choice([rng.randrange(33), rng.randrange(24, 33)])
        # a double error is flipped back later unless a write has replaced the word
        for lane, addr, bits, word in repairs.pop(bench.t, []):
            if bench.model.words[addr][lane] == word:
                bench.flip(lane, addr, bits)
        draw = rng.random()
        if draw < 0.02:
            bench.flip(rng.randrange(LANES), rng.choice(pool), [rng.randrange(39)])
        elif draw < 0.025:
            lane, addr = rng.randrange(LANES), rng.choice(pool)
            bits = rng.sample(range(39), 2)
            bench.flip(lane, addr, bits)
            repairs.setdefault(bench.t + rng.randrange(2, 12), []).append(
                (lane, addr, bits, bench.model.words[addr][lane]))
        reqs = [random_request(rng, pool) for _ in range(NUNIT)]
        robs = rng.sample(range(8), NUNIT)
        for unit, req in enumerate(reqs):
            if req.valid:
                req.rob = robs[unit]
        legal_writes(bench, reqs)
        pend, own, inc = random_counts(rng, pool, 0.15)
        gnt = await bench.cycle(reqs, hold=int(rng.random() < 0.03), head=rng.randrange(8),
                                pend=pend, own=own, inc=inc, flush=int(rng.random() < 0.005),
                                sb_fault=int(rng.random() < 0.003),
                                ul_used=log_used)
        grants += bin(gnt).count("1")
    await bench.idle(8)
    bench.check_array()
    counts = {key: len(bench.events(key)) for key in ("kill", "err", "wbkill", "scrub")}
    counts["log_refused"] = bench.model.log_refused
    dut._log.info("%d grants, %d operands checked, events %s", grants, bench.opd_checks, counts)
    assert grants > 1000 and counts["scrub"] > 5 and counts["err"] > 2
    assert counts["log_refused"] > 50
