import random

import cocotb
from cocotbext.axi import AxiBurstType, AxiResp

from env import regmap as rm
from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
INCR, WRAP, FIXED, RESERVED = 1, 2, 0, 3
UNMAPPED = 0x4000_0000


def quiet(env, mark, label):
    """Fail if either PHY saw any CS# activity since ``mark``."""
    for channel, delta in enumerate(env.since(mark)):
        assert not delta["bursts"] and delta["cs_low_cycles"] == 0, \
            f"{label}: channel {channel} drove {len(delta['bursts'])} bursts, " \
            f"{delta['cs_low_cycles']} CS# low cycles"


async def round_trip(env, mirror, rng, address, length=40, awid=0):
    data = bytes(rng.randrange(256) for _ in range(length))
    assert (await env.sys.write(address, data, awid=awid)).resp == AxiResp.OKAY
    mirror.write(address, data)
    result = await env.sys.read(address, length, arid=awid)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(address, length), f"round trip at {address:#x}"


@cocotb.test()
async def top_mnt_refused(dut):
    """MNT for an enabled CS, or one with a commit pending, gets PSLVERR and drives nothing."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0), 2: dict(base=2 * MB)}, watchdog=60_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await env.write_reg("CTRL", 0)

    # ENABLED CS, IDLE CHANNEL
    for cs in (0, 2):
        device = env.device(cs)
        registers = len(device.reg_log)
        await env.wait_idle()
        mark = env.snapshot()
        await env.mnt(cs, rm.OP_WAKE, error=True)
        await env.mnt(cs, rm.OP_REG, rm.TMPL_HS, error=True)
        await env.mnt(cs, rm.OP_REG, rm.TMPL_CFG_BASE + cs, error=True)
        assert not (await env.read_reg("STATUS")) >> rm.STATUS_MNT_BUSY & 1
        await env.cycles(300)
        quiet(env, mark, f"refused MNT on enabled CS{cs}")
        assert len(device.reg_log) == registers and device.state == "awake"

    # ENABLED CS WITH ITS TRAFFIC RUNNING
    await round_trip(env, mirror, rng, 0x400, 512)
    device = env.device(0)
    task = cocotb.start_soon(env.sys.read(0x400, 512, arid=1))
    await env.wait_for(lambda: device.burst is not None and device.burst.kind == "read", limit=2_000)
    await env.mnt(0, rm.OP_REG, rm.TMPL_DPD, error=True)
    result = await task
    assert result.resp == AxiResp.OKAY and result.data == mirror.expect(0x400, 512), "read beside a refused MNT"
    await env.wait_idle()
    assert device.state == "awake" and all(reg != rm.TMPL_DPD for _, reg, _ in device.reg_log)

    # DISABLED CS WITH A COMMIT PENDING
    # Reads of CS0 fill the queue, so the commit of CS1 (reset shadows, EN = 0) waits for the drain
    reads = [cocotb.start_soon(env.sys.read(0x1000 * k, 1024, arid=2)) for k in range(1, 5)]
    await env.wait_for(lambda: device.burst is not None and device.burst.kind == "read", limit=2_000)
    mark = env.snapshot()
    await env.write_reg("COMMIT", 1 << (rm.COMMIT_CS_LSB + 1))
    await env.mnt(1, rm.OP_WAKE, error=True)
    pending = await env.read_reg("COMMIT")
    assert pending >> (rm.COMMIT_CS_LSB + 1) & 1, "commit of CS1 ended before MNT was written; the case was not reached"
    for task in reads:
        assert (await task).resp == AxiResp.OKAY
    await env.wait_idle()
    assert (await env.read_reg("ERR")) == 0, "commit of CS1 with reset shadows refused"
    pulses = [b for b in env.since(mark)[0]["bursts"] if b["cs"] == 1]
    assert not pulses, f"refused MNT on CS1 drove {pulses}"

    # DISABLED AND SETTLED: ACCEPTED
    mark = env.snapshot()
    await env.mnt(1, rm.OP_WAKE)
    pulses = [b for b in env.since(mark)[0]["bursts"] if b["cs"] == 1]
    assert len(pulses) == 1 and pulses[0]["periods"] == 0 and pulses[0]["low_cycles"] == rm.RESET["CS_WAKE_PULSE"], \
        f"wake of disabled CS1 drove {pulses}"
    await env.disable_cs(2)
    registers = len(env.device(2).reg_log)
    await env.send_device_cfg(2)
    assert len(env.device(2).reg_log) == registers + 1, "MNT register write after EN = 0 was committed"

    mirror.check_logs()
    env.check_models()


@cocotb.test()
async def top_commit_wake_timeout(dut):
    """Commits with WAKE_PULSE >= CS_MAX or TIMEOUT = 0 are refused and change nothing."""
    base = dict(base=0, cs_max=70, timeout=16)
    env = await ElsEnv.bring_up(dut, {0: base}, watchdog=60_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    device = env.device(0)
    assert env.cs_cfg[0].wake_pulse == 69

    # REFUSED, ENABLED AND DISABLED
    refusals = [(0, dict(wake_pulse=70)), (0, dict(wake_pulse=0xFFFF)), (0, dict(timeout=0)),
                (0, dict(timeout=0, cs_max=1333)), (1, dict(enable=0, cs_max=200, wake_pulse=200)),
                (1, dict(enable=0, timeout=0))]
    for cs, change in refusals:
        fields = dict(base, base=cs * MB, **change)
        sent = len(env.device(cs).reg_log)
        mark = env.snapshot()
        await env.configure_cs(cs, send=True, expect_refused=True, **fields)
        assert len(env.device(cs).reg_log) == sent, f"refused commit {change} of CS{cs} reached the device"
        assert env.cs_cfg[0].cs_max == 70
        quiet(env, mark, f"refused commit {change} of CS{cs}")

        address = 0x100 + rng.randrange(0x100)
        data = bytes(rng.randrange(256) for _ in range(150))
        mark = env.snapshot()
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
        result = await env.sys.read(address, len(data))
        assert result.resp == AxiResp.OKAY
        assert result.data == mirror.expect(address, len(data)), f"traffic after refused commit {change}"
        for burst in env.since(mark)[0]["bursts"]:
            assert burst["low_cycles"] <= 70, f"CS# low {burst['low_cycles']} cycles after refused commit {change}"
        await env.write_reg("ERR", 0x3F)

    # ACCEPTED AT THE EDGE, AND THE PULSE FITS UNDER THE LIMIT
    await env.configure_cs(0, **dict(base, wake_pulse=69))
    await env.disable_cs(0)
    mark = env.snapshot()
    await env.mnt(0, rm.OP_WAKE)
    pulses = [b for b in env.since(mark)[0]["bursts"] if b["cs"] == 0]
    assert len(pulses) == 1 and pulses[0]["low_cycles"] == 69, f"wake pulse {pulses}"
    await env.configure_cs(0, **base)
    assert device.state == "awake"

    mirror.check_logs()
    env.check_models()


# (label, address offset, arlen, arsize, arburst)
ILLEGAL = [
    ("reserved burst type", 0x100, 3, 3, RESERVED),
    ("16-byte beats", 0x100, 1, 4, INCR),
    ("128-byte beats", 0x200, 0, 7, INCR),
    ("WRAP of 3 beats", 0x100, 2, 3, WRAP),
    ("WRAP of 32 beats", 0x100, 31, 3, WRAP),
    ("unaligned WRAP", 0x104, 3, 3, WRAP),
    ("unaligned narrow WRAP", 0x101, 7, 1, WRAP),
    ("INCR across 4 KB", 0xFF8, 1, 3, INCR),
    ("long INCR across 4 KB", 0x1F01, 255, 3, INCR),
    ("FIXED", 0x100, 3, 3, FIXED),
]


@cocotb.test()
async def top_illegal_burst(dut):
    """Bursts that break the AXI4 rules get SLVERR (DECERR outside every region) and no device access."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0), 2: dict(base=2 * MB)}, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    await env.write_reg("CTRL", 0)  # no prefetch, so every device access in a window is the burst's own
    for cs in (0, 2):
        await round_trip(env, mirror, rng, cs * MB + 0xF00, 256)

    # Every case runs, and the wrong answers are listed together at the end
    wrong = []
    for label, offset, length, size, burst in ILLEGAL:
        await env.wait_idle()
        for base, expected in ((0, AxiResp.SLVERR), (2 * MB, AxiResp.SLVERR), (UNMAPPED, AxiResp.DECERR)):
            address = base + offset
            case = f"{label} at {address:#x}"
            # Only the rule for illegal bursts names DECERR; a FIXED burst outside every region may get either
            allowed = {expected, AxiResp.SLVERR} if burst == FIXED else {expected}
            for port in ("sys", "xip"):
                mark = env.snapshot()
                beats = await env.raw_read(address, length, size, burst, arid=5, port=port)
                assert [b[0] for b in beats] == [5] * (length + 1), f"{port} read, {case}: IDs {beats}"
                assert [b[2] for b in beats] == [0] * length + [1], f"{port} read, {case}: RLAST misplaced"
                responses = sorted({b[1].name for b in beats})
                if not all(b[1] in allowed for b in beats):
                    wrong.append(f"{port} read, {case}: {responses}, expected {expected.name}")
                await env.cycles(40)
                quiet(env, mark, f"{port} read, {case}")

            mark = env.snapshot()
            logs = [len(env.device(cs).write_log) for cs in range(4)]
            bid, bresp = await env.raw_write(address, length, awsize=size, awburst=burst, awid=6)
            assert bid == 6, f"write, {case}: BID {bid}"
            if bresp not in allowed:
                wrong.append(f"write, {case}: {bresp.name}, expected {expected.name}")
            await env.cycles(40)
            quiet(env, mark, f"write, {case}")
            assert [len(env.device(cs).write_log) for cs in range(4)] == logs

        # LEGAL TRAFFIC STILL LINES UP
        await round_trip(env, mirror, rng, 0x800 + rng.randrange(0x100), 24, awid=6)
        fetch = await env.xip.read(2 * MB + 0xF00, 64, arid=5)
        assert fetch.resp == AxiResp.OKAY and fetch.data == mirror.expect(2 * MB + 0xF00, 64), f"XIP after {label}"

    # LEGAL BURSTS OUTSIDE EVERY REGION
    for port, master in (("sys", env.sys), ("xip", env.xip)):
        for burst, length in ((AxiBurstType.INCR, 40), (AxiBurstType.WRAP, 32)):
            result = await master.read(UNMAPPED + 0x40, length, burst=burst)
            if result.resp != AxiResp.DECERR:
                wrong.append(f"{port} read, legal {burst.name} at {UNMAPPED + 0x40:#x}: {result.resp.name}, expected DECERR")

    # A WRAP THE MASTER BUILDS ITSELF IS STILL LEGAL
    result = await env.sys.read(0x1F20, 32, burst=AxiBurstType.WRAP)
    assert result.resp == AxiResp.OKAY
    assert result.data == mirror.expect(0x1F20, 32, AxiBurstType.WRAP)
    mirror.check_logs()
    env.check_models()
    for line in wrong:
        dut._log.error("wrong response: %s", line)
    assert not wrong, f"{len(wrong)} wrong responses, first: {wrong[0]}"
