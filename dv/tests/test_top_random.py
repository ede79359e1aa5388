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


@cocotb.test()
@cocotb.parametrize(stream=STREAMS)
async def random_stream(dut, stream):
    seed, length, ready_rate = stream
    seed += 1000 * (seed_from_environment() - 1)
    harness = Harness(dut, seed=seed, resp_ready_rate=ready_rate)
    await harness.start()
    ops = StreamGenerator(seed).stream(length)
    await harness.run_ops(ops)
    await harness.finish()
    dut._log.info(f"seed {seed}: {length} instructions at resp_ready_i rate {ready_rate}, "
                  f"{harness.trap_count} traps")
