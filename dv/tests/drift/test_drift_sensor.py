import cocotb

from drift_bench import ramp_with_steps, run_target


@cocotb.test()
async def drift_seen_by_sensor(dut):
    """The slow drift comes from a temperature ramp the sensor sees, so the predictor follows it and probes run four times less often; two devices per channel."""
    await run_target(dut, (0, 1, 2, 3), ramp_with_steps, tracking=dict(doublings=1), drift=False)
