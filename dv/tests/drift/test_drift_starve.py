import cocotb

from drift_bench import STROBE_LIMIT, TRAIN_CYCLES, DriftBench, DriftTraffic

PERIOD = 400
STARVE = 200
SPAN = 20_000


@cocotb.test()
async def drift_starvation(dut):
    """Under saturating traffic probes take burst boundaries and are counted; an idle channel starves none."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + SPAN + 40_000)
    await bench.track()
    await bench.set_tracking(period=PERIOD, starve=STARVE)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT

    # CHANNEL 0 SATURATED, CHANNEL 1 IDLE
    busy, idle = 0, 2
    traffic = DriftTraffic(bench, [busy], gap=(1, 2), in_flight=16, xip_share=0.3, write_share=0.3,
                           lengths=(128, 256))
    before = await bench.counters()
    start = bench.cycle
    await traffic.run(start + SPAN)
    end = bench.cycle
    after = await bench.counters()
    await traffic.drain()

    delta = {cs: {key: after[cs][key] - before[cs][key] for key in ("probes", "starved")} for cs in bench.css}
    channel = bench.env.phy[0]
    low = sum(b["low_cycles"] for b in channel.bursts if start <= b["start"] < end)
    bench.log.info("channel 0 busy %.1f%% of %d cycles; probes %s", 100 * low / (end - start), end - start, delta)
    assert low / (end - start) > 0.8, "the traffic did not saturate channel 0"
    assert delta[busy]["probes"] >= SPAN // (PERIOD + STARVE + 200), f"CS{busy}: only {delta[busy]['probes']} probes"
    assert delta[busy]["starved"] >= delta[busy]["probes"] // 2, \
        f"CS{busy}: {delta[busy]['starved']} of {delta[busy]['probes']} probes counted as starved under saturation"
    assert delta[busy]["starved"] <= delta[busy]["probes"] + 1
    assert delta[idle]["starved"] == 0, f"CS{idle}: {delta[idle]['starved']} probes starved on an idle channel"
    assert delta[idle]["probes"] >= SPAN // (PERIOD + 60) - 1, f"CS{idle}: {delta[idle]['probes']} probes in {SPAN} cycles"

    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)
