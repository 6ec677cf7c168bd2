import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench, DriftTraffic
from env import regmap as rm

PERIOD = 400
STARVE = 200
SPAN = 20_000
SHARE = 255  # largest allowance, so that the probe period rather than the allowance sets most of the count
SHARE_ONE = 4096


def probe_bound(cfg):
    """Largest channel time of a probe of this CS, which the allowance must hold before the probe starts."""
    cycles = 2 * (1 + cfg.ck_div)
    limit = min(cfg.cs_max, (2 * cfg.lat + 10) * cycles + 1)
    return limit + 36 - cycles


@cocotb.test()
async def drift_starvation(dut):
    """Under saturating traffic probes take burst boundaries and are counted; an idle channel starves none. The
    probes of each channel stay within the allowance."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + SPAN + 40_000)
    await bench.track()
    await bench.set_tracking(period=PERIOD, starve=STARVE)
    for ch in bench.channels():
        await bench.env.write_reg("TRK_ALLOW", SHARE << rm.ALLOW_SHARE_LSB, ch)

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
    bound = {cs: probe_bound(bench.env.cs_cfg[cs]) for cs in bench.css}
    paid = {cs: bench.probe_time(cs >> 1, start, end) for cs in bench.css}
    allowed = {cs: (end - start) * SHARE // SHARE_ONE for cs in bench.css}
    bench.log.info("channel 0 busy %.1f%% of %d cycles; probes %s; probe channel time %s against %s allowed plus "
                   "a bound of %s", 100 * low / (end - start), end - start, delta, paid, allowed, bound)
    assert low / (end - start) > 0.8, "the traffic did not saturate channel 0"
    for cs in bench.css:
        assert paid[cs] <= allowed[cs] + bound[cs], \
            f"CS{cs}: probes took {paid[cs]} cycles of channel time, the allowance gives {allowed[cs]} plus {bound[cs]}"
    payable = {cs: allowed[cs] // bound[cs] for cs in bench.css}
    least = min(SPAN // (PERIOD + STARVE + 200), payable[busy])
    assert delta[busy]["probes"] >= least, f"CS{busy}: only {delta[busy]['probes']} probes, at least {least} expected"
    assert delta[busy]["starved"] >= delta[busy]["probes"] // 2, \
        f"CS{busy}: {delta[busy]['starved']} of {delta[busy]['probes']} probes counted as starved under saturation"
    assert delta[busy]["starved"] <= delta[busy]["probes"] + 1
    assert delta[idle]["starved"] == 0, f"CS{idle}: {delta[idle]['starved']} probes starved on an idle channel"
    least = min(SPAN // (PERIOD + 60), payable[idle]) - 1
    assert delta[idle]["probes"] >= least, f"CS{idle}: {delta[idle]['probes']} probes in {SPAN} cycles, at least {least}"

    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)
