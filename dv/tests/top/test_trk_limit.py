import random

import cocotb

from env import regmap as rm
from env.els_env import ElsEnv, test_seed

# From the register table: ACQ_STARVE [11:0] RW reset 256, SLEEP_CAP [19:16] RW reset 3, the rest reads 0
RESET = 0x0003_0100
ACQ_RESET = 0x0210_C00E  # TRK_ACQ beside it, with THRESH 12 and RUN 1 for the mean of both sides
FIELDS = 0x000F_0FFF
RANDOM_WRITES = 24


def byte_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


@cocotb.test()
async def trk_limit_access(dut):
    """TRK_LIMIT of every CS through the top's APB port: the reset value, read-back of ACQ_STARVE and SLEEP_CAP
    with every other bit at 0, writes of one byte lane at a time, no PSLVERR, and no write reaching another CS's
    word or the TRK_ACQ, TRK_REF and TRK_EST words beside it. Also the reset value of TRK_ACQ, and TRK_STARVED
    at 0 after reset and a write."""
    seed = test_seed()
    rng = random.Random(seed)
    env = ElsEnv(dut, seed=seed)
    await env.start()
    env.start_watchdog(40_000)

    # RESET
    for cs in range(rm.NUM_CS):
        value = await env.read_reg("TRK_LIMIT", cs)
        assert value == RESET, f"CS{cs}: TRK_LIMIT {value:#010x} after reset, {RESET:#010x} expected"
    for cs in range(rm.NUM_CS):
        value = await env.read_reg("TRK_ACQ", cs)
        assert value == ACQ_RESET, f"CS{cs}: TRK_ACQ {value:#010x} after reset, {ACQ_RESET:#010x} expected"
    for cs in range(rm.NUM_CS):
        await env.write_reg("TRK_STARVED", 0xFFFF_FFFF, cs)
        value = await env.read_reg("TRK_STARVED", cs)
        assert value == 0, f"CS{cs}: TRK_STARVED {value:#x} after reset and a write, RO with reset 0"
    neighbours = {cs: (await env.read_reg("TRK_ACQ", cs), await env.read_reg("TRK_REF", cs),
                       await env.read_reg("TRK_EST", cs)) for cs in range(rm.NUM_CS)}

    # WHOLE WORDS
    held = [RESET] * rm.NUM_CS
    for value in (0xFFFF_FFFF, 0, 0xFFF0_F000, 0x000F_0FFF):
        for cs in range(rm.NUM_CS):
            await env.write_reg("TRK_LIMIT", value, cs)
            held[cs] = value & FIELDS
            seen = [await env.read_reg("TRK_LIMIT", other) for other in range(rm.NUM_CS)]
            assert seen == held, f"TRK_LIMIT {[hex(v) for v in seen]} after {value:#010x} to CS{cs}, " \
                f"expected {[hex(v) for v in held]}"

    # BYTE LANES AND RANDOM WORDS
    for _ in range(RANDOM_WRITES):
        cs = rng.randrange(rm.NUM_CS)
        value = rng.getrandbits(32)
        strb = rng.randrange(16)
        await env.apb.write(rm.reg_addr("TRK_LIMIT", cs), value, strb=strb)
        mask = byte_mask(strb) & FIELDS
        held[cs] = held[cs] & ~mask | value & mask
        seen = [await env.read_reg("TRK_LIMIT", other) for other in range(rm.NUM_CS)]
        assert seen == held, f"TRK_LIMIT {[hex(v) for v in seen]} after {value:#010x} with PSTRB {strb:#x} to " \
            f"CS{cs}, expected {[hex(v) for v in held]}"
    for cs in range(rm.NUM_CS):
        words = (await env.read_reg("TRK_ACQ", cs), await env.read_reg("TRK_REF", cs),
                 await env.read_reg("TRK_EST", cs))
        assert words == neighbours[cs], f"CS{cs}: TRK_ACQ, TRK_REF and TRK_EST {words} changed by TRK_LIMIT writes"
    assert rm.TRK_LIMIT_RESET == RESET and rm.LIMIT_FIELDS == FIELDS, \
        "the testbench's TRK_LIMIT constants differ from the register table"
