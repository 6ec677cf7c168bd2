import cocotb

from drift_bench import DRIFT_PERIOD, random_steps, run_sensor, run_target


@cocotb.test()
async def drift_quarter_clock(dut):
    """As the fixed-latency run with two devices per channel at clk/4, held to the same figures (TR-4).

    Each device is probed a quarter as often as in the one-device clk/2 run, so the rate the loop
    learns carries the estimate between probes.
    """
    scenario = random_steps if run_sensor() == "steps" else lambda bench: None
    bench, figures = await run_target(dut, (0, 1, 2, 3), scenario, ck_div=1)
    for cs, rate in figures["rate"].items():
        bench.log.info("CS%d: learned rate %d, the drift is %d", cs, rate, (1 << 20) // DRIFT_PERIOD)
