import random

import cocotb
from cocotb.triggers import ClockCycles

from drift_bench import WINDOW, run_target

STEP_CODES = (12, 24)
STEP_EVERY = (8_000, 14_000)


def large_steps(bench):
    """Steps of 12 to 24 sensor codes, up or down, during tracking."""
    async def scenario(start, end):
        rng = random.Random(f"large-steps:{bench.seed}")
        while True:
            await ClockCycles(bench.dut.clk, rng.randint(*STEP_EVERY))
            step = rng.randint(*STEP_CODES) * rng.choice((-1, 1))
            bench.log.info("cycle %d: sensor code %d to %d", bench.cycle, bench.sensor.code, bench.sensor.code + step)
            bench.sensor.code += step
    return scenario


@cocotb.test()
async def drift_temperature_steps(dut):
    """Unseen drift plus temperature steps of at least 12 sensor codes while tracking; one device per channel."""
    await run_target(dut, (0, 2), large_steps, cycles=WINDOW // 2)
