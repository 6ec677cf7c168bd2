import cocotb

from drift_bench import TRAIN_CYCLES, DriftBench, DriftTraffic
from env import regmap as rm

WIDE = 250  # a minimum eye no trained eye reaches


@cocotb.test()
async def drift_tracker_error(dut):
    """An eye narrower than MIN_EYE sets TRK_ERR; only the CS with AUTO_RETRAIN is trained again."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=3 * TRAIN_CYCLES + 40_000)
    await bench.track()
    quiet_cs, retrain_cs = 0, 2
    await bench.set_tracking(period=600)
    for cs in bench.css:
        codes = await bench.env.read_reg("TRK_CODES", cs)
        assert (codes >> 8 & 0xFF) - (codes & 0xFF) >= 8, f"CS{cs}: tracked eye {codes:#x} already below the default"

    # NO ERROR AT THE DEFAULT MINIMUM
    await bench.env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
    traffic = DriftTraffic(bench, bench.css, gap=(30, 120))
    await traffic.run(bench.cycle + 4_000)
    err = await bench.env.read_reg("ERR")
    assert not err >> rm.ERR_TRK_ERR_LSB & 0xF, f"TRK_ERR set at the default minimum eye (ERR {err:#x})"

    # MINIMUM ABOVE THE EYE
    await bench.set_tracking(css=[quiet_cs], period=600, min_eye=WIDE)
    await bench.set_tracking(css=[retrain_cs], period=600, min_eye=WIDE, auto_retrain=1)
    start = bench.cycle
    probes = {cs: await bench.env.read_reg("TRK_PROBES", cs) for cs in bench.css}
    limit = start + TRAIN_CYCLES + 10_000
    while True:
        await traffic.run(bench.cycle + 1_000)
        err = await bench.env.read_reg("ERR")
        if err >> (rm.ERR_TRAIN_DONE_LSB + retrain_cs) & 1 or bench.cycle > limit:
            break
    await bench.set_tracking(period=600)
    await traffic.drain()
    end = bench.cycle
    err = await bench.env.read_reg("ERR")
    bench.log.info("ERR %#x %d cycles after MIN_EYE was raised", err, end - start)
    for cs in bench.css:
        assert err >> (rm.ERR_TRK_ERR_LSB + cs) & 1, f"CS{cs}: TRK_ERR not set with MIN_EYE {WIDE} (ERR {err:#x})"
    assert err >> (rm.ERR_TRAIN_DONE_LSB + retrain_cs) & 1, f"CS{retrain_cs}: no training after its tracker error"
    assert await bench.env.read_reg("CS_TR_STATUS", retrain_cs) >> rm.TR_DONE & 1

    # NO TRAINING FOR THE CS WITHOUT AUTO_RETRAIN
    assert not err >> (rm.ERR_TRAIN_DONE_LSB + quiet_cs) & 1, f"CS{quiet_cs} was trained without AUTO_RETRAIN"
    done = await bench.env.read_reg("TRK_PROBES", quiet_cs) - probes[quiet_cs]
    seen = sum(1 for b in bench.probe_bursts(start, bench.cycle)[quiet_cs >> 1] if b["cs"] == quiet_cs)
    assert abs(seen - done) <= 1, f"CS{quiet_cs}: {seen} pattern reads for {done} probes, so something else ran"

    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)
