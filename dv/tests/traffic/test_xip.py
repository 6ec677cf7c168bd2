import itertools

import cocotb
from cocotb.triggers import ClockCycles

from bench import MB, REGIONS, TrafficBench
from model import tlm


def last_read(bench, port="xip"):
    return next(txn for txn in reversed(bench.sb.completed_reads) if txn.port == port)


async def timed_fetch(bench, address, length=64, burst=tlm.BURST_INCR, arid=0):
    await bench.wait(bench.fetch(address, length, arid=arid, burst=burst))
    txn = last_read(bench)
    return txn.t_first - txn.t_ar, txn.t_last - txn.t_ar


async def set_prefetch(bench, depth):
    await bench.drain()
    await bench.env.write_reg("CTRL", depth)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def critical_word_first(dut):
    bench = TrafficBench(dut, seed=21)
    await bench.start(watchdog=100_000)
    await set_prefetch(bench, 0)

    for cs in (0, 2):
        base = REGIONS[cs] + 0x2000
        first_aligned, last_aligned = await timed_fetch(bench, base, burst=tlm.BURST_WRAP)
        await bench.drain()
        for word in (1, 4, 7):
            line = base + 0x100 * word
            first, last = await timed_fetch(bench, line + 8 * word, burst=tlm.BURST_WRAP)
            await bench.drain()
            bench.log.info(
                "cs %d word %d: first beat after %d cycles (line-aligned miss %d, full line %d)",
                cs, word, first, first_aligned, last_aligned,
            )
            assert first <= first_aligned + 8, (
                f"cs {cs}: critical word {word} came after {first} cycles, "
                f"line-aligned miss gives its first beat after {first_aligned}"
            )
            assert first < last_aligned - 24, f"cs {cs}: first beat after {first} cycles is no faster than a full fill ({last_aligned})"

        # two reads of one missing line share its fill
        channel = cs >> 1
        first = len(bench.sb.phy_bursts[channel])
        line = base + 0xC00
        await bench.wait(bench.fetch(line, 64, arid=1), bench.fetch(line + 24, 64, arid=2, burst=tlm.BURST_WRAP))
        await bench.drain()
        periods = sum(b.data_periods for b in bench.sb.phy_bursts[channel][first:] if b.kind == "read")
        assert periods == 32, f"cs {cs}: two reads of one line took {periods} device words, one fill is 32"

        # narrow and short wraps stay correct
        await bench.wait(
            bench.fetch(base + 0x804, 16, size=2, burst=tlm.BURST_WRAP, arid=3),
            bench.fetch(base + 0x842, 8, size=1, burst=tlm.BURST_WRAP, arid=4),
            bench.fetch(base + 0x8F8, 128, size=3, burst=tlm.BURST_WRAP, arid=5),
            bench.fetch(base + 0x901, 5, size=0, arid=6),
        )
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def prefetch_hits(dut):
    bench = TrafficBench(dut, seed=22)
    await bench.start(watchdog=120_000)
    env = bench.env

    for depth in (1, 2):
        await set_prefetch(bench, depth)
        base = REGIONS[0] + 0x10000 * depth
        first_miss, _ = await timed_fetch(bench, base)
        await bench.drain()
        for line in range(1, depth + 1):
            first, _ = await timed_fetch(bench, base + 64 * line, arid=line)
            bench.log.info("depth %d: line +%d first beat after %d cycles, miss %d", depth, line, first, first_miss)
            assert first < first_miss // 2, f"depth {depth}: prefetched line +{line} took {first} cycles, miss took {first_miss}"

        # back-to-back code fetch: the next line is requested as soon as the last beat returns
        start = base + 0x1000
        latencies = []
        for line in range(8):
            first, _ = await timed_fetch(bench, start + 64 * line, arid=line)
            latencies.append(first)
        bench.log.info("depth %d: sequential fetch latencies %s", depth, latencies)
        assert max(latencies[1:]) < latencies[0], f"depth {depth}: sequential lines {latencies} never beat the first miss"

    # prefetch stays inside the CS of the requested line and within the depth
    await set_prefetch(bench, 2)
    first = len(bench.sb.phy_bursts[0])
    await bench.wait(bench.fetch(REGIONS[0] + MB - 64, 64))
    await bench.drain()
    bursts = [b for b in bench.sb.phy_bursts[0][first:] if b.kind == "read"]
    assert all(b.cs == 0 for b in bursts), f"prefetch crossed into CS {[b.cs for b in bursts]}"
    first = len(bench.sb.phy_bursts[1])
    await bench.wait(bench.fetch(REGIONS[2] + 0x20000, 64))
    await bench.drain()
    periods = sum(b.data_periods for b in bench.sb.phy_bursts[1][first:] if b.kind == "read")
    assert periods <= 32 * 3, f"one fetch with depth 2 read {periods} device words"
    env.check_models()
    await bench.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def invalidation_races(dut):
    bench = TrafficBench(dut, seed=23)
    await bench.start(watchdog=250_000)
    sb = bench.sb
    gaps = set()

    # XIP read a few cycles either side of a system AW to a valid line
    for delay in range(-2, 7):
        for cs, length in ((0, 64), (2, 16)):
            line = REGIONS[cs] + 0x40000 + 0x100 * (delay + 2)
            await bench.wait(bench.fetch(line, 64, arid=1))
            seq = sb.model.seq
            if delay < 0:
                fetch = bench.fetch(line, 64, arid=2)
                await ClockCycles(dut.clk, -delay)
                write = bench.write(line + 64 - length, bench.data(length), awid=cs)
            else:
                write = bench.write(line + 64 - length, bench.data(length), awid=cs)
                await ClockCycles(dut.clk, delay)
                fetch = bench.fetch(line, 64, arid=2)
            await bench.wait(write, fetch)
            txn_write = sb.model.writes[seq]
            txn_read = last_read(bench)
            gaps.add(txn_read.t_ar - txn_write.t_aw)
            # accepted after B: must see the new data
            await bench.wait(bench.fetch(line, 64, arid=3), bench.fetch(line + 56, 64, arid=4, burst=tlm.BURST_WRAP))
    bench.log.info("XIP AR minus system AW, cycles: %s", sorted(gaps))
    assert 1 in gaps, f"no XIP read was accepted exactly one cycle after the AW: {sorted(gaps)}"
    bench.check("AW race")

    # prefetch of the next line racing a write to it
    await set_prefetch(bench, 1)
    for delay in range(0, 40, 3):
        line = REGIONS[0] + 0x50000 + 0x200 * delay
        fetch = bench.fetch(line, 64, arid=5)
        await ClockCycles(dut.clk, delay)
        write = bench.write(line + 64, bench.data(64), awid=1)
        await bench.wait(fetch, write)
        await bench.wait(bench.fetch(line + 64, 64, arid=6))
        await bench.drain()
    bench.check("prefetch race")

    # invalidation while the line is read out under RREADY backpressure
    r_channel = bench.env.xip.r_channel
    for round_index in range(4):
        line = REGIONS[2] + 0x60000 + 0x100 * round_index
        await bench.wait(bench.fetch(line, 64, arid=1))
        bench.hold(r_channel, itertools.repeat(True))
        held = [bench.fetch(line, 64, arid=7), bench.fetch(line + 8, 64, arid=8, burst=tlm.BURST_WRAP)]
        await ClockCycles(dut.clk, 20)
        await bench.wait(bench.write(line, bench.data(64), awid=4))
        after = bench.fetch(line, 64, arid=9)
        others = [bench.fetch(line + 0x1000 * k, 64, arid=10 + k) for k in range(1, 3)]
        await ClockCycles(dut.clk, 30 * round_index)
        bench.hold(r_channel, itertools.cycle([True, False, False, True, True, False]))
        await bench.wait(*held, after, *others)
        bench.release(r_channel)
        await bench.wait(bench.fetch(line, 64, arid=11))
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def wrap_write_invalidation(dut):
    bench = TrafficBench(dut, seed=24)
    await bench.start(watchdog=100_000)

    # a system WRAP write invalidates every cached line of its container, whichever line it starts in
    index = 0
    for cs in (0, 2):
        for container in (32, 64, 128):
            for start in range(0, container, 16 if container > 32 else 8):
                base = REGIONS[cs] + 0x70000 + 0x100 * index
                index += 1
                await bench.wait(bench.fetch(base, 64, arid=1), bench.fetch(base + 64, 64, arid=2))
                await bench.wait(bench.write(base + start, bench.data(container), awid=cs, burst=tlm.BURST_WRAP))
                await bench.wait(bench.fetch(base, 64, arid=3), bench.fetch(base + 64, 64, arid=4))
                bench.check(f"cs {cs} container {container} start +{start:#x}")
    await bench.finish()
