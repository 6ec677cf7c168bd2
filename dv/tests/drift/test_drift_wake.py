import cocotb

from drift_bench import sleep_run

SLEEP = 15_000  # three taps of drift the sensor does not see


@cocotb.test()
async def drift_wake_after_unseen_drift(dut):
    """A deep power-down of 15,000 cycles while the eyes drift three taps the sensor does not see. The rate
    carries the estimate through the sleep, and the wake's verify recentres within 9 reads per device, so
    every burst after it is within 2 taps (TR-5)."""
    await sleep_run(dut, (0, 2), SLEEP)
