import os

import cocotb

from vrf_bench import Bench, bits_of, read_req, write_req
from vrf_model import CLEAR_CYCLES, EG_BITS, EG_MASK, IDLE, NEG, NRD, NUNIT, Request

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
    from vrf_model import LATENCY
    bench.wb_plan[(bench.t + LATENCY[unit], unit)] = (data, mask)
    gnt = await bench.cycle(reqs)
    assert gnt == 1 << unit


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
    ready = [1] * NEG
    ready[9] = 0
    await write(bench, ALU0, 9, data)
    consumer = read_req([9], chk=(1, 0, 0), rob=1)
    for _ in range(2):
        gnt = await bench.cycle(only(alu1=consumer), ready=ready)
        assert gnt == 0, "read granted while its write is still ahead"
    three_reads = read_req([1, 2, 3], rob=2)
    # a stale writer's write of EG 9 sets no ready bit, so the checked read waits
    gnt = await bench.cycle(only(alu1=consumer, rdp=three_reads), ready=ready)
    assert gnt == 0b01000
    await write(bench, ALU0, 9, data)
    for _ in range(2):
        gnt = await bench.cycle(only(alu1=consumer), ready=ready)
        assert gnt == 0
    # the scoreboard shows the tagged writer's write-back as ready in its cycle
    ready[9] = 1
    gnt = await bench.cycle(only(alu1=consumer, rdp=three_reads), ready=ready)
    assert gnt == 0b01010
    await bench.idle(2)
    assert operand(dut, ALU1, 0) == data

    # one cycle late there is no chain register and the ready bit rules
    await write(bench, ALU0, 11, data ^ EG_MASK)
    await bench.idle(2)
    late = read_req([11], chk=(1, 0, 0), rob=1)
    ready[11] = 0
    gnt = await bench.cycle(ready=ready)
    gnt = await bench.cycle(only(alu1=late), ready=ready)
    assert gnt == 0
    ready[11] = 1
    gnt = await bench.cycle(only(alu1=late), ready=ready)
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
    # three writes for one cycle: the two oldest win
    gnt = await bench.cycle(only(alu0=write_req(30, rob=2), alu1=write_req(31, rob=1),
                                 rdp=write_req(32, rob=0)))
    assert gnt == 0b01010
    await bench.idle(4)
    # a multiply write holds one port of the cycle the ALUs aim at two cycles later
    gnt = await bench.cycle(only(mul=write_req(40, rob=3)))
    assert gnt == 0b00100
    await bench.idle(1)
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

    # other port: the older reduction write takes port 0, so ALU 1 lands on port 1
    d3, m3, d4, m4 = (rng.getrandbits(EG_BITS) for _ in range(4))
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

    # older first, ROB index taken relative to the head
    gnt = await bench.cycle(only(alu0=three(0, 7), alu1=three(3, 0), rdp=three(6, 6)), head=6)
    assert gnt == 0b01000
    gnt = await bench.cycle(only(alu0=three(0, 7), alu1=three(3, 0)), head=6)
    assert gnt == 0b00001

    # a consumer goes ahead of the producer its gr_prod names
    gnt = await bench.cycle(only(alu0=three(0, 0), alu1=three(3, 1)))
    assert gnt == 0b00001
    gnt = await bench.cycle(only(alu0=three(0, 0), alu1=three(3, 1, prod=0b00001)))
    assert gnt == 0b00010
    gnt = await bench.cycle(only(alu0=three(0, 0), alu1=three(3, 1, prod=0b00001),
                                 rdp=three(6, 2, prod=0b00010)))
    assert gnt == 0b01000
    # a producer that is not requesting gives no precedence
    gnt = await bench.cycle(only(alu0=three(0, 0), rdp=three(6, 2, prod=0b00010)))
    assert gnt == 0b00001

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


@cocotb.test()
async def error_reports(dut):
    """Flipped bits are reported in the cycle after RD. Operands stay raw, old words are corrected."""
    bench = await started(dut, 9)
    rng = bench.rng
    values = {addr: rng.getrandbits(EG_BITS) for addr in range(40, 46)}
    for addr, value in values.items():
        await write(bench, ALU0, addr, value)
    await bench.idle(4)

    bench.flip(2, 40, [5])
    bench.expect_err[bench.t + 2] = (1, 0, 40, 2)
    gnt = await bench.cycle(only(alu0=read_req([40])))
    assert gnt == 1
    await bench.idle(2)
    assert operand(dut, ALU0, 0) == values[40] ^ (1 << (64 + 5))

    bench.flip(1, 41, [3, 7])
    bench.flip(0, 41, [0])
    bench.expect_err[bench.t + 2] = (1, 1, 41, 1)
    await bench.cycle(only(alu0=read_req([41])))
    await bench.idle(2)

    bench.flip(3, 42, [35])
    bench.expect_err[bench.t + 2] = (1, 0, 42, 3)
    await bench.cycle(only(alu0=read_req([42])))
    await bench.idle(2)
    assert operand(dut, ALU0, 0) == values[42]

    bench.flip(1, 44, [38])
    bench.flip(3, 44, [12])
    bench.expect_err[bench.t + 2] = (1, 0, 44, 1)
    await bench.cycle(only(alu0=read_req([43, 44])))
    await bench.idle(2)

    # the write port corrects the old word it merges into
    bench.flip(2, 45, [9])
    await write(bench, ALU0, 45, rng.getrandbits(EG_BITS), mask=(1 << 64) - 1)
    await bench.idle(4)
    assert bench.read_word(2, 45) == bench.model_word(2, 45)
    bench.check_array()


@cocotb.test()
async def guard_vote(dut):
    bench = await started(dut, 10)
    gnt = await bench.cycle(only(alu0=read_req([50, 51], chk=(1, 0, 0))))
    assert gnt == 1
    ready = [1] * NEG
    ready[50] = 0
    await bench.cycle(ready=ready)
    assert (bench.t - 1, 1) in bench.guard_log
    # an unchecked read is not voted
    gnt = await bench.cycle(only(alu0=read_req([50, 51], chk=(0, 1, 0))))
    assert gnt == 1
    await bench.cycle(ready=ready)
    assert (bench.t - 1, 0) in bench.guard_log


def random_request(rng, pool):
    def pick():
        return rng.choice(pool) if rng.random() < 0.85 else rng.randrange(NEG)

    if rng.random() < 0.35:
        return IDLE
    en = [int(rng.random() < 0.5) for _ in range(NRD)]
    return Request(valid=1, rd_en=en, rd_addr=[pick() for _ in range(NRD)],
                   rd_chk=[int(rng.random() < 0.5) for _ in range(NRD)],
                   wr_en=int(rng.random() < 0.6), wr_addr=pick(),
                   prod=sum(int(rng.random() < 0.15) << u for u in range(NUNIT)))


def legal_writes(bench, reqs):
    """Drops write requests that would give one EG two writes in one cycle, which dispatch rules out."""
    from vrf_model import LATENCY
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
    for _ in range(3000):
        reqs = [random_request(rng, pool) for _ in range(NUNIT)]
        robs = rng.sample(range(8), NUNIT)
        for unit, req in enumerate(reqs):
            if req.valid:
                req.rob = robs[unit]
        legal_writes(bench, reqs)
        ready = [int(rng.random() < 0.8) for _ in range(NEG)]
        gnt = await bench.cycle(reqs, hold=int(rng.random() < 0.05), head=rng.randrange(8),
                                ready=ready)
        grants += bin(gnt).count("1")
    await bench.idle(8)
    bench.check_array()
    dut._log.info("%d grants, %d operands checked, %d port writes", grants, bench.opd_checks,
                  len(bench.wp_log))
    assert grants > 1000 and bench.opd_checks > 1000 and len(bench.wp_log) > 500
