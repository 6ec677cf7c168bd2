import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
WRITES = 48


def high_time_misses(bursts):
    """Bursts after which a CS# fell sooner than the HMIN of the CS that ended the burst before."""
    misses = []
    for before, after in zip(bursts, bursts[1:]):
        high = after["start"] - before["end"]
        if high < max(before["hmin"], 1):
            misses.append(f"CS{after['cs']} fell {high} cycles after CS{before['cs']} rose at cycle "
                          f"{before['end']}, HMIN of CS{before['cs']} is {before['hmin']}")
    return misses


async def alternate(env, mirror, rng, hmins, reads):
    """Queue writes of 16 bytes to CS0 and CS1 in turn, then read every one back."""
    for cs, hmin in enumerate(hmins):
        await env.configure_cs(cs, base=cs * MB, hmin=hmin)
    phy = env.phy[0]
    phy.raise_on_error = False
    first = len(phy.bursts)

    pending = []
    for index in range(WRITES):
        address = (index & 1) * MB + 0x400 + 16 * (index >> 1)
        data = bytes(rng.randrange(256) for _ in range(16))
        mirror.write(address, data)
        pending.append((address, env.sys.init_write(address, data, awid=index & 1)))
    for address, write in pending:
        await write.wait()
        assert write.data.resp == AxiResp.OKAY, f"write at {address:#x}: {write.data.resp}"
    if reads:
        pending = [(address, env.sys.init_read(address, 16, arid=(address >> 20) & 1)) for address, _ in pending]
        for address, read in pending:
            await read.wait()
            assert read.data.resp == AxiResp.OKAY, f"read at {address:#x}: {read.data.resp}"
            assert read.data.data == mirror.expect(address, 16), f"read at {address:#x}"
    await env.wait_idle()

    bursts = phy.bursts[first:]
    switches = sum(1 for a, b in zip(bursts, bursts[1:]) if a["cs"] != b["cs"])
    misses = high_time_misses(bursts)
    env.log.info("HMIN %s: %d bursts, %d CS changes, %d short high times", hmins, len(bursts), switches,
                 len(misses))
    assert switches >= WRITES // 4, f"only {switches} changes of CS in {len(bursts)} bursts"
    assert not misses, f"{len(misses)} of {len(bursts)} bursts: {misses[0]}"
    phy.raise_on_error = True


@cocotb.test()
async def top_cs_high_time(dut):
    """Alternating writes and reads of two CS with different HMIN, and both CS# stay high for the HMIN of the CS
    that ended the burst."""
    env = await ElsEnv.bring_up(dut, {}, watchdog=80_000, rx_delay=4)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    for hmins, reads in (((15, 0), False), ((15, 0), True), ((0, 15), True), ((9, 3), True)):
        await alternate(env, mirror, rng, hmins, reads)
    mirror.check_logs(ordered=False)
    env.check_models()
