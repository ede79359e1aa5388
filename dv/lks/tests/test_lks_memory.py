import cocotb

from lks.model import lks_model as ref
from lks_case import seed_for, started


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
