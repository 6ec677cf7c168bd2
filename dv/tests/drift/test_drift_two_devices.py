import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_two_devices(dut):
    """As the fixed-latency run with two devices per channel at clk/2, each probed half as often."""
    await run_target(dut, (0, 1, 2, 3), random_steps)
