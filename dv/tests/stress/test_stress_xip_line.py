import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from traffic.bench import REGIONS, TrafficBench
from model import tlm

BASE = REGIONS[0] + 0x400


async def first_beat_presented(bench, limit=2_000):
    for _ in range(limit):
        await RisingEdge(bench.dut.clk)
        if bench.dut.xip_rvalid.value == 1:
            return
    raise AssertionError(f"no XIP R beat within {limit} cycles")


async def held_wrap_meets_write(dut, length, start):
    """Start an XIP wrap read, hold R once its first beat is up, and complete a write over
    the whole container meanwhile. Returns the old data, the new data and the read's bytes
    in beat order.
    """
    bench = TrafficBench(dut, seed=5)
    await bench.start(watchdog=60_000, regions={0: REGIONS[0]})
    await bench.env.write_reg("CTRL", 0)
    old = bench.data(length)
    new = bytes(value ^ 0xFF for value in old)
    await bench.wait(bench.write(BASE, old))
    await bench.drain()

    r_channel = bench.env.xip.r_channel
    r_channel.pause = True
    fetch = bench.fetch(BASE + start, length, burst=tlm.BURST_WRAP)
    await first_beat_presented(bench)
    await bench.wait(bench.write(BASE, new))
    await ClockCycles(dut.clk, 300)
    r_channel.pause = False
    (response,) = await bench.wait(fetch)
    return bench, old, new, response.data


def lines_of(seen, start, length):
    """Bytes of each 64-byte line of the container, keyed by line offset, from wrap-order data."""
    lines = {}
    for k, value in enumerate(seen):
        offset = (start + k) % length
        lines.setdefault(offset // 64, {})[offset] = value
    return lines


# WRAP READS HELD ON R
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def xip_wrap_one_line(dut):
    """64-byte wrap from mid-line: the line is read whole before or after the write."""
    bench, old, new, seen = await held_wrap_meets_write(dut, 64, 0x20)
    expected = old[0x20:] + old[:0x20]
    assert seen == expected, f"line {BASE:#x}: {sum(a != b for a, b in zip(seen, expected))} bytes are not the old data"
    await bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def xip_wrap_revisits_line(dut):
    """128-byte wrap from 0x20 walks line 0, line 1 and then line 0 again.

    Line 0 was already on the bus with old data when the write came, so all of it
    must come back old. Line 1 may be old or new, but whole.
    """
    bench, old, new, seen = await held_wrap_meets_write(dut, 128, 0x20)
    problems = []
    for line, found in sorted(lines_of(seen, 0x20, 128).items()):
        sides = {"old" if value == old[offset] else "new" if value == new[offset] else "other"
                 for offset, value in found.items()}
        if len(sides) != 1 or "other" in sides:
            problems.append(f"line {BASE + 64 * line:#x} holds {sorted(sides)} bytes")
        if line == 0 and sides != {"old"}:
            problems.append(f"line {BASE:#x} was on the bus with old data but holds {sorted(sides)} bytes")
    assert not problems, "; ".join(problems)
    await bench.finish()
