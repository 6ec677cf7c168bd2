import random

import cocotb
from cocotbext.axi import AxiResp

from env.els_env import ElsEnv
from env.mirror import Mirror

MB = 1 << 20
REGIONS = {
    0: dict(base=0 * MB),
    1: dict(base=1 * MB),
    2: dict(base=2 * MB, ck_div=1),
    3: dict(base=3 * MB, ck_div=1),
}


def centred_codes(env, cs):
    """Strobe and deskew codes that put every DQ of the device at its eye centre."""
    cfg = env.cs_cfg[cs]
    phy = env.phy[cs >> 1]
    eye = env.device(cs).eye
    centres = [eye.centre_code(bit, cfg.ck_div, phy.cycle) for bit in range(8)]
    strobe = round((max(centres) + min(centres)) / 2)
    deskew = [round(16 + strobe - centre) for centre in centres]
    assert all(0 <= code <= 31 for code in deskew) and 0 <= strobe <= 255
    assert eye.in_eye(strobe, deskew, cfg.ck_div, phy.cycle)
    return strobe, deskew


@cocotb.test()
async def top_eye_codes(dut):
    """Each CS's live strobe and deskew codes reach the PHY for its own bursts."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=80_000, eye="strict")
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs, fields in REGIONS.items():
        address = fields["base"] + 0x200
        data = bytes(rng.randrange(256) for _ in range(128))
        assert (await env.sys.write(address, data, awid=cs)).resp == AxiResp.OKAY
        mirror.write(address, data)

    # CENTRED CODES, ALTERNATING DEVICES
    codes = {cs: centred_codes(env, cs) for cs in REGIONS}
    for cs, (strobe, deskew) in codes.items():
        dut._log.info("CS%d: strobe %d, deskew %s", cs, strobe, deskew)
        await env.set_codes(cs, strobe, deskew)
    tasks = []
    for _ in range(3):
        for cs, fields in REGIONS.items():
            address = fields["base"] + 0x200 + rng.randrange(64)
            tasks.append((address, cocotb.start_soon(env.sys.read(address, 48, arid=cs))))
    for address, task in tasks:
        result = await task
        assert result.resp == AxiResp.OKAY
        assert result.data == mirror.expect(address, 48), f"read at {address:#x} with centred codes"

    # RESET CODES MISS THE STRICT EYE
    cfg = env.cs_cfg[1]
    assert not env.device(1).eye.in_eye(0, [16] * 8, cfg.ck_div, env.phy[0].cycle)
    await env.set_codes(1, 0, [16] * 8)
    result = await env.sys.read(REGIONS[1]["base"] + 0x200, 64)
    assert result.data != mirror.expect(REGIONS[1]["base"] + 0x200, 64), "reset codes read a strict eye correctly"
    result = await env.sys.read(REGIONS[0]["base"] + 0x200, 64)
    assert result.data == mirror.expect(REGIONS[0]["base"] + 0x200, 64), "the other device kept its codes"

    # BACK TO CENTRED CODES
    await env.set_codes(1, *codes[1])
    result = await env.sys.read(REGIONS[1]["base"] + 0x200, 64)
    assert result.data == mirror.expect(REGIONS[1]["base"] + 0x200, 64), "codes restored"

    mirror.check_logs()
    env.check_models()
