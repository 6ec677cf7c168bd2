import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_fixed_latency(dut):
    """Drift the sensor does not see, tracked by probes, plus sensor steps followed by the predictor; one device per channel, clk/2, fixed latency 6."""
    await run_target(dut, (0, 2), random_steps)
