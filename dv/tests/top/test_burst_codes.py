import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv
from env.mirror import Mirror
from model import psram_phy as pm

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 1: dict(base=1 * MB)}
RUN_CYCLES = 40_000
WRITE_GAP = (30, 200)
# Strobe codes that keep the default eye's sample inside its window at clk/2 for every tap size
SAFE_STROBES = range(0, 9)
# A burst whose CS# falls this close to the end of a STROBE write may carry either code
SLACK = 2
NEAR = 12  # cycles after a write within which a burst counts as close to it
BLOCKS = 4  # workers per CS


async def worker(env, mirror, rng, cs, block, stop):
    """Writes and read-backs of one block of a CS, back to back, until ``stop`` is set."""
    base = REGIONS[cs]["base"] + block * 0x1000
    count = 0
    while not stop[0]:
        address = base + rng.randrange(0x800)
        length = rng.randint(2, 24)
        data = bytes(rng.randrange(256) for _ in range(length))
        result = await env.sys.write(address, data, awid=2 * block + cs)
        assert result.resp == AxiResp.OKAY, f"CS{cs} write at {address:#x}: {result.resp}"
        mirror.write(address, data)
        result = await env.sys.read(address, length, arid=2 * block + cs)
        assert result.resp == AxiResp.OKAY, f"CS{cs} read at {address:#x}: {result.resp}"
        assert result.data == mirror.expect(address, length), f"CS{cs} read at {address:#x}"
        count += 1
    return count


def expected_code(writes, start):
    """Strobe code of CS0 at cycle ``start`` from the writes [(cycle, code), ...], None when too close to one."""
    code = 0
    for cycle, value in writes:
        if abs(start - cycle) <= SLACK:
            return None
        if cycle < start:
            code = value
    return code


@cocotb.test()
async def top_burst_codes_firmware(dut):
    """STROBE of CS0 written every 30 to 200 cycles under back-to-back traffic of CS0 and CS1: each burst carries the code STROBE shows when its CS# falls."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=RUN_CYCLES + 40_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    phy = env.phy[0]
    deskew = pm.DESKEW_RESET
    first = len(phy.bursts)

    stop = [False]
    workers = [cocotb.start_soon(worker(env, mirror, random.Random(f"{env.seed}:{cs}:{block}"), cs, block, stop))
               for cs in REGIONS for block in range(BLOCKS)]

    # FIRMWARE WRITES
    writes = []
    code = 0
    end = phy.cycle + RUN_CYCLES
    while phy.cycle < end:
        await ClockCycles(dut.clk, rng.randint(*WRITE_GAP))
        code = rng.choice([value for value in SAFE_STROBES if value != code])
        await env.write_reg("CS_STROBE", 1 << rm.STROBE_VALID | code, 0)
        writes.append((phy.cycle, code))
    stop[0] = True
    done = [await task for task in workers]
    await env.wait_idle()

    # CODES AT EVERY CS0 BURST
    bursts = [b for b in phy.bursts[first:] if b["cs"] == 0 and b["codes"] is not None]
    judged, near, wrong = 0, 0, []
    for burst in bursts:
        want = expected_code(writes, burst["start"])
        if want is None:
            continue
        judged += 1
        near += any(0 < burst["start"] - cycle <= NEAR for cycle, _ in writes)
        if burst["codes"] != (want, deskew):
            last = max((w for w in writes if w[0] < burst["start"]), default=(0, 0))
            wrong.append(f"{burst['kind']} burst at cycle {burst['start']} carried strobe {burst['codes'][0]}, "
                         f"STROBE shows {want} since cycle {last[0]}")
    dut._log.info("%d STROBE writes, %d transfers per worker, %d CS0 bursts, %d judged, %d of them within %d "
                  "cycles after a write, %d with older codes", len(writes), min(done), len(bursts), judged, near,
                  NEAR, len(wrong))
    assert near >= 20, f"only {near} CS0 bursts started within {NEAR} cycles after a STROBE write"
    assert not wrong, f"{len(wrong)} of {judged} CS0 bursts: {wrong[0]}"
    mirror.check_logs(ordered=False)
    env.check_models()
