import random
import zlib
from pathlib import Path

import cocotb

from lks_case import run_case, seed_for

CASES = sorted(path.stem for path in (Path(__file__).parent / "cases").glob("*.S") if path.stem != "crt0")


def traffic(salt):
    """RAM latency and backpressure drawn from the seed."""
    draw = random.Random(f"traffic-{seed_for(salt)}")
    low = draw.choice((0, 0, 1, 3))
    return {"latency": (low, low + draw.choice((0, 2, 6))), "pause_rate": draw.choice((0.0, 0.1, 0.3))}


@cocotb.test()
@cocotb.parametrize(name=CASES)
async def program(dut, name):
    salt = zlib.crc32(name.encode()) & 0xFFFF
    env = await run_case(dut, name, seed=seed_for(salt), io=True, **traffic(salt))
    if env.model.flags:
        env.fail(f"{name}: rollback sources with no upset: {env.model.flags[:3]}")


@cocotb.test()
@cocotb.parametrize(name=("store_copy", "io_traffic"))
async def program_at_full_rate(dut, name):
    env = await run_case(dut, name, seed=seed_for(100), io=True)
    if env.model.flags:
        env.fail(f"{name}: rollback sources with no upset: {env.model.flags[:3]}")
