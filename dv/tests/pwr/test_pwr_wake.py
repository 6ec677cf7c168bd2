import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from pwr_bench import ALL_HYBRID, PS_AWAKE, REGIONS, PwrBench, keep_busy
from traffic.bench import RandomTraffic

ALL_CS = 0xF
LONG_WAKE = 8000  # WAKE_TIME of channel 1, against 1200 on channel 0


def channel_reads(bench, channel, start, end):
    return [txn for txn in bench.sb.completed_reads
            if txn.cs is not None and txn.cs >> 1 == channel and start <= txn.t_last <= end]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def channel_wakes_while_other_busy(dut):
    """Channel 1's devices wake with long wake times while channel 0 carries traffic, then both wake in parallel."""
    bench = PwrBench(dut, seed=71)
    await bench.start(watchdog=2_000_000, regions={0: REGIONS[0], 1: REGIONS[1]})
    env = bench.env
    for cs in (2, 3):
        env.device(cs).wake_time = LONG_WAKE - 500
        bench.model.devices[cs].wake_time = LONG_WAKE - 500
    bench.model.strict_wake = True

    # ENABLE WAKES CHANNEL 1 UNDER CHANNEL 0 TRAFFIC
    for cs in (2, 3):
        await env.power_down(cs, hybrid=True)
        assert env.device(cs).state == "hs", f"CS{cs} did not take the hybrid sleep through MNT"
    stop = []
    task = cocotb.start_soon(keep_busy(bench, 71, stop))
    await ClockCycles(dut.clk, 500)
    for cs in (2, 3):
        start, monitor_start = bench.watch.cycle(), bench.monitor.cycle
        await bench.configure(cs, base=REGIONS[cs], valid=0, wake_time=LONG_WAKE)
        end, monitor_end = bench.watch.cycle(), bench.monitor.cycle
        wakes = bench.bursts(cs, "wake", start, end)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in its enable commit"
        clocked = [b for b in bench.bursts(cs, None, start) if b["kind"] != "wake"]
        assert all(b["start"] >= wakes[0]["end"] + LONG_WAKE for b in clocked), \
            f"CS{cs} saw CK {wakes[0]['end'] + LONG_WAKE - clocked[0]['start']} cycles before WAKE_TIME ended"
        served = channel_reads(bench, 0, monitor_start, monitor_end)
        assert len(served) >= 4, f"channel 0 completed {len(served)} reads during the {end - start}-cycle wake of CS{cs}"
        state = (await bench.power_status()) >> 2 * cs & 3
        assert state == PS_AWAKE, f"CS{cs} in power state {state} after its enable"
        bench.log.info("pwr_wake: enable of CS%d took %d cycles, channel 0 completed %d reads meanwhile",
                       cs, end - start, len(served))
    stop.append(True)
    await task
    await bench.train(0b1100)

    # EXIT WITH ONE SLOW CHANNEL
    await bench.set_modes(ALL_HYBRID)
    await bench.enter()
    await ClockCycles(dut.clk, 1000)
    released = bench.watch.cycle()
    fell = await bench.leave(limit=80_000)
    fast = max(b["end"] for cs in (0, 1) for b in bench.bursts(cs, "pattern", released, fell))
    slow = min(b["end"] for b in bench.bursts(2, "wake", released, fell)) + LONG_WAKE
    assert fast < slow, "channel 0 finished its verify only after channel 1's first wake time"
    await bench.check_wake_clean(ALL_CS)
    bench.log.info("pwr_wake: exit took %d cycles, channel 0 verified %d cycles before channel 1's first wake time ended",
                   fell - released, slow - fast)
    traffic = RandomTraffic(bench, 72, window=0x2000)
    await traffic.run(200, in_flight=8)
    await bench.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def collision_after_wake(dut):
    """Variable latency: the device forces a refresh collision on its first access after each wake."""
    bench = PwrBench(dut, seed=73)
    for cs in REGIONS:
        bench.env.device(cs).refresh_prob = 0.0
    await bench.start(watchdog=1_500_000, var_lat=1, lat=6)
    env = bench.env
    await bench.set_modes(ALL_HYBRID)
    for cs, base in REGIONS.items():
        await bench.wait(bench.write(base + 0x500, bench.data(128), awid=cs))
    await bench.drain()

    for cs in REGIONS:
        env.device(cs).collide_after_wake = True
    await bench.enter()
    released = bench.watch.cycle()
    fell = await bench.leave()
    for cs in REGIONS:
        device = env.device(cs)
        assert device.wake_collisions == 1, f"CS{cs} met {device.wake_collisions} forced collisions after its wake"
        wake = bench.bursts(cs, "wake", released, fell)[0]
        first = next(b for b in bench.bursts(cs, None, wake["end"]) if b["kind"] != "wake")
        assert first["long_latency"], f"CS{cs}: the first access after the wake did not meet the collision"
        device.collide_after_wake = False
    await bench.check_wake_clean(ALL_CS)

    # and on the first traffic read after the wake, with no probe to take the collision first
    for cs in REGIONS:
        await env.write_reg("TRK_CFG", rm.RESET["TRK_CFG"] & ~(1 << rm.TRK_EN), cs)
    await ClockCycles(dut.clk, 200)
    for cs, base in REGIONS.items():
        mark = bench.watch.cycle()
        env.device(cs).force_collision = [True]
        await bench.wait(bench.read(base + 0x500, 128, arid=cs))
        first = bench.bursts(cs, None, mark)[0]
        assert first["kind"] == "read", f"CS{cs}: a {first['kind']} burst took the forced collision"
        assert first["long_latency"], f"CS{cs}: the first read after the wake did not take the forced collision"
    await bench.finish()
