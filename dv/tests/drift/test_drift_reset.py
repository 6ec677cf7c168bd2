import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from drift_bench import MB, TRAIN_CYCLES, TRK_TRACKED, DriftBench, DriftTraffic
from env import regmap as rm


@cocotb.test()
async def drift_reset_mid_probe(dut):
    """Reset alone while a probe is on the bus, accesses in the first cycle after it, then untracked firmware codes."""
    bench = DriftBench(dut, (0,), flush_on_reset=False)
    env = bench.env
    await bench.start(watchdog=TRAIN_CYCLES + 60_000)
    await bench.track()
    await bench.set_tracking(period=300)
    # Reads only before the reset, because an interrupted write leaves its bytes undefined
    reads = DriftTraffic(bench, bench.css, gap=(40, 160), in_flight=2, write_share=0)
    task = cocotb.start_soon(reads.run(bench.cycle + 20_000))

    # WAIT FOR A PROBE IN ITS LATENCY PERIODS
    device = env.device(0)
    await env.wait_for(lambda: device.burst is not None and device.burst.kind == "pattern"
                       and device.burst.periods > 4, limit=10_000)
    task.cancel()

    # RESET ALONE
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    env.cs_cfg = {}
    for phy in env.phy:
        phy.forget_limits()
    await ClockCycles(dut.clk, 6)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)

    # FIRST CYCLE AFTER RESET
    codes = cocotb.start_soon(env.read_reg("TRK_CODES", 0))
    read = cocotb.start_soon(env.sys.read(0x100, 16))
    fetch = cocotb.start_soon(env.xip.read(0x200, 8))
    assert await codes == 0, "TRK_CODES not at its reset value"
    # Every region sits at 0 after reset and every CS is disabled, so CS0's region answers SLVERR
    assert (await read).resp == AxiResp.SLVERR, "system read after reset not refused with SLVERR"
    assert (await fetch).resp == AxiResp.SLVERR, "XIP read after reset not refused with SLVERR"
    assert await env.read_reg("TRK_CFG", 0) == rm.RESET["TRK_CFG"]
    assert await env.read_reg("TRK_PROBES", 0) == 0
    assert await env.read_reg("TRK_OFFSET", 0) == 0

    # FIRMWARE CODES ARE NOT TRACKED
    eye = device.eye
    centres = [eye.centre_code(bit, 0, env.phy[0].cycle) for bit in range(8)]
    strobe = round((max(centres) + min(centres)) / 2)
    deskew = [round(16 + strobe - centre) for centre in centres]
    await env.load_templates()
    await env.configure_cs(0, base=0 * MB, strobe=strobe, deskew=deskew, **bench.fields)
    traffic = DriftTraffic(bench, bench.css, gap=(20, 100))
    start = env.phy[0].cycle
    await traffic.run(start + 5_000)
    await traffic.drain()
    probes = [b for b in bench.probe_bursts(start, env.phy[0].cycle)[0]]
    assert not probes, f"{len(probes)} probes on a CS whose codes firmware wrote"
    assert not (await env.read_reg("TRK_CODES", 0)) >> TRK_TRACKED & 1, "TRACKED set for firmware codes"
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    assert not reads.errors, f"{len(reads.errors)} read errors before the reset, first: {reads.errors[0]}"
    bench.log.info("%d reads dropped by the reset", reads.dropped)
    env.check_models()
    bench.mirror.check_logs(ordered=False)
