import random

import cocotb

from env.els_env import test_seed
from model import psram_phy as pm
from train_bench import MB, TrainBench

REGIONS = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
TAPS = (28.0, 40.0, 52.0)
ROUNDS = 4  # fresh eyes per tap size
ROUNDING = 1e-9  # eye positions are sums of real tap values


def whole_tap_bound(eye, ck_div):
    """Largest distance from the eye centre that whole-tap codes can be held to, in the worst case,
    when they are placed from pass and fail reads alone.

    Such reads tell the window edges only to the tap, so a centre midway between two codes cannot be
    told from one that lies up to ``1 - f`` or ``f`` off, with ``f`` the fraction of the half width.
    """
    fraction = eye.half_width(ck_div) % 1.0
    return 0.5 + abs(fraction - 0.5)


@cocotb.test()
async def train_centre(dut):
    """Trained codes against the model's eye centres, on fresh strict eyes at three tap sizes."""
    bench = await TrainBench.create(dut, REGIONS, tap_ps=TAPS[0], watchdog=600_000)
    env = bench.env
    seed = test_seed()
    worst = {}
    for tap in TAPS:
        for index in range(ROUNDS):
            # NEW EYES, DRAWN FROM THE RUN SEED
            await env.wait_idle()
            for cs in REGIONS:
                rng = random.Random(f"centre:{seed}:{tap:.0f}:{index}:{cs}")
                env.device(cs).eye = pm.Eye.strict(rng, tap_ps=tap)

            # TRAINING OF BOTH CHANNELS
            results = await bench.train(0b0101)
            for cs, outcome in results.items():
                eye = bench.eye(cs)
                bench.expect_done(outcome, ck_div=0)
                bound = whole_tap_bound(eye, 0)
                errors = await bench.expect_centred(cs, tolerance=bound + ROUNDING)
                error = max(errors, key=abs)
                dut._log.info("tap %.0f ps round %d CS%d: insertion %.2f, half width %.3f, worst DQ %+.2f taps, "
                              "bound %.3f, %d reads, %d cycles", tap, index, cs, eye.insertion,
                              eye.half_width(0), error, bound, len(outcome.pattern_reads), outcome.cycles)
                if abs(error) > abs(worst.get(tap, 0.0)):
                    worst[tap] = error
    for tap in TAPS:
        dut._log.info("test-train_centre: worst DQ at %.0f ps %+.2f taps from its eye centre", tap, worst[tap])
    await bench.finish()
