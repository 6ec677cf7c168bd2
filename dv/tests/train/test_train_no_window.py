import math

import cocotb

from env import regmap as rm
from train_bench import (MB, SENSOR_CODE, WINDOW_CENTRE_LIMIT, WINDOW_ZONE, TrainBench, aligned_codes,
                         edge_codes, strict_eyes)

TARGET = "test-train_no_window"
JITTER = {cs: dict(edges="jitter") for cs in range(rm.NUM_CS)}
NARROW_DQ = 5
NARROW_TAPS = 2.0  # window of the narrow DQ, well under the coarse step of step 3
BEAT_SPREAD = 2  # taps per beat that step 1 may find off the model's beat
APART = 3.0  # taps between the moved DQ's window and the others' common part
WINDOW_READS = 4 * WINDOW_ZONE
SET_WIDTH = 40  # taps, as firmware gives a set without references


async def snapshot(bench, cs):
    """Everything a failed training must leave as it was."""
    env = bench.env
    return dict(codes=await bench.live_codes(cs), sets=[(await bench.read_set(cs, r))["words"] for r in (0, 1)],
                eye=await env.read_reg("CS_TR_EYE", cs), tracker=await bench.tracker(cs),
                drift=await bench.drift(cs))


async def expect_no_window(bench, cs, before):
    env = bench.env
    result = (await bench.train(1 << cs))[cs]
    bench.expect_fail(result, rm.REASON_NO_WINDOW)
    window_reads = [burst for burst in result.pattern_reads if burst["bytes_read"] < 16]
    assert not window_reads, f"CS{cs}: {len(window_reads)} window reads, although step 3 has no common window"
    after = await snapshot(bench, cs)
    for key in before:
        assert after[key] == before[key], f"CS{cs}: {key} {after[key]} after a failed training, before {before[key]}"
    err = await env.read_reg("ERR")
    assert err >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1 and not err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, \
        f"ERR {err:#x}: expected TRAIN_FAIL and no TRAIN_DONE of CS{cs}"
    bench.log.info("%s: CS%d failed with NO_WINDOW after %d cycles and %d pattern reads", TARGET, cs,
                   result.cycles, len(result.pattern_reads))


@cocotb.test()
async def narrow_dq_no_window(dut):
    """One DQ whose own window is narrower than the coarse step never counts a window, so a training ends with
    NO_WINDOW and leaves the trained codes, the tracker's estimate and the sets as they were."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0)
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    await bench.traffic([0], operations=8)
    before = await snapshot(bench, 0)

    # ONE NARROW DQ
    eye = bench.eye(0)
    beat = eye.beat_taps(0)
    eye.dq_eye_frac = [eye.eye_frac] * 8
    eye.dq_eye_frac[NARROW_DQ] = NARROW_TAPS / beat
    coarse = max(1, math.floor((beat - BEAT_SPREAD) / 8))
    span = 2 * eye.half_width(0, NARROW_DQ) + 2 * eye.edge_noise
    assert span < coarse, f"DQ{NARROW_DQ} passes over {span:.1f} taps, two coarse reads {coarse} apart can reach it"
    await expect_no_window(bench, 0, before)

    # THE OLD CODES STILL READ ONCE THE DQ IS WHOLE AGAIN
    eye.dq_eye_frac = None
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def moved_dq_no_window(dut):
    """One DQ's own offset moves its window past the others' common part, so step 3 finds no common window."""
    bench = await TrainBench.create(dut, {2: dict(base=2 * MB)}, tap_ps=40.0,
                                    eye=strict_eyes({2: dict(eye_frac=0.4)}))
    bench.expect_done((await bench.train(0b0100))[2], ck_div=0)
    before = await snapshot(bench, 2)

    # DQ0 MOVES LATE, PAST THE EARLIEST LATE EDGE OF THE OTHERS
    eye = bench.eye(2)
    others = [eye.window(bit, 0, bench.cycle) for bit in range(1, 8)]
    low, high = eye.window(0, 0, bench.cycle)
    eye.skew[0] += min(late for _, late in others) + APART + eye.edge_noise - low
    low, high = eye.window(0, 0, bench.cycle)
    assert high + eye.edge_noise < 254, f"DQ0 window moved to {low:.1f}..{high:.1f}, past the tap range"
    await expect_no_window(bench, 2, before)
    await bench.finish()


@cocotb.test()
async def switch_set_measured(dut):
    """A ratio switch onto a VALID set without references measures the window in place of the verify and
    loads the result: the CS is TRACKED with both references and its estimate on the eye centre."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    strobe, deskew, early, late = aligned_codes(bench, 0, 1)
    await bench.write_set(0, 1, strobe=strobe, deskew=deskew, early=early, late=late, align=SENSOR_CODE,
                          width=(late - early) * 256)

    switched = await bench.switch(0, 1)
    status = switched.status
    dut._log.info("%s: switch onto a set without references took %d cycles, %d pattern reads, TR_STATUS %s",
                  TARGET, switched.cycles, len(switched.pattern_reads), status)
    assert not switched.full_reads, f"CS0: the switch ran {len(switched.full_reads)} training reads"
    bench.expect_window_reads(0, switched.pattern_reads, strobe, deskew, edge_codes(strobe, 0, (late - early) * 256))
    assert status["done"] and status["verified"] and not status["retrained"] and not status["fail"], \
        f"CS0: TR_STATUS {status} after a switch whose measurement passed"
    state = await bench.tracker(0)
    assert state["tracked"] and state["ok_e"] and state["ok_l"], f"CS0: tracker {state} after the measurement"
    assert (switched.deskew, -128 <= state["offset"] <= 127) == (deskew, True), \
        f"CS0: deskew {switched.deskew} and offset {state['offset']} after measuring the set's codes {deskew}"
    centre = switched.strobe + state["offset"] / 256
    model = bench.model_centre(0, deskew, 1)
    dut._log.info("%s: CS0 estimate %.3f, eye centre %.3f, %+.3f taps", TARGET, centre, model, centre - model)
    assert abs(centre - model) <= WINDOW_CENTRE_LIMIT, \
        f"CS0: centre estimate {centre:.3f} is {centre - model:+.3f} taps from the eye centre {model:.3f}"
    assert switched.drift - switched.drift_before == switched.strobe - strobe, \
        f"CS0: drift term {switched.drift_before} -> {switched.drift}, the load moved the strobe {strobe} -> " \
        f"{switched.strobe}"
    await bench.traffic([0], operations=10)
    await bench.expect_centred(0)
    await bench.finish()


@cocotb.test()
async def switch_set_no_window(dut):
    """A ratio switch onto a VALID set without references whose codes lie off the eye: the measurement finds
    no window, a full training follows and TR_STATUS shows RETRAINED."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    good, deskew, _, _ = aligned_codes(bench, 0, 1)
    # Half a beat at clk/4 puts every sample of both zones in a neighbouring beat
    strobe = good + round(bench.eye(0).beat_taps(1) / 2)
    assert strobe + SET_WIDTH // 2 + WINDOW_ZONE <= 255, f"CS0: strobe {strobe} too high for its zones"
    await bench.write_set(0, 1, strobe=strobe, deskew=deskew, early=strobe - SET_WIDTH // 2,
                          late=strobe + SET_WIDTH // 2, align=SENSOR_CODE, width=SET_WIDTH * 256)

    switched = await bench.switch(0, 1)
    status = switched.status
    dut._log.info("%s: switch onto a set off the eye took %d cycles, %d pattern reads, TR_STATUS %s", TARGET,
                  switched.cycles, len(switched.pattern_reads), status)
    measured = switched.pattern_reads[:WINDOW_READS]
    bench.expect_window_reads(0, measured, strobe, deskew, edge_codes(strobe, 0, SET_WIDTH * 256))
    eye = bench.eye(0)
    missed = all(eye.pass_rate(eye.position(bit, burst["codes"][0], deskew[bit], 1, burst["start"]), 1, bit) < 1e-12
                 for burst in measured for bit in range(8))
    assert missed, "a window read of the set's codes can pass in the model"
    assert switched.full_reads and switched.pattern_reads[WINDOW_READS:][:1] == switched.full_reads[:1], \
        "CS0: no full training right after the failed measurement"
    assert status["retrained"] and status["done"] and not status["verified"] and not status["fail"], \
        f"CS0: TR_STATUS {status}, expected RETRAINED after a failed measurement"
    assert switched.err >> rm.ERR_VERIFY_FAIL_LSB & 1 and not switched.err >> rm.ERR_TRAIN_FAIL_LSB & 1, \
        f"ERR {switched.err:#x}: expected VERIFY_FAIL and no TRAIN_FAIL of CS0"
    stored = switched.sets[1]
    assert stored["valid"] and stored["ref_ok"] and (stored["strobe"], stored["deskew"]) == \
        (switched.strobe, switched.deskew), f"CS0: clk/4 set {stored} after the retraining"
    await bench.expect_centred(0)
    await bench.traffic([0], operations=10)
    await bench.finish()
