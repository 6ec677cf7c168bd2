import cocotb

from drift_bench import random_steps, run_target


@cocotb.test()
async def drift_fixed_tap(dut):
    """As the fixed-latency run with the tap size fixed by +TAP_PS (28 or 52 ps)."""
    assert "TAP_PS" in cocotb.plusargs, "the tap size must be given as +TAP_PS"
    await run_target(dut, (0, 2), random_steps, tap_ps=float(cocotb.plusargs["TAP_PS"]))
