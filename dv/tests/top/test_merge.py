import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 2: dict(base=2 * MB, ck_div=1)}
PARTS = 4
PART_BYTES = 32


def carriers(bursts, cs, kind):
    """Bursts of ``kind`` on ``cs`` whose data spans more than one transaction."""
    found = []
    for burst in bursts:
        if burst["cs"] == cs and burst["kind"] == kind and 2 * burst["data_periods"] > PART_BYTES:
            found.append(burst)
    return found


@cocotb.test()
async def top_merge_chain(dut):
    """Back-to-back contiguous writes merge and reads chain under one CS# assertion."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=80_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs, fields in REGIONS.items():
        start = fields["base"] + 0x800

        # WRITE MERGING
        mark = env.snapshot()
        events = []
        for part in range(PARTS):
            data = bytes(rng.randrange(256) for _ in range(PART_BYTES))
            events.append(env.sys.init_write(start + PART_BYTES * part, data, awid=part))
            mirror.write(start + PART_BYTES * part, data)
        for event in events:
            await event.wait()
            assert event.data.resp == AxiResp.OKAY
        await env.wait_idle()
        bursts = env.since(mark)[cs >> 1]["bursts"]
        writes = [b for b in bursts if b["cs"] == cs and b["kind"] == "write"]
        dut._log.info("CS%d: write bursts carry %s data periods", cs, [b["data_periods"] for b in writes])
        assert carriers(bursts, cs, "write"), \
            f"CS{cs}: {PARTS} contiguous writes ran as {len(writes)} bursts with no merge"
        assert len(writes) < PARTS

        # READ CHAINING
        mark = env.snapshot()
        tasks = [cocotb.start_soon(env.sys.read(start + PART_BYTES * part, PART_BYTES, arid=part))
                 for part in range(PARTS)]
        for part, task in enumerate(tasks):
            result = await task
            assert result.resp == AxiResp.OKAY
            assert result.data == mirror.expect(start + PART_BYTES * part, PART_BYTES), f"CS{cs} chained read {part}"
        bursts = env.since(mark)[cs >> 1]["bursts"]
        reads = [b for b in bursts if b["cs"] == cs and b["kind"] == "read"]
        dut._log.info("CS%d: read bursts carry %s data periods", cs, [b["data_periods"] for b in reads])
        assert carriers(bursts, cs, "read"), \
            f"CS{cs}: {PARTS} contiguous reads ran as {len(reads)} bursts with no chaining"
        assert len(reads) < PARTS

    mirror.check_logs()
    env.check_models()
