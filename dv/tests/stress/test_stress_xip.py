import random

import cocotb

from traffic.bench import REGIONS, RandomTraffic, TrafficBench
from env.els_env import test_seed
from model import tlm
from stress_trace import attach

COUNT = 200


class XipHeavyTraffic(RandomTraffic):
    """Mostly XIP reads that cross and revisit lines, against system writes on the same lines."""

    def _shape(self, write):
        rng = self.rng
        if write or rng.random() < 0.4:
            return super()._shape(write)
        size = rng.choice([2, 3, 3])
        if rng.random() < 0.5:
            beats = 16
            length = beats << size
            base = self._address(length) & ~(length - 1)
            return base + rng.randrange(beats) * (1 << size), length, size, tlm.BURST_WRAP
        length = rng.choice([64, 96, 128, 200, 256])
        return self._address(length), length, size, tlm.BURST_INCR


def seed_of(knob):
    return random.Random(f"xip:{knob}:{test_seed()}").randrange(1, 1 << 30)


async def run(dut, knob, depth, ready, **fields):
    seed = seed_of(knob)
    bench = TrafficBench(dut, seed=seed)
    await bench.start(watchdog=600_000, regions={0: REGIONS[0], 2: REGIONS[2]}, **fields)
    attach(bench)
    await bench.env.write_reg("CTRL", depth)
    bench.env.set_backpressure(ready=ready, valid=0.2, burst=(1, 8))
    traffic = XipHeavyTraffic(bench, seed, window=0x400, xip_share=0.6, write_share=0.3, error_rate=0.0)
    await traffic.run(COUNT)
    bench.clear_backpressure()
    await bench.finish(limit=100_000)
    assert bench.sb.read_count + bench.sb.write_count >= COUNT, "fewer responses than transactions"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_xip_lines_no_prefetch(dut):
    await run(dut, "pf0", depth=0, ready=0.6)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_xip_lines_prefetch(dut):
    await run(dut, "pf2", depth=2, ready=0.4, wrap_mode=1, wrap_lg=6)
