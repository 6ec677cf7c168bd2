import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_quarter_clock_one_device(dut):
    """As the fixed-latency run with one device per channel at clk/4."""
    await run_target(dut, (0, 2), random_steps, ck_div=1)
