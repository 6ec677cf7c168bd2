import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench

TAPS = (28.0, 40.0, 52.0)
# Half a tap for edges found at the midpoint between passing and failing codes, and half a tap for
# rounding the centre to a whole strobe code
CENTRE_LIMIT = 1.0


@cocotb.test()
async def drift_trained_centre(dut):
    """Training with noisy edges on four devices at three tap sizes puts the strobe on the eye centre of its
    deskew codes (TR-2)."""
    bench = DriftBench(dut, (0, 1, 2, 3))
    await bench.start(watchdog=len(TAPS) * 2 * TRAIN_CYCLES + 40_000)
    await bench.set_tracking(en=0)
    distances = {}
    for tap in TAPS:
        for phy in bench.env.phy:
            phy.set_tap(tap)
        await bench.train()
        for cs in bench.css:
            strobe = await bench.strobe(cs)
            deskew = await bench.deskew(cs)
            distances[tap, cs] = strobe - bench.centre(cs, deskew)
            bench.log.info("%g ps CS%d: strobe %d, deskew %s, %+.2f taps from the eye centre", tap, cs, strobe,
                           deskew, distances[tap, cs])
    worst = max(distances, key=lambda key: abs(distances[key]))
    bench.log.info("worst %+.2f taps (%g ps, CS%d)", distances[worst], *worst)
    assert abs(distances[worst]) <= CENTRE_LIMIT, \
        f"CS{worst[1]} at {worst[0]:g} ps trained {distances[worst]:+.2f} taps from the eye centre"
    bench.env.check_models()
