import cocotb

from drift_bench import PERIOD_DEFAULT, ramp_with_steps, run_target
from env import regmap as rm


@cocotb.test()
async def drift_seen_by_sensor(dut):
    """The slow drift comes from a temperature ramp the sensor sees, so the predictor follows it and probes run four times less often; two devices per channel."""
    tracking = dict(period=4 * PERIOD_DEFAULT, rate_shift=rm.TRK_RATE_SHIFT_RESET + 2)
    await run_target(dut, (0, 1, 2, 3), ramp_with_steps, tracking=tracking, drift=False)
