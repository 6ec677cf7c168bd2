import random

import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from env.els_env import test_seed
from pwr_bench import ALL_HYBRID, MODE_DPD, REGIONS, PwrBench, keep_busy

SCENARIOS = 24
KINDS = ("due", "acquire", "starve")
PROBE_PERIODS = 4  # an 8-byte ladder probe
ALL_CS = 0xF
PERIOD = rm.TRK_PERIOD_RESET
STARVE = 256
SPREAD = 200  # pwr_req lands this many cycles either side of a due time
NEAR = 12  # or, in half the scenarios, this many
WAIT_LIMIT = 20_000
# A probe's CS# falls at most 6 + max(HMIN, 1) cycles after the first rising edge of clk that
# sees pwr_req high, with HMIN of the CS that ended the burst before the probe
PROBE_SLACK = 6


def probes(bench, cs, after):
    return [b for b in bench.bursts(cs, "pattern", after) if b["data_periods"] == PROBE_PERIODS]


async def next_probe(bench, cs, after, limit=WAIT_LIMIT):
    """Start cycle of the first probe of ``cs`` that starts after ``after``, or None."""
    for _ in range(0, limit, 16):
        found = [b["start"] for b in probes(bench, cs, after) if b["start"] > after]
        if found:
            return min(found)
        await ClockCycles(bench.dut.clk, 16)
    return None


async def until(bench, cycle):
    now = bench.watch.cycle()
    if cycle > now:
        await ClockCycles(bench.dut.clk, cycle - now)


def offset(rng):
    spread = NEAR if rng.random() < 0.5 else SPREAD
    return rng.randint(-spread, spread)


async def aim(bench, rng, kind, cs):
    """Bring the bench to the situation of ``kind`` and return the cycle to raise pwr_req at."""
    now = bench.watch.cycle()
    if kind == "acquire":
        await bench.train(1 << cs, pause_monitor=False)
        now = bench.watch.cycle()
        first = await next_probe(bench, cs, now)
        second = await next_probe(bench, cs, first) if first is not None else None
        if second is None:
            bench.log.info("pwr_probe: CS%d took fewer than two probes after its training", cs)
            return now + rng.randrange(2 * SPREAD)
        return second + (second - first) + offset(rng)
    last = await next_probe(bench, cs, now)
    if last is None:
        bench.log.info("pwr_probe: no probe of CS%d within %d cycles", cs, WAIT_LIMIT)
        return bench.watch.cycle() + rng.randrange(2 * SPREAD)
    if kind == "starve":
        # A due probe of a busy channel waits STARVE cycles for an idle slot and then takes the
        # next burst boundary, so aim at the due time or at the end of that wait
        return last + PERIOD + rng.choice((0, STARVE)) + offset(rng)
    return last + PERIOD + offset(rng)


async def scenario(bench, seed, index):
    rng = random.Random(f"pwr-probe:{seed}:{index}")
    kind = KINDS[index % len(KINDS)]
    cs = rng.choice(sorted(REGIONS))
    env = bench.env
    stop = []
    traffic = None
    starved = [await env.read_reg("TRK_STARVED", c) for c in REGIONS]
    if kind == "starve":
        traffic = cocotb.start_soon(keep_busy(bench, rng.randrange(1 << 16), stop, in_flight=12))
        await ClockCycles(bench.dut.clk, 200)
    target = await aim(bench, rng, kind, cs)
    await until(bench, target)
    await bench.set_modes(rng.choice((ALL_HYBRID, MODE_DPD)))
    mark = bench.watch.cycle()
    bench.request(1)
    stop.append(True)
    acquiring = rm.trk_est_fields(await env.read_reg("TRK_EST", cs))["acq"]
    acked = await bench.wait_ack(1)
    # The watch samples at a rising edge, and the PHY numbers the cycle after it one higher
    rose = bench.watch.first("req_rise", after=mark) + 1

    # PATTERN READS AFTER THE RISE
    entries = [b["start"] for c in REGIONS for b in bench.sleep_entries(c, rose)]
    assert entries, f"scenario {index}: no entry op between pwr_req rising at {rose} and pwr_ack at {acked}"
    entry = min(entries)
    late = []
    for c in REGIONS:
        for burst in bench.bursts(c, "pattern", rose):
            if burst["start"] >= rose:
                late.append((c, burst["start"] - rose, burst["data_periods"], bench.hold_before(burst)))
    after_entry = [(c, delay) for c, delay, _, _ in late if rose + delay >= entry]
    bench.log.info("pwr_probe: scenario %d (%s, CS%d, seed %d): entry %d cycles and pwr_ack %d cycles after "
                   "pwr_req, pattern reads started after it at %s", index, kind, cs, seed, entry - rose,
                   acked - rose, [(c, delay) for c, delay, _, _ in late])
    assert not after_entry, \
        f"scenario {index} ({kind}): pattern reads of {after_entry} (CS, cycles after pwr_req) started after the " \
        f"entry sequence began {entry - rose} cycles after pwr_req"
    slow = [(c, delay) for c, delay, periods, hold in late
            if periods == PROBE_PERIODS and delay > PROBE_SLACK + hold]
    assert not slow, f"scenario {index} ({kind}): probes of {slow} (CS, cycles after pwr_req) started later " \
                     f"than {PROBE_SLACK} + max(HMIN, 1) cycles after pwr_req, HMIN of the CS that ended the " \
                     f"burst before"

    # WAKE
    await ClockCycles(bench.dut.clk, rng.randrange(200, 2000))
    await bench.leave(limit=120_000)
    if traffic is not None:
        await traffic
    await bench.check_wake_clean(ALL_CS)
    bench.check(f"scenario {index} ({kind})")
    after = [await env.read_reg("TRK_STARVED", c) for c in REGIONS]
    starved = sum((count - before) & 0xFFFF_FFFF for count, before in zip(after, starved))
    delay = max((delay for _, delay, periods, _ in late if periods == PROBE_PERIODS), default=None)
    return dict(kind=kind, delay=delay, acquiring=acquiring, starved=starved)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def probes_after_pwr_req(dut):
    """pwr_req rises around probe due times, in acquisitions and in starvation, over many scenarios."""
    seed = int(cocotb.plusargs.get("PROBE_SEED", test_seed()))
    bench = PwrBench(dut, seed=seed)
    await bench.start(watchdog=12_000_000)
    env = bench.env
    for cs in REGIONS:
        await env.write_reg("TRK_CFG", rm.trk_cfg(period=PERIOD), cs)
    outcomes = []
    for index in range(SCENARIOS):
        outcomes.append(await scenario(bench, seed, index))
    seen = [outcome["delay"] for outcome in outcomes if outcome["delay"] is not None]
    acquiring = sum(outcome["acquiring"] for outcome in outcomes if outcome["kind"] == "acquire")
    starved = sum(outcome["starved"] for outcome in outcomes if outcome["kind"] == "starve")
    bench.log.info("pwr_probe: %d scenarios, a probe started after pwr_req in %d, latest %s cycles after it; "
                   "%d of the acquisition scenarios acquiring at the rise, %d probes starved in the starvation "
                   "scenarios", SCENARIOS, len(seen), max(seen) if seen else None, acquiring, starved)
    assert acquiring, "no acquisition scenario raised pwr_req while its CS was acquiring"
    assert starved, "no probe starved in the starvation scenarios"
    await bench.finish()
