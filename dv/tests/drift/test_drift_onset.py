import cocotb
from cocotb.triggers import ClockCycles

from drift_bench import DRIFT_PERIOD, run_target, with_steps

ONSET = 30_000  # cycles from the end of a CS's acquisition to the start of its drift
POLL = 200


def onset_after_acquisition(bench):
    """Each eye starts to drift ONSET cycles after its CS ends the acquisition that follows the training."""
    bench.onsets = {}

    async def drift_onset(start, end):
        acquiring = {cs: False for cs in bench.css}
        ended = {}
        while len(ended) < len(bench.css) and bench.cycle < end:
            for cs in bench.css:
                if cs in ended:
                    continue
                _, acq = await bench.estimate(cs)
                if acq:
                    acquiring[cs] = True
                elif acquiring[cs]:
                    ended[cs] = bench.cycle
                    eye = bench.env.device(cs).eye
                    eye.drift_period = DRIFT_PERIOD
                    eye.drift_sign = 1
                    eye.drift_start = bench.cycle + ONSET
                    bench.onsets[cs] = eye.drift_start
                    bench.log.info("cycle %d: CS%d ended its acquisition, drift starts at cycle %d", bench.cycle,
                                   cs, eye.drift_start)
            await ClockCycles(bench.dut.clk, POLL)

    return with_steps(bench, drift_onset)


@cocotb.test()
async def drift_onset(dut):
    """As the fixed-latency run, with the drift starting 30,000 cycles after each CS has ended its acquisition,
    so the rate is learned from a settled loop rather than from the training's acquisition."""
    bench, figures = await run_target(dut, (0, 2), onset_after_acquisition, drift=False)
    for cs in bench.css:
        assert cs in bench.onsets, f"CS{cs}: no end of an acquisition seen, so the drift never started"
        bench.log.info("CS%d: %d cycles of drift in the window", cs, figures["end"] - bench.onsets[cs])
