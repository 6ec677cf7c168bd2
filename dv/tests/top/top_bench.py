from cocotbext.axi import AxiResp


async def preload(env, mirror, rng, regions, offset, length):
    """Write ``length`` random bytes at ``offset`` into every region, mirror them and let the writes land."""
    for fields in regions.values():
        address = fields["base"] + offset
        data = bytes(rng.randrange(256) for _ in range(length))
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
    await env.wait_idle()


async def configure(env, regions, **extra):
    await env.load_templates()
    for cs, fields in regions.items():
        await env.configure_cs(cs, **fields, **extra)
