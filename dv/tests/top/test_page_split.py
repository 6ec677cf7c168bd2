import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB, page_lg=7),
    2: dict(base=2 * MB, page_lg=9, ck_div=1),
}


@cocotb.test()
async def top_page_split(dut):
    """No burst crosses a page boundary, for single and back-to-back transactions."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    mark = env.snapshot()

    for cs, fields in REGIONS.items():
        base = fields["base"]
        page = 1 << fields["page_lg"]

        # ACROSS ONE AND SEVERAL PAGES
        for offset, length in ((page - 0x10, 0x20), (page - 3, 7), (0x1000 + page // 2 + 1, 2 * page + 5)):
            address = base + offset
            data = bytes(rng.randrange(256) for _ in range(length))
            assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
            mirror.write(address, data)
            result = await env.sys.read(address, length)
            assert result.resp == AxiResp.OKAY
            assert result.data == mirror.expect(address, length), f"CS{cs} read at {address:#x}"

        # CONTIGUOUS TRANSACTIONS THAT COULD CHAIN ACROSS A PAGE
        start = base + 0x2000 + page - 0x40
        events = []
        for k in range(4):
            data = bytes(rng.randrange(256) for _ in range(32))
            events.append(env.sys.init_write(start + 32 * k, data))
            mirror.write(start + 32 * k, data)
        for event in events:
            await event.wait()
        reads = [cocotb.start_soon(env.sys.read(start + 32 * k, 32, arid=k)) for k in range(4)]
        for k, task in enumerate(reads):
            result = await task
            assert result.data == mirror.expect(start + 32 * k, 32), f"CS{cs} chained read {k}"

    for channel, delta in enumerate(env.since(mark)):
        for burst in delta["bursts"]:
            if burst["kind"] not in ("read", "write"):
                continue
            page = 1 << REGIONS[burst["cs"]]["page_lg"]
            first = 2 * burst["word_addr"]
            last = first + 2 * burst["data_periods"] - 1
            assert first // page == last // page, \
                f"CS{burst['cs']} burst {first:#x} to {last:#x} crosses a {page}-byte page"

    mirror.check_logs()
    env.check_models()
