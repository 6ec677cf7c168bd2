import cocotb

from drift_bench import (PROBE_SHARE_MAX, STROBE_LIMIT, TRAIN_CYCLES, DriftBench, DriftTraffic, random_steps,
                         with_steps)
from env import regmap as rm

LEARN = 40_000  # traffic before the first switch, so that the rate is known
STRETCH = 30_000  # traffic from each switch on, so that the whole run spans the drift target's 100,000 cycles
FIRST_BURSTS = 20  # read and write bursts per CS reported right after a load


def switch_to(bench, ratio, loads):
    """Stored sets without references at ``ratio`` with the model's centre codes, then a commit of CK_DIV =
    ``ratio`` for every CS, all while the traffic runs."""
    env = bench.env

    async def switch(start, end):
        marks = bench.burst_marks()
        loaded = {}
        rates = {}
        for cs in bench.css:
            drift = rm.trk_drift(await env.read_reg("TRK_OFFSET", cs))
            rates[cs] = rm.trk_rate(await env.read_reg("TRK_LOOP", cs))
            strobe, deskew = await bench.write_set(cs, ratio, drift)
            loaded[cs] = (strobe, deskew)
        for cs in bench.css:
            env.cs_cfg[cs].ck_div = ratio
            await env.write_reg("CS_CFG", env.cs_cfg[cs].cfg_word(), cs)
        asked = bench.cycle
        await env.commit(sum(1 << cs for cs in bench.css))
        bench.log.info("cycle %d: switch to CK_DIV %d asked, the commit ended at cycle %d", asked, ratio,
                       bench.cycle)
        for cs in bench.css:
            strobe, deskew = loaded[cs]
            _, ended = bench.measurement(cs, marks[cs >> 1], ratio, deskew)
            await bench.check_loaded(cs)
            live = await bench.strobe(cs)
            rate = rm.trk_rate(await env.read_reg("TRK_LOOP", cs))
            bench.log.info("CS%d: set strobe %d, live strobe %d after the measurement, model centre %.2f at its "
                           "end, rate %d before the switch and %d after", cs, strobe, live,
                           env.device(cs).eye.centre_strobe(deskew, ratio, ended), rates[cs], rate)
            loads.append((cs, ratio, ended))

    return with_steps(bench, switch, steps=random_steps)


def first_bursts(bench, cs, ratio, after):
    """Strobe distances from the eye centre of the first read and write bursts of ``cs`` at ``ratio`` that
    started after cycle ``after``. They are taken as the PHY found them when each burst ended, because the eye
    follows the sensor code as it is now and cannot place a past burst afterwards."""
    distances = []
    for burst in bench.env.phy[cs >> 1].bursts:
        if burst["cs"] == cs and burst["kind"] in ("read", "write") and burst["ck_div"] == ratio \
                and burst["start"] > after:
            assert burst["strobe_distance"] is not None, f"CS{cs}: burst at cycle {burst['start']} not measured"
            distances.append((burst["start"], burst["strobe_distance"]))
            if len(distances) == FIRST_BURSTS:
                break
    return distances


@cocotb.test()
async def drift_set_noref(dut):
    """Trained at clk/2 and tracking under unseen drift and sensor steps, both CS switch to clk/4 and back while
    traffic runs, each time onto a stored set with the model's centre codes and REF_OK = 0. Each load measures
    the window at the loaded codes before the CS takes traffic (TR-21), so every burst from the first one is
    within 2 taps of the eye centre and compares. The measurement's reads are not probes, and the probes stay
    under 2% of channel time over the run."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + LEARN + 2 * STRETCH + 80_000)
    await bench.set_firmware_tracking()
    await bench.track()
    await bench.load_predictor()
    traffic = DriftTraffic(bench, bench.css)
    figures = await bench.run_window(traffic, random_steps(bench), drift=True, cycles=LEARN)
    bench.check(figures, traffic, await bench.allowance_share(LEARN, (0,)), strobe=False)

    first = figures["start"]
    loads = []
    for ratio in (1, 0):
        figures = await bench.run_window(traffic, switch_to(bench, ratio, loads), drift=False, cycles=STRETCH)
        bench.check(figures, traffic, await bench.allowance_share(STRETCH, (0, 1)))
    last = figures["end"]
    for ch in bench.channels():
        share = bench.probe_time(ch, first, last) / (last - first)
        bench.log.info("channel %d: probes took %.2f%% of channel time over the %d cycles of the run", ch,
                       100 * share, last - first)
        assert share <= PROBE_SHARE_MAX, f"channel {ch}: probes took {100 * share:.2f}% of the run's channel time"

    assert len(loads) == 2 * len(bench.css), f"{len(loads)} loads seen, {2 * len(bench.css)} expected"
    for cs, ratio, ended in loads:
        distances = first_bursts(bench, cs, ratio, ended)
        worst = max((d for _, d in distances), key=abs, default=0.0)
        bench.log.info("CS%d at CK_DIV %d: first %d bursts after the measurement from cycle %s, worst %+.2f taps",
                       cs, ratio, len(distances), distances[0][0] if distances else None, worst)
        assert distances, f"CS{cs}: no read or write at CK_DIV {ratio} after the load"
        assert abs(worst) <= STROBE_LIMIT, \
            f"CS{cs}: a burst right after the load at CK_DIV {ratio} {worst:+.2f} taps from the eye centre"
