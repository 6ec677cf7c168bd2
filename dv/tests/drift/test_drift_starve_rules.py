import cocotb
from cocotb.triggers import ClockCycles

from drift_bench import TRAIN_CYCLES, DriftBench, DriftTraffic
from env import regmap as rm

PERIOD = 1000
ACQ_SHIFT = 1
ACQ_LEN = 14  # the rate window, which with SETTLE 0 is the whole acquisition
SHORT = 64  # cycles
ACQ_STARVE_MAX = 4095
STARVE_MAX = 65535
SHARE = 255  # largest allowance, so that the probe period rather than the allowance sets most takes
TRACKING_SPAN = 40_000  # polled cycles outside the acquisition, under STARVE_MAX
SHORT_SPAN = 30_000
POLL = 200
ACQ_LIMIT = 30_000  # polling for the end of an acquisition
BUSY_MIN = 0.8
SHARE_ONE = 4096
# A probe that starved just before the acquisition ended may still wait for the allowance, up to its bound of
# 79 cycles at SHARE 255, so the polls this long after a change of TRK_EST.ACQ are left out
GUARD = 1_500


async def poll(bench, cs, samples, span):
    """Poll TRK_EST.ACQ, TRK_PROBES and TRK_STARVED into ``samples`` until ``span`` cycles after the first poll
    that shows the acquisition over."""
    env = bench.env
    start = bench.cycle
    ended = None
    while ended is None or bench.cycle < ended + span:
        acquiring = (await env.read_reg("TRK_EST", cs)) >> rm.EST_ACQ & 1
        samples.append((bench.cycle, acquiring, await env.read_reg("TRK_PROBES", cs),
                        await env.read_reg("TRK_STARVED", cs)))
        if ended is None and not acquiring:
            assert any(was for _, was, _, _ in samples), f"CS{cs}: not acquiring at the first poll"
            ended = bench.cycle
        assert ended is not None or bench.cycle - start < ACQ_LIMIT, f"CS{cs}: acquisition not over after {ACQ_LIMIT}"
        await ClockCycles(bench.dut.clk, POLL)


def split(samples):
    """Probes, starved probes and cycles between polls that both show the CS acquiring, and both not, from
    GUARD cycles after the last change of TRK_EST.ACQ on, and the polls that saw a starved probe outside an
    acquisition."""
    out = {1: [0, 0, 0], 0: [0, 0, 0]}
    changed = samples[0][0] - GUARD
    seen = []
    for (first, was, probes, starved), (last, now, probes_after, starved_after) in zip(samples, samples[1:]):
        if was != now:
            changed = last
        elif first - changed >= GUARD:
            part = out[was]
            part[0] += (probes_after - probes) & 0xFFFF_FFFF
            part[1] += (starved_after - starved) & 0xFFFF_FFFF
            part[2] += last - first
            if not was and starved_after != starved:
                seen.append(last)
    parts = {("acquiring" if key else "tracking"): dict(probes=p, starved=s, cycles=c)
             for key, (p, s, c) in out.items()}
    return parts, seen, changed


def busy_share(bench, first, last):
    bursts = [b for b in bench.env.phy[0].bursts if first <= b["start"] < last]
    return sum(b["low_cycles"] for b in bursts) / max(1, last - first)


async def limits(bench, cs, acq_starve, starve):
    await bench.set_tracking(css=[cs], period=PERIOD, starve=starve, acq_shift=ACQ_SHIFT)
    await bench.env.write_reg("TRK_LIMIT", rm.trk_limit(acq_starve, 3), cs)
    await bench.env.write_reg("TRK_ACQ", rm.trk_acq(length=ACQ_LEN, pos_shift=0, thresh=12, run=0, settle=0), cs)


@cocotb.test()
async def drift_starve_rules(dut):
    """Under traffic that leaves few idle slots, the starvation time is TRK_LIMIT.ACQ_STARVE while the CS
    acquires and TRK_STARVE.STARVE otherwise, and TRK_STARVED counts the probes that took a burst boundary.
    With ACQ_STARVE 64 and STARVE 65535 the acquisition after a training starves probes, and the 40,000
    cycles after it starve none. With ACQ_STARVE 4095 and STARVE 64 the next acquisition starves at most one
    probe per 4,095 cycles, and the cycles after it starve more than that. RUN 0 keeps a persistent error from
    starting other acquisitions."""
    cs = 0
    bench = DriftBench(dut, (cs,))
    await bench.start(watchdog=3 * TRAIN_CYCLES + 3 * ACQ_LIMIT + TRACKING_SPAN + SHORT_SPAN + 40_000)
    await limits(bench, cs, SHORT, STARVE_MAX)
    await bench.env.write_reg("TRK_ALLOW", rm.trk_allow(SHARE), 0)
    await bench.track()

    # ACQ_STARVE 64, STARVE 65535
    traffic = DriftTraffic(bench, [cs], gap=(1, 2), in_flight=16, xip_share=0.3, write_share=0.3, lengths=(128, 256))
    runner = cocotb.start_soon(traffic.run(bench.cycle + 10 * TRAIN_CYCLES))
    first = []
    await poll(bench, cs, first, TRACKING_SPAN)

    # ACQ_STARVE 4095, STARVE 64, FROM A SECOND TRAINING
    await limits(bench, cs, ACQ_STARVE_MAX, SHORT)
    await bench.train()
    second = []
    await poll(bench, cs, second, SHORT_SPAN)
    runner.cancel()
    await traffic.drain()

    failures = []
    for name, samples, acq_starve, starve in (("first", first, SHORT, STARVE_MAX),
                                              ("second", second, ACQ_STARVE_MAX, SHORT)):
        parts, seen, changed = split(samples)
        busy = busy_share(bench, samples[0][0], samples[-1][0])
        bench.log.info("%s run, ACQ_STARVE %d and STARVE %d, channel %.1f%% busy, acquisition over by cycle %d: "
                       "%s, starved probes outside it seen at cycles %s", name, acq_starve, starve, 100 * busy,
                       changed, parts, seen)
        assert busy >= BUSY_MIN, f"{name} run: channel busy {100 * busy:.1f}%, the traffic left idle slots"
        for part in parts.values():
            if part["starved"] > part["probes"]:
                failures.append(f"{name} run: {part['starved']} starved probes of {part['probes']} probes")
        acquiring, tracking = parts["acquiring"], parts["tracking"]
        if acq_starve == SHORT:
            if acquiring["starved"] < 3:
                failures.append(f"first run: {acquiring['starved']} starved probes in {acquiring['cycles']} "
                                f"cycles of acquisition under ACQ_STARVE {SHORT}")
            if tracking["starved"]:
                failures.append(f"first run: {tracking['starved']} starved probes in {tracking['cycles']} cycles "
                                f"outside the acquisition, under STARVE {STARVE_MAX}")
        else:
            bound = acquiring["cycles"] // ACQ_STARVE_MAX + 2
            if acquiring["starved"] > bound:
                failures.append(f"second run: {acquiring['starved']} starved probes in {acquiring['cycles']} cycles "
                                f"of acquisition, at most {bound} under ACQ_STARVE {ACQ_STARVE_MAX}")
            floor = tracking["cycles"] // ACQ_STARVE_MAX + 2
            if tracking["starved"] <= floor:
                failures.append(f"second run: {tracking['starved']} starved probes in {tracking['cycles']} cycles "
                                f"outside the acquisition under STARVE {SHORT}, no more than ACQ_STARVE "
                                f"{ACQ_STARVE_MAX} would allow ({floor})")
    assert not failures, "; ".join(failures)
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)


ALLOW_SHARE = 16  # a probe's bound of 79 cycles takes about 20,000 cycles to gather
ALLOW_SPAN = 70_000
WAIT_STARVE = 1_000  # longer than any burst of the light traffic, so an idle slot always comes first


@cocotb.test()
async def drift_allowance_wait_not_starved(dut):
    """Light traffic leaves an idle slot within every starvation time of 1,000 cycles, inside and outside an
    acquisition, but SHARE 16 makes each picked probe wait about 20,000 cycles for the allowance. That wait is
    not starvation, so TRK_STARVED stays 0 while TRK_PROBES counts the probes that ran."""
    cs = 0
    bench = DriftBench(dut, (cs,))
    await bench.start(watchdog=TRAIN_CYCLES + ALLOW_SPAN + 40_000)
    await limits(bench, cs, WAIT_STARVE, WAIT_STARVE)
    await bench.env.write_reg("TRK_ALLOW", rm.trk_allow(ALLOW_SHARE), 0)
    await bench.track()

    traffic = DriftTraffic(bench, [cs], gap=(300, 600), in_flight=1, xip_share=0.3, write_share=0.3,
                           lengths=(8, 16, 32, 64))
    before = await bench.counters()
    start = bench.cycle
    await traffic.run(start + ALLOW_SPAN)
    await traffic.drain()
    after = await bench.counters()
    probes = (after[cs]["probes"] - before[cs]["probes"]) & 0xFFFF_FFFF
    starved = (after[cs]["starved"] - before[cs]["starved"]) & 0xFFFF_FFFF
    paid = ALLOW_SPAN * ALLOW_SHARE // SHARE_ONE
    bench.log.info("%d probes and %d starved probes in %d cycles, %d cycles of allowance gathered", probes,
                   starved, bench.cycle - start, paid)
    assert probes >= 2, f"CS{cs}: {probes} probes in {ALLOW_SPAN} cycles, so no wait for the allowance was seen"
    assert starved == 0, f"CS{cs}: {starved} of {probes} probes counted as starved, although idle slots came " \
        f"within {WAIT_STARVE} cycles and only the allowance held them"
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
