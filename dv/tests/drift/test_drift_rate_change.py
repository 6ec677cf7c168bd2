import cocotb

from drift_bench import DRIFT_PERIOD, run_target, with_steps

# Drift direction from each cycle of the window on: on, stopped, on again, reversed
PLAN = ((0, 1), (30_000, 0), (50_000, 1), (70_000, -1))


def changing_rate(bench):
    async def drift_plan(start, end):
        for phy in bench.env.phy:
            for device in phy.devices:
                device.eye.drift_period = DRIFT_PERIOD
                device.eye.drift_plan = [(start + offset, sign) for offset, sign in PLAN]
        bench.log.info("drift plan from cycle %d: %s", start, PLAN)

    return with_steps(bench, drift_plan)


@cocotb.test()
async def drift_rate_change(dut):
    """As the fixed-latency run, with the drift stopping for 20,000 cycles after 30,000, resuming for 20,000 and
    then reversing for the last 30,000."""
    bench, figures = await run_target(dut, (0, 2), changing_rate, drift=False)
    eye = bench.env.device(0).eye
    moved = [eye.drift_taps(figures["start"] + offset) for offset, _ in PLAN[1:]] + [eye.drift_taps(figures["end"])]
    bench.log.info("drift taps at the rate changes and at the end: %s", moved)
    assert moved[0] == moved[1] and moved[2] > moved[1] and moved[3] < moved[2], f"drift did not follow the plan: {moved}"
