import cocotb

from drift_bench import sleep_run

SLEEP = 16_000
STEP = 48  # sensor codes, about two and a half taps


@cocotb.test()
async def drift_dpd_step_and_drift(dut):
    """A deep power-down of 16,000 cycles with unseen drift and a temperature step in it; every burst after
    the wake's verify is within 2 taps of the eye centre."""
    await sleep_run(dut, (0, 2), SLEEP, step=STEP)
