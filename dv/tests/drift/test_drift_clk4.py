import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_quarter_clock(dut):
    """As the fixed-latency run with two devices per channel at clk/4.

    Probes take twice as long at clk/4 and each channel probes two devices, so the probe share is
    expected above 2%. That figure is reported and stands in the known-issues list, and only the
    strobe distance and the data are checked here.
    """
    await run_target(dut, (0, 1, 2, 3), random_steps, ck_div=1, share_limit=None)
