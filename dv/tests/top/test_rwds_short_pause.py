import random

import cocotb
from cocotbext.axi import AxiBurstType, AxiResp

from env import regmap as rm
from env.els_env import ElsEnv
from env.mirror import Mirror
from top_bench import preload

MB = 1 << 20
TIMEOUT = 12
REGIONS = {0: dict(base=0 * MB, timeout=TIMEOUT, wrap_mode=0)}
PAGE = 1024
# (beats delivered, pause beats) of every read burst; no pause comes near TIMEOUT returned words
PLANS = ([(1, 3)], [(1, 10)], [(3, 9)], [(2, 10), (6, 8)], [(1, 6), (4, 10), (9, 4)])


async def check_read(env, mirror, address, length, burst, what):
    mark = env.snapshot()
    result = await env.sys.read(address, length, burst=burst, arid=1)
    if result.resp != AxiResp.OKAY:
        bursts = [(b["word_addr"] * 2, b["data_periods"], b["bytes_read"]) for b in env.since(mark)[0]["bursts"]]
        errors = await env.read_reg("ERR")
        raise AssertionError(f"{what} at {address:#x}: {AxiResp(result.resp).name}, ERR {errors:#x}, bursts "
                             f"(byte, data periods, bytes delivered) {bursts}")
    assert result.data == mirror.expect(address, length, burst), f"{what} at {address:#x}: data"
    errors = await env.read_reg("ERR")
    assert not errors >> rm.ERR_TIMEOUT_LSB & 1, f"{what} at {address:#x}: ERR {errors:#x} shows a timeout"


@cocotb.test()
async def top_rwds_short_pause(dut):
    """Reads whose every burst pauses RWDS for up to 10 beats, with TIMEOUT 12, each complete with OKAY and
    their data."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=200_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await preload(env, mirror, rng, REGIONS, 0, 0x800)
    device = env.device(0)

    for plan in PLANS:
        device.pause_plan = plan
        mark = env.snapshot()

        # WRAP OF TWO BEATS FROM THE SECOND HALF OF ITS CONTAINER
        for _ in range(8):
            address = 16 * rng.choice([k for k in range(0x80) if (k + 1) * 16 % PAGE]) + 8
            await check_read(env, mirror, address, 16, AxiBurstType.WRAP, f"pause plan {plan}, wrap read")

        # INCR READS, ODD AND EVEN STARTS
        for _ in range(8):
            page = PAGE * rng.randrange(2)
            address = page + rng.randrange(PAGE - 1)
            length = rng.randint(1, min(96, page + PAGE - address))
            await check_read(env, mirror, address, length, AxiBurstType.INCR, f"pause plan {plan}, read")

        # INCR READS THAT END AT A PAGE END
        for _ in range(4):
            length = rng.randint(8, 64)
            address = PAGE * rng.randint(1, 2) - length
            await check_read(env, mirror, address, length, AxiBurstType.INCR, f"pause plan {plan}, page end read")

        reads = [b for b in env.since(mark)[0]["bursts"] if b["kind"] == "read"]
        dut._log.info("pause plan %s: %d read bursts, up to %d data periods, %d held periods", plan, len(reads),
                      max(b["data_periods"] for b in reads), sum(b["held"] for b in reads))
    device.pause_plan = None
    mirror.check_logs()
    env.check_models()
