import random

import cocotb
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv, test_seed
from model import psram_phy as pm

REGIONS = {0: 0x0000_0000, 2: 0x0010_0000}


@cocotb.test()
async def top_smoke(dut):
    seed = test_seed()
    rng = random.Random(seed)
    env = ElsEnv(dut, seed=seed)
    await env.start()
    env.start_watchdog(40_000)

    assert await env.read_reg("ID") == rm.ID_VALUE, "ID register"
    await env.load_templates()
    for cs, base in REGIONS.items():
        await env.configure_cs(cs, base=base)

    # WRITE, READ BACK, XIP
    for cs, base in REGIONS.items():
        start = base + 0x100 + 3
        data = bytes(rng.randrange(256) for _ in range(24))
        write = await env.sys.write(start, data, awid=cs)
        assert write.resp == AxiResp.OKAY, f"CS{cs} write response {write.resp}"

        read = await env.sys.read(start, len(data), arid=cs)
        assert read.resp == AxiResp.OKAY, f"CS{cs} read response {read.resp}"
        assert read.data == data, f"CS{cs} system read {read.data.hex()} != {data.hex()}"

        line = base + 0x100
        expected = bytearray(pm.fill_byte(cs, 0x100 + k) for k in range(64))
        expected[3:3 + len(data)] = data
        fetch = await env.xip.read(line, 64, arid=1)
        assert fetch.resp == AxiResp.OKAY, f"CS{cs} XIP response {fetch.resp}"
        assert fetch.data == bytes(expected), f"CS{cs} XIP read {fetch.data.hex()} != {bytes(expected).hex()}"

        offset = 0x100 + 3
        env.phy[cs >> 1].check_write_log(cs, [(offset + k, value) for k, value in enumerate(data)])

    env.check_models()
