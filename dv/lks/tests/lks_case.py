import os
import random
from dataclasses import replace
from pathlib import Path

from lks.model import Timing
from lks.tb.env import LksEnv, seed_from_environment

REPOSITORY = Path(__file__).resolve().parents[3]


def case_path(name):
    build = os.environ.get("LKS_CASES_BUILD") or str(REPOSITORY / "build" / "lks-cases")
    path = Path(build) / f"{name}.elf"
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing: build the programs with make lks-cases")
    return str(path)


def seed_for(salt, default=1):
    return seed_from_environment(default) * 7919 + salt


def steady(seed):
    """Core timing without random stalls."""
    return Timing(fetch_depth=random.Random(f"depth-{seed}").randint(1, 4))


def stalling(seed):
    """The seed's core timing with random stalls before retirement and after load data always
    on. The core model reseeds its stall draws at every resume, so both cores draw alike again
    after the restore that follows an upset."""
    timing = Timing.from_seed(seed)
    return replace(timing, stall_rate=timing.stall_rate or 0.1, load_rate=timing.load_rate or 0.3)


async def started(dut, name=None, seed=1, io=False, prepare=None, **options):
    """An environment with the program loaded, out of reset; the I/O window covers the CLINT and
    the I/O device when io is set, written during the boot restore. prepare(env) runs after the
    program is loaded and before reset."""
    env = LksEnv(dut, seed=seed, **options)
    if name is not None:
        env.load(case_path(name))
    if prepare is not None:
        prepare(env)
    await env.start()
    if io:
        await env.set_io_window(0x02000000, 0xFF000000)
    return env


async def run_case(dut, name, seed=1, io=False, registers=True, **options):
    env = await started(dut, name, seed=seed, io=io, **options)
    await env.run_to_finish()
    env.check_program()
    if registers:
        await env.check_registers()
    return env
