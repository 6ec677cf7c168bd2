import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from env import regmap as rm
from env.els_env import test_seed
from pwr.pwr_bench import ALL_HYBRID, REGIONS, PwrBench
from test_cs_high_time import high_time_misses
from traffic.bench import RandomTraffic

# CS SETTINGS
# Each channel pairs a clk/4 CS with HMIN 15 and a clk/2 CS with HMIN 4, in the other order on channel 1
SLOW = dict(ck_div=1, hmin=15)
FAST = dict(ck_div=0, hmin=4)
SETTINGS = {0: SLOW, 1: FAST, 2: FAST, 3: SLOW}
LONG_HOLD = (0, 3)  # CS with HMIN 15, by channel
WAKE_TIME = 300
RX_DELAY = 4  # takes a probe soon enough after a write for requests 3 to 9 cycles after the rise to find it
DEVICE_WAKE = 200

# TRACKER
# The clk/2 CS probe often and the clk/4 CS now and then. A due probe takes a burst boundary after 4
# cycles, and the largest share lets one run every 800 cycles or so.
FAST_PERIOD = 200
SLOW_PERIOD = 1500
STARVE = 4
SHARE = 255
PROBE_PERIODS = 4

# SLEEP ROUNDS
OFFSETS = range(1, 11)  # cycles from a CS# rise to the first edge that sees pwr_req high
PROBE_SLACK = 6  # a probe falls within 6 + max(HMIN, 1) cycles of that edge
ATTEMPTS = 40
STREAM_AHEAD = 1
STREAM_LENGTHS = (16, 32, 64)
SLEEP = 100


def probe_bound(cfg):
    """Bound B of a tracker probe of the CS, in cycles."""
    period = 2 * (1 + cfg.ck_div)
    return min(cfg.cs_max, (2 * cfg.lat + 10) * period + 1) + 36 - period


def probes(bursts):
    return [burst for burst in bursts if burst["kind"] == "pattern" and burst["data_periods"] == PROBE_PERIODS]


def burst_before(bursts, burst):
    """The last burst of the channel that ended before ``burst`` started."""
    ended = [other for other in bursts if other["end"] <= burst["start"]]
    return max(ended, key=lambda other: other["end"]) if ended else None


async def settled_probe_counts(bench):
    """TRK_PROBES of every CS with probing stopped. PERIOD 0 ends tracking, which withdraws a picked probe, so
    nothing runs between the PHY's count and the register's."""
    env = bench.env
    for cs in REGIONS:
        await env.write_reg("TRK_CFG", rm.trk_cfg(period=0), cs)
    await ClockCycles(bench.dut.clk, 200)
    return {cs: await env.read_reg("TRK_PROBES", cs) for cs in REGIONS}


async def busy(bench, stop):
    traffic = RandomTraffic(bench, bench.seed, window=0x2000, max_bytes=64)
    while not stop:
        await traffic.run(40, in_flight=3)


async def write_stream(bench, cs, stop):
    """Writes to ``cs`` alone until ``stop`` holds an item. A posted write is answered long before it reaches
    the device, so a write is issued only once all but ``STREAM_AHEAD`` of the earlier ones have run at the
    PHY, which keeps the queue and the entry's drain short."""
    phy = bench.env.phy[cs >> 1]
    first = len(phy.bursts)
    issued = 0
    while not stop:
        ran = sum(1 for burst in phy.bursts[first:] if burst["cs"] == cs and burst["kind"] == "write")
        if ran < issued - STREAM_AHEAD:
            await ClockCycles(bench.dut.clk, 8)
            continue
        length = bench.rng.choice(STREAM_LENGTHS)
        address = REGIONS[cs] + bench.rng.randrange(0, 0x2000 - length, 8)
        bench.write(address, bench.data(length), awid=bench.rng.randrange(8))
        issued += 1


async def cs_rise(dut, channel, limit=5000):
    """Local CS whose CS# rises next on the channel, seen at the falling edge of the PHY cycle of the rise, and
    whether its burst drove RWDS, as only a write does."""
    cs_n = getattr(dut, f"phy{channel}_cs_n")
    rwds_oe = getattr(dut, f"phy{channel}_rwds_oe")
    before = int(cs_n.value)
    wrote = False
    for _ in range(limit):
        await FallingEdge(dut.clk)
        now = int(cs_n.value)
        rose = now & ~before & 3
        before = now
        if rose:
            return (0 if rose & 1 else 1), wrote
        wrote = (wrote or rwds_oe.value == 1) if now != 3 else False
    raise AssertionError(f"no CS# rise on channel {channel} within {limit} cycles")


async def allowance_crossing(bench, channel, need):
    """Wait until the allowance of ``channel`` reaches ``need`` from below. A full allowance may be held by no
    picked probe, so only a rise after a charge counts."""
    env = bench.env
    while rm.trk_allow_level(await env.read_reg("TRK_ALLOW", channel)) >= need:
        await ClockCycles(bench.dut.clk, 16)
    while True:
        level = rm.trk_allow_level(await env.read_reg("TRK_ALLOW", channel))
        if level >= need:
            return
        await ClockCycles(bench.dut.clk, max(1, (need - level) * 4096 // SHARE - 24))


async def aim(bench, channel, offset):
    """Raise pwr_req ``offset`` cycles after a write burst of the channel's HMIN-15 CS that ends just after the
    allowance has come to cover a probe of the other CS, which is then taken at this burst boundary. Returns
    the watch cycle of the request."""
    env = bench.env
    dut = bench.dut
    long_hold = LONG_HOLD[channel]
    need = probe_bound(env.cs_cfg[long_hold ^ 1])
    stop = []
    cocotb.start_soon(write_stream(bench, long_hold, stop))
    for _ in range(ATTEMPTS):
        await allowance_crossing(bench, channel, need)
        local, wrote = await cs_rise(dut, channel)
        if 2 * channel + local == long_hold and wrote:
            if offset > 1:
                await ClockCycles(dut.clk, offset - 1, rising=False)
            mark = bench.watch.cycle()
            bench.request(1)
            stop.append(True)
            return mark
    raise AssertionError(f"channel {channel}: no write of CS{long_hold} ended at a boundary with the allowance "
                         f"for a probe in {ATTEMPTS} attempts")


async def sleep_round(bench, channel, offset):
    """One sleep cycle raised ``offset`` cycles after a write of the HMIN-15 CS of ``channel``. Checks the
    probes that start after pwr_req against the entry rules and returns the probes of the other CS of the
    channel that followed that write."""
    env = bench.env
    long_hold = LONG_HOLD[channel]
    label = f"channel {channel}, pwr_req {offset} cycles after CS{long_hold} rose"
    # A picked probe of the HMIN-15 CS would hold the place until the allowance covers its larger bound, so
    # that CS stops probing while the request is aimed
    await env.write_reg("TRK_CFG", rm.trk_cfg(period=0), long_hold)
    mark = await aim(bench, channel, offset)
    acked = await bench.wait_ack(1)
    # The watch samples at a rising edge, and the PHY numbers the cycle after it one higher
    rose = bench.watch.first("req_rise", after=mark) + 1

    # ENTRY OPS
    entries = {cs: bench.sleep_entries(cs, rose, acked) for cs in REGIONS}
    single = [cs for cs, ops in entries.items() if len(ops) != 1]
    assert not single, f"{label}: CS {single} got {[len(entries[cs]) for cs in single]} entry ops before pwr_ack"
    first_entry = min(ops[0]["start"] for ops in entries.values())
    last_entry = max(ops[0]["end"] for ops in entries.values())
    assert acked >= last_entry, f"{label}: pwr_ack rose at cycle {acked}, before the entry op ending at {last_entry}"

    # PROBES AFTER THE REQUEST
    followed = []
    for ch in range(rm.NUM_CH):
        bursts = env.phy[ch].bursts
        for probe in probes(bursts):
            if not rose <= probe["start"] <= acked:
                continue
            delay = probe["start"] - rose
            assert probe["start"] < first_entry, \
                f"{label}: CS{probe['cs']} probe {delay} cycles after pwr_req, after the first entry op at " \
                f"{first_entry - rose}"
            before = burst_before(bursts, probe)
            limit = PROBE_SLACK + max(before["hmin"], 1)
            assert delay <= limit, \
                f"{label}: CS{probe['cs']} probe fell {delay} cycles after pwr_req, {probe['start'] - before['end']} " \
                f"after CS{before['cs']} rose; the bound with HMIN {before['hmin']} of CS{before['cs']} is {limit}"
            if ch == channel and before["cs"] == long_hold and probe["cs"] != long_hold:
                followed.append((offset, probe["start"] - before["end"], delay))

    # EXIT
    await ClockCycles(bench.dut.clk, SLEEP)
    await bench.leave()
    await bench.check_wake_clean(0xF)
    await env.write_reg("TRK_CFG", rm.trk_cfg(period=SLOW_PERIOD), long_hold)
    bench.check(label)
    return followed


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def mixed_hmin(dut):
    """Two CS per channel with unequal ratio and HMIN, probing and under random traffic, with pwr_req raised
    1 to 10 cycles after writes of the HMIN-15 CS: both CS# stay high for the HMIN of the CS that ended a
    burst, and no probe falls later after pwr_req than that HMIN allows."""
    bench = PwrBench(dut, seed=test_seed(), rx_delay=RX_DELAY)
    env = bench.env
    for cs in REGIONS:
        env.device(cs).wake_time = DEVICE_WAKE
    await bench.start(watchdog=800_000, overrides=SETTINGS, wake_time=WAKE_TIME)
    await bench.set_modes(ALL_HYBRID)
    counted = await settled_probe_counts(bench)
    first = [len(phy.bursts) for phy in env.phy]
    for cs in REGIONS:
        period = SLOW_PERIOD if cs in LONG_HOLD else FAST_PERIOD
        await env.write_reg("TRK_STARVE", rm.trk_starve(starve=STARVE), cs)
        await env.write_reg("TRK_CFG", rm.trk_cfg(period=period), cs)
    for channel in range(rm.NUM_CH):
        await env.write_reg("TRK_ALLOW", rm.trk_allow(SHARE), channel)

    stop = []
    traffic = cocotb.start_soon(busy(bench, stop))
    followed = {channel: [] for channel in range(rm.NUM_CH)}
    for offset in OFFSETS:
        for channel in range(rm.NUM_CH):
            followed[channel] += await sleep_round(bench, channel, offset)
    stop.append(True)
    await traffic

    # PROBES
    await bench.drain()
    total = await settled_probe_counts(bench)
    wakes = list(zip([c for c, e in bench.watch.events if e == "req_fall"],
                     [c for c, e in bench.watch.events if e == "ack_fall"]))
    seen = {cs: 0 for cs in REGIONS}
    for phy, start in zip(env.phy, first):
        for probe in probes(phy.bursts[start:]):
            if not any(fell <= probe["start"] <= done for fell, done in wakes):
                seen[probe["cs"]] += 1
    run = {cs: (total[cs] - counted[cs]) & 0xFFFF_FFFF for cs in REGIONS}
    bench.log.info("mixed_hmin: probes outside the wakes per CS %s, TRK_PROBES %s", seen, run)
    for channel in range(rm.NUM_CH):
        bench.log.info("mixed_hmin: channel %d, probes of CS%d after a CS%d burst with pwr_req raised "
                       "(offset, cycles after the rise, cycles after pwr_req): %s", channel,
                       LONG_HOLD[channel] ^ 1, LONG_HOLD[channel], followed[channel])
    assert run == seen, f"TRK_PROBES counted {run} probes, the PHY saw {seen} outside the wakes"
    assert all(seen.values()), f"a CS took no probe: {seen}"
    missing = [channel for channel in followed if not followed[channel]]
    assert not missing, f"channel {missing}: no probe of the other CS ran after a burst of the HMIN-15 CS " \
                        f"with pwr_req raised"

    # CS# HIGH TIME
    for phy, start in zip(env.phy, first):
        bursts = phy.bursts[start:]
        misses = high_time_misses(bursts)
        turns = [after["start"] - before["end"] for before, after in zip(bursts, bursts[1:])
                 if before["cs"] != after["cs"] and before["hmin"] == SLOW["hmin"]]
        bench.log.info("mixed_hmin: channel %d, %d bursts, %d turns after the HMIN-15 CS, shortest %s cycles",
                       phy.channel, len(bursts), len(turns), min(turns, default=None))
        assert not misses, f"channel {phy.channel}: {len(misses)} of {len(bursts)} bursts: {misses[0]}"
    await bench.finish()
