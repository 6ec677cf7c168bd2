import cocotb
from cocotb.triggers import ClockCycles

from model import tlm
from pwr_bench import ALL_HYBRID, PS_AWAKE, REGIONS, PwrBench
from traffic.bench import RandomTraffic

WAKE_TIME = 1200  # the harness default


async def bring_up(bench, label):
    """Firmware after a reset: templates, then one commit per CS and no wake of its own."""
    env = bench.env
    await env.load_templates()
    for cs, base in REGIONS.items():
        start = bench.watch.cycle()
        await bench.configure(cs, base=base)
        end = bench.watch.cycle()
        wakes = bench.bursts(cs, "wake", start, end)
        assert len(wakes) == 1, f"{label}: CS{cs} got {len(wakes)} wake pulses from its enable commit"
        clocked = [b for b in bench.bursts(cs, None, start) if b["kind"] != "wake"]
        assert clocked and clocked[0]["start"] >= wakes[0]["end"] + WAKE_TIME, \
            f"{label}: CS{cs} saw CK before its wake time after the enable wake had ended"
        state = (await bench.power_status()) >> 2 * cs & 3
        assert state == PS_AWAKE, f"{label}: CS{cs} in power state {state} after its enable"


async def read_back(bench):
    events = []
    for cs, base in REGIONS.items():
        events.append(bench.read(base, 0x2000, arid=cs))
        events.append(bench.fetch(base + 0x400, 256, arid=cs))
    results = await bench.wait(*events)
    assert all(int(result.resp) == tlm.RESP_OKAY for result in results), "a read after the wake was not OKAY"


async def loaded_bench(dut, seed, modes):
    bench = PwrBench(dut, seed=seed, eye="default")
    await bench.start(watchdog=800_000, trained=False)
    bench.model.strict_wake = True
    await bench.set_modes(modes)
    await RandomTraffic(bench, seed, window=0x2000, error_rate=0).run(150, in_flight=8)
    await bench.drain()
    return bench


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_in_deep_power_down(dut):
    """DR-14: a reset while every device is in deep power-down, then enable commits and the first accesses."""
    bench = await loaded_bench(dut, 81, 0)
    await bench.enter()
    assert all(bench.env.device(cs).state == "dpd" for cs in REGIONS), "not every device is in deep power-down"
    await ClockCycles(dut.clk, 500)

    await bench.reset_now()
    await bench.release_with_accesses("reset in deep power-down")
    await bring_up(bench, "reset in deep power-down")
    await read_back(bench)
    for cs, base in REGIONS.items():
        await bench.wait(bench.write(base + 0x40, bench.data(64), awid=cs))
        await bench.wait(bench.read(base, 0x100, arid=cs))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_during_entry(dut):
    """Reset once the first entry op has reached a device but before pwr_ack rises."""
    bench = await loaded_bench(dut, 82, ALL_HYBRID)
    env = bench.env
    asked = bench.watch.cycle()
    bench.request(1)
    await env.wait_for(lambda: any(bench.sleep_entries(cs, asked) for cs in REGIONS), limit=20_000)
    assert str(dut.pwr_ack.value) == "0", "pwr_ack already high at the first entry op"
    asleep = [cs for cs in REGIONS if env.device(cs).state == "hs"]

    await bench.reset_now()
    await bench.release_with_accesses("reset during entry")
    await bring_up(bench, "reset during entry")
    await read_back(bench)
    bench.log.info("pwr_reset: reset during entry with CS %s already asleep", asleep)
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_during_sleep(dut):
    bench = await loaded_bench(dut, 83, ALL_HYBRID)
    await bench.enter()
    await ClockCycles(dut.clk, 1000)

    await bench.reset_now()
    await bench.release_with_accesses("reset during sleep")
    await bring_up(bench, "reset during sleep")
    await read_back(bench)
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_during_wake(dut):
    """Reset inside the first device's wake time, before any verify read."""
    bench = await loaded_bench(dut, 84, ALL_HYBRID)
    env = bench.env
    await bench.enter()
    await ClockCycles(dut.clk, 500)
    bench.request(0)
    await env.wait_for(lambda: env.device(0).state == "waking", limit=20_000)
    await ClockCycles(dut.clk, 300)
    waking = [cs for cs in REGIONS if env.device(cs).state == "waking"]

    await bench.reset_now()
    await bench.release_with_accesses("reset during wake")
    await bring_up(bench, "reset during wake")
    await read_back(bench)
    bench.log.info("pwr_reset: reset during wake with CS %s inside their wake time", waking)
    await bench.finish()
