import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from drift_bench import (CODE_START, DRIFT_PERIOD, PERIOD_DEFAULT, PRED_ERROR, STROBE_LIMIT, TRAIN_CYCLES,
                         TRK_LIVE_LSB, DriftBench, DriftTraffic, eye_curve, signed)
from env import regmap as rm
from pred import pred_table as pt

# Longest probe period, so that probes move the strobe by at most a tap during the test. Probing
# is left on because a period of 0 might also stop the predicted offsets.
QUIET_PERIOD = 0xFFFF

# PERSISTENT ERRORS
POLL = 100  # cycles between polls of TRK_EST.ACQ and the rate
ACQ_LEN = 14  # TRK_ACQ.LEN at reset
RATE_ONE = 1 << 20  # V of one tap per cycle
DRIFT_RATE = RATE_ONE / DRIFT_PERIOD
WINDOW_STEP = RATE_ONE >> ACQ_LEN  # V of one whole-tap step over the rate window
STEP_TAPS = 3  # eye step in the drift's direction, inside the ladder's reach
# The largest V step of one reading, from an error at the ladder's reach of 4.5 taps, at RATE_SHIFT 15
READING_STEP_MAX = (int(4.5 * 256) << 12) >> 15
LEARN_SPAN = 12_000  # cycles after the first acquisition ends, before the step
SETTLED_SPAN = 9_000  # cycles after an acquisition ends, before the next change of the drift
START_LIMIT = 20_000  # cycles from a change of the drift to the acquisition it starts
END_LIMIT = 40_000  # cycles from the start of an acquisition to its end
# A symmetric narrowing of the eye by NARROW taps a side gives the two sides errors of opposite sign and about
# 4/3 NARROW each once the position swings between them, while their mean stays near 0. The first reading after
# it pairs with an older error of the other side, so its mean is NARROW / 2, under THRESH_WIDE
NARROW = 1.5
THRESH_WIDE = 20  # TRK_ACQ.THRESH of 1.25 taps
WIDTH_FROZEN = 15  # TRK_LOOP.WIDTH_SHIFT, so that W keeps the trained width and the errors stay
NARROW_SPAN = 30_000
NARROW_READINGS_MIN = 8
SWING_MIN = 0.3  # taps of centre estimate between two polls that mark a reading's position step


def pending(value):
    return signed(value & 0xFFFF, 16)


async def traffic_for(bench, cycles):
    traffic = DriftTraffic(bench, bench.css, gap=(20, 80))
    await traffic.run(bench.cycle + cycles)
    await traffic.drain()
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"


@cocotb.test()
async def drift_enable_keeps_strobe(dut):
    """Enabling the predictor or loading a table never moves a trained strobe (DR-18), and a sensor step does."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + 80_000)
    await bench.track()
    await bench.set_tracking(period=QUIET_PERIOD)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT
    trained = {cs: await bench.strobe(cs) for cs in bench.css}

    # TABLES FAR FROM ZERO AT THE TRAINING CODE
    for shift in (40.0, -30.0):
        table = pt.PredTable.from_function(lambda code, shift=shift: eye_curve(code) + shift, PRED_ERROR)
        await bench.load_predictor(table)
        await bench.sensor.reading()
        await traffic_for(bench, 3_000)
        for cs in bench.css:
            strobe = await bench.strobe(cs)
            offset = await bench.env.read_reg("TRK_OFFSET", cs)
            assert abs(strobe - trained[cs]) <= 1, \
                f"CS{cs}: strobe moved from {trained[cs]} to {strobe} after a table {shift:+} taps off was enabled"
            assert pending(offset) == 0, f"CS{cs}: pending offset {pending(offset)} after the enable"
        table_in_use = table

    # A SENSOR STEP MOVES IT BY THE PREDICTED CHANGE
    code = CODE_START + 40
    change = (int(table_in_use.fixed(np.array([code]))[0]) - int(table_in_use.fixed(np.array([CODE_START]))[0])) / 256
    expected = round(change)
    # The first bursts after the step see the eye two taps away, before the offset is applied
    for phy in bench.env.phy:
        phy.strobe_limit = None
    bench.sensor.code = code
    await bench.sensor.reading()
    await traffic_for(bench, 3_000)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT
    await traffic_for(bench, 1_000)
    for cs in bench.css:
        strobe = await bench.strobe(cs)
        offset = await bench.env.read_reg("TRK_OFFSET", cs)
        codes = await bench.env.read_reg("TRK_CODES", cs)
        assert abs(strobe - (trained[cs] + expected)) <= 1, \
            f"CS{cs}: strobe {strobe} after a step of {change:.3f} taps, expected {trained[cs] + expected}"
        assert pending(offset) == 0, f"CS{cs}: pending offset {pending(offset)} left after traffic"
        live = codes >> TRK_LIVE_LSB & 0xFF
        assert live == strobe, f"CS{cs}: TRK_CODES.LIVE {live} is not STROBE {strobe}"
    out = await bench.env.read_reg("PRED_OUT")
    assert out >> pt.OUT_VALID & 1 and out >> pt.OUT_CODE_LSB & 0x3FF == code, f"PRED_OUT {out:#x} after code {code}"
    assert signed(out & 0xFFFF, 16) == int(table_in_use.fixed(np.array([code]))[0]), f"PRED_OUT value {out:#x}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)


@cocotb.test()
async def drift_pred_registers(dut):
    """Predictor tables answer PSLVERR and keep their contents while enabled or under a partial write; unmapped words answer PSLVERR."""
    bench = DriftBench(dut, ())
    await bench.start(watchdog=40_000)
    out = await bench.env.read_reg("PRED_OUT")
    assert not out >> pt.OUT_VALID & 1, f"PRED_OUT {out:#x} valid before the predictor was enabled"

    table = bench.table
    await bench.load_predictor(table)
    locked = [pt.CELL1_BASE + 4 * 5, pt.CELL2_BASE + 4 * 77, pt.SEG_BASE + 8, pt.SEG_BASE + 16 * 63 + 12]
    for address in locked:
        await bench.write(address, 0x15, error=True)
        await bench.env.read_addr(address, error=True)
    for address in (0x1008, 0x1100, 0x11FC, 0x1C00, 0x1FFC):
        await bench.write(address, 1, error=True)
        await bench.env.read_addr(address, error=True)
    assert await bench.env.read_reg("PRED_CTRL") == 1, "PRED_CTRL.EN lost"

    # ONE READING
    bench.sensor.code = 700
    await bench.sensor.reading()
    out = await bench.env.read_reg("PRED_OUT")
    want = int(table.fixed(np.array([700]))[0])
    assert out >> pt.OUT_VALID & 1 and out >> pt.OUT_CODE_LSB & 0x3FF == 700 and signed(out & 0xFFFF, 16) == want, \
        f"PRED_OUT {out:#x}, expected code 700 and value {want}"

    # TABLES UNCHANGED, ALSO BY A PARTIAL WRITE WHILE DISABLED
    await bench.env.write_reg("PRED_CTRL", 0)
    partial = pt.SEG_BASE + 16 * 2 + 4
    await bench.env.apb.write(partial, 0x0003_FFFF, strb=0x3, error_expected=True)
    locked.append(partial)
    for address, value in table.register_writes():
        if address in locked:
            seen = await bench.read(address)
            assert seen == value, f"{address:#06x} reads {seen:#x} after a refused write, {value:#x} was loaded"
    bench.env.check_models()


async def poll_rate(bench, cs):
    """TRK_EST.ACQ, the rate read after it and ACQ again, so that a rate read inside an acquisition is known."""
    env = bench.env
    first = (await env.read_reg("TRK_EST", cs)) >> rm.EST_ACQ & 1
    rate = rm.trk_rate(await env.read_reg("TRK_LOOP", cs))
    last = (await env.read_reg("TRK_EST", cs)) >> rm.EST_ACQ & 1
    return first, rate, last


async def quiet_span(bench, cs, span):
    """Poll for ``span`` cycles, and on until the CS is not acquiring; returns the last rate polled."""
    end = bench.cycle + span
    deadline = end + END_LIMIT
    acquiring = False
    while True:
        first, rate, last = await poll_rate(bench, cs)
        if (first or last) and not acquiring:
            bench.log.info("CS%d: acquiring at cycle %d with the drift steady, rate %d", cs, bench.cycle, rate)
        acquiring = first or last
        if not acquiring and bench.cycle >= end:
            return rate
        assert bench.cycle < deadline, f"CS{cs}: still acquiring {END_LIMIT} cycles after the span"
        await ClockCycles(bench.dut.clk, POLL)


async def next_acquisition(bench, cs, label, running=False):
    """Poll until an acquisition starts, or with ``running`` is found running, and then ends. Returns the rate
    polled last before it, the rates polled inside it and the rate after it."""
    start = bench.cycle
    before = None
    while True:
        first, rate, last = await poll_rate(bench, cs)
        if first:
            break
        before = rate
        assert bench.cycle - start < START_LIMIT, f"CS{cs}: no acquisition {START_LIMIT} cycles after the {label}"
        await ClockCycles(bench.dut.clk, POLL)
    began = bench.cycle
    inside = [rate] if last else []
    while True:
        await ClockCycles(bench.dut.clk, POLL)
        first, rate, last = await poll_rate(bench, cs)
        if first and last:
            inside.append(rate)
        if not first and not last:
            break
        assert bench.cycle - began < END_LIMIT, f"CS{cs}: the acquisition after the {label} did not end"
    bench.log.info("CS%d: acquisition after the %s from cycle %d to %d, rate %s before it, %s inside (%d polls), "
                   "%d after", cs, label, began, bench.cycle, before, sorted(set(inside)), len(inside), rate)
    assert running or before is not None, f"CS{cs}: acquiring at the first poll after the {label}"
    assert inside, f"CS{cs}: no poll inside the acquisition after the {label}"
    return before, inside, rate


@cocotb.test()
async def drift_persistent_error(dut):
    """With the rate learned from a drift of one tap per 5,000 cycles, a step of 3 taps in the drift's direction
    gives a persistent error of V's sign, and its acquisition keeps V. The drift then reverses, and the persistent
    error against V starts an acquisition that clears V to 0 at its start and keeps it there until the rate
    window ends, which gives the whole new rate. Rates are read through TRK_LOOP and TRK_EST.ACQ."""
    bench = DriftBench(dut, (0,))
    await bench.start(watchdog=TRAIN_CYCLES + 200_000)
    await bench.set_firmware_tracking()
    await bench.track()
    eye = bench.env.device(0).eye
    eye.drift_period = DRIFT_PERIOD
    eye.drift_plan = [(bench.cycle, 1)]

    # RATE LEARNED
    await next_acquisition(bench, 0, "training", running=True)
    learned = await quiet_span(bench, 0, LEARN_SPAN)
    bench.log.info("CS0: rate %d learned, the drift is %.1f", learned, DRIFT_RATE)
    assert learned > READING_STEP_MAX, f"CS0: rate {learned} after the first acquisition, the drift is {DRIFT_RATE:.1f}"

    # STEP WITH THE DRIFT: V KEPT
    eye.step_taps += STEP_TAPS
    before, inside, _ = await next_acquisition(bench, 0, "step")
    assert len(set(inside)) == 1 and inside[0] >= before - READING_STEP_MAX and inside[0] > 0, \
        f"CS0: rate {inside} inside an acquisition started by an error of V's sign, {before} before it"
    await quiet_span(bench, 0, SETTLED_SPAN)

    # REVERSAL: V CLEARED
    eye.drift_plan.append((bench.cycle, -1))
    before, inside, after = await next_acquisition(bench, 0, "reversal")
    assert before > READING_STEP_MAX, \
        f"CS0: rate {before} just before the acquisition, too small to stay positive after the reading's own step"
    assert set(inside) == {0}, f"CS0: rate {inside} inside the acquisition after the reversal, 0 expected"
    assert abs(after + DRIFT_RATE) <= 2 * WINDOW_STEP, \
        f"CS0: rate {after} after the reversal's rate window, the drift is {-DRIFT_RATE:.1f}"
    bench.env.check_models()


async def centre(bench, cs):
    """Centre estimate C in taps, from the live strobe and TRK_EST, and whether the CS acquires. The strobe is
    read on both sides of TRK_EST, and the reads are repeated when a strobe move falls between them."""
    while True:
        strobe = await bench.strobe(cs)
        offset, acquiring = await bench.estimate(cs)
        if await bench.strobe(cs) == strobe:
            return strobe + offset, acquiring


@cocotb.test()
async def drift_mean_of_both_sides(dut):
    """Without drift, the eye narrows by 1.5 taps on each side while W is held. Every reading then has an error
    over THRESH of 1.25 taps, early ones positive and late ones negative, which the position steps of half an
    error show through TRK_EST.OFFSET. The persistent-error test takes the mean of both sides' latest errors,
    which stays under THRESH, so no acquisition starts."""
    bench = DriftBench(dut, (0,))
    await bench.start(watchdog=TRAIN_CYCLES + 120_000)
    await bench.set_firmware_tracking()
    await bench.track()
    env = bench.env
    await bench.set_tracking(period=PERIOD_DEFAULT, width_shift=WIDTH_FROZEN)
    await env.write_reg("TRK_ACQ", rm.trk_acq(thresh=THRESH_WIDE), 0)
    await next_acquisition(bench, 0, "training", running=True)
    await quiet_span(bench, 0, SETTLED_SPAN)

    # NARROWER EYE
    eye = env.device(0).eye
    eye.eye_frac -= 2 * NARROW / eye.beat_taps(0)
    probes = await env.read_reg("TRK_PROBES", 0)
    start = bench.cycle
    last, _ = await centre(bench, 0)
    steps = []
    while bench.cycle - start < NARROW_SPAN:
        await ClockCycles(dut.clk, POLL)
        now, acquiring = await centre(bench, 0)
        assert not acquiring, f"CS0: acquisition started {bench.cycle - start} cycles after the narrowing, " \
            f"position steps {steps}"
        if abs(now - last) >= SWING_MIN:
            steps.append(round(now - last, 3))
        last = now
    readings = await env.read_reg("TRK_PROBES", 0) - probes
    over = [step for step in steps[1:] if abs(2 * step) > THRESH_WIDE / 16]
    bench.log.info("CS0: %d readings after the narrowing, position steps %s, %d of them after the first from "
                   "errors over THRESH", readings, steps, len(over))
    assert readings >= NARROW_READINGS_MIN, f"CS0: {readings} readings in {NARROW_SPAN} cycles"
    assert len(over) >= len(steps[1:]) // 2 and len(over) >= NARROW_READINGS_MIN // 2, \
        f"CS0: position steps {steps} show too few errors over THRESH, so the case is not reached"
    assert any(step > 0 for step in over) and any(step < 0 for step in over), \
        f"CS0: position steps {steps} over THRESH all of one sign"
    env.check_models()
