import random

import cocotb

from env.els_env import test_seed
from mixed_bench import run_mixed

CYCLES = 40_000


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def mixed_random(dut):
    """Four devices, every action and sleep cycle kind, one reset under traffic, on +MIXED_SEED or the run seed."""
    seed = int(cocotb.plusargs.get("MIXED_SEED", test_seed()))
    rng = random.Random(f"mixed-knobs:{seed}")
    fields = dict(var_lat=rng.randrange(2), lat=rng.choice([3, 4, 6, 8]))
    dut._log.info("mixed seed %d: device settings %s", seed, fields)
    await run_mixed(dut, seed, CYCLES, reset_at=(CYCLES // 2,), power_gap=(1_000, 4_000), action_gap=(100, 1_200),
                    **fields)
