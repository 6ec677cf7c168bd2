import cocotb

from bench import REGIONS, TrafficBench
from model import tlm

READ_BYTES = 128
READS_PER_CHANNEL = 64
WARMUP = 8
OUTSTANDING = 8
TARGET = 0.80


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sequential_read_bandwidth(dut):
    """Sequential 128-byte reads, fixed latency 6, CK at clk/2, one device per channel."""
    bench = TrafficBench(dut, seed=61)
    channels = {0: 0, 1: 2}
    await bench.start(watchdog=120_000, regions={cs: REGIONS[cs] for cs in channels.values()}, lat=6, var_lat=0, ck_div=0)
    sb = bench.sb

    # issue order alternates the channels, four reads in flight on each
    queue = []
    for k in range(READS_PER_CHANNEL):
        for channel, cs in channels.items():
            queue.append((channel, REGIONS[cs] + 0x8000 + READ_BYTES * k))
    pending = []
    for channel, address in queue:
        if len(pending) >= OUTSTANDING:
            await pending.pop(0).wait()
        pending.append(bench.read(address, READ_BYTES, arid=channel))
    await bench.wait(*pending)
    await bench.finish()

    # steady-state window per channel from the completions, in core cycles
    failures = []
    for channel, cs in channels.items():
        completions = sorted(txn.t_last for txn in sb.completed_reads if txn.cs == cs)
        start = completions[WARMUP - 1]
        end = completions[-WARMUP]
        cycles = end - start
        moved = READ_BYTES * (len(completions) - 2 * WARMUP + 1)
        cfg = bench.model.cfg[cs]
        raw_per_cycle = 2 / cfg.ck_cycles()  # two bytes per CK period
        delivered = moved / cycles / raw_per_cycle

        # the same figure on DQ: data periods over the channel's whole busy span
        bursts = [b for b in sb.phy_bursts[channel] if b.kind == "read"]
        dq_bytes = 2 * sum(b.data_periods for b in bursts)
        span = max(b.t_high for b in bursts) - min(b.t_low for b in bursts)
        on_dq = dq_bytes / span / raw_per_cycle
        dut._log.info(
            "channel %d: %d bytes delivered in %d cycles, %.1f%% of raw DQ bandwidth; "
            "DQ carried %d data bytes in %d cycles over %d bursts, %.1f%%",
            channel, moved, cycles, 100 * delivered, dq_bytes, span, len(bursts), 100 * on_dq,
        )
        assert dq_bytes >= READ_BYTES * READS_PER_CHANNEL, f"channel {channel}: only {dq_bytes} bytes on DQ"
        for name, figure in (("port", delivered), ("DQ", on_dq)):
            if figure < TARGET:
                failures.append(f"channel {channel} {name}: {100 * figure:.1f}% < {100 * TARGET:.0f}%")
    assert all(txn.resp == tlm.RESP_OKAY for txn in sb.completed_reads), "bandwidth reads must answer OKAY"
    assert not failures, "; ".join(failures)
