import cocotb

from traffic.bench import TrafficBench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def prefetch_stays_in_cs(dut):
    """Two 4 KB regions back to back on one channel, depth-2 prefetch from the last lines of CS 0.

    The lines after the end of CS 0 decode to CS 1, so no prefetch may reach CS 1.
    """
    bench = TrafficBench(dut, seed=8)
    await bench.start(watchdog=60_000, regions={0: 0x0000, 1: 0x1000}, size_lg=0)
    await bench.env.write_reg("CTRL", 2)
    first = len(bench.sb.phy_bursts[0])
    for address in (0xF40, 0xF80, 0xFC0):
        await bench.wait(bench.fetch(address, 64))
        await bench.drain()
    bursts = bench.sb.phy_bursts[0][first:]
    reads = [(burst.cs, burst.address) for burst in bursts if burst.kind == "read"]
    bench.log.info("device reads after the fetches: %s", [(cs, hex(address)) for cs, address in reads])
    assert not [read for read in reads if read[0] == 1], f"prefetch reached CS 1: {reads}"
    await bench.finish()
