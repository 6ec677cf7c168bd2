import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

from env import regmap as rm
from model import psram_phy as pm
from train_bench import MB, TrainBench, aligned_codes

TARGET = "test-train_corner"


@cocotb.test()
async def train_corner_traffic(dut):
    """Training requested while system writes are queued and an XIP burst runs on the same device."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env, mirror, rng = bench.env, bench.mirror, bench.rng
    device = env.device(0)
    for cs in regions:
        strobe, deskew, _, _ = aligned_codes(bench, cs, 0)
        await env.set_codes(cs, strobe, deskew, valid=1)

    # XIP SOURCE DATA, AWAY FROM THE WRITES
    xip_base, xip_length = 0x4000, 1024
    data = bytes(rng.randrange(256) for _ in range(xip_length))
    assert (await env.sys.write(xip_base, data)).resp == AxiResp.OKAY
    mirror.write(xip_base, data)
    await env.wait_idle()
    await bench.arm(0b0001)

    # LONG XIP READ, THEN OVERLAPPING WRITES OF ONE ID
    xip = cocotb.start_soon(env.xip.read(xip_base, xip_length, arid=3))
    writes = []
    for index in range(6):
        address = 0x2000 + 24 * index
        payload = bytes(rng.randrange(256) for _ in range(rng.randint(64, 200)))
        writes.append((address, payload, cocotb.start_soon(env.sys.write(address, payload, awid=2))))
    total = sum(len(payload) for _, payload, _ in writes)
    logged = len(device.write_log)

    def ready():
        burst = device.burst
        running = burst is not None and burst.kind == "read" and burst.data_periods > 2
        answered = sum(task.done() for _, _, task in writes)
        return running and answered >= 1 and len(device.write_log) - logged < total

    await env.wait_for(ready, limit=20_000)
    answered = sum(task.done() for _, _, task in writes)
    landed = len(device.write_log) - logged
    fill_periods = device.burst.data_periods
    run = await bench.start_training(0b0001, busy=False)
    dut._log.info("%s: TRAIN written with the XIP fill in data period %d, %d writes answered, %d of %d bytes landed",
                  TARGET, fill_periods, answered, landed, total)

    # A READ OF THE TRAINING CS WAITS, IT IS NOT REFUSED
    waiting = cocotb.start_soon(env.sys.read(0x6000, 64, arid=4))

    # THE OTHER CHANNEL KEEPS SERVING
    other = cocotb.start_soon(bench.traffic([2], operations=12, max_length=64, xip=False))

    # XIP BURST, QUEUED WRITES, THEN TRAINING
    result = await xip
    assert result.resp == AxiResp.OKAY and result.data == mirror.expect(xip_base, xip_length), \
        "the XIP read around the training returned wrong data"
    for address, payload, task in writes:
        assert (await task).resp == AxiResp.OKAY
        mirror.write(address, payload)
    result = await waiting
    assert result.resp == AxiResp.OKAY and result.data == mirror.expect(0x6000, 64), \
        f"a read issued while CS0 trained answered {result.resp} or wrong data"
    outcome = (await bench.wait_training(run))[0]
    await other
    dut._log.info("%s: training behind traffic took %d cycles", TARGET, outcome.cycles)
    bench.expect_done(outcome, ck_div=0)
    await env.wait_idle()
    mirror.check_logs()

    # NO TRAFFIC BURST ON THE CHANNEL WHILE TRAINING RAN
    phy = env.phy[0]
    bursts = phy.bursts[run["marks"][0]:]
    training = [burst for burst in bursts if burst["cmd"] == pm.CMD_PAT_RD and burst["cs"] == 0]
    first, last = training[0]["start"], training[-1]["end"]
    inside = [burst for burst in bursts if burst["kind"] in ("read", "write") and first <= burst["start"] <= last]
    assert not inside, f"{len(inside)} traffic bursts started on channel 0 while CS0 trained, first {inside[0]}"
    before = [burst for burst in bursts if burst["kind"] == "read" and burst["start"] < first]
    assert before, "no traffic burst ran between the TRAIN write and the first training read"
    beside = [burst for burst in env.phy[1].bursts if burst["kind"] in ("read", "write") and first <= burst["start"] <= last]
    assert beside, "channel 1 ran no traffic while channel 0 trained"

    await bench.expect_centred(0)
    await bench.traffic([0], operations=15)
    await bench.finish()


@cocotb.test()
async def train_corner_reset(dut):
    """Reset in mid-training, then an AXI read and an APB read presented in the first cycle after reset."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env
    await bench.arm(0b0101)
    run = await bench.start_training(0b0101)
    await env.wait_for(lambda: len(env.phy[0].pattern_reads(0, run["marks"][0])) >= 20
                       and len(env.phy[1].pattern_reads(2, run["marks"][1])) >= 20, limit=40_000)
    run["watcher"].cancel()

    # RESET ALONE, NOTHING ELSE OUTSTANDING
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    env.cs_cfg = {}
    for phy in env.phy:
        phy.forget_limits()
    for _ in range(8):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    marks = [len(phy.bursts) for phy in env.phy]
    await RisingEdge(dut.clk)

    # PRESENTED IN THE FIRST CYCLE AFTER RESET ENDS
    read = cocotb.start_soon(env.sys.read(0x40, 16, arid=1))
    status = cocotb.start_soon(env.read_reg("CS_TR_STATUS", 0))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert int(dut.sys_arvalid.value), "the AR was not presented in the first cycle after reset"
    result = await read
    assert result.resp == AxiResp.SLVERR, f"read of disabled CS0 right after reset answered {result.resp}"
    assert await status == 0, "TR_STATUS of CS0 is not at its reset value after reset"

    # REGISTERS AT RESET VALUES, TRAINING GONE
    assert await env.read_reg("TRAIN") == 0
    assert not (await env.read_reg("STATUS")) >> rm.STATUS_TRAIN_BUSY & 1
    assert await env.read_reg("ERR") == 0
    for cs in regions:
        assert await env.read_reg("CS_TR_STATUS", cs) == 0
        assert (await env.read_reg("CS_STROBE", cs)) == 0
        assert [(await bench.read_set(cs, ratio))["words"] for ratio in (0, 1)] == [[0] * rm.TSET_WORDS] * 2
    assert (await env.read_reg("CH0")) & rm.CH_RXDLY_MASK == rm.RESET["CH0"]
    await env.cycles(100)
    late = [phy.bursts[mark:] for phy, mark in zip(env.phy, marks)]
    assert not any(late), f"bursts after reset with every CS disabled: {late}"

    # FIRMWARE STARTS OVER
    await env.load_templates()
    await env.load_pattern()
    for cs, fields in regions.items():
        await bench.configure(cs, **fields)
    results = await bench.train(0b0101)
    for cs, outcome in results.items():
        bench.expect_done(outcome, ck_div=0)
        await bench.expect_centred(cs)
    await bench.traffic(list(regions), operations=15)
    await bench.finish()
