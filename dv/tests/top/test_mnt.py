import random

import cocotb
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv, project_templates
from env.mirror import Mirror
from model import psram_phy as pm

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 1: dict(base=1 * MB), 2: dict(base=2 * MB)}


async def round_trip(env, mirror, rng, address, length=48):
    data = bytes(rng.randrange(256) for _ in range(length))
    assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
    mirror.write(address, data)
    result = await env.sys.read(address, length)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(address, length), f"round trip at {address:#x}"


@cocotb.test()
async def top_mnt_reg_wake(dut):
    """Device register writes and power-down, sleep and wake through MNT, each on a disabled CS."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=100_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    # CFG WRITE THROUGH MNT, THEN THE MATCHING COMMIT
    device = env.device(2)
    await round_trip(env, mirror, rng, 2 * MB + 0x41)
    await env.disable_cs(2)
    value = pm.device_cfg(lat=7, fixed=True, wrap_bytes=64)
    await env.send_device_cfg(2, value)
    assert device.reg_log[-1][1:] == (pm.DEV_REG_CFG, value), f"device saw {device.reg_log[-1:]}"
    assert device.cfg == value
    await env.configure_cs(2, send=False, base=2 * MB, lat=7, wrap_lg=6)
    await round_trip(env, mirror, rng, 2 * MB + 0x41)

    # A FIRMWARE ENTRY OF ITS OWN
    value = pm.device_cfg(lat=4, fixed=True, wrap_bytes=32)
    entry = project_templates({2: value})[rm.TMPL_CFG_BASE + 2]
    await env.write_template(12, entry)
    await env.disable_cs(2)
    await env.mnt(2, rm.OP_REG, 12)
    assert device.cfg == value
    await env.configure_cs(2, send=False, base=2 * MB, lat=4)
    await round_trip(env, mirror, rng, 2 * MB + 0x300)

    # MNT IS REFUSED WHILE BUSY
    await env.write_reg("MNT", rm.mnt(3, rm.OP_WAKE))
    await env.write_reg("MNT", rm.mnt(3, rm.OP_WAKE), error=True)
    await env.wait_idle()

    # HYBRID SLEEP KEEPS THE DATA
    await round_trip(env, mirror, rng, 0x123, 100)
    await env.sleep(0, hybrid=True)
    assert env.device(0).state == "hs"
    mark = env.snapshot()
    await env.wake(0)
    pulses = [b for b in env.since(mark)[0]["bursts"] if b["cs"] == 0]
    assert len(pulses) == 1 and pulses[0]["periods"] == 0, f"wake op drove {pulses}"
    assert pulses[0]["low_cycles"] == env.cs_cfg[0].wake_pulse, \
        f"wake pulse of {pulses[0]['low_cycles']} cycles, WAKE_PULSE is {env.cs_cfg[0].wake_pulse}"
    await env.configure_cs(0, base=0)
    result = await env.sys.read(0x123, 100)
    assert result.data == mirror.expect(0x123, 100), "data after hybrid sleep"

    # DEEP POWER-DOWN LOSES IT
    await round_trip(env, mirror, rng, MB + 0x80, 64)
    await env.sleep(1)
    assert env.device(1).state == "dpd"
    await env.wake(1)
    mirror.lose(1)
    assert env.device(1).cfg == pm.CFG_POWER_UP
    await env.configure_cs(1, base=MB)
    result = await env.sys.read(MB + 0x80, 64)
    assert result.data == mirror.expect(MB + 0x80, 64), "contents after deep power-down"
    await round_trip(env, mirror, rng, MB + 0x200)

    mirror.check_logs()
    env.check_models()
