import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_variable_latency(dut):
    """As the fixed-latency run, with variable latency and random refresh collisions."""
    await run_target(dut, (0, 2), random_steps, var_lat=1)
