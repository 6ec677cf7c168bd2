import cocotb

from bench import RandomTraffic, TrafficBench


async def run_random(dut, seed, count, ready, valid, window, **fields):
    bench = TrafficBench(dut, seed=seed)
    await bench.start(watchdog=400_000, **fields)
    bench.env.set_backpressure(ready=ready, valid=valid, burst=(1, 6))
    traffic = RandomTraffic(bench, seed, window=window)
    await traffic.run(count)
    bench.clear_backpressure()
    await bench.finish()
    bench.log.info("seed %d: %d transactions, %d reads and %d writes checked", seed, count, bench.sb.read_count, bench.sb.write_count)
    assert bench.sb.read_count + bench.sb.write_count >= count, "fewer responses than transactions"


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def random_fixed_latency(dut):
    await run_random(dut, seed=41, count=300, ready=0.3, valid=0.2, window=0x800)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def random_heavy_backpressure(dut):
    # device wrap commands, short pages and a short CS# limit make many pieces and joins
    await run_random(dut, seed=42, count=250, ready=0.6, valid=0.4, window=0x4000, wrap_mode=1, wrap_lg=6, page_lg=8, cs_max=200)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def random_variable_latency_pauses(dut):
    bench_seed = 43
    bench = TrafficBench(dut, seed=bench_seed)
    await bench.start(watchdog=400_000, var_lat=1, overrides={1: {"ck_div": 1}, 3: {"ck_div": 1}})
    for cs in range(4):
        device = bench.env.device(cs)
        device.pause_prob = 0.05
        device.pause_len = (1, 4)
    bench.env.set_backpressure(ready=0.3, valid=0.2, burst=(1, 6))
    traffic = RandomTraffic(bench, bench_seed, window=0x2000)
    await traffic.run(250)
    bench.clear_backpressure()
    await bench.finish()


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def random_write_priority(dut):
    # a short write age and a low watermark make writes pass queued reads often
    bench = TrafficBench(dut, seed=44)
    await bench.start(watchdog=400_000)
    await bench.env.write_reg("SCHED", (2 << 8) | 1)
    bench.env.set_backpressure(ready=0.2, valid=0.1, burst=(1, 4))
    traffic = RandomTraffic(bench, 44, window=0x600, write_share=0.5, xip_share=0.2)
    await traffic.run(250)
    bench.clear_backpressure()
    await bench.finish()
