import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import addr_dec_model as am
from test_addr_dec import apply_cfgs, check_assertions, run_random, setup


async def release_at_falling_edge(dut):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with requests pending on every source, then all three presented in the first cycle after it."""
    rng = random.Random(0xDEC)
    await setup(dut, 20000)
    # the round-robin pointers carry over from the traffic after the previous reset
    arb = am.Arbiter()
    for round_index, run_cycles in enumerate((37, 150, 401)):
        cfgs = [am.CsConfig(16 * cs, rng.randrange(5), 1, 1) for cs in range(am.NUM_CS)]
        apply_cfgs(dut, cfgs)
        before = {"arb": arb, "inv": 0, "drop": 0, "grants": [[0, 0, 0], [0, 0, 0]]}
        await run_random(dut, rng, run_cycles, cfgs, p_new=(0.6, 0.6, 0.6), p_ready=0.5, p_hold=0.1,
                         p_close=0.05, stats=before)
        granted = sum(sum(row) for row in before["grants"])
        assert granted, f"round {round_index}: no request was granted before the reset"

        # RESET WITH THE LAST REQUESTS STILL DRIVEN
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(rng.randint(1, 4)):
            await RisingEdge(dut.clk)

        # FIRST CYCLE AFTER RESET, THE ARBITER BACK AT ITS RESET ORDER
        cocotb.start_soon(release_at_falling_edge(dut))
        arb = am.Arbiter()
        after = {"arb": arb, "inv": 0, "drop": 0, "grants": [[0, 0, 0], [0, 0, 0]]}
        await run_random(dut, rng, 60, cfgs, p_new=(1.0, 1.0, 1.0), p_ready=0.7, p_hold=0.0, p_close=0.0,
                         stats=after)
        assert sum(sum(row) for row in after["grants"]), f"round {round_index}: nothing granted after the reset"
    check_assertions(dut)
