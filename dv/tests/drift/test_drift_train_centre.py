import random

import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench, eye_curve
from model import psram_phy as pm

TAPS = (28.0, 40.0, 52.0)
DRAWS = range(1, 9)
RESIDUAL_TAP = 40.0
CENTRE_LIMIT = 0.25  # taps between the trained centre estimate and the eye centre


def draw_eye(bench, cs, draw, tap_ps, residual):
    """A strict eye of its own for every draw and CS. With ``residual`` the skews get fractions of a tap, so
    whole deskew codes leave every DQ a residual offset from the common centre."""
    rng = random.Random(f"train-centre:{draw}:{cs}:{tap_ps}:{residual}")
    fields = {}
    if residual:
        fields["skew"] = [rng.randint(-12, 12) + rng.uniform(-0.5, 0.5) for _ in range(8)]
    eye = pm.Eye.strict(rng, tap_ps=tap_ps, edges=bench.edges, **fields)
    eye.temp_curve = eye_curve
    eye.set_temperature(bench.sensor.code)
    bench.env.device(cs).eye = eye


async def train_round(bench, draws, tap_ps, residual, results):
    """One training of every CS, each on an eye of its own draw."""
    for cs, draw in zip(bench.css, draws):
        draw_eye(bench, cs, draw, tap_ps, residual)
    await bench.train()
    for cs, draw in zip(bench.css, draws):
        strobe = await bench.strobe(cs)
        deskew = await bench.deskew(cs)
        offset, _ = await bench.estimate(cs)
        centre = bench.centre(cs, deskew)
        error = strobe + offset - centre
        results[tap_ps, draw, residual] = error
        bench.log.info("%g ps draw %d%s CS%d: strobe %d, offset %+.3f, deskew %s, eye centre %.3f, estimate %+.3f "
                       "taps from it", tap_ps, draw, " with residuals" if residual else "", cs, strobe, offset,
                       deskew, centre, error)


@cocotb.test()
async def drift_trained_centre(dut):
    """Training measures the common window's centre to within a quarter tap: the live strobe plus TRK_EST.OFFSET
    against the model's eye centre with the trained deskew codes, for eight eye draws at each of 28, 40 and 52 ps
    and eight more with residual skews at 40 ps. Every training draws a new eye for each of the four CS."""
    bench = DriftBench(dut, (0, 1, 2, 3))
    rounds = (len(TAPS) + 1) * len(DRAWS) // len(bench.css)
    await bench.start(watchdog=rounds * 2 * TRAIN_CYCLES + 40_000)
    await bench.set_tracking(en=0)

    results = {}
    draws = list(DRAWS)
    cases = [(tap, False) for tap in TAPS] + [(RESIDUAL_TAP, True)]
    for tap_ps, residual in cases:
        for first in range(0, len(draws), len(bench.css)):
            await train_round(bench, draws[first:first + len(bench.css)], tap_ps, residual, results)

    worst = max(results, key=lambda key: abs(results[key]))
    misses = [key for key, error in results.items() if abs(error) > CENTRE_LIMIT]
    bench.log.info("DRIFT FIGURES: worst %+.3f taps (%g ps, draw %d%s), %d of %d trainings past %.2f taps, %s edges",
                   results[worst], worst[0], worst[1], " with residuals" if worst[2] else "", len(misses),
                   len(results), CENTRE_LIMIT, bench.edges)
    assert not misses, (f"{len(misses)} of {len(results)} trained centres more than {CENTRE_LIMIT} tap from the "
                        f"eye centre, worst {results[worst]:+.3f} taps at {worst[0]:g} ps, draw {worst[1]}")
    bench.env.check_models()
