import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import CsConfig, ElsEnv, project_templates
from env.mirror import Mirror
from top_bench import configure, preload

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 2: dict(base=2 * MB, ck_div=1)}


@cocotb.test()
async def top_reset_burst(dut):
    """A reset in the middle of a write burst keeps every other device byte, and the block restarts cleanly."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=80_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await preload(env, mirror, rng, REGIONS, 0x100, 256)

    # RESET WHILE CS0 TAKES WRITE DATA
    device = env.device(0)
    cut_start, cut_length = 0x800, 1024
    env.sys.init_write(cut_start, bytes(rng.randrange(256) for _ in range(cut_length)))
    await env.wait_for(lambda: device.burst is not None and device.burst.kind == "write"
                       and device.burst.data_periods > 8, limit=5_000)
    logged = len(device.write_log)
    await env.reset()

    # FIRST CYCLE AFTER RESET
    assert await env.read_reg("ID") == rm.ID_VALUE
    assert all(env.device(cs).burst is None for cs in range(4)), "a CS# is still low after reset"
    await configure(env, REGIONS)

    # EVERY OTHER BYTE IS KEPT
    for cs, fields in REGIONS.items():
        address = fields["base"] + 0x100
        result = await env.sys.read(address, 256)
        assert result.resp == AxiResp.OKAY
        assert result.data == mirror.expect(address, 256), f"CS{cs} contents after a reset"
    cut = device.write_log[len(mirror.log[0]):]
    assert len(device.write_log) >= logged
    assert all(cut_start <= offset < cut_start + cut_length for offset, _ in cut), \
        "bytes outside the interrupted write changed"
    for offset, value in cut:
        mirror.mem[(0, offset)] = value
    mirror.log[0].extend(cut)

    # NEW TRAFFIC
    for cs, fields in REGIONS.items():
        address = fields["base"] + 0x1203
        data = bytes(rng.randrange(256) for _ in range(100))
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
        result = await env.sys.read(address, 100)
        assert result.data == mirror.expect(address, 100), f"CS{cs} after a reset"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_reset_sleep(dut):
    """After a reset during deep power-down, firmware wakes the device before the first access."""
    regions = {0: dict(base=0 * MB, var_lat=1, lat=5), 1: dict(base=1 * MB)}
    env = await ElsEnv.bring_up(dut, regions, watchdog=80_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await preload(env, mirror, rng, regions, 0x40, 64)

    await env.sleep(0)
    await env.sleep(1, hybrid=True)
    assert env.device(0).state == "dpd" and env.device(1).state == "hs"
    await env.reset()
    mirror.lose(0)

    # WAKE, THEN A COLLISION ON THE FIRST ACCESS
    await configure(env, regions, wake=True)
    env.device(0).force_collision = [True]
    for cs, fields in regions.items():
        assert env.device(cs).state in ("awake", "waking") and env.phy[0].cycle >= env.device(cs).wake_at
        address = fields["base"] + 0x40
        result = await env.sys.read(address, 64)
        assert result.resp == AxiResp.OKAY
        assert result.data == mirror.expect(address, 64), f"CS{cs} after wake"
    assert not env.device(0).force_collision, "the first access did not take the forced collision"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_reset_values(dut):
    """While in reset every PHY output sits at its reset value, also after bursts with other codes."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=40_000)
    await env.set_codes(2, 3, [17, 15, 16, 18, 14, 16, 17, 15])
    mirror = Mirror(env)
    for cs, fields in REGIONS.items():
        address = fields["base"] + 0x300
        assert (await env.sys.write(address, bytes(range(64)))).resp == AxiResp.OKAY
        mirror.write(address, bytes(range(64)))
        result = await env.sys.read(address, 64)
        assert result.data == mirror.expect(address, 64)
    await env.reset()
    errors = [error for phy in env.phy for error in phy.reset_value_errors] + env.reset_port_errors
    assert not errors, f"{len(errors)} reset value differences, first: {errors[0]}"
    env.check_models()


@cocotb.test()
async def top_reset_stale_words(dut):
    """Words the PHY returns after a short reset, for a read it cut, are dropped and the next bursts read correctly."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=80_000, rx_delay=10)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for phy in env.phy:
        phy.flush_on_reset = False
    await preload(env, mirror, rng, REGIONS, 0x200, 512)

    # CUT TWO READS IN THEIR DATA PHASE
    for cs, fields in REGIONS.items():
        env.sys.init_read(fields["base"] + 0x200, 512, arid=cs)
    device = env.device(0)
    await env.wait_for(lambda: device.burst is not None and device.burst.kind == "read"
                       and device.burst.data_periods > 4, limit=5_000)
    await env.reset(cycles=2)
    returned = [phy.returned for phy in env.phy]
    await env.wait_for(lambda: all(phy.idle() for phy in env.phy), limit=50)
    late = [phy.returned - count for phy, count in zip(env.phy, returned)]
    dut._log.info("words returned from four cycles after reset on: %s", late)
    assert late[0] > 0, "no word came back after reset, so the case was not built"

    # RECONFIGURE RIGHT AWAY
    await configure(env, REGIONS)
    for cs, fields in REGIONS.items():
        for offset, length in ((0x200, 512), (0x2F1, 33)):
            address = fields["base"] + offset
            result = await env.sys.read(address, length, arid=cs)
            assert result.resp == AxiResp.OKAY
            assert result.data == mirror.expect(address, length), f"CS{cs} read at {address:#x} after a short reset"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_reset_first_burst(dut):
    """Firmware that programs the read template, enables a CS and reads right after reset gets correct data."""
    regions = {0: dict(base=0)}
    env = await ElsEnv.bring_up(dut, regions, watchdog=40_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await preload(env, mirror, rng, regions, 0x40, 16)

    # SHORTEST FIRMWARE PATH: READ TEMPLATE, EN, VALID, WAKE TIME, COMMIT
    # The enabling commit wakes the device first, so the device's own wake time is programmed
    await env.reset()
    released = env.phy[0].cycle - 4
    await env.write_template(rm.TMPL_RD, project_templates()[rm.TMPL_RD])
    cfg = CsConfig(cs=0, base=0, size_lg=0)
    await env.write_reg("CS_CFG", cfg.cfg_word(), 0)
    await env.write_reg("CS_WAKE_TIME", env.device(0).wake_time, 0)
    await env.write_reg("CS_STROBE", 1 << rm.STROBE_VALID, 0)
    await env.write_reg("COMMIT", 1 << rm.COMMIT_CS_LSB)
    while (await env.read_reg("COMMIT")) & 1 << rm.COMMIT_CS_LSB:
        pass
    env.cs_cfg[0] = cfg
    env.phy[0].set_cs_max(0, cfg.cs_max)
    mark = env.snapshot()
    result = await env.sys.read(0x40, 16)
    assert result.resp == AxiResp.OKAY and result.data == mirror.expect(0x40, 16), "first read after reset"
    first = env.since(mark)[0]["bursts"][0]
    dut._log.info("first burst: CS# fell %d cycles after rst_n rose", first["start"] - released)
    mirror.check_logs()
    env.check_models()
