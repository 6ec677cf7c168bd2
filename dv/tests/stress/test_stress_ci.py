import cocotb

import test_stress_random as knobs

# Three run seeds apart from the defaults, each knob set on one of them
SEEDS = (205, 214, 222)
COUNT = 120


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_fixed_latency(dut):
    await knobs.fixed_latency(dut, SEEDS[0], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_variable_pauses(dut):
    await knobs.variable_pauses(dut, SEEDS[1], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_clk4(dut):
    await knobs.clk4(dut, SEEDS[2], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_wrap_mode(dut):
    await knobs.wrap_mode(dut, SEEDS[0], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_short_limit(dut):
    await knobs.short_cs_limit(dut, SEEDS[1], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_heavy_backpressure(dut):
    await knobs.heavy_backpressure(dut, SEEDS[2], COUNT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ci_mixed_settings(dut):
    await knobs.mixed_settings(dut, SEEDS[0], COUNT)
