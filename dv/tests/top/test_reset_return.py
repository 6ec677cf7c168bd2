import random

import cocotb
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror
from top_bench import configure, preload

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 2: dict(base=2 * MB, ck_div=1)}
RX_DELAY = 10


@cocotb.test()
async def top_reset_return(dut):
    """Reset 1 to 6 cycles into the CA phase of a read, with the PHY returning its words after reset, which are
    dropped."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=120_000, rx_delay=RX_DELAY)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for phy in env.phy:
        phy.flush_on_reset = False
    await preload(env, mirror, rng, REGIONS, 0x200, 256)

    late_words = 0
    for cs in (0, 2, 0, 2):
        for delay in range(1, 7):
            # CUT THE READ IN ITS CA PHASE
            phy = env.phy[cs >> 1]
            device = env.device(cs)
            start = REGIONS[cs]["base"] + 0x200 + 8 * rng.randrange(16)
            env.sys.init_read(start, 64, arid=cs)
            while device.burst is None or device.burst.periods == 0:
                await FallingEdge(dut.clk)
            first_ca = phy.cycle
            while phy.cycle < first_ca + delay - 1:
                await FallingEdge(dut.clk)
            returned = phy.returned
            await env.reset(cycles=rng.randint(1, 3))
            assert device.burst is None, f"CS{cs}: CS# still low after reset"
            await env.wait_for(lambda: phy.idle(), limit=60)
            late = phy.returned - returned
            late_words += late
            dut._log.info("CS%d: reset %d cycles after the first CA period, %d words returned since", cs, delay,
                          late)

            # TRAFFIC RIGHT AFTER
            await configure(env, REGIONS)
            for other, fields in REGIONS.items():
                for offset, length in ((0x200, 256), (0x2F3, 29)):
                    address = fields["base"] + offset
                    result = await env.sys.read(address, length, arid=other)
                    assert result.resp == AxiResp.OKAY, f"CS{other} read at {address:#x}: {result.resp}"
                    assert result.data == mirror.expect(address, length), \
                        f"CS{other} read at {address:#x} after a reset {delay} cycles into the CA phase"
    assert late_words > 0, "no word came back after reset, so the case was not built"
    mirror.check_logs()
    env.check_models()
