import cocotb
from cocotb.triggers import ClockCycles

from drift_bench import (ACQ_STARVE_MASK, TRAIN_CYCLES, WINDOW, DriftBench, DriftTraffic, limit_address,
                         random_steps, with_steps)
from env import regmap as rm

SATURATED = 40_000  # longest stretch of saturating traffic, ended early once every first acquisition has ended
SHARE_ONE = 4096
TAKE = 5  # cycles from the take of a probe to its CS# fall, plus max(HMIN, 1) of the CS that ended the last burst


def saturate_first_acquisition(bench, traffic):
    """Traffic that leaves hardly an idle slot from the start of the window until every CS has ended its first
    acquisition. At least half the readings under it must take a burst boundary."""
    normal = (traffic.gap, traffic.in_flight_max, traffic.lengths, traffic.xip_share)

    async def saturate(start, end):
        traffic.gap, traffic.in_flight_max, traffic.lengths, traffic.xip_share = (1, 1), 32, (256,), 0.1
        while bench.cycle < start + SATURATED:
            await ClockCycles(bench.dut.clk, 500)
            ended = [cs for cs in bench.css if any(not acquiring for _, acquiring, _ in bench.acq_log.get(cs, []))]
            if len(ended) == len(bench.css):
                break
        traffic.gap, traffic.in_flight_max, traffic.lengths, traffic.xip_share = normal
        bench.saturated = (start, bench.cycle)
        bench.log.info("saturating traffic from cycle %d to %d", start, bench.cycle)

    return with_steps(bench, saturate, steps=random_steps)


def first_acquisition(bench, cs):
    """Last poll that showed ``cs`` in the acquisition running at the start of the window."""
    last = None
    for cycle, acquiring, _ in bench.acq_log[cs]:
        if not acquiring:
            break
        last = cycle
    return last


@cocotb.test()
async def drift_acq_busy(dut):
    """The first acquisition after training runs under traffic that leaves no idle slot. A due acquisition probe
    takes a burst boundary after ACQ_STARVE cycles (TR-17), so no two readings of a CS lie further apart than
    ACQ_STARVE plus the allowance's pace, and the drift target holds."""
    bench = DriftBench(dut, (0, 2))
    cycles = WINDOW // 2
    await bench.start(watchdog=TRAIN_CYCLES + cycles + 60_000)
    await bench.set_firmware_tracking()
    limit = {cs: await bench.read(limit_address(cs)) for cs in bench.css}
    share = {ch: await bench.env.read_reg("TRK_ALLOW", ch) >> rm.ALLOW_SHARE_LSB & 0xFF for ch in bench.channels()}
    acq_shift = {cs: await bench.env.read_reg("TRK_STARVE", cs) >> rm.TRK_ACQ_SHIFT_LSB & 0xF for cs in bench.css}
    period = {cs: await bench.env.read_reg("TRK_CFG", cs) >> rm.TRK_PERIOD_LSB & 0xFFFF for cs in bench.css}
    await bench.track()
    tracked = bench.cycle
    await bench.load_predictor()
    traffic = DriftTraffic(bench, bench.css)
    figures = await bench.run_window(traffic, saturate_first_acquisition(bench, traffic), cycles=cycles)
    first, last = bench.saturated

    failures = []
    for cs in bench.css:
        ch = cs >> 1
        phy = bench.env.phy[ch]
        starve = limit[cs] & ACQ_STARVE_MASK
        acq_period = max(1, period[cs] >> acq_shift[cs])
        ended = first_acquisition(bench, cs)
        assert ended is not None, f"CS{cs}: not acquiring at the start of the window"
        assert ended < last, f"CS{cs}: the first acquisition had not ended after {last - first} cycles"

        bursts = [b for b in phy.bursts if tracked <= b["start"] <= ended]
        busy = sum(b["low_cycles"] for b in bursts if first <= b["start"]) / max(1, ended - first)
        longest = max((b["low_cycles"] + max(b["hmin"], 1) for b in bursts if b["kind"] in ("read", "write")),
                      default=0)
        probes = [(index, b) for index, b in enumerate(phy.bursts)
                  if b["cs"] == cs and bench.is_probe(ch, b) and tracked <= b["start"] <= ended]
        starved = bench.boundary_probes(cs)
        saturated = sum(1 for _, b in probes if b["start"] >= first)
        bench.log.info("CS%d: first acquisition polled until cycle %d, channel %.1f%% busy with CS# low under the "
                       "saturating traffic, %d readings (%d of them under it), longest traffic burst %d cycles, "
                       "ACQ_STARVE %d, SHARE %d, boundary probes %s", cs, ended, 100 * busy, len(probes), saturated,
                       longest, starve, share[ch], starved)
        assert len(probes) >= 2, f"CS{cs}: {len(probes)} readings in the first acquisition"
        assert 2 * starved["acquiring"] >= saturated, \
            f"CS{cs}: only {starved['acquiring']} of {saturated} readings under the traffic took a burst boundary, " \
            "so idle slots were left"

        gaps = []
        widest_hold = max((max(b["hmin"], 1) for b in bursts), default=1)
        for (index, probe), (next_index, following) in zip(probes, probes[1:] + [(None, None)]):
            after = phy.bursts[index + 1]["start"] if index + 1 < len(phy.bursts) else None
            charged = phy.channel_time(probe, after)
            pace = charged * SHARE_ONE / share[ch]
            hold = max(phy.bursts[next_index - 1]["hmin"], 1) if following else widest_hold
            bound = starve + max(pace, acq_period) + longest + TAKE + hold
            gap = (following["start"] if following else ended) - probe["start"]
            gaps.append((probe["start"], gap, round(bound)))
            if gap > bound:
                failures.append(f"CS{cs}: {'no reading' if following is None else 'next reading'} {gap} cycles "
                                f"after the one at cycle {probe['start']}, bound {bound:.0f} (ACQ_STARVE {starve}, "
                                f"pace {pace:.0f} for {charged} cycles charged, longest burst {longest})")
        widest = max(gaps, key=lambda item: item[1] - item[2])
        bench.log.info("CS%d: gaps between readings %s, widest against its bound %d of %d cycles", cs,
                       [gap for _, gap, _ in gaps], widest[1], widest[2])
    assert not failures, f"{len(failures)} readings too far apart, first: {failures[0]}"
    bench.check(figures, traffic)
