import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType, AxiResp

from env import regmap as rm
from env.els_env import ElsEnv, WatchdogTimeout
from env.mirror import Mirror

MB = 1 << 20
EYES = ["default", "strict", "default", "default"]
CS1 = dict(base=1 * MB, valid=0)
FILL = 0x2000  # bytes of CS0 written before the reads
TRAIN_LIMIT = 60_000
# Probes of CS1 every 600 cycles that starve after 40, at the largest allowance
TRACKING = dict(period=600, starve=40, acq_starve=40, share=255)


async def start(dut, cs0, watchdog, eyes=EYES, trained=()):
    """CS0 with ``cs0`` fields and CS1 untrained on a strict eye, the CSs in ``trained`` trained, and data written
    to CS0."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0, **cs0), 1: CS1}, watchdog=watchdog, eye=eyes)
    await env.load_pattern()
    for cs in trained:
        await train(env, cs)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    data = bytes(rng.randrange(256) for _ in range(FILL))
    assert (await env.sys.write(0, data)).resp == AxiResp.OKAY
    mirror.write(0, data)
    await env.wait_idle()
    return env, rng, mirror


async def train(env, cs, wait=True):
    await env.write_reg("TRAIN", 1 << cs + rm.TRAIN_START_LSB)
    if wait:
        await training_done(env, cs)


async def training_done(env, cs):
    waited = 0
    while (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB + cs & 1:
        if waited > TRAIN_LIMIT:
            raise WatchdogTimeout(f"training of CS{cs} still running after {TRAIN_LIMIT} cycles")
        await ClockCycles(env.dut.clk, 100)
        waited += 100
    status = await env.read_reg("CS_TR_STATUS", cs)
    assert status >> rm.TR_DONE & 1, f"training of CS{cs} ended with TR_STATUS {status:#x}"
    env.cs_cfg[cs].valid = 1


async def track(env, cs):
    await env.write_reg("TRK_STARVE", rm.trk_starve(TRACKING["starve"]), cs)
    limit = await env.read_reg("TRK_LIMIT", cs)
    await env.write_reg("TRK_LIMIT", rm.trk_limit(TRACKING["acq_starve"], limit >> rm.LIMIT_SLEEP_CAP_LSB & 0xF), cs)
    await env.write_reg("TRK_ALLOW", rm.trk_allow(TRACKING["share"]), cs >> 1)
    await env.write_reg("TRK_CFG", rm.trk_cfg(period=TRACKING["period"]), cs)


def between_pieces(env, mark):
    """Runs of pattern reads that came between two CS0 read bursts, the second one starting no later than the
    first one ended."""
    count = 0
    before, patterns = None, 0
    for burst in env.since(mark)[0]["bursts"]:
        if burst["kind"] == "pattern":
            patterns += 1
            continue
        if burst["kind"] == "read" and burst["cs"] == 0:
            if before is not None and patterns and burst["word_addr"] <= before["word_addr"] + before["data_periods"]:
                count += 1
            before = burst
        else:
            before = None
        patterns = 0
    return count


async def check(result, mirror, address, length, what, burst=AxiBurstType.INCR):
    if result.resp != AxiResp.OKAY:
        errors = await mirror.env.read_reg("ERR")
        raise AssertionError(f"{what} at {address:#x}: {AxiResp(result.resp).name}, ERR {errors:#x}")
    want = mirror.expect(address, length, burst)
    if result.data != want:
        wrong = [k for k in range(length) if result.data[k] != want[k]]
        k = wrong[0]
        raise AssertionError(f"{what} at {address:#x}: {len(wrong)} of {length} bytes wrong, first at byte "
                             f"{k} ({address + k:#x}): {result.data[k:k + 8].hex(' ')} read, "
                             f"{want[k:k + 8].hex(' ')} expected")


async def read_with_training(env, rng, mirror, address, length, port, pieces):
    """Start a read of CS0, then a training of CS1 once ``pieces`` read bursts have started."""
    device = env.device(0)
    mark = env.snapshot()
    read = (env.sys if port == "sys" else env.xip).init_read(address, length, arid=1)
    for seen in range(pieces):
        if seen:
            await env.wait_for(lambda: device.burst is None, limit=2_000)
        await env.wait_for(lambda: device.burst is not None and device.burst.kind == "read", limit=20_000)
    await ClockCycles(env.dut.clk, rng.randint(1, 40))
    await train(env, 1, wait=False)
    await read.wait()
    await training_done(env, 1)
    await check(read.data, mirror, address, length, f"{port} read with a training of CS1")
    between = between_pieces(env, mark)
    env.log.info("%s read of %d bytes at %#x: %d CS1 pattern reads between two CS0 pieces", port, length, address,
                 between)
    return between


@cocotb.test()
async def top_read_resume_train(dut):
    """A training of CS1 between two pieces of a 2 KB read of CS0, at the reset settings with CS_MAX 333."""
    env, rng, mirror = await start(dut, dict(cs_max=333), watchdog=400_000)
    between = 0
    for _ in range(4):
        address = rng.randrange(FILL - 2048)
        between += await read_with_training(env, rng, mirror, address, 2048, "sys", rng.randint(1, 4))
    assert between > 0, "no training read ran between two pieces of a CS0 read, so the case was not built"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_read_resume_train_xip(dut):
    """A training of CS1 between the pieces of XIP line fills of CS0 cut inside a buffer word at CS_MAX 70."""
    env, rng, mirror = await start(dut, dict(cs_max=70, timeout=16), watchdog=400_000)
    between = 0
    for _ in range(4):
        address = 64 * rng.randrange(FILL // 64 - 4)
        between += await read_with_training(env, rng, mirror, address, 64 * rng.randint(1, 4), "xip", 1)
    assert between > 0, "no training read ran between two pieces of a CS0 read, so the case was not built"
    mirror.check_logs()
    env.check_models()


async def probe_run(dut, cs0, reads, eyes=EYES, tracked=1):
    """Tracker probes of ``tracked`` every 600 cycles, which starve after 40 and take burst boundaries, while
    ``reads`` runs CS0 reads. Some probe must run between two pieces of one read."""
    env, rng, mirror = await start(dut, cs0, watchdog=600_000, eyes=eyes, trained=[tracked])
    await track(env, tracked)
    mark = env.snapshot()
    await reads(env, rng, mirror)
    between = between_pieces(env, mark)
    probes = sum(1 for b in env.since(mark)[0]["bursts"] if b["kind"] == "pattern")
    dut._log.info("%d probes, %d of them between two pieces of a CS0 read", probes, between)
    assert between > 0, "no probe ran between two pieces of a CS0 read, so the case was not built"
    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_read_resume_probe(dut):
    """CS0 trained on a strict eye, variable latency 4, CS_MAX 147, page 256, its own probes, and a full queue of
    176-byte reads."""
    async def reads(env, rng, mirror):
        for _ in range(8):
            batch = [rng.randrange(FILL - 176) for _ in range(6)]
            pending = [(address, env.sys.init_read(address, 176, arid=k)) for k, address in enumerate(batch)]
            for address, read in pending:
                await read.wait()
                await check(read.data, mirror, address, 176, "176-byte read")

    await probe_run(dut, dict(cs_max=147, var_lat=1, lat=4, page_lg=8, valid=0), reads,
                    eyes=["strict"] * 4, tracked=0)


@cocotb.test()
async def top_read_resume_probe_2k(dut):
    """Probes of CS1 between the pieces of 2 KB reads of CS0 at the reset settings with CS_MAX 333."""
    async def reads(env, rng, mirror):
        for _ in range(12):
            address = rng.randrange(FILL - 2048)
            await check(await env.sys.read(address, 2048, arid=1), mirror, address, 2048, "2 KB read")

    await probe_run(dut, dict(cs_max=333), reads)


@cocotb.test()
async def top_read_resume_probe_xip(dut):
    """Probes of CS1 between the pieces of XIP line fills of CS0 cut inside a buffer word at CS_MAX 70."""
    async def reads(env, rng, mirror):
        for _ in range(40):
            address = 64 * rng.randrange(FILL // 64 - 4)
            length = 64 * rng.randint(1, 4)
            await check(await env.xip.read(address, length, arid=2), mirror, address, length, "XIP read")

    await probe_run(dut, dict(cs_max=70, timeout=16), reads)


@cocotb.test()
async def top_read_resume_probe_wrap(dut):
    """Probes of CS1 between the pieces of linear-mode wraps of CS0 cut by RWDS pauses at CS_MAX 70."""
    async def reads(env, rng, mirror):
        env.device(0).pause_plan = [(9, 4)]
        for _ in range(40):
            beats = rng.choice((4, 8, 16))
            container = 8 * beats
            # The master splits a WRAP at 4 KB as if it were INCR, so no wrap starts in the last container of 4 KB
            base = container * rng.choice([k for k in range(FILL // container) if (k + 1) * container % 4096])
            address = base + 8 * rng.randrange(1, beats)
            result = await env.sys.read(address, container, burst=AxiBurstType.WRAP, arid=3)
            await check(result, mirror, address, container, "wrap read with pauses", AxiBurstType.WRAP)
        env.device(0).pause_plan = None

    await probe_run(dut, dict(cs_max=70, timeout=16, wrap_mode=0), reads)
