import random

import cocotb
from cocotbext.axi import AxiBurstType, AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror
from model import psram_phy as pm

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB, wrap_mode=1, wrap_lg=6, cs_max=70, timeout=16),
    2: dict(base=2 * MB, wrap_mode=0, wrap_lg=5, cs_max=70, timeout=16),
}


def bursts_of(env, mark, cs, cmd):
    return [b for b in env.since(mark)[cs >> 1]["bursts"] if b["cs"] == cs and b["cmd"] == cmd]


@cocotb.test()
async def top_wrap_split(dut):
    """Wrap bursts split at the CS# limit resume in wrap order; linear-mode wraps stop at the container end."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    base = REGIONS[0]["base"]

    # FILL TWO CONTAINERS
    for cs in REGIONS:
        start = REGIONS[cs]["base"] + 0x400
        data = bytes(rng.randrange(256) for _ in range(256))
        assert (await env.sys.write(start, data)).resp == AxiResp.OKAY
        mirror.write(start, data)

    # DEVICE WRAP READ SPLIT AT THE LIMIT
    limit_bytes = 2 * env.cs_cfg[0].data_periods_limit()
    assert limit_bytes < 64
    address = base + 0x418
    mark = env.snapshot()
    result = await env.sys.read(address, 64, burst=AxiBurstType.WRAP)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(address, 64, AxiBurstType.WRAP), "split wrap read"
    wraps = bursts_of(env, mark, 0, pm.CMD_WRAP_RD)
    assert len(wraps) >= 2, f"64-byte wrap read under a {limit_bytes}-byte limit ran as {len(wraps)} wrap bursts"
    assert 2 * wraps[0]["word_addr"] == 0x418
    received = 2 * wraps[0]["data_periods"]
    resume = 0x400 + (0x18 + received) % 64
    assert 2 * wraps[1]["word_addr"] == resume, \
        f"second wrap burst at byte {2 * wraps[1]['word_addr']:#x}, expected {resume:#x}"

    # DEVICE WRAP WRITE SPLIT AT THE LIMIT
    address = base + 0x4B0
    data = bytes(rng.randrange(256) for _ in range(64))
    mark = env.snapshot()
    assert (await env.sys.write(address, data, burst=AxiBurstType.WRAP)).resp == AxiResp.OKAY
    mirror.write(address, data, AxiBurstType.WRAP)
    await env.wait_idle()
    wraps = bursts_of(env, mark, 0, pm.CMD_WRAP_WR)
    assert len(wraps) >= 2, f"64-byte wrap write ran as {len(wraps)} wrap bursts"
    result = await env.sys.read(base + 0x480, 64)
    assert result.data == mirror.expect(base + 0x480, 64), "data of a split wrap write"

    # XIP FILL, CRITICAL WORD FIRST
    line = base + 0x4C0
    mark = env.snapshot()
    fetch = await env.xip.read(line + 0x28, 8)
    assert fetch.resp == AxiResp.OKAY
    assert fetch.data == mirror.expect(line + 0x28, 8), "XIP critical word"
    fetch = await env.xip.read(line, 64)
    assert fetch.data == mirror.expect(line, 64), "XIP line after a split fill"
    wraps = bursts_of(env, mark, 0, pm.CMD_WRAP_RD)
    assert wraps and 2 * wraps[0]["word_addr"] == 0x4E8, "XIP fill starts with a wrap read at the critical word"

    # LINEAR-MODE WRAP ON CS2
    base2 = REGIONS[2]["base"]
    address = base2 + 0x438
    mark = env.snapshot()
    result = await env.sys.read(address, 64, burst=AxiBurstType.WRAP)
    assert result.data == mirror.expect(address, 64, AxiBurstType.WRAP), "linear-mode wrap read"
    for burst in bursts_of(env, mark, 2, pm.CMD_RD):
        first = 2 * burst["word_addr"]
        last = first + 2 * burst["data_periods"] - 1
        assert first // 64 == last // 64, f"linear piece {first:#x} to {last:#x} crosses the container end"
    address = base2 + 0x4F0
    data = bytes(rng.randrange(256) for _ in range(32))
    assert (await env.sys.write(address, data, burst=AxiBurstType.WRAP)).resp == AxiResp.OKAY
    mirror.write(address, data, AxiBurstType.WRAP)
    result = await env.sys.read(base2 + 0x4E0, 32)
    assert result.data == mirror.expect(base2 + 0x4E0, 32), "linear-mode wrap write"

    mirror.check_logs()
    env.check_models()
