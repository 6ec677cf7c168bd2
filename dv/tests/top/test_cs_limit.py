import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror, incr_range

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB, cs_max=70, timeout=16),
    2: dict(base=2 * MB, ck_div=1, cs_max=180, timeout=16),
}


def traffic_bursts(env, mark, cs):
    delta = env.since(mark)[cs >> 1]
    return [b for b in delta["bursts"] if b["cs"] == cs and b["kind"] in ("read", "write")]


@cocotb.test()
async def top_cs_limit(dut):
    """Long reads and writes under a small CS# limit, with and without RWDS pauses."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=150_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs, fields in REGIONS.items():
        cfg = env.cs_cfg[cs]
        limit_bytes = 2 * cfg.data_periods_limit()
        address = fields["base"] + 0x203
        data = bytes(rng.randrange(256) for _ in range(256))

        # LONG WRITE
        mark = env.snapshot()
        result = await env.sys.write(address, data, awid=1)
        assert result.resp == AxiResp.OKAY
        mirror.write(address, data)
        await env.wait_idle()  # B is posted, so the device bursts may still be running
        writes = [b for b in traffic_bursts(env, mark, cs) if b["kind"] == "write"]
        first, last = incr_range(address, len(data))
        needed = -(-(last - (first & ~1) + 1) // limit_bytes)
        assert len(writes) >= needed, \
            f"CS{cs}: {len(writes)} write bursts for bytes {first:#x} to {last:#x}, limit {limit_bytes} bytes each"
        for burst in writes:
            assert burst["low_cycles"] <= cfg.cs_max

        # LONG READS
        for _ in range(2):
            result = await env.sys.read(address, len(data), arid=2)
            assert result.resp == AxiResp.OKAY
            assert result.data == mirror.expect(address, len(data)), f"CS{cs} read after write"
            line = fields["base"] + 0x240
            fetch = await env.xip.read(line, 128, arid=3)
            assert fetch.resp == AxiResp.OKAY
            assert fetch.data == mirror.expect(line, 128), f"CS{cs} XIP read"

        # PAUSES FORCE CUTS
        env.device(cs).pause_prob = 0.08
        env.device(cs).pause_len = (2, 6)
        mark = env.snapshot()
        for offset in (0x000, 0x101, 0x300):
            start = fields["base"] + offset
            result = await env.sys.read(start, 200, arid=4)
            assert result.resp == AxiResp.OKAY, f"CS{cs} read with pauses: {result.resp}"
            assert result.data == mirror.expect(start, 200), f"CS{cs} read with pauses at {start:#x}"
        reads = [b for b in traffic_bursts(env, mark, cs) if b["kind"] == "read"]
        longest = max(b["low_cycles"] for b in reads)
        dut._log.info("CS%d: %d read bursts with pauses, longest CS# low %d of %d cycles",
                      cs, len(reads), longest, cfg.cs_max)
        assert longest <= cfg.cs_max
        env.device(cs).pause_prob = 0.0

    assert (await env.read_reg("ERR")) == 0, "no error expected"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_commit_refused(dut):
    """Refused commits send nothing and leave the CS# limit and latency in force."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0, cs_max=70, timeout=16)}, watchdog=60_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    device = env.device(0)
    base = dict(base=0, cs_max=70, timeout=16)

    # P = 34 >> 1 = 17 periods leaves no data period; a timeout of 19 exceeds D = 18
    refusals = [dict(cs_max=34), dict(timeout=19), dict(lat=17), dict(wrap_lg=3), dict(page_lg=6)]
    for change in refusals:
        fields = dict(base, **change)
        sent = len(device.reg_log)
        await env.configure_cs(0, send="lat" not in change, expect_refused=True, **fields)
        assert len(device.reg_log) == sent, f"refused commit {change} reached the device"
        assert env.cs_cfg[0].cs_max == 70

        address = 0x100 + rng.randrange(0x100)
        data = bytes(rng.randrange(256) for _ in range(150))
        mark = env.snapshot()
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
        result = await env.sys.read(address, len(data))
        assert result.resp == AxiResp.OKAY
        assert result.data == mirror.expect(address, len(data)), f"traffic after refused commit {change}"
        for burst in env.since(mark)[0]["bursts"]:
            if burst["kind"] in ("read", "write"):
                assert burst["data_periods"] <= env.cs_cfg[0].data_periods_limit(), \
                    f"burst of {burst['data_periods']} data periods after refused commit {change}"
        await env.write_reg("ERR", 0x3F)

    await env.configure_cs(0, **base)
    mirror.check_logs()
    env.check_models()
