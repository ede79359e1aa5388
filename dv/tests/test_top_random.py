import cocotb

from tb.runner import Harness, seed_from_environment
from tb.streams import StreamGenerator

# seed, instructions, resp_ready_i rate
STREAMS = (
    (1, 400, 1.0),
    (2, 400, 0.8),
    (3, 400, 0.5),
    (5, 400, 0.3),
    (8, 400, 0.9),
    (13, 400, 0.6),
    (21, 600, 0.7),
    (34, 600, 0.4),
)

# ALU, multiply, reduction and permute, configuration
MIXED_STREAMS = (
    (101, 500, 0.8),
    (102, 500, 0.5),
    (103, 500, 0.3),
    (104, 600, 0.9),
    (105, 600, 0.6),
    (106, 600, 0.4),
    (107, 800, 0.7),
    (108, 800, 0.2),
)


async def run_stream(dut, stream, mixed):
    seed, length, ready_rate = stream
    seed += 1000 * (seed_from_environment() - 1)
    harness = Harness(dut, seed=seed, resp_ready_rate=ready_rate)
    await harness.start()
    ops = StreamGenerator(seed, mixed=mixed).stream(length)
    await harness.run_ops(ops)
    await harness.finish()
    dut._log.info(f"seed {seed}{' mixed' if mixed else ''}: {len(ops)} instructions at resp_ready_i "
                  f"rate {ready_rate}, {harness.trap_count} traps")


@cocotb.test()
@cocotb.parametrize(stream=STREAMS)
async def random_stream(dut, stream):
    await run_stream(dut, stream, mixed=False)


@cocotb.test()
@cocotb.parametrize(stream=MIXED_STREAMS)
async def mixed_stream(dut, stream):
    await run_stream(dut, stream, mixed=True)
