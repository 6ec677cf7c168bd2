import random

import cocotb

from traffic.bench import RandomTraffic, TrafficBench
from env.els_env import test_seed
from stress_trace import attach

COUNT = 150


def seed_of(knob, run_seed=None):
    """Bench seed of one knob set, drawn from the run's seed so every test differs."""
    run_seed = test_seed() if run_seed is None else run_seed
    return random.Random(f"stress:{knob}:{run_seed}").randrange(1, 1 << 30)


def data_periods(lat, ck_div, cs_max):
    return (cs_max >> (1 + ck_div)) - (4 + 2 * lat + 1)


def short_limit(rng, lat, ck_div, low=6, high=40):
    """A CS# limit that leaves between low and high data periods, with a timeout that fits."""
    periods = rng.randint(low, high)
    cs_max = (periods + 4 + 2 * lat + 1) << (1 + ck_div)
    cs_max += rng.randrange(1 << (1 + ck_div))
    return dict(cs_max=cs_max, timeout=min(32, data_periods(lat, ck_div, cs_max)))


def random_cs(rng):
    """Random settings of one CS that every commit rule accepts."""
    fields = dict(
        var_lat=rng.randrange(2),
        lat=rng.choice([3, 4, 5, 6, 7, 8, 12, 16]),
        ck_div=rng.choice([0, 0, 1]),
        wrap_mode=rng.randrange(2),
        wrap_lg=rng.randint(4, 7),
        page_lg=rng.choice([7, 8, 9, 10, 12]),
    )
    if rng.random() < 0.5:
        fields.update(short_limit(rng, fields["lat"], fields["ck_div"]))
    return fields


async def run(dut, knob, run_seed, count, ready=0.3, valid=0.2, window=0x1000, pauses=0.0,
              traffic=None, sched=None, **fields):
    seed = seed_of(knob, run_seed)
    bench = TrafficBench(dut, seed=seed)
    overrides = fields.pop("overrides", None)
    await bench.start(watchdog=600_000, overrides=overrides, **fields)
    attach(bench)
    if sched is not None:
        await bench.env.write_reg("SCHED", sched)
    for cs in range(4):
        device = bench.env.device(cs)
        device.pause_prob = pauses
        device.pause_len = (1, 4)
    bench.env.set_backpressure(ready=ready, valid=valid, burst=(1, 6))
    source = RandomTraffic(bench, seed, window=window, **(traffic or {}))
    await source.run(count)
    bench.clear_backpressure()
    await bench.finish(limit=100_000)
    bench.log.info("%s seed %d (run seed %d): %d reads, %d writes checked",
                   knob, seed, run_seed, bench.sb.read_count, bench.sb.write_count)
    assert bench.sb.read_count + bench.sb.write_count >= count, "fewer responses than transactions"


# KNOB SETS
async def fixed_latency(dut, run_seed, count=COUNT):
    rng = random.Random(seed_of("fixed:cfg", run_seed))
    await run(dut, "fixed", run_seed, count, lat=rng.choice([3, 4, 6, 9, 16]), var_lat=0, window=0x800)


async def variable_pauses(dut, run_seed, count=COUNT):
    await run(dut, "variable", run_seed, count, var_lat=1, pauses=0.05,
              overrides={1: {"ck_div": 1}, 3: {"ck_div": 1}})


async def clk4(dut, run_seed, count=COUNT):
    rng = random.Random(seed_of("clk4:cfg", run_seed))
    await run(dut, "clk4", run_seed, count, ck_div=1, var_lat=rng.randrange(2), lat=rng.choice([3, 6, 10]), pauses=0.02)


async def wrap_mode(dut, run_seed, count=COUNT):
    rng = random.Random(seed_of("wrap:cfg", run_seed))
    await run(dut, "wrap", run_seed, count, wrap_mode=1, wrap_lg=rng.randint(4, 7), page_lg=rng.choice([7, 8]),
              traffic=dict(max_bytes=256))


async def short_cs_limit(dut, run_seed, count=COUNT):
    rng = random.Random(seed_of("limit:cfg", run_seed))
    lat = rng.choice([3, 6, 8])
    await run(dut, "limit", run_seed, count, lat=lat, var_lat=1, pauses=0.03, **short_limit(rng, lat, 0, 6, 24))


async def heavy_backpressure(dut, run_seed, count=COUNT):
    await run(dut, "backpressure", run_seed, count, ready=0.7, valid=0.5, window=0x600, sched=(2 << 8) | 1,
              traffic=dict(write_share=0.5, xip_share=0.3))


async def mixed_settings(dut, run_seed, count=COUNT):
    rng = random.Random(seed_of("mixed:cfg", run_seed))
    overrides = {cs: random_cs(rng) for cs in range(4)}
    dut._log.info("per-CS settings: %s", overrides)
    await run(dut, "mixed", run_seed, count, overrides=overrides, pauses=0.02, ready=0.4, valid=0.3)


# TESTS ON THE RUN SEED
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_fixed_latency(dut):
    await fixed_latency(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_variable_pauses(dut):
    await variable_pauses(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_clk4(dut):
    await clk4(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_wrap_mode(dut):
    await wrap_mode(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_short_limit(dut):
    await short_cs_limit(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_heavy_backpressure(dut):
    await heavy_backpressure(dut, test_seed())


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_mixed_settings(dut):
    await mixed_settings(dut, test_seed())
