import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB),
    1: dict(base=1 * MB, var_lat=1, lat=4),
    2: dict(base=2 * MB, ck_div=1),
    3: dict(base=3 * MB, var_lat=1, lat=7, cs_max=90, timeout=20),
}


@cocotb.test()
async def top_rwds_pause(dut):
    """RWDS pauses mid-burst on every device; reads stay correct and raise no error."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=150_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs, fields in REGIONS.items():
        address = fields["base"] + 0x100
        data = bytes(rng.randrange(256) for _ in range(512))
        assert (await env.sys.write(address, data, awid=cs)).resp == AxiResp.OKAY
        mirror.write(address, data)
        device = env.device(cs)
        device.pause_prob = 0.12
        device.pause_len = (1, 6)

    mark = env.snapshot()
    for _ in range(24):
        cs = rng.randrange(4)
        base = REGIONS[cs]["base"] + 0x100
        start = base + rng.randrange(400)
        length = rng.randint(1, base + 512 - start)
        if rng.random() < 0.3:
            line = start & ~63
            result = await env.xip.read(line, 64, arid=rng.randrange(16))
            start, length = line, 64
        else:
            result = await env.sys.read(start, length, arid=rng.randrange(8))
        assert result.resp == AxiResp.OKAY, f"CS{cs} read at {start:#x}: {result.resp}"
        assert result.data == mirror.expect(start, length), f"CS{cs} read at {start:#x} with pauses"

    paused = sum(1 for delta in env.since(mark) for burst in delta["bursts"] if burst["kind"] == "read")
    assert paused > 0
    assert (await env.read_reg("ERR")) == 0, "pauses must not raise an error"
    mirror.check_logs()
    env.check_models()
