import cocotb

from env import regmap as rm
from train_bench import EDGE_TOLERANCE, MB, TAPS_CK_TOLERANCE, TrainBench, strict_eyes

TARGET = "test-train_modes"


@cocotb.test()
async def train_clk4_corners(dut):
    """Training at clk/4 at both tap-size corners: 28 ps on channel 0, 52 ps on channel 1 (DR-12)."""
    regions = {0: dict(base=0 * MB, ck_div=1), 2: dict(base=2 * MB, ck_div=1)}
    marks = {}
    bench = await TrainBench.create(dut, {}, tap_ps=[28.0, 52.0])
    env = bench.env

    # ENABLING AT CLK/4 WITH FIRMWARE CODES AND NO VALID SET IS A PLAIN COMMIT
    for cs, fields in regions.items():
        marks[cs] = len(env.phy[cs >> 1].bursts)
        start = bench.cycle
        await bench.configure(cs, **fields)
        dut._log.info("%s: commit enabling CS%d at clk/4 took %d cycles", TARGET, cs, bench.cycle - start)
    enabled = {cs: await bench.result(cs, mark=marks[cs]) for cs in regions}

    # EXPLICIT TRAINING AT CLK/4
    results = await bench.train(0b0101)
    for cs, outcome in results.items():
        dut._log.info("%s: CS%d trained at clk/4 in %d cycles, %d pattern reads",
                      TARGET, cs, outcome.cycles, len(outcome.pattern_reads))
        bench.expect_done(outcome, ck_div=1)
        await bench.expect_centred(cs)
    await bench.traffic(list(regions), operations=30)
    for cs in regions:
        await bench.expect_centred(cs)
    await bench.finish()

    # THE ENABLES RAN NO TRAINING AND WROTE NO SET
    for cs, outcome in enabled.items():
        assert not outcome.pattern_reads, f"CS{cs}: the enabling commit ran {len(outcome.pattern_reads)} pattern reads"
        assert not outcome.sets[0]["valid"], \
            f"CS{cs}: the clk/2 set became VALID from live codes that were not VALID"


@cocotb.test()
async def train_var_latency(dut):
    """Variable latency with refresh collisions trains to the same codes as fixed latency."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env

    # FIXED LATENCY FIRST
    fixed = await bench.train(0b0101)
    for outcome in fixed.values():
        bench.expect_done(outcome, ck_div=0)

    # SAME DEVICES AT VARIABLE LATENCY, HALF THE BURSTS COLLIDE
    for cs, fields in regions.items():
        strobe, deskew = fixed[cs].codes
        await bench.configure(cs, var_lat=1, lat=6, strobe=strobe, deskew=deskew, valid=1, **fields)
        env.device(cs).refresh_prob = 0.5
    variable = await bench.train(0b0101)
    for cs, outcome in variable.items():
        bench.expect_done(outcome, ck_div=0)
        collisions = sum(burst["long_latency"] for burst in outcome.pattern_reads)
        dut._log.info("%s: CS%d variable latency trained in %d cycles, %d of %d pattern reads collided",
                      TARGET, cs, outcome.cycles, collisions, len(outcome.pattern_reads))
        assert 0 < collisions < len(outcome.pattern_reads), f"CS{cs}: no mix of collisions, the case was not built"

        before = fixed[cs]
        positions = [before.strobe - code for code in before.deskew]
        now = [outcome.strobe - code for code in outcome.deskew]
        assert all(abs(a - b) <= 2 for a, b in zip(positions, now)), \
            f"CS{cs}: strobe minus deskew per DQ {now} at variable latency, {positions} at fixed latency"
        assert abs(outcome.taps_ck - before.taps_ck) <= TAPS_CK_TOLERANCE, \
            f"CS{cs}: TR_CK {outcome.taps_ck} at variable latency, {before.taps_ck} at fixed latency"
        for edge in ("early", "late"):
            assert abs(outcome.eye[edge] - before.eye[edge]) <= EDGE_TOLERANCE, \
                f"CS{cs}: TR_EYE {outcome.eye} at variable latency, {before.eye} at fixed latency"
        assert outcome.rx_delay == before.rx_delay
        await bench.expect_centred(cs)

    await bench.traffic(list(regions), operations=30)
    await bench.finish()


@cocotb.test()
async def train_skew_limits(dut):
    """Per-DQ skew at plus and minus 12 taps (DR-06), on a nominal and a short-tap channel (DR-12)."""
    skews = {0: [-12, 12, -12, 12, 0, 7, -7, 3], 2: [12, -12, 5, -5, 12, -12, 0, 1]}
    eyes = strict_eyes({cs: dict(skew=skew) for cs, skew in skews.items()})
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=[40.0, 28.0], eye=eyes)

    results = await bench.train(0b0101)
    for cs, outcome in results.items():
        dut._log.info("%s: CS%d with skew %s: strobe %d, deskew %s", TARGET, cs, skews[cs],
                      outcome.strobe, outcome.deskew)
        bench.expect_done(outcome, ck_div=0)
        await bench.expect_centred(cs)
        spread = [outcome.deskew[bit] - outcome.deskew[0] for bit in range(8)]
        wanted = [skews[cs][0] - skews[cs][bit] for bit in range(8)]
        assert all(abs(a - b) <= 2 for a, b in zip(spread, wanted)), \
            f"CS{cs}: deskew differences {spread} do not follow the skew differences {wanted}"
    await bench.traffic(list(regions), operations=20)
    await bench.finish()


@cocotb.test()
async def train_low_window(dut):
    """An eye low in the strobe range, whose earlier-beat window is cut at code 0 (DR-12), trained
    in four rounds on every CS so that the noisy edges are met in several ways.
    """
    low = dict(skew=[-5, -8, 7, -9, 5, -8, 2, -6], insertion=-10.3)
    eyes = strict_eyes({cs: low for cs in range(rm.NUM_CS)})
    regions = {cs: dict(base=cs * MB) for cs in range(rm.NUM_CS)}
    bench = await TrainBench.create(dut, regions, tap_ps=[40.0, 52.0], eye=eyes)
    for cs in regions:
        eye = bench.eye(cs)
        early = max(eye.window(bit, 0, bench.cycle)[0] for bit in range(8))
        late = min(eye.window(bit, 0, bench.cycle)[1] for bit in range(8))
        beat = eye.beat_taps(0)
        assert early - beat < 0 <= late - beat and late + beat < 255, \
            f"CS{cs}: the earlier beat's window is not cut at code 0 or the later one is out of range"
        dut._log.info("CS%d common window %.1f to %.1f, later beat's window %.1f to %.1f", cs, early, late,
                      early + beat, late + beat)

    outcomes = []
    for _ in range(2):
        for mask in (0b0101, 0b1010):
            results = await bench.train(mask)
            for cs, outcome in results.items():
                dut._log.info("%s: CS%d low window %s after %d pattern reads", TARGET, cs,
                              rm.REASON_NAMES[outcome.status["reason"]], len(outcome.pattern_reads))
            outcomes += list(results.values())
    failed = [(outcome.cs, rm.REASON_NAMES[outcome.status["reason"]]) for outcome in outcomes if not outcome.status["done"]]
    assert not failed, f"{len(failed)} of {len(outcomes)} trainings of a low eye failed: {failed}"
    for outcome in outcomes[-4:]:
        bench.expect_done(outcome, ck_div=0)
        await bench.expect_centred(outcome.cs)
    await bench.traffic(list(regions), operations=15)
    await bench.finish()


@cocotb.test()
async def train_all(dut):
    """TRAIN.ALL trains every enabled CS, two per channel in CS order, and reads back 0."""
    regions = {cs: dict(base=cs * MB) for cs in range(rm.NUM_CS)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env
    events = 0xF << rm.ERR_TRAIN_DONE_LSB | 0xF << rm.ERR_TRAIN_FAIL_LSB
    await env.write_reg("ERR", events)
    marks = [len(phy.bursts) for phy in env.phy]
    await env.write_reg("TRAIN", 1 << rm.TRAIN_ALL)
    value = await env.read_reg("TRAIN")
    assert not value >> rm.TRAIN_ALL & 1, f"TRAIN.ALL reads back set ({value:#x})"
    assert value & 0xF, f"TRAIN.START reads {value & 0xF:#x} right after TRAIN.ALL with every CS enabled"
    waited = 0
    while (await env.read_reg("TRAIN")) & 0xF:
        assert waited < 200_000, "TRAIN.ALL has not ended after 200,000 cycles"
        await env.cycles(64)
        waited += 70
    err = await env.read_reg("ERR")
    if (err >> rm.ERR_TRAIN_DONE_LSB) & 0xF != 0xF:
        reasons = [rm.REASON_NAMES[rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))["reason"]]
                   for cs in range(rm.NUM_CS)]
        raise AssertionError(f"ERR {err:#x} after TRAIN.ALL, expected TRAIN_DONE for all, reasons {reasons}")

    # ONE CS AT A TIME PER CHANNEL, CS ORDER
    for channel, phy in enumerate(env.phy):
        reads = phy.pattern_reads(2 * channel, marks[channel]) + phy.pattern_reads(2 * channel + 1, marks[channel])
        sequence = [burst["cs"] for burst in sorted(reads, key=lambda burst: burst["start"])]
        assert 2 * channel + 1 in sequence, f"channel {channel}: no pattern read for CS{2 * channel + 1}"
        first_other = sequence.index(2 * channel + 1)
        assert set(sequence[:first_other]) == {2 * channel} and set(sequence[first_other:]) == {2 * channel + 1}, \
            f"channel {channel}: trainings interleave or run out of CS order"
    for cs in regions:
        outcome = await bench.result(cs)
        bench.expect_done(outcome, ck_div=0)
        await bench.expect_centred(cs)
    await bench.traffic(list(regions), operations=20)
    await bench.finish()
