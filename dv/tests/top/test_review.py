import random

import cocotb
from cocotbext.axi import AxiBurstType, AxiResp

from env import regmap as rm
from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20


def random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def prefill(env, mirror, rng, address, length):
    data = random_bytes(rng, length)
    assert (await env.sys.write(address, data, awid=7)).resp == AxiResp.OKAY
    mirror.write(address, data)
    await env.wait_idle()


@cocotb.test()
async def top_held_write_data(dut):
    """A same-ID write held behind a B on the other channel keeps its W data, and a later ID's write keeps its own."""
    env = await ElsEnv.bring_up(dut, {0: dict(base=0), 1: dict(base=MB), 2: dict(base=2 * MB)}, watchdog=60_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    responses = env.sys.write_if.b_channel

    for far, near in ((2 * MB + 0x40, 0), (2 * MB + 0x1C8, MB), (2 * MB + 0x40, 0)):
        # W1 ON CHANNEL 1, ITS B HELD
        responses.pause = True
        first = random_bytes(rng, 8)
        w1 = env.sys.init_write(far, first, awid=0)
        mirror.write(far, first)
        await env.wait_for(lambda: int(dut.sys_bvalid.value) == 1, limit=2_000)

        # W2 (SAME ID) AND W3 (OTHER ID) ON CHANNEL 0
        second, third = random_bytes(rng, 64), random_bytes(rng, 64)
        logged = len(env.device(near >> 20).write_log)
        w2 = env.sys.init_write(near + 0x000, second, awid=0)
        w3 = env.sys.init_write(near + 0x800, third, awid=1)
        mirror.write(near + 0x000, second)
        mirror.write(near + 0x800, third)
        await env.cycles(400)
        assert int(dut.sys_bvalid.value) == 1, "B of W1 was withdrawn while BREADY was low"
        # W2 waits at the port while W1, of its ID, is outstanding on the other channel
        landed = env.device(near >> 20).write_log[logged:]
        early = sum(offset < 0x040 for offset, _ in landed)
        dut._log.info("before BREADY: W2 %d and W3 %d of 64 bytes on the device", early,
                      sum(0x800 <= offset < 0x840 for offset, _ in landed))
        assert not early, f"{early} bytes of W2 reached CS{near >> 20} while W1 of the same ID waited for its B"
        responses.pause = False

        for name, event in (("W1", w1), ("W2", w2), ("W3", w3)):
            await event.wait()
            assert event.data.resp == AxiResp.OKAY, f"{name}: {event.data.resp}"
        await env.wait_idle()
        for address, length in ((near, 64), (near + 0x800, 64), (far, 8)):
            result = await env.sys.read(address, length, arid=2)
            assert result.resp == AxiResp.OKAY
            assert result.data == mirror.expect(address, length), \
                f"bytes at {address:#x}: {result.data.hex()} != {mirror.expect(address, length).hex()}"
        mirror.check_logs(ordered=False)

    env.check_models()


@cocotb.test()
async def top_linear_wrap_join(dut):
    """A wrap run as two linear pieces, with a contiguous INCR right behind it, reads and writes correctly."""
    regions = {0: dict(base=0, wrap_mode=0), 2: dict(base=2 * MB, wrap_mode=0, ck_div=1)}
    env = await ElsEnv.bring_up(dut, regions, watchdog=100_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs, fields in regions.items():
        base = fields["base"]
        for round_index, (wrap_id, incr_id) in enumerate(((0, 0), (0, 1), (3, 2))):
            window = base + 0x400 * round_index
            await prefill(env, mirror, rng, window, 0x100)

            # READS: WRAP 8 x 8 BYTES AT 0x20, INCR 128 BYTES AT 0x40
            wrap = cocotb.start_soon(env.sys.read(window + 0x020, 64, arid=wrap_id, burst=AxiBurstType.WRAP))
            incr = cocotb.start_soon(env.sys.read(window + 0x040, 128, arid=incr_id))
            mark = env.snapshot()
            result = await wrap
            expected = mirror.expect(window + 0x020, 64, AxiBurstType.WRAP)
            assert result.resp == AxiResp.OKAY and result.data == expected, \
                f"CS{cs} wrap read at {window + 0x20:#x}, IDs {wrap_id}/{incr_id}: {result.data.hex()} != {expected.hex()}"
            result = await incr
            expected = mirror.expect(window + 0x040, 128)
            assert result.resp == AxiResp.OKAY and result.data == expected, \
                f"CS{cs} INCR read at {window + 0x40:#x} behind a wrap, IDs {wrap_id}/{incr_id}"

            bursts = [(b["kind"], hex(2 * b["word_addr"]), b["data_periods"])
                      for b in env.since(mark)[cs >> 1]["bursts"] if b["cs"] == cs]
            dut._log.info("CS%d wrap and INCR reads ran as %s", cs, bursts)

            # WRITES: WRAP 32 BYTES AT 0x10, INCR AT 0x20
            wrap_data, incr_data = random_bytes(rng, 32), random_bytes(rng, 48)
            events = [env.sys.init_write(window + 0x010, wrap_data, awid=wrap_id, burst=AxiBurstType.WRAP),
                      env.sys.init_write(window + 0x020, incr_data, awid=incr_id)]
            mirror.write(window + 0x010, wrap_data, AxiBurstType.WRAP)
            mirror.write(window + 0x020, incr_data)
            for event in events:
                await event.wait()
                assert event.data.resp == AxiResp.OKAY
            await env.wait_idle()
            result = await env.sys.read(window, 0x60, arid=4)
            assert result.data == mirror.expect(window, 0x60), \
                f"CS{cs} after a wrap write at {window + 0x10:#x} and an INCR write at {window + 0x20:#x}"

    mirror.check_logs(ordered=False)
    env.check_models()


@cocotb.test()
async def top_promoted_write(dut):
    """A read accepted after the B of a promoted write returns its data, also next to a running read."""
    regions = {0: dict(base=0, ck_div=1), 2: dict(base=2 * MB)}
    env = await ElsEnv.bring_up(dut, regions, watchdog=100_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    reached = 0

    for cs, fields in regions.items():
        device = env.device(cs)
        for round_index, (age, same_id) in enumerate(((1, False), (0, False), (1, True), (0, True))):
            await env.write_reg("SCHED", 6 << rm.SCHED_WMARK_LSB | age << rm.SCHED_WR_AGE_LSB)
            window = fields["base"] + 0x400 * round_index
            await prefill(env, mirror, rng, window, 0x100)
            old = mirror.expect(window, 0x80)

            # R1 RUNNING, W2 POSTED, R3 AFTER ITS B
            first = cocotb.start_soon(env.sys.read(window, 0x80, arid=1))
            await env.wait_for(lambda: device.burst is not None and device.burst.kind == "read", limit=2_000)
            data = random_bytes(rng, 0x80)
            assert (await env.sys.write(window + 0x80, data, awid=2)).resp == AxiResp.OKAY
            mirror.write(window + 0x80, data)
            running = device.burst is not None and device.burst.kind == "read"
            reached += running
            dut._log.info("CS%d round %d: R1 running when W2's B arrived: %s", cs, round_index, running)
            third = cocotb.start_soon(env.sys.read(window + 0x80, 0x80, arid=1 if same_id else 3))

            result = await first
            assert result.resp == AxiResp.OKAY and result.data == old, f"CS{cs} R1 at {window:#x}"
            result = await third
            assert result.resp == AxiResp.OKAY
            assert result.data == data, \
                f"CS{cs} R3 at {window + 0x80:#x} after the B of W2 (WR_AGE {age}, R1 running {running}): " \
                f"{sum(a != b for a, b in zip(result.data, data))} of 128 bytes are not W2's"
            await env.wait_idle()

    assert reached, "W2's B never arrived while R1 was still on the device, so the case was not built"
    mirror.check_logs(ordered=False)
    env.check_models()
