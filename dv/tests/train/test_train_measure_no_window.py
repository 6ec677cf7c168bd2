import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from measure_model import NO_WINDOW, TR_OK, EyeSteps, code_of, expected_codes, measured, reason_name, word_log
from train_bench import (MB, MEASURE_LIMIT, SENSOR_CODE, VERIFY_READ_BYTES, TrainBench, aligned_codes, edge_codes,
                         strict_eyes)

TARGET = "test-train_measure_no_window"
JITTER = {cs: dict(edges="jitter") for cs in range(rm.NUM_CS)}
MEASURE_READS = 32
QUIET = 4000
ZONES_APART_MAX = 5  # LATE - EARLY up to which the moved eye below gives an empty common window
EVENT_LSBS = (rm.ERR_TRAIN_DONE_LSB, rm.ERR_TRAIN_FAIL_LSB, rm.ERR_VERIFY_FAIL_LSB, rm.ERR_WAKE_ERR_LSB)


def events(cs):
    return sum(1 << (lsb + cs) for lsb in EVENT_LSBS)


def narrow(bench, cs, ck_div, strobe, deskew, half_taps):
    """Give every DQ of ``cs`` a window of ``half_taps`` either side of ``strobe`` at ``deskew`` before its noisy
    zone (a negative value eats into that zone), every DQ centred on the same code. Returns the restore."""
    eye = bench.eye(cs)
    saved = list(eye.skew), eye.dq_eye_frac, eye.step_taps
    eye.dq_eye_frac = [2 * half_taps / eye.beat_taps(ck_div)] * 8
    cycle = bench.cycle
    for bit in range(8):
        eye.skew[bit] += strobe - eye.centre_code(bit, ck_div, cycle, deskew[bit])

    def restore():
        eye.skew[:] = saved[0]
        eye.dq_eye_frac = saved[1]
        eye.step_taps = saved[2]

    return restore


@cocotb.test()
async def switch_set_no_window(dut):
    """A ratio switch onto a VALID set without references whose width puts the zones 2 codes apart. The eye,
    2 taps wide on every DQ, sits 2 codes above the strobe while the early zone is read and 2 codes below it
    while the late zone is read, so the measured common window is empty. The model's window step gives
    NO_WINDOW, and the switch must follow the 32 reads with a full training: RETRAINED, VERIFY_FAIL and no
    TRAIN_FAIL."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    word_log(env, 0)
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)

    # SET OF TWO CODES' WIDTH, NARROW EYE THAT MOVES BETWEEN THE ZONES
    strobe, deskew, _, _ = aligned_codes(bench, 0, 1)
    width = 2 * 256
    early, late = edge_codes(strobe, 0, width)
    await bench.write_set(0, 1, strobe=strobe, deskew=deskew, early=early, late=late, align=SENSOR_CODE,
                          width=width)
    restore = narrow(bench, 0, 1, strobe, deskew, 0.0)
    steps = EyeSteps(bench, 0, len(env.phy[0].bursts), strobe, early + 3, late - 3, restore)
    mover = cocotb.start_soon(steps.run())

    switched = await bench.switch(0, 1)
    assert mover.done(), "the switch ended before its measurement's 32 reads"
    status = switched.status
    reads = switched.pattern_reads
    dut._log.info("%s: switch took %d cycles, %d pattern reads, TR_STATUS %s, ERR %#x", TARGET, switched.cycles,
                  len(reads), status, switched.err)
    window = measured(env, 0, reads[:MEASURE_READS], strobe, deskew, early, late)
    dut._log.info("%s: model edges E %.3f and L %.3f, reason %s", TARGET, (window.early or 0) / 256,
                  (window.late or 0) / 256, reason_name(window.reason))
    assert window.reason == NO_WINDOW, \
        f"the model's window step gives {reason_name(window.reason)}, so this case checks no NO_WINDOW"

    # A FULL TRAINING FOLLOWS
    following = reads[MEASURE_READS:MEASURE_READS + 1]
    assert following and following[0]["bytes_read"] > VERIFY_READ_BYTES, \
        f"CS0: the read after the measurement reads {[b['bytes_read'] for b in following]} bytes, a training's " \
        "16-byte read expected"
    assert (status["done"], status["retrained"], status["verified"], status["fail"]) == (1, 1, 0, 0), \
        f"CS0: TR_STATUS {status}, a measurement with no window must end in RETRAINED"
    assert switched.err >> rm.ERR_VERIFY_FAIL_LSB & 1 and not switched.err >> rm.ERR_TRAIN_FAIL_LSB & 1 and \
        not switched.err >> rm.ERR_WAKE_ERR_LSB & 1, f"ERR {switched.err:#x}: expected VERIFY_FAIL alone"
    stored = switched.sets[1]
    assert stored["valid"] and stored["ref_ok"], f"CS0: clk/4 set {stored} after the retraining"
    await bench.expect_centred(0)
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_write_no_window(dut):
    """A CS whose tracker holds an eye of about 4 taps, from a passed measurement of a set without references,
    gets its codes written again by firmware. While the write's measurement runs the eye, now about a tap wide,
    sits on the top code of the early zone and then on the bottom code of the late zone, so the model's window
    step gives NO_WINDOW. The failure is reported as a failed training with that reason, the written codes stay
    VALID and untracked, and no training follows."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]
    word_log(env, 0)
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)

    # A PASSED MEASUREMENT OF A NARROW EYE
    strobe, deskew, _, _ = aligned_codes(bench, 0, 1)
    width = 4 * 256
    early, late = edge_codes(strobe, 0, width)
    await bench.write_set(0, 1, strobe=strobe, deskew=deskew, early=early, late=late, align=SENSOR_CODE,
                          width=width)
    restore = narrow(bench, 0, 1, strobe, deskew, 1.0)
    switched = await bench.switch(0, 1)
    first = measured(env, 0, switched.pattern_reads[:MEASURE_READS], strobe, deskew, early, late)
    assert first.reason == TR_OK, f"the model gives {reason_name(first.reason)} for the narrow but still eye"
    assert len(switched.pattern_reads) == MEASURE_READS, \
        f"CS0: {len(switched.pattern_reads)} pattern reads in the switch, a passed measurement takes 32"
    state = await bench.tracker(0)
    assert (switched.strobe, state["offset"], state["kref_e"], state["kref_l"], state["ok_e"], state["ok_l"],
            state["tracked"], (state["early"], state["late"])) == \
        (first.strobe, first.frac, first.kref_e, first.kref_l, 1, 1, 1, expected_codes(first)), \
        f"CS0: strobe {switched.strobe} and tracker {state} after the set load, the model's window step gives " \
        f"strobe {first.strobe} frac {first.frac} references {first.kref_e} {first.kref_l} and edges " \
        f"{expected_codes(first)}"
    assert switched.status["verified"] and not switched.status["retrained"], f"CS0: TR_STATUS {switched.status}"

    # THE WRITE, WITH THE EYE MOVED BETWEEN THE ZONES
    written = first.strobe
    early, late = (code_of(256 * written + sign * (first.width >> 1)) for sign in (-1, 1))
    dut._log.info("%s: measured width %.3f taps, zones of the write from %d and %d", TARGET, first.width / 256,
                  early - 4, late - 3)
    assert late - early <= ZONES_APART_MAX, f"CS0: edges {early} and {late} too far apart for an empty window"
    eye = bench.eye(0)
    eye.dq_eye_frac = [2 * -0.5 / eye.beat_taps(1)] * 8
    await env.write_reg("ERR", events(0))
    await env.write_reg("IRQ_EN", 1 << rm.ERR_TRAIN_FAIL_LSB)
    mark = len(phy.bursts)
    mover = cocotb.start_soon(EyeSteps(bench, 0, mark, strobe, early + 3, late - 3, restore).run())
    await env.write_reg("CS_STROBE", 1 << rm.STROBE_VALID | written, 0)
    state = await bench.tracker(0)
    assert (state["early"], state["late"], state["tracked"], state["offset"]) == (early, late, 0, 0), \
        f"CS0: tracker {state} after the write, W kept gives edges {early} and {late}"
    waited = await bench.wait_failed(0)
    assert waited is not None, f"CS0: no TRAIN_FAIL {MEASURE_LIMIT} cycles after the write"
    await ClockCycles(dut.clk, QUIET)
    assert mover.done(), "the measurement of the write did not take 32 reads"

    reads = phy.pattern_reads(0, mark)
    window = measured(env, 0, reads[:MEASURE_READS], written, deskew, early, late)
    dut._log.info("%s: model edges E %.3f and L %.3f, reason %s", TARGET, (window.early or 0) / 256,
                  (window.late or 0) / 256, reason_name(window.reason))
    assert window.reason == NO_WINDOW, \
        f"the model's window step gives {reason_name(window.reason)}, so this case checks no NO_WINDOW"

    # REPORTED AS A FAILED TRAINING, NOTHING LOADED, NO RETRAINING
    assert len(reads) == MEASURE_READS, f"CS0: {len(reads) - MEASURE_READS} pattern reads after the measurement"
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert (status["fail"], status["reason"], status["done"], status["verified"], status["retrained"]) == \
        (1, rm.REASON_NO_WINDOW, 0, 0, 0), f"CS0: TR_STATUS {status}, expected FAIL with NO_WINDOW"
    err = await env.read_reg("ERR")
    assert err & events(0) == 1 << rm.ERR_TRAIN_FAIL_LSB, f"ERR {err:#x}: expected TRAIN_FAIL alone of CS0"
    assert int(dut.irq.value), "irq low with TRAIN_FAIL of CS0 set and enabled"
    assert await bench.live_codes(0) == (written, 1, deskew), \
        f"CS0: live codes {await bench.live_codes(0)}, written VALID {written} {deskew}"
    state = await bench.tracker(0)
    assert (state["tracked"], state["ok_e"], state["ok_l"], state["acq"]) == (0, 0, 0, 1), \
        f"CS0: tracker {state} after the failed measurement of firmware codes"
    await env.write_reg("IRQ_EN", 0)

    # A TRAINING RECOVERS THE CS
    bench.expect_done((await bench.train(0b0001))[0], ck_div=1)
    await bench.traffic([0], operations=10)
    await bench.finish()
