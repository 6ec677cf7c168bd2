import math
import random

import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench, eye_curve
from env import regmap as rm
from env.checks import Checks
from model import psram_phy as pm

TAPS = (28.0, 40.0, 52.0)
DRAWS = range(1, 9)
RESIDUAL_TAP = 40.0
BENCH_SEEDS = range(1, 9)  # the strict eyes the drift bench gives every CS at these seeds
CENTRE_LIMIT = 0.25  # taps between the trained centre estimate and the eye centre
REFERENCE_BUDGET = 0.1  # common reference error the tracker's error budget allows, reported only
PROBE_BYTES = 8
NEIGHBOUR_MATCH = 0.5  # a failing sample of the first or last byte takes a random byte from outside the probe
LOOP_GAIN = 0.5  # position gain of a reading outside an acquisition
SETTLE_STEPS = 400  # readings of each side in the loop model
SETTLE_SKIP = 50  # readings before the loop model's mean starts


def draw_eye(bench, cs, draw, tap_ps, residual):
    """A strict eye of its own for every draw and CS. With ``residual`` the skews get fractions of a tap, so
    whole deskew codes leave every DQ a residual offset from the common centre."""
    rng = random.Random(f"train-centre:{draw}:{cs}:{tap_ps}:{residual}")
    fields = {}
    if residual:
        fields["skew"] = [rng.randint(-12, 12) + rng.uniform(-0.5, 0.5) for _ in range(8)]
    return pm.Eye.strict(rng, tap_ps=tap_ps, edges=bench.edges, **fields)


def seed_tap(seed, channel):
    """Tap size the PHY model draws for a channel at ``seed`` with its own receive delay."""
    rng = random.Random(f"phy{channel}:{seed}")
    rng.randint(*pm.RX_DELAY_RANGE)
    return pm.TAP_NOMINAL_PS * (1.0 + rng.uniform(-pm.TAP_SPREAD, pm.TAP_SPREAD))


def bench_eye(bench, cs, seed):
    """The eye of ``cs`` in a drift run at ``seed``."""
    eye = pm.Eye.strict(random.Random(f"eye{cs}:{seed}"), tap_ps=seed_tap(seed, cs >> 1))
    eye.set_edges(bench.edges)
    return eye


def probe_reading(eye, early, code, deskew, ck_div, cycle, rng):
    """Reading of one ladder probe at ``code`` in taps, by the Probes formula, with every byte drawn from the
    eye's pass rate. A failing first byte (early side) or last byte (late side) takes a random byte from outside
    the probe, which matches half the time."""
    total = 0
    left_high = left_low = 0
    for bit in range(8):
        rung = deskew[bit] + 4 - bit
        if not 0 <= rung <= 31:
            left_high += bit >= 4
            left_low += bit < 4
            continue
        rate = eye.pass_rate(eye.position(bit, code, rung, ck_div, cycle), ck_div, bit)
        total += sum(rng.random() < rate for _ in range(PROBE_BYTES - 1))
        total += rng.random() < rate + NEIGHBOUR_MATCH * (1.0 - rate)
    if early:
        return (8 * code + 28 - total - 8 * left_high) / 8
    return (8 * code - 36 + total + 8 * left_low) / 8


def settled_edge(eye, early, edge, reference, deskew, ck_div, cycle, rng):
    """Mean edge estimate of one side's loop on a still eye, from the trained estimate on. Each probe takes the
    rounding of estimate plus reference as its code, and each reading moves the estimate by its error times the
    gain."""
    estimates = []
    for _ in range(SETTLE_STEPS):
        code = min(255, max(0, math.floor(edge + reference + 0.5)))
        reading = probe_reading(eye, early, code, deskew, ck_div, cycle, rng)
        edge += LOOP_GAIN * (reading - reference - edge)
        estimates.append(edge)
    tail = estimates[SETTLE_SKIP:]
    return sum(tail) / len(tail)


async def train_round(bench, eyes, results):
    """One training of every CS, each on its own eye. ``eyes`` maps a CS to (key, eye)."""
    for cs, (_, eye) in eyes.items():
        eye.temp_curve = eye_curve
        eye.set_temperature(bench.sensor.code)
        bench.env.device(cs).eye = eye
    await bench.train()
    for cs, (key, eye) in eyes.items():
        ck_div = bench.env.cs_cfg[cs].ck_div
        words = [await bench.read(rm.tset_addr(cs, ck_div, word)) for word in range(rm.TSET_WORDS)]
        stored = rm.tset_fields(words)
        strobe = await bench.strobe(cs)
        deskew = await bench.deskew(cs)
        offset, _ = await bench.estimate(cs)
        cycle = bench.env.phy[cs >> 1].cycle
        centre = bench.centre(cs, deskew)
        estimate = strobe + offset
        assert stored["strobe"] == strobe and stored["deskew"] == deskew and stored["ref_ok"], \
            f"CS{cs}: stored set {stored} does not hold the trained codes with references"

        # Probes on a still eye
        half = stored["width"] / 512
        kref_e, kref_l = stored["kref_e"] / 256, stored["kref_l"] / 256
        rng = random.Random(f"train-centre-loop:{key}")
        early = settled_edge(eye, True, estimate - half, kref_e, deskew, ck_div, cycle, rng)
        late = settled_edge(eye, False, estimate + half, kref_l, deskew, ck_div, cycle, rng)
        settled = (early + late) / 2
        results[key] = (estimate - centre, settled - centre, settled - estimate)
        bench.log.info("%s: strobe %d, offset %+.3f, deskew %s, eye centre %.3f, estimate %+.3f taps from it, "
                       "references %+.3f and %+.3f keep the probes at %+.3f (%+.3f from the estimate)",
                       key, strobe, offset, deskew, centre, estimate - centre, kref_e, kref_l,
                       settled - centre, settled - estimate)


def worst_of(results, part):
    key = max(results, key=lambda name: abs(results[name][part]))
    return key, results[key][part]


@cocotb.test()
async def drift_trained_centre(dut):
    """Training measures the common window's centre to within a quarter tap, and its references keep the probes
    there. The first figure is the live strobe plus TRK_EST.OFFSET against the model's eye centre with the trained
    deskew codes. The second is the mean centre at which the probes of both sides keep the estimate on a still
    eye, from a loop model with the model's pass rates, the stored width and references and the probe rules.
    Eight eye draws run at each of 28, 40 and 52 ps, eight more with residual skews at 40 ps, and the strict eyes
    the drift bench gives each CS at seeds 1 to 8. Every training gives each of the four CS a new eye."""
    bench = DriftBench(dut, (0, 1, 2, 3))
    for channel, phy in enumerate(bench.env.phy):
        assert abs(seed_tap(bench.seed, channel) - phy.devices[0].eye.tap_ps) < 1e-9, \
            f"channel {channel}: the tap size drawn here differs from the PHY model's at seed {bench.seed}"
    rounds = (len(TAPS) + 1) * len(DRAWS) // len(bench.css) + len(BENCH_SEEDS)
    await bench.start(watchdog=rounds * 2 * TRAIN_CYCLES + 40_000)
    await bench.set_tracking(en=0)

    results = {}
    draws = list(DRAWS)
    cases = [(tap, False) for tap in TAPS] + [(RESIDUAL_TAP, True)]
    for tap_ps, residual in cases:
        for first in range(0, len(draws), len(bench.css)):
            eyes = {}
            for cs, draw in zip(bench.css, draws[first:first + len(bench.css)]):
                key = f"{tap_ps:g} ps draw {draw}{' with residuals' if residual else ''} CS{cs}"
                eyes[cs] = (key, draw_eye(bench, cs, draw, tap_ps, residual))
            await train_round(bench, eyes, results)
    for seed in BENCH_SEEDS:
        await train_round(bench, {cs: (f"drift seed {seed} CS{cs}", bench_eye(bench, cs, seed)) for cs in bench.css},
                          results)

    misses = [key for key, errors in results.items() if max(abs(errors[0]), abs(errors[1])) > CENTRE_LIMIT]
    trained, trained_error = worst_of(results, 0)
    settled, settled_error = worst_of(results, 1)
    reference, reference_error = worst_of(results, 2)
    over_budget = sum(abs(errors[2]) > REFERENCE_BUDGET for errors in results.values())
    bench.log.info("DRIFT FIGURES: worst %+.3f taps (%s), probes at worst %+.3f taps (%s), %d of %d trainings "
                   "past %.2f taps, references worst %+.3f taps from the estimate (%s) and %d past %.2f, %s edges",
                   trained_error, trained, settled_error, settled, len(misses), len(results), CENTRE_LIMIT,
                   reference_error, reference, over_budget, REFERENCE_BUDGET, bench.edges)
    checks = Checks()
    checks.expect(not misses, "centre", lambda: f"{len(misses)} of {len(results)} trainings more than {CENTRE_LIMIT} "
                  f"tap from the eye centre in the estimate or where the references keep the probes: "
                  f"{', '.join(misses)}")
    checks.run("models", bench.env.check_models)
    checks.finish()
