import random

import cocotb
from cocotb.triggers import Combine
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB),
    1: dict(base=1 * MB, var_lat=1, lat=5),
    2: dict(base=2 * MB, lat=4),
    3: dict(base=3 * MB, ck_div=1, lat=3),
}
WINDOW = 0x3000  # small window per device so writes overlap


def random_range(rng, cs):
    base = REGIONS[cs]["base"]
    start = rng.randrange(WINDOW)
    length = rng.randint(1, 160)
    page_end = (start | 0xFFF) + 1
    return base + start, min(length, page_end - start)


@cocotb.test()
async def top_dev_order(dut):
    """Every write reaches its device once and in order; every byte read back matches."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for phy in env.phy:
        for device in phy.devices:
            device.refresh_prob = 0.3

    # WRITES IN GROUPS, THE SECOND HALF UNDER BACKPRESSURE
    for group in range(8):
        if group == 4:
            env.set_backpressure(ready=0.3, valid=0.2)
        events = []
        for _ in range(6):
            cs = rng.randrange(4)
            address, length = random_range(rng, cs)
            data = bytes(rng.randrange(256) for _ in range(length))
            size = rng.choice([0, 1, 2, 3, 3, 3])
            events.append(env.sys.init_write(address, data, awid=cs, size=size))
            mirror.write(address, data)
        for event in events:
            await event.wait()
            assert event.data.resp == AxiResp.OKAY, f"write at {event.data.address:#x}: {event.data.resp}"

    # READS ON BOTH PORTS
    for _ in range(6):
        jobs = []
        for _ in range(4):
            cs = rng.randrange(4)
            address, length = random_range(rng, cs)
            jobs.append((address, length, cocotb.start_soon(env.sys.read(address, length, arid=rng.randrange(8)))))
            line = address & ~63
            jobs.append((line, 64, cocotb.start_soon(env.xip.read(line, 64, arid=rng.randrange(16)))))
        await Combine(*[job[2] for job in jobs])
        for address, length, task in jobs:
            result = task.result()
            assert result.resp == AxiResp.OKAY, f"read at {address:#x}: {result.resp}"
            expected = mirror.expect(address, length)
            assert result.data == expected, f"read at {address:#x}: {result.data.hex()} != {expected.hex()}"

    mirror.check_logs()
    env.check_models()
