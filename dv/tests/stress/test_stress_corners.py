import random

import cocotb

from traffic.bench import UNMAPPED, RandomTraffic, TrafficBench
from env.els_env import test_seed
from model import tlm
from stress_trace import attach

COUNT = 150


def seed_of(knob):
    return random.Random(f"corner:{knob}:{test_seed()}").randrange(1, 1 << 30)


class FewIdTraffic(RandomTraffic):
    """Two IDs per port and many local errors, so errors queue behind same-ID traffic on both channels."""

    def issue(self):
        bench = self.bench
        rng = self.rng
        self.issued += 1
        port = rng.choice(["write", "read", "read", "xip"])
        address, length, size, burst = self._shape(port == "write")
        if rng.random() < 0.125:
            address = UNMAPPED + (address & 0xFFFF)
        elif rng.random() < 0.15:
            burst = tlm.BURST_FIXED
            length = min(length, 16 << size)
        if port == "write":
            return bench.write(address, bench.data(length), awid=rng.randrange(2), size=size, burst=burst)
        if port == "read":
            return bench.read(address, length, arid=rng.randrange(2), size=size, burst=burst)
        return bench.fetch(address, length, arid=rng.randrange(2), size=size, burst=burst)


async def run(dut, knob, count=COUNT, ready=0.3, valid=0.2, window=0x1000, env=None, devices=None,
              regs=None, traffic=None, **fields):
    seed = seed_of(knob)
    bench = TrafficBench(dut, seed=seed, **(env or {}))
    await bench.start(watchdog=600_000, **fields)
    attach(bench)
    for name, value in (regs or {}).items():
        await bench.env.write_reg(name, value)
    for cs in range(4):
        for attribute, value in (devices or {}).items():
            setattr(bench.env.device(cs), attribute, value)
    bench.env.set_backpressure(ready=ready, valid=valid, burst=(1, 6))
    kind = (traffic or {}).pop("kind", RandomTraffic)
    source = kind(bench, seed, window=window, **(traffic or {}))
    await source.run(count)
    bench.clear_backpressure()
    await bench.finish(limit=100_000)
    bench.log.info("%s seed %d (run seed %d): %d reads, %d writes checked",
                   knob, seed, test_seed(), bench.sb.read_count, bench.sb.write_count)
    assert bench.sb.read_count + bench.sb.write_count >= count, "fewer responses than transactions"


# RECEIVE DELAY AT ITS ENDS
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_slow_return_min_latency(dut):
    # The longest receive delay against the shortest latency leaves the collision level barely in time
    await run(dut, "rx10", env=dict(rx_delay=10), var_lat=1, lat=3, devices=dict(refresh_prob=0.5))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_fast_return_clk4(dut):
    await run(dut, "rx4", env=dict(rx_delay=4), ck_div=1, var_lat=1, lat=3)


# XIP PREFETCH AGAINST WRITES
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_deep_prefetch(dut):
    await run(dut, "prefetch", regs={"CTRL": 2}, window=0x400, traffic=dict(xip_share=0.6, write_share=0.3))


# LONG PAUSES AND SHORT LIMITS
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_long_pauses(dut):
    # 30 data periods at latency 4 and clk/2: (30 + 4 + 8 + 1) * 2 cycles
    await run(dut, "pauses", var_lat=1, lat=4, cs_max=86, timeout=24,
              devices=dict(pause_prob=0.15, pause_len=(1, 6)))


# WRITE PRIORITY EXTREMES
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_writes_always_first(dut):
    await run(dut, "wrage0", regs={"SCHED": 0}, window=0x400, traffic=dict(write_share=0.5))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_writes_never_promoted(dut):
    await run(dut, "wrage255", regs={"SCHED": 0xFF}, window=0x400, ready=0.5, traffic=dict(write_share=0.5))


# SMALLEST REGIONS AND PAGES
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_small_pages(dut):
    await run(dut, "pages", size_lg=0, page_lg=7, wrap_mode=1, wrap_lg=7, window=0x1000)


# SAME ID WITH LOCAL ERRORS
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def corner_same_id_errors(dut):
    await run(dut, "sameid", traffic=dict(kind=FewIdTraffic), ready=0.4)
