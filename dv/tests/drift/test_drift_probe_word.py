import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench, DriftTraffic

RX_DELAY = 10
PERIOD = 600  # many probes, each likely to meet a read queued behind it
SPAN = 30_000


@cocotb.test()
async def drift_probe_then_read(dut):
    """Reads queued behind probes at clk/2, fixed latency 6 and a receive delay of 10 cycles. The PHY model
    fails any word of a probe sampled with codes other than the probe's own (TR-1)."""
    bench = DriftBench(dut, (0, 2), rx_delay=RX_DELAY)
    env = bench.env
    await bench.start(watchdog=TRAIN_CYCLES + SPAN + 40_000)
    for phy in env.phy:
        phy.check_probe_codes = True
    await bench.set_firmware_tracking(period=PERIOD)
    await bench.track()
    traffic = DriftTraffic(bench, bench.css, gap=(4, 40), in_flight=2, lengths=(2, 8, 16, 32))
    marks = {ch: len(env.phy[ch].bursts) for ch in bench.channels()}
    await traffic.run(bench.cycle + SPAN)
    await traffic.drain()

    # The case needs a read or write that starts right after a probe
    followed = 0
    gaps = []
    for ch, mark in marks.items():
        bursts = env.phy[ch].bursts[mark:]
        for probe, burst in zip(bursts, bursts[1:]):
            if probe["kind"] == "pattern" and burst["kind"] in ("read", "write") and \
                    burst["start"] - probe["end"] <= 2 * RX_DELAY:
                followed += 1
                gaps.append(burst["start"] - probe["end"])
    words = sum(phy.probe_words_checked for phy in env.phy)
    bench.log.info("%d probes followed by a burst within %d cycles (gaps %d to %d), %d probe words checked",
                   followed, 2 * RX_DELAY, min(gaps, default=0), max(gaps, default=0), words)
    assert followed >= 10, f"only {followed} probes were followed at once by a read or write"
    assert words > 0
    env.check_models()
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.mirror.check_logs(ordered=False)
