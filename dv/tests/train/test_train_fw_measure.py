import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from train_bench import MB, MEASURE_LIMIT, TRAIN_LIMIT, WINDOW_CENTRE_LIMIT, TrainBench, strict_eyes

TARGET = "test-train_fw_measure"
JITTER = {cs: dict(edges="jitter") for cs in range(rm.NUM_CS)}
NEAR = 2  # taps between the written strobe and the trained one
FAR_MARGIN = 40  # codes kept between the far strobe and either end of the range
QUIET = 4000  # cycles in which a write to a disabled CS must start nothing
MEASURE_LAT16 = 5216  # longest window measurement at clk/2, fixed latency 16 and HMIN 15
TRAINING_EVENTS = (rm.ERR_TRAIN_DONE_LSB, rm.ERR_TRAIN_FAIL_LSB, rm.ERR_VERIFY_FAIL_LSB, rm.ERR_WAKE_ERR_LSB)


def events(cs):
    return sum(1 << (lsb + cs) for lsb in TRAINING_EVENTS)


async def expect_measured(bench, cs, strobe, deskew, mark, drift_before, edges, ck_div=0):
    """The CS is TRACKED after one window measurement at the written codes, with both references taken,
    the strobe at the rounding of the measured centre and the estimate on the model's eye centre."""
    env = bench.env
    waited = await bench.wait_tracked(cs)
    if waited is None:
        reads = env.phy[cs >> 1].pattern_reads(cs, mark)
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
        raise AssertionError(
            f"CS{cs}: not TRACKED within {MEASURE_LIMIT} cycles of the write of its codes {strobe} {deskew}: "
            f"{len(reads)} pattern reads since (the first at {[b['codes'] for b in reads[:1]]}), TR_STATUS {status}, "
            f"ERR {await env.read_reg('ERR'):#x}, live codes {await bench.live_codes(cs)}, "
            f"tracker {await bench.tracker(cs)}")
    state = await bench.tracker(cs)
    live, valid, live_deskew = await bench.live_codes(cs)
    reads = env.phy[cs >> 1].pattern_reads(cs, mark)
    bench.expect_window_reads(cs, reads, strobe, deskew, edges)

    assert valid and live_deskew == list(deskew), \
        f"CS{cs}: live codes VALID {valid} {live_deskew} after the measurement, written {deskew}"
    assert state["ok_e"] and state["ok_l"], f"CS{cs}: TRK_REF {state} after the measurement, both references expected"
    assert state["acq"], f"CS{cs}: the measurement's load started no acquisition, TRK_EST {state}"
    assert state["rate"] == 0, f"CS{cs}: rate {state['rate']} after a firmware write, which clears it"
    assert -128 <= state["offset"] <= 127, \
        f"CS{cs}: TRK_EST.OFFSET {state['offset']}, the strobe is not the rounding of the measured centre"
    centre = live + state["offset"] / 256
    model = bench.model_centre(cs, deskew, ck_div)
    error = centre - model
    drift = await bench.drift(cs)
    bench.log.info("%s: CS%d measured in %d cycles, strobe %d -> %d, offset %+.3f, estimate %.3f, eye centre %.3f, "
                 "%+.3f taps", TARGET, cs, waited, strobe, live, state["offset"] / 256, centre, model, error)
    assert abs(error) <= WINDOW_CENTRE_LIMIT, \
        f"CS{cs}: centre estimate {centre:.3f} (strobe {live}, offset {state['offset']}) is {error:+.3f} taps " \
        f"from the model's eye centre {model:.3f}, limit {WINDOW_CENTRE_LIMIT}"
    assert drift - drift_before == live - strobe, \
        f"CS{cs}: drift term {drift_before} -> {drift}, the measurement's load moved the strobe {strobe} -> {live}"
    err = await env.read_reg("ERR")
    assert not err >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1, f"ERR {err:#x}: TRAIN_FAIL of CS{cs} after a good measurement"
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
    bench.log.info("%s: CS%d TR_STATUS %s, ERR %#x after the measurement", TARGET, cs, status, err)
    assert not status["fail"] and not status["busy"], f"CS{cs}: TR_STATUS {status} after a good measurement"
    return live


def far_strobe(bench, cs, trained):
    """A strobe a whole beat from the trained one, where every DQ takes a neighbouring beat."""
    beat = round(bench.eye(cs).beat_taps(0))
    if trained + beat + FAR_MARGIN <= 255:
        return trained + beat
    assert trained - beat - FAR_MARGIN >= 0, f"CS{cs}: no strobe a beat away from {trained} in range"
    return trained - beat


def every_read_misses(bench, cs, reads, deskew, ck_div=0):
    """Every DQ of every read samples where the model's pass rate is zero."""
    eye = bench.eye(cs)
    return all(eye.pass_rate(eye.position(bit, burst["codes"][0], deskew[bit], ck_div, burst["start"]), ck_div, bit)
               < 1e-12 for burst in reads for bit in range(8))


@cocotb.test()
async def fw_write_near_centre(dut):
    """Firmware codes a little off the trained centre are measured, loaded and tracked, and traffic compares."""
    bench, results = await TrainBench.trained(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    trained = results[0]
    await bench.traffic([0], operations=8)

    # WRITE NEAR THE CENTRE
    strobe, deskew = trained.strobe + NEAR, list(trained.deskew)
    drift_before = await bench.drift(0)
    await env.write_reg("ERR", events(0))
    mark = len(env.phy[0].bursts)
    await bench.write_live_codes(0, strobe, deskew)
    written = await bench.tracker(0)
    assert not written["tracked"] and not written["ok_e"] and not written["ok_l"], \
        f"CS0: tracker {written} right after the firmware write, which clears TRACKED and the references"
    assert written["offset"] == 0 and written["rate"] == 0, f"CS0: tracker {written} right after the firmware write"

    await expect_measured(bench, 0, strobe, deskew, mark, drift_before, (written["early"], written["late"]))
    await bench.traffic([0], operations=20)
    await bench.expect_centred(0)
    await bench.finish()


@cocotb.test()
async def fw_write_latency16(dut):
    """As the write near the centre, at fixed latency 16 with HMIN 15, where a pattern read takes longest at clk/2
    and the measurement may take up to 5,216 cycles."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB, lat=16, var_lat=0, hmin=15)}, tap_ps=40.0,
                                    eye=strict_eyes(JITTER))
    env = bench.env
    assert env.cs_cfg[0].measurement_cycles() == MEASURE_LAT16, "the CS is not set up at the slowest pattern read"
    trained = (await bench.train(0b0001))[0]
    bench.expect_done(trained, ck_div=0)

    strobe, deskew = trained.strobe + NEAR, list(trained.deskew)
    drift_before = await bench.drift(0)
    await env.write_reg("ERR", events(0))
    mark = len(env.phy[0].bursts)
    await bench.write_live_codes(0, strobe, deskew)
    written = await bench.tracker(0)
    await expect_measured(bench, 0, strobe, deskew, mark, drift_before, (written["early"], written["late"]))
    await bench.traffic([0], operations=20)
    await bench.expect_centred(0)
    await bench.finish()


@cocotb.test()
async def fw_write_far_from_eye(dut):
    """Firmware codes a beat off the eye find no window: they stay as written and untracked, and the failure
    is reported like a failed training. A training afterwards recovers the CS."""
    bench, results = await TrainBench.trained(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    trained = results[0]

    # WRITE A BEAT AWAY
    strobe, deskew = far_strobe(bench, 0, trained.strobe), list(trained.deskew)
    await env.write_reg("ERR", events(0))
    await env.write_reg("IRQ_EN", 1 << rm.ERR_TRAIN_FAIL_LSB)
    mark = len(env.phy[0].bursts)
    await bench.write_live_codes(0, strobe, deskew)
    written = await bench.tracker(0)
    waited = await bench.wait_failed(0)
    assert waited is not None, f"CS0: no TRAIN_FAIL within {MEASURE_LIMIT} cycles of codes a beat off the eye"
    reads = env.phy[0].pattern_reads(0, mark)
    bench.expect_window_reads(0, reads, strobe, deskew, (written["early"], written["late"]))
    assert every_read_misses(bench, 0, reads, deskew), "a window read of the far codes can pass in the model"

    # NOTHING LOADED, FAILURE REPORTED
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    dut._log.info("%s: CS0 codes at strobe %d failed after %d cycles, TR_STATUS %s", TARGET, strobe, waited, status)
    # Every read misses on every DQ, so each DQ fails at the top of the early zone
    assert status["fail"] and not status["done"] and status["reason"] == rm.REASON_DESKEW_RANGE, \
        f"CS0: TR_STATUS {status}, expected FAIL with DESKEW_RANGE"
    assert await bench.live_codes(0) == (strobe, 1, deskew), \
        f"CS0: live codes {await bench.live_codes(0)} after the failed measurement, written VALID {strobe} {deskew}"
    state = await bench.tracker(0)
    assert not state["tracked"] and not state["ok_e"] and not state["ok_l"] and state["offset"] == 0, \
        f"CS0: tracker {state} after the failed measurement of firmware codes"
    err = await env.read_reg("ERR")
    assert err >> rm.ERR_TRAIN_FAIL_LSB & 1 and not err >> rm.ERR_TRAIN_DONE_LSB & 1, \
        f"ERR {err:#x}: expected TRAIN_FAIL and no TRAIN_DONE of CS0"
    assert int(dut.irq.value), "irq low with TRAIN_FAIL of CS0 set and enabled"
    await env.write_reg("IRQ_EN", 0)

    # A TRAINING RECOVERS THE CS
    recovered = (await bench.train(0b0001))[0]
    bench.expect_done(recovered, ck_div=0)
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def train_start_during_failed_measurement(dut):
    """A TRAIN.START written while the measurement of far firmware codes runs queues a training. The bit
    still reads 1 after the measurement has failed and reads 0 once that training has ended."""
    bench, results = await TrainBench.trained(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    trained = results[0]

    # START WHILE THE MEASUREMENT READS
    strobe, deskew = far_strobe(bench, 0, trained.strobe), list(trained.deskew)
    await env.write_reg("ERR", events(0))
    mark = len(env.phy[0].bursts)
    await bench.write_live_codes(0, strobe, deskew)
    start = bench.cycle
    while not env.phy[0].pattern_reads(0, mark):
        assert bench.cycle - start <= MEASURE_LIMIT, "the measurement of the written codes never read"
        await ClockCycles(dut.clk, 8)
    await env.write_reg("TRAIN", 1 << rm.TRAIN_START_LSB)
    assert await bench.wait_failed(0) is not None, f"CS0: no TRAIN_FAIL within {MEASURE_LIMIT} cycles"
    err = await env.read_reg("ERR")
    started = (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB & 1
    assert not err >> rm.ERR_TRAIN_DONE_LSB & 1, f"ERR {err:#x}: the queued training ended with the measurement"
    assert started, "TRAIN.START of CS0 reads 0 after the failed measurement, before its training has run"

    # THE QUEUED TRAINING ENDS
    start = bench.cycle
    while not (await env.read_reg("ERR")) >> rm.ERR_TRAIN_DONE_LSB & 1:
        assert bench.cycle - start <= TRAIN_LIMIT, f"CS0: the queued training has not ended after {TRAIN_LIMIT} cycles"
        await ClockCycles(dut.clk, 40)
    started = (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB & 1
    assert not started, "TRAIN.START of CS0 still reads 1 after its training ended"
    await bench.finish()


@cocotb.test()
async def fw_write_disabled_then_enable(dut):
    """A write of the live codes of a disabled CS starts nothing, and the commit that enables the CS takes them
    as they are: no measurement, no verify, the codes untracked as written."""
    bench, results = await TrainBench.trained(dut, {2: dict(base=2 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[1]
    trained = results[2]
    cfg = env.cs_cfg[2]
    cfg.enable = 0
    await env.write_reg("CS_CFG", cfg.cfg_word(), 2)
    await env.commit(1 << 2)

    # WRITE WHILE DISABLED
    strobe, deskew = trained.strobe - 1, list(trained.deskew)
    mark = len(phy.bursts)
    await bench.write_live_codes(2, strobe, deskew)
    await ClockCycles(dut.clk, QUIET)
    assert not phy.pattern_reads(2, mark), f"CS2: {len(phy.pattern_reads(2, mark))} pattern reads while disabled"
    state = await bench.tracker(2)
    assert not state["tracked"], f"CS2: tracker {state} after a write while disabled"

    # THE ENABLE TAKES THE CODES AS THEY ARE
    cfg.enable = 1
    await env.write_reg("CS_CFG", cfg.cfg_word(), 2)
    await env.commit(1 << 2, limit=40_000)
    await ClockCycles(dut.clk, QUIET)
    assert not phy.pattern_reads(2, mark), f"CS2: {len(phy.pattern_reads(2, mark))} pattern reads after the enable"
    state = await bench.tracker(2)
    assert not state["tracked"], f"CS2: tracker {state} after the enable of firmware codes"
    live = await env.read_reg("CS_STROBE", 2)
    assert live & 0xFF == strobe and live >> 31 & 1, f"CS2: STROBE {live:#x} after the enable, written {strobe} VALID"
    await bench.traffic([2], operations=20)
    await bench.finish()
