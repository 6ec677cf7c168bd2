import cocotb
from cocotbext.axi import AxiResp

from train_bench import MB, TRAIN_BUDGET, VERIFY_READ_BYTES, TrainBench, tap_plusarg

BASES = {0: 0 * MB, 2: 2 * MB}


def latency_plusargs():
    """Latency count and mode from the +LAT and +VAR_LAT plusargs, fixed 6 by default."""
    return int(cocotb.plusargs.get("LAT", 6)), int(cocotb.plusargs.get("VAR_LAT", 0))


@cocotb.test()
async def train_time(dut):
    """Full training of one device per channel at clk/2 on strict eyes, timed against the budget."""
    tap_ps = tap_plusarg()
    lat, var_lat = latency_plusargs()
    mode = "variable" if var_lat else "fixed"
    target = f"test-train_time_{tap_ps:.0f}" if lat == 6 and not var_lat else \
        f"test-train_time_{mode}{lat}_{tap_ps:.0f}"
    regions = {cs: dict(base=base, lat=lat, var_lat=var_lat) for cs, base in BASES.items()}
    bench = await TrainBench.create(dut, regions, tap_ps=tap_ps)
    env = bench.env
    for cs in regions:
        eye = bench.eye(cs)
        dut._log.info("CS%d eye: tap %.0f ps, insertion %.1f, skew %s", cs, eye.tap_ps, eye.insertion, eye.skew)

    # UNTRAINED CS ANSWER SLVERR
    result = await env.sys.read(BASES[0] + 0x100, 16)
    assert result.resp == AxiResp.SLVERR, f"a read of an untrained CS was answered {result.resp}"

    # BOTH CHANNELS IN PARALLEL
    results = await bench.train(0b0101)
    for cs, outcome in results.items():
        short = sum(1 for burst in outcome.pattern_reads if burst["bytes_read"] <= VERIFY_READ_BYTES)
        dut._log.info("%s: CS%d at %s latency %d trained in %d cycles (first irq after %s), %d pattern reads "
                      "(%d of 16 bytes, %d of 8), budget %d", target, cs, mode, lat, outcome.cycles,
                      outcome.irq_cycles, len(outcome.pattern_reads), len(outcome.pattern_reads) - short, short,
                      TRAIN_BUDGET)
    for cs, outcome in results.items():
        bench.expect_done(outcome, ck_div=0)
        assert outcome.cycles <= TRAIN_BUDGET, \
            f"CS{cs}: training took {outcome.cycles} cycles at {tap_ps:.0f} ps, budget {TRAIN_BUDGET}"
        await bench.expect_centred(cs)
    spans = [(outcome.pattern_reads[0]["start"], outcome.pattern_reads[-1]["end"]) for outcome in results.values()]
    assert spans[0][0] < spans[1][1] and spans[1][0] < spans[0][1], f"the channels did not train in parallel: {spans}"

    # RANDOM TRAFFIC ON THE TRAINED CODES
    await bench.traffic(list(regions), operations=40)
    for cs in regions:
        await bench.expect_centred(cs)
    await bench.finish()
