import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror, device_words, incr_range
from model import psram_phy as pm

MB = 1 << 20


def check_bursts(bursts, cfg):
    period = 2 * (1 + cfg.ck_div)
    seen = set()
    for burst in bursts:
        if burst["cs"] != cfg.cs or burst["kind"] not in ("read", "write"):
            continue
        seen.add(burst["kind"])
        latency = (2 if burst["long_latency"] else 1) * cfg.lat
        assert burst["ck_div"] == cfg.ck_div, f"burst at CK ratio {burst['ck_div']}"
        assert burst["data_start"] == pm.CA_PERIODS + latency
        if burst["kind"] == "write":
            assert burst["periods"] == pm.CA_PERIODS + latency + burst["data_periods"], \
                f"write burst of {burst['periods']} periods at latency {latency}"
        assert burst["low_cycles"] == burst["periods"] * period + 1, \
            f"CS# low {burst['low_cycles']} cycles for {burst['periods']} periods"
    assert seen == {"read", "write"}, f"traffic bursts seen: {seen}"


async def exercise(env, mirror, rng, cs, address):
    cfg = env.cs_cfg[cs]
    mark = env.snapshot()
    data = bytes(rng.randrange(256) for _ in range(48))
    assert (await env.sys.write(address + 1, data)).resp == AxiResp.OKAY
    mirror.write(address + 1, data)
    result = await env.sys.read(address + 1, len(data))
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(address + 1, len(data)), \
        f"lat {cfg.lat} ck_div {cfg.ck_div} var {cfg.var_lat}: read back"
    fetch = await env.xip.read(address & ~63, 64)
    assert fetch.data == mirror.expect(address & ~63, 64)
    check_bursts(env.since(mark)[cs >> 1]["bursts"], cfg)


@cocotb.test()
async def top_fixed_latency(dut):
    """Fixed latency counts twice at clk/2 and clk/4, across the latency range."""
    env = await ElsEnv.bring_up(dut, {}, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for step, (ck_div, lat) in enumerate(((0, 3), (0, 6), (0, 16), (1, 3), (1, 8), (1, 16))):
        await env.configure_cs(0, base=0, ck_div=ck_div, lat=lat)
        assert env.device(0).cfg == pm.device_cfg(lat, True, 32), "commit did not send the device CFG"
        await exercise(env, mirror, rng, 0, 0x400 * (step + 1))
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_var_latency(dut):
    """Variable latency doubles only on a refresh collision, including the first access."""
    env = await ElsEnv.bring_up(dut, {}, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for step, (cs, ck_div, lat) in enumerate(((0, 0, 4), (1, 1, 7), (2, 0, 3), (3, 1, 16))):
        base = cs * MB
        await env.configure_cs(cs, base=base, var_lat=1, ck_div=ck_div, lat=lat)
        device = env.device(cs)
        assert device.cfg == pm.device_cfg(lat, False, 32)
        device.refresh_prob = 0.5
        device.force_collision = [True]
        for round_index in range(3):
            await exercise(env, mirror, rng, cs, base + 0x400 * (round_index + 1))
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_var_latency_rx(dut):
    """Variable latency 3 at clk/2 for every receive delay from 4 to 10, with and without a collision."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0, var_lat=1, lat=3)}, watchdog=80_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    device = env.device(0)
    device.refresh_prob = 0.0
    for rx_delay in range(pm.RX_DELAY_RANGE[0], pm.RX_DELAY_RANGE[1] + 1):
        await env.wait_idle()
        env.phy[0].rx_delay = rx_delay
        dut._log.info("receive delay %d cycles", rx_delay)
        for collision in (False, True):
            device.force_collision = [collision] * 3
            address = 0x400 * rx_delay + (0x100 if collision else 0)
            data = bytes(rng.randrange(256) for _ in range(16))
            assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
            mirror.write(address, data)
            result = await env.sys.read(address, len(data))
            assert result.data == mirror.expect(address, len(data)), \
                f"receive delay {rx_delay}, collision {collision}: read back"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_data_periods(dut):
    """Single transactions use one data period per device word of their byte range, at any alignment."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0), 2: dict(base=2 * MB, ck_div=1)}, watchdog=80_000)
    await env.write_reg("CTRL", 0)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    # (offset, bytes, beat size): the range of an INCR burst ends with its last whole beat
    cases = ((0x100, 16, 3), (0x201, 48, 3), (0x302, 5, 3), (0x407, 2, 3), (0x407, 2, 0),
             (0x500, 1, 3), (0x500, 1, 0), (0x601, 1, 0), (0x603, 6, 1), (0x705, 9, 2))
    for cs in (0, 2):
        for offset, length, size in cases:
            address = env.cs_cfg[cs].base + offset
            first, last = incr_range(offset, length, size)
            words = device_words(first, last)
            data = bytes(rng.randrange(256) for _ in range(length))
            await env.wait_idle()
            mark = env.snapshot()
            assert (await env.sys.write(address, data, size=size)).resp == AxiResp.OKAY
            mirror.write(address, data)
            await env.wait_idle()
            result = await env.sys.read(address, length, size=size)
            assert result.data == mirror.expect(address, length)
            bursts = [b for b in env.since(mark)[cs >> 1]["bursts"] if b["kind"] in ("read", "write")]
            summary = [(b["kind"], 2 * b["word_addr"], b["data_periods"]) for b in bursts]
            label = f"{length} bytes at {offset:#x} in beats of {1 << size}"
            assert len(bursts) == 2, f"{label}: bursts {summary}"
            for burst in bursts:
                assert 2 * burst["word_addr"] == first & ~1, f"{label}: bursts {summary}"
                assert burst["data_periods"] == words, \
                    f"{label}: bytes {first:#x} to {last:#x} cover {words} device words, bursts {summary}"
    mirror.check_logs()
    env.check_models()
