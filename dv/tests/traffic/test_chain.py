import itertools

import cocotb
from cocotb.triggers import ClockCycles, First, Timer

from bench import REGIONS, TrafficBench
from env.els_env import CLK_NS
from model import tlm


async def wait_within(bench, cycles, *events):
    """Wait for every event, failing if they have not all fired within ``cycles``."""
    for event in events:
        timer = Timer(cycles * CLK_NS, unit="ns")
        fired = await First(event.wait(), timer)
        assert fired is not timer, f"no response within {cycles} cycles"
    return [event.data for event in events]


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def odd_byte_joins(dut):
    bench = TrafficBench(dut, seed=31)
    await bench.start(watchdog=120_000)

    for cs in (0, 2):
        base = REGIONS[cs] + 0x1000

        # single bytes at adjacent addresses, queued together
        events = [bench.write(base + 0x100 + k, bench.data(1), awid=k % 8, size=0) for k in range(16)]
        await bench.wait(*events)
        events = [bench.read(base + 0x100 + k, 1, arid=k % 8, size=0) for k in range(16)]
        events += [bench.fetch(base + 0x100 + k, 1, arid=k, size=0) for k in range(4)]
        await bench.wait(*events)

        # odd lengths back to back, one ID so they stay in order
        runs = [(0x203, 3), (0x206, 5), (0x20B, 1), (0x20C, 7), (0x213, 2), (0x215, 9), (0x21E, 1), (0x21F, 33)]
        events = [bench.write(base + start, bench.data(length), awid=3, size=0) for start, length in runs]
        await bench.wait(*events)
        events = [bench.read(base + start, length, arid=4, size=0) for start, length in runs]
        events.append(bench.read(base + 0x200, 0x48, arid=5))
        events.append(bench.fetch(base + 0x200, 0x48, arid=6))
        await bench.wait(*events)

        # mixed: odd writes with reads interleaved, two IDs
        events = []
        for k in range(12):
            start = 0x300 + 3 * k
            events.append(bench.write(base + start, bench.data(3), awid=1, size=0))
            events.append(bench.read(base + start - 1, 5, arid=2, size=0))
        await bench.wait(*events)
        await bench.wait(bench.read(base + 0x300, 40, arid=0))
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def read_write_read(dut):
    bench = TrafficBench(dut, seed=32)
    await bench.start(watchdog=150_000)

    # R1 runs, W2 is posted, R3 follows W2's B and must see its data
    shapes = [("sys", "sys"), ("sys", "xip"), ("xip", "sys"), ("xip", "xip")]
    for cs in (0, 2):
        for index, (first_port, third_port) in enumerate(shapes):
            for r1_length in (128, 256):
                base = REGIONS[cs] + 0x10000 + 0x1000 * index + 0x400 * (r1_length // 256)
                await bench.wait(bench.write(base, bench.data(0x200), awid=0))
                if first_port == "sys":
                    r1 = bench.read(base, r1_length, arid=1)
                else:
                    r1 = bench.fetch(base, r1_length, arid=1)
                w2 = bench.write(base + r1_length, bench.data(128), awid=2)
                await bench.wait(w2)
                if third_port == "sys":
                    r3 = bench.read(base + r1_length, 128, arid=3)
                else:
                    r3 = bench.fetch(base + r1_length, 128, arid=3)
                await bench.wait(r1, r3)
                bench.check(f"cs {cs} {first_port}/{third_port} R1 {r1_length}")
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def wrap_mode_joins(dut):
    bench = TrafficBench(dut, seed=33)
    await bench.start(watchdog=150_000, regions={2: REGIONS[2]})
    await bench.configure(0, base=REGIONS[0], wrap_mode=1, wrap_lg=6)

    for cs in (0, 2):
        base = REGIONS[cs] + 0x3000
        await bench.wait(bench.write(base, bench.data(0x400), awid=0))

        # INCR ending where a WRAP starts, and a WRAP ending where an INCR starts
        events = [
            bench.read(base + 0x000, 0x48, arid=1),
            bench.read(base + 0x048, 64, arid=1, burst=tlm.BURST_WRAP),
            bench.read(base + 0x100, 64, arid=2, burst=tlm.BURST_WRAP),
            bench.read(base + 0x140, 0x40, arid=2),
            bench.read(base + 0x188, 64, arid=3, burst=tlm.BURST_WRAP),
            bench.read(base + 0x1C0, 0x40, arid=3),
            bench.fetch(base + 0x048, 64, arid=4, burst=tlm.BURST_WRAP),
            bench.fetch(base + 0x080, 0x40, arid=5),
        ]
        await bench.wait(*events)

        # the same joins as writes
        events = [
            bench.write(base + 0x200, bench.data(0x48), awid=4),
            bench.write(base + 0x248, bench.data(64), awid=4, burst=tlm.BURST_WRAP),
            bench.write(base + 0x280, bench.data(64), awid=5, burst=tlm.BURST_WRAP),
            bench.write(base + 0x2C0, bench.data(0x40), awid=5),
            bench.write(base + 0x318, bench.data(32), awid=6, burst=tlm.BURST_WRAP),
            bench.write(base + 0x320, bench.data(0x20), awid=6),
        ]
        await bench.wait(*events)
        await bench.wait(bench.read(base + 0x200, 0x180, arid=6), bench.fetch(base + 0x240, 0x80, arid=7))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def long_and_narrow_bursts(dut):
    bench = TrafficBench(dut, seed=34)
    await bench.start(watchdog=200_000, regions={0: REGIONS[0]})
    await bench.configure(2, base=REGIONS[2], page_lg=11)

    for cs in (2, 0):
        base = REGIONS[cs] + 0x20000

        # unaligned 256-beat write and read
        await wait_within(bench, 20_000, bench.write(base + 0x003, bench.data(2045), awid=1))
        await wait_within(bench, 20_000, bench.read(base + 0x003, 2045, arid=1))

        # 256 beats of every size
        shapes = [(0, 0x1001, 256), (1, 0x2203, 511), (2, 0x3402, 1022), (3, 0x4000, 2048)]
        events = [bench.write(base + start, bench.data(length), awid=2, size=size) for size, start, length in shapes]
        await wait_within(bench, 30_000, *events)
        events = [bench.read(base + start, length, arid=3, size=size) for size, start, length in shapes]
        events += [bench.fetch(base + start, length, arid=3, size=size) for size, start, length in shapes]
        await wait_within(bench, 30_000, *events)
        for txn in bench.sb.completed_reads[-8:]:
            assert txn.length == 255, f"{txn.port} read at {txn.addr:#x} ran {txn.length + 1} beats"
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def write_data_withheld(dut):
    bench = TrafficBench(dut, seed=35)
    await bench.start(watchdog=100_000)
    w_channel = bench.env.sys.write_if.w_channel

    for cs, overlap in ((0, False), (2, True)):
        base = REGIONS[cs] + 0x5000
        bench.hold(w_channel, itertools.repeat(True))
        writes = [bench.write(base + 0x40 * k, bench.data(16), awid=k) for k in range(8)]
        await ClockCycles(bench.dut.clk, 20)
        _reads, waiting = bench.sb.outstanding()
        assert waiting == 8, f"{waiting} AWs accepted with W withheld, expected 8"
        target = base if overlap else base + 0x800
        await wait_within(bench, 5_000, bench.read(target, 64, arid=0), bench.fetch(target + 0x100, 64, arid=1))
        bench.release(w_channel)
        await wait_within(bench, 10_000, *writes)
        await bench.wait(bench.read(base, 0x200, arid=2))
    await bench.finish()
