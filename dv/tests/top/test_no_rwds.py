import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20


async def silent_device(dut, regions, silent_cs, watchdog):
    env = await ElsEnv.bring_up(dut, regions, watchdog=watchdog)
    mirror = Mirror(env)
    channel = silent_cs >> 1
    other = silent_cs ^ 1
    await env.write_reg("CTRL", 0)  # no prefetch, so no fill of its own can time out later
    await env.write_reg("IRQ_EN", 0x3F)
    assert int(dut.irq.value) == 0, "irq before any error"

    # WRITES STILL LAND
    for cs in (silent_cs, other):
        address = regions[cs]["base"] + 0x80
        data = bytes(range(40))
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
    env.device(silent_cs).no_rwds = True

    # SILENT READS END IN SLVERR
    address = regions[silent_cs]["base"] + 0x80
    await env.wait_idle()
    mark = env.snapshot()
    result = await env.sys.read(address, 40, arid=1)
    bursts = [b for b in env.since(mark)[channel]["bursts"] if b["cs"] == silent_cs]
    dut._log.info("silent CS%d: %d bursts, CS# low %s cycles", silent_cs, len(bursts),
                  [b["low_cycles"] for b in bursts])
    cfg = env.cs_cfg[silent_cs]
    assert bursts and all(b["kind"] == "read" for b in bursts)
    if cfg.data_periods_limit() > 20 + cfg.timeout:
        assert len(bursts) == 1, "a timeout far from the CS# limit ends the only burst"
        assert bursts[0]["data_periods"] >= cfg.timeout, \
            f"burst ended after {bursts[0]['data_periods']} data periods, timeout is {cfg.timeout}"
    else:
        assert len(bursts) <= 3, "the timeout count carries across pieces cut at the CS# limit"
    assert result.resp == AxiResp.SLVERR, f"read of a silent device answered {result.resp}"
    err = await env.read_reg("ERR")
    assert err >> rm.ERR_TIMEOUT_LSB & 3 == 1 << channel, f"ERR {err:#x} after a timeout on channel {channel}"
    assert (await env.read_reg("IRQ")) & (1 << channel)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq after a timeout"

    fetch = await env.xip.read(regions[silent_cs]["base"] + 0x1C0, 64, arid=2)
    assert fetch.resp == AxiResp.SLVERR, f"XIP read of a silent device answered {fetch.resp}"
    result = await env.sys.read(regions[silent_cs]["base"] + 0x301, 300, arid=3)
    assert result.resp == AxiResp.SLVERR

    # THE CHANNEL STAYS IN SERVICE
    result = await env.sys.read(regions[other]["base"] + 0x80, 40, arid=1)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(regions[other]["base"] + 0x80, 40), "other device after a timeout"
    await env.wait_idle()
    await env.write_reg("ERR", 0x3F)
    await ClockCycles(dut.clk, 2)
    assert (await env.read_reg("ERR")) == 0
    assert int(dut.irq.value) == 0, "irq after ERR was cleared"

    # THE DEVICE RECOVERS
    env.device(silent_cs).no_rwds = False
    result = await env.sys.read(address, 40, arid=1)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(address, 40), "silent device after it recovered"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_no_rwds(dut):
    """A device that never toggles RWDS: SLVERR, ERR.TIMEOUT and irq, and no hang."""
    regions = {0: dict(base=0 * MB), 1: dict(base=1 * MB)}
    await silent_device(dut, regions, 0, watchdog=60_000)


@cocotb.test()
async def top_no_rwds_slow(dut):
    """The same at clk/4, latency 16, variable latency and a CS# limit that cuts every piece."""
    # P = 180 >> 2 = 45 periods, D = 45 - (4 + 32 + 1) = 8 data periods
    slow = dict(ck_div=1, lat=16, var_lat=1, cs_max=180, timeout=8)
    regions = {2: dict(base=2 * MB, **slow), 3: dict(base=3 * MB, **slow)}
    await silent_device(dut, regions, 3, watchdog=150_000)
