import cocotb

from lks.model import lks_model as ref
from lks.tb.env import BOOT_ADDR
from lks_case import seed_for, started
from test_lks_findings import DATA, Request, Step, hold_ar_from, no_sources, record, scripted, settle


async def finish(env):
    await env.run_to_finish()
    env.check_program()
    await env.check_registers()


def bad_words(resp):
    def prepare(env):
        symbols = env.image.symbols
        getattr(env.ram, resp).update(symbols[name] & ~3 for name in ("bad_load", "bad_store", "bad_code"))
    return prepare


@cocotb.test()
@cocotb.parametrize(resp=("slverr", "decerr"), pause_rate=(0.0, 0.3))
async def bus_errors(dut, resp, pause_rate):
    """Fetch, load and store errors from the RAM: the core traps on the first two, and the
    store's error is reported in the registers without a rollback."""
    env = await started(dut, "bus_errors", seed=seed_for(200 + len(resp) + int(10 * pause_rate)),
                        latency=(0, 3), pause_rate=pause_rate, prepare=bad_words(resp))
    await finish(env)
    errors = [store for store in env.monitor.stores if store.resp]
    if len(errors) != 3 or env.model.flags:
        env.fail(f"{len(errors)} stores answered with an error, expected 3, and rollback sources "
                 f"{env.model.flags}")
    if env.model.registers.values[ref.REG_BUS_ERROR_INFO] != errors[-1].resp:
        env.fail("BUS_ERROR_INFO is not the last error response")


@cocotb.test()
@cocotb.parametrize(name=("store_copy", "mem_widths", "smc_fence"))
async def heavy_backpressure(dut, name):
    env = await started(dut, name, seed=seed_for(210 + len(name)), latency=(0, 8), pause_rate=0.5)
    await finish(env)
    if env.model.flags:
        env.fail(f"rollback sources with no upset: {env.model.flags[:3]}")


@cocotb.test()
@cocotb.parametrize(channel=("aw", "w", "b", "ar", "r"))
async def one_channel_held(dut, channel):
    """One channel stalled for a long stretch in the middle of a store-heavy program."""
    env = await started(dut, "store_copy", seed=seed_for(220 + len(channel)), latency=(0, 2))
    await env.running()
    await env.cycles(300)
    env.ram.hold(channel)
    await env.cycles(120)
    env.ram.hold(channel, False)
    await finish(env)


@cocotb.test()
async def store_held_by_waiting_reads(dut):
    """Three loads with ARREADY low, one offered on AR and two waiting behind it, so the data port
    holds the store presented after them. The store is accepted once AR moves, and it and eight
    stores after it are each written once."""
    held_value = 0x5EED0001
    later = [(DATA + 0x40 + 4 * index, 0x5EED0100 + index) for index in range(8)]
    steps = [Step() for _ in range(6)]
    steps += [Step(data=Request(DATA)), Step(data=Request(DATA + 4)), Step(data=Request(DATA + 0x10))]
    steps += [Step(data=Request(DATA + 8, True, 0xF, held_value)), Step(wait=True)]
    pcs = iter(range(BOOT_ADDR, 1 << 32, 4))
    steps += [Step(record=record(next(pcs))) for _ in range(3)]
    steps += [Step(record=record(next(pcs), store=True))]
    for addr, value in later:
        steps += [Step(data=Request(addr, True, 0xF, value)), Step(record=record(next(pcs), store=True))]

    env = await scripted(dut, steps, 230)
    held = []

    def check(cycle):
        driven, inputs = env.main.driven, env.main.inputs
        if driven is not None and inputs is not None and driven.dreq_valid and driven.dreq_we \
                and not inputs.dreq_ready:
            held.append(cycle)
    env.edge_hooks.append(check)
    hold_ar_from(env, env.cycle + 1)
    await env.cycles(30)
    env.ram.hold("ar", False)
    await settle(env, 1 + len(later))
    no_sources(env)
    if not held:
        env.fail("the store was never presented while the data port was full: the case was not reached")
    expected = [(DATA + 8, 0xF, held_value)] + [(addr, 0xF, value) for addr, value in later]
    if env.monitor.store_keys() != expected:
        env.fail(f"AXI stores {env.monitor.store_keys()}, expected each store once in order: {expected}")
