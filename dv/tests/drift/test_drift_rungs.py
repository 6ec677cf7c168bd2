import cocotb

from drift_bench import random_steps, run_target

# DQ0 centred 13 taps early and DQ7 15 taps late, so that their deskew codes land near 31 and 0
SKEWS = [-13, 1, -1, 0, 2, -2, 1, 15]
TAP_PS = 40.0  # wide enough that the common window at deskew 16 stays open for training


def skewed(bench):
    for phy in bench.env.phy:
        phy.set_tap(TAP_PS)
        for device in phy.devices:
            device.eye.skew = list(SKEWS)


async def rungs_left_out(bench):
    for cs in bench.css:
        deskew = await bench.deskew(cs)
        out = [dq for dq, code in enumerate(deskew) if not 0 <= code + 4 - dq <= 31]
        bench.log.info("CS%d: deskew %s, rungs left out %s", cs, deskew, out)
        assert out, f"CS{cs}: deskew {deskew} leaves every rung in use, so the case is not reached"


@cocotb.test()
async def drift_rungs_left_out(dut):
    """As the fixed-latency run with a DQ trained near deskew 31 and one near 0, so probes leave rungs out."""
    await run_target(dut, (0, 2), random_steps, prepare=skewed, after_track=rungs_left_out)
