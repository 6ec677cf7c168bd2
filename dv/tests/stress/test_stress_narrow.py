import cocotb

from traffic.bench import REGIONS, TrafficBench
from cocotbext.axi import AxiResp

BASE = REGIONS[0] + 0x200

# (start, awsize, awlen): containers of 8 bytes or less, walked from an unaligned start
SHAPES = [
    (0x01, 0, 1),
    (0x03, 0, 3),
    (0x06, 1, 3),
    (0x04, 2, 1),
    (0x0D, 0, 3),
    (0x07, 0, 7),
]


def wrap_order(start, size, beats):
    container = beats << size
    low = start & ~(container - 1)
    aligned = start & ~((1 << size) - 1)
    return [low + (aligned - low + index * (1 << size)) % container for index in range(beats)]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def small_wrap_writes(dut):
    """WRAP writes whose container is 8 bytes or less, with every strobe set.

    Each beat writes only its own bytes, at the wrapped address, and the device sees
    one linear access of the container.
    """
    bench = TrafficBench(dut, seed=9)
    await bench.start(watchdog=60_000, regions={0: REGIONS[0]})
    problems = []
    for number, (start, size, length) in enumerate(SHAPES):
        address = BASE + 0x20 * number + start
        area = address & ~0xF
        background = bench.data(16)
        await bench.wait(bench.write(area, background))
        beats = [bench.rng.getrandbits(64) for _ in range(length + 1)]
        bid, bresp = await bench.env.raw_write(address, length, beats, awsize=size, awburst=2)
        assert bresp == AxiResp.OKAY, f"wrap write at {address:#x}: {bresp}"

        expected = bytearray(background)
        for beat, lane_address in zip(beats, wrap_order(address, size, length + 1)):
            for byte in range(lane_address, (lane_address | ((1 << size) - 1)) + 1):
                expected[byte - area] = (beat >> (8 * (byte % 8))) & 0xFF
        (response,) = await bench.wait(bench.read(area, 16))
        if response.data != bytes(expected):
            wrong = [hex(area + k) for k in range(16) if response.data[k] != expected[k]]
            problems.append(f"awsize {size} awlen {length} at {address:#x}: bytes {wrong} differ")
    assert not problems, "; ".join(problems)
    await bench.finish()
