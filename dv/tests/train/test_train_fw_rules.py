import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from measure_model import TR_OK, expected_codes, measured, reason_name, word_log
from model import psram_phy as pm
from train_bench import (MB, MEASURE_LIMIT, TRAIN_BUDGET, VERIFY_READ_BYTES, VERIFY_READS_MAX, TrainBench,
                         aligned_codes, strict_eyes)

TARGET = "test-train_fw_rules"
JITTER = {cs: dict(edges="jitter") for cs in range(rm.NUM_CS)}
QUIET = 4000  # cycles in which a write that queues nothing must start no read
MEASURE_READS = 32
NEAR = 1  # taps between the written strobe and the trained one
FIRST_READS = 6  # reads of a measurement before firmware replaces its codes
FAR_MARGIN = 40
SETTLE = 8  # cycles from a write of the live codes to a read of the tracker's view of them
MEASURE_BOUND = 3936  # cycles from the start of a measurement to its load, clk/2 and latency 6
POLL_SLACK = 64  # cycles between the load and the poll of TRK_CODES that sees it
ZONE_LOW, ZONE_HIGH = 4, 251  # lowest EARLY and highest LATE whose zones fit the code range
SLEEP_LIMIT = 20_000  # cycles from a change of pwr_req to pwr_ack following it
ENTRY_WRITE = 4  # cycles from pwr_req rising to the write, past its synchronizer
ASLEEP = 4000  # cycles asleep after pwr_ack rose
HYBRID_CS0 = 0b0001  # PWR_CTRL.MODE
BOTH_HYBRID = 0b0011
TRACK_SPAN = 6000  # cycles of tracking after the last wake, four acquisition probe periods
TRACK_PROBES_MIN = 2
BEFORE_REQUEST = 2000  # cycles from the write to pwr_req, inside CS1's training
PWR_HOLD = 4
PWR_RETRAINED_LSB = 12
AFTER_SEND = 200  # cycles from the end of a commit's template write to a write that must follow its apply
EVENT_LSBS = (rm.ERR_TRAIN_DONE_LSB, rm.ERR_TRAIN_FAIL_LSB, rm.ERR_VERIFY_FAIL_LSB, rm.ERR_WAKE_ERR_LSB)


def events(cs):
    return sum(1 << (lsb + cs) for lsb in EVENT_LSBS)


def bus_of(deskew):
    return sum(code << (5 * bit) for bit, code in enumerate(deskew))


async def snapshot(bench, cs):
    """What a window measurement must leave as it was."""
    env = bench.env
    return dict(tr_ck=await env.read_reg("CS_TR_CK", cs), tr_eye=await env.read_reg("CS_TR_EYE", cs),
                sets=[(await bench.read_set(cs, ratio))["words"] for ratio in (0, 1)])


async def write_strobe(bench, cs, strobe, valid=1):
    """One firmware write of the live codes: STROBE with VALID, the deskew codes left as they are."""
    await bench.env.write_reg("CS_STROBE", valid << rm.STROBE_VALID | strobe & 0xFF, cs)
    return bench.cycle


async def expect_loaded(bench, cs, window, written, drift_before, before):
    """The registers after a passed measurement of firmware codes, all from the model's window step."""
    env = bench.env
    assert window.reason == TR_OK, \
        f"CS{cs}: the model's window step gives {reason_name(window.reason)} on these reads, so this case " \
        "checks no passed measurement"
    state = await bench.tracker(cs)
    strobe, valid, _ = await bench.live_codes(cs)
    early, late = expected_codes(window)
    seen = dict(strobe=strobe, valid=valid, offset=state["offset"], kref_e=state["kref_e"], kref_l=state["kref_l"],
                ok=(state["ok_e"], state["ok_l"]), tracked=state["tracked"], codes=(state["early"], state["late"]),
                acq=state["acq"], rate=state["rate"])
    want = dict(strobe=window.strobe, valid=1, offset=window.frac, kref_e=window.kref_e, kref_l=window.kref_l,
                ok=(1, 1), tracked=1, codes=(early, late), acq=1, rate=0)
    bench.log.info("%s: CS%d measured strobe %d frac %d width %d references %d %d, registers %s", TARGET, cs,
                   window.strobe, window.frac, window.width, window.kref_e, window.kref_l, seen)
    for key, value in want.items():
        assert seen[key] == value, f"CS{cs}: {key} {seen[key]} after the measurement, the model's window gives {value}"
    drift = await bench.drift(cs)
    assert drift - drift_before == window.strobe - written, \
        f"CS{cs}: drift term {drift_before} -> {drift}, the load moved the strobe {written} -> {window.strobe}"

    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
    assert (status["done"], status["verified"], status["retrained"], status["fail"], status["reason"],
            status["busy"]) == (1, 1, 0, 0, 0, 0), f"CS{cs}: TR_STATUS {status} after a passed measurement"
    err = await env.read_reg("ERR")
    assert not err & events(cs), f"ERR {err:#x}: a passed measurement sets none of the training events of CS{cs}"
    after = await snapshot(bench, cs)
    for key in before:
        assert after[key] == before[key], f"CS{cs}: {key} {after[key]} after the measurement, before {before[key]}"


def far_strobe(bench, cs, trained):
    beat = round(bench.eye(cs).beat_taps(0))
    if trained + beat + FAR_MARGIN <= 255:
        return trained + beat
    return trained - beat


async def trained_cs0(dut, log_words=False):
    """A bench whose CS0 has trained on a strict eye with jitter, with the PHY's words logged if asked."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]
    if log_words:
        word_log(env, 0)
    trained = (await bench.train(0b0001))[0]
    bench.expect_done(trained, ck_div=0)
    return bench, env, phy, trained


@cocotb.test()
async def fw_write_loaded_exactly(dut):
    """A firmware write of the strobe of a trained, enabled CS while traffic runs. No burst runs during the
    measurement's 32 reads, a burst that starts between the write and the measurement uses the written codes,
    every burst after it uses the loaded ones, and the registers then hold exactly what the window step gives
    for those reads. TR_STATUS reports a passed verify, no training event is set, V is
    0 and an acquisition runs, and TR_CK, TR_EYE and the stored sets keep their values."""
    bench, env, phy, trained = await trained_cs0(dut, log_words=True)
    await bench.traffic([0], operations=8)
    before = await snapshot(bench, 0)
    drift_before = await bench.drift(0)
    await env.write_reg("ERR", events(0))

    # WRITE WHILE TRAFFIC RUNS
    traffic = cocotb.start_soon(bench.traffic([0], operations=30, max_length=128))
    await ClockCycles(dut.clk, 300)
    written = trained.strobe + NEAR
    mark = len(phy.bursts)
    wrote = await write_strobe(bench, 0, written)
    await ClockCycles(dut.clk, SETTLE)
    state = await bench.tracker(0)
    assert not state["tracked"] and not (state["ok_e"] or state["ok_l"]) and state["rate"] == 0, \
        f"CS0: tracker {state} right after the write"
    polled = bench.cycle
    waited = await bench.wait_tracked(0)
    assert waited is not None, f"CS0: not TRACKED {MEASURE_LIMIT} cycles after the write of strobe {written}"
    await traffic

    # THE MEASUREMENT AGAINST THE MODEL
    reads = phy.pattern_reads(0, mark)
    assert len(reads) >= MEASURE_READS, f"CS0: {len(reads)} pattern reads after the write"
    window = measured(env, 0, reads[:MEASURE_READS], written, trained.deskew, state["early"], state["late"])
    await expect_loaded(bench, 0, window, written, drift_before, before)
    took = polled + waited - reads[0]["start"]
    assert took <= MEASURE_BOUND + POLL_SLACK, \
        f"CS0: TRACKED {took} cycles after the first read of the measurement, bound {MEASURE_BOUND} plus " \
        f"{POLL_SLACK} for the polling"
    extra = reads[MEASURE_READS:]
    assert not extra, f"CS0: {len(extra)} pattern reads after the measurement with tracking off"

    # TRAFFIC AROUND IT
    first, last = reads[0], reads[MEASURE_READS - 1]
    bus = bus_of(trained.deskew)
    picked = [b for b in phy.bursts[mark:] if b["cs"] == 0 and b["kind"] in ("read", "write")]
    inside = [b for b in picked if first["start"] <= b["start"] <= last["end"]]
    assert not inside, f"CS0: {inside[0]['kind']} burst at cycle {inside[0]['start']} inside the measurement " \
        f"from {first['start']} to {last['end']}"
    ahead = [b for b in picked if wrote < b["start"] < first["start"]]
    behind = [b for b in picked if b["start"] > last["end"]]
    dut._log.info("%s: %d bursts between the write and the measurement, %d after it, measured %d cycles after "
                  "the write", TARGET, len(ahead), len(behind), first["start"] - wrote)
    for burst in ahead:
        assert burst["codes"] == (written, bus), \
            f"CS0: {burst['kind']} at cycle {burst['start']} before the measurement with codes {burst['codes']}, " \
            f"written {(written, bus)}"
    for burst in behind:
        assert burst["codes"] == (window.strobe, bus), \
            f"CS0: {burst['kind']} at cycle {burst['start']} after the measurement with codes {burst['codes']}, " \
            f"loaded {(window.strobe, bus)}"
    assert behind, "CS0: no traffic after the measurement, so the loaded codes were not seen in use"
    await bench.expect_centred(0)
    await bench.finish()


@cocotb.test()
async def fw_write_not_valid(dut):
    """A firmware write that leaves VALID at 0 on a trained, enabled CS queues no measurement. The CS is
    untracked without references, TRK_EST.ACQ reads 1 and TR_STATUS keeps the training's outcome, until a
    training makes it tracked again."""
    bench, env, phy, trained = await trained_cs0(dut)
    status_before = await env.read_reg("CS_TR_STATUS", 0)
    await env.write_reg("ERR", events(0))

    mark = len(phy.bursts)
    await write_strobe(bench, 0, trained.strobe, valid=0)
    await ClockCycles(dut.clk, QUIET)
    reads = phy.pattern_reads(0, mark)
    assert not reads, f"CS0: {len(reads)} pattern reads after a write that left VALID at 0"
    state = await bench.tracker(0)
    assert (state["tracked"], state["ok_e"], state["ok_l"], state["acq"], state["offset"], state["rate"]) == \
        (0, 0, 0, 1, 0, 0), f"CS0: tracker {state} after a write with VALID 0"
    status = await env.read_reg("CS_TR_STATUS", 0)
    assert status == status_before, f"CS0: TR_STATUS {status:#x} after the write, {status_before:#x} before"
    err = await env.read_reg("ERR")
    assert not err & events(0), f"ERR {err:#x} after a write that queued nothing"

    retrained = (await bench.train(0b0001))[0]
    bench.expect_done(retrained, ck_div=0)
    state = await bench.tracker(0)
    assert state["tracked"] and state["ok_e"] and state["ok_l"] and state["acq"], \
        f"CS0: tracker {state} after the training"
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_write_after_reset(dut):
    """Codes written to an enabled CS after reset, while W is still 0, are taken as they are: no measurement,
    untracked, TRK_EST.ACQ at 1, TR_STATUS untouched, and traffic runs on them."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]
    strobe, deskew, _, _ = aligned_codes(bench, 0, 0)
    mark = len(phy.bursts)
    await bench.write_live_codes(0, strobe, deskew)
    await ClockCycles(dut.clk, QUIET)
    reads = phy.pattern_reads(0, mark)
    assert not reads, f"CS0: {len(reads)} pattern reads after codes written with W at 0"
    state = await bench.tracker(0)
    assert (state["tracked"], state["ok_e"], state["ok_l"], state["acq"], state["offset"], state["rate"]) == \
        (0, 0, 0, 1, 0, 0), f"CS0: tracker {state} after codes written with W at 0"
    assert (state["early"], state["late"]) == (strobe, strobe), \
        f"CS0: TRK_CODES edges {state['early']} and {state['late']} with W at 0, strobe {strobe}"
    status = await env.read_reg("CS_TR_STATUS", 0)
    assert status == 0, f"CS0: TR_STATUS {status:#x} although nothing was trained or measured"
    assert await bench.live_codes(0) == (strobe, 1, deskew), f"CS0: live codes {await bench.live_codes(0)}"
    await bench.traffic([0], operations=20)
    assert not phy.pattern_reads(0, mark), "CS0: pattern reads during traffic on firmware codes"
    await bench.finish()


@cocotb.test()
async def fw_write_replaced_while_measuring(dut):
    """Codes a beat off the eye are written, and while their measurement runs firmware writes the trained codes.
    The first measurement is dropped without a load or a report, so TRAIN_FAIL never rises, and the second
    write's own measurement runs and is loaded as the model's window step gives."""
    bench, env, phy, trained = await trained_cs0(dut, log_words=True)
    before = await snapshot(bench, 0)
    await env.write_reg("ERR", events(0))
    await env.write_reg("IRQ_EN", 1 << rm.ERR_TRAIN_FAIL_LSB)

    # FAR CODES, THEN THE TRAINED ONES WHILE THEY ARE MEASURED
    far = far_strobe(bench, 0, trained.strobe)
    mark = len(phy.bursts)
    await write_strobe(bench, 0, far)
    start = bench.cycle
    while len(phy.pattern_reads(0, mark)) < FIRST_READS:
        assert bench.cycle - start < MEASURE_LIMIT, "CS0: the measurement of the far codes did not start"
        await ClockCycles(dut.clk, 1)
    drift_before = await bench.drift(0)
    wrote = await write_strobe(bench, 0, trained.strobe)
    await ClockCycles(dut.clk, SETTLE)
    state = await bench.tracker(0)

    start = bench.cycle
    while not (await env.read_reg("TRK_CODES", 0)) >> 24 & 1:
        err = await env.read_reg("ERR")
        assert not err >> rm.ERR_TRAIN_FAIL_LSB & 1, f"ERR {err:#x}: the dropped measurement reported a failure"
        assert bench.cycle - start < MEASURE_LIMIT, f"CS0: not TRACKED {MEASURE_LIMIT} cycles after the second write"
    await ClockCycles(dut.clk, QUIET)

    # ONE LOAD, FROM THE SECOND MEASUREMENT
    # The rule says when the dropped measurement leaves no trace, not after how many reads it stops, so its
    # reads are only counted here
    reads = phy.pattern_reads(0, mark)
    kept, dropped = reads[-MEASURE_READS:], reads[:-MEASURE_READS]
    dut._log.info("%s: second write at cycle %d, %d reads before the last measurement, at (start, strobe) %s",
                  TARGET, wrote, len(dropped), [(b["start"], b["codes"][0]) for b in dropped])
    assert len(dropped) <= MEASURE_READS, f"CS0: {len(dropped)} reads before the write's own measurement"
    assert kept[0]["start"] > wrote and all(b["end"] < kept[0]["start"] for b in dropped), \
        "CS0: the write's own measurement did not follow the dropped one"
    window = measured(env, 0, kept, trained.strobe, trained.deskew, state["early"], state["late"])
    await expect_loaded(bench, 0, window, trained.strobe, drift_before, before)
    assert not int(dut.irq.value), "irq high with only TRAIN_FAIL enabled, after a dropped measurement"
    await env.write_reg("IRQ_EN", 0)
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_write_zones_outside_range(dut):
    """Firmware strobes so low that EARLY falls below 4, and then so high that LATE passes 251, end their
    measurements in TRUNC_LOW and TRUNC_HIGH before any read. Each is reported as a failed training with that
    reason and its codes stay VALID and untracked."""
    bench, env, phy, trained = await trained_cs0(dut)

    for strobe, reason in ((2, rm.REASON_TRUNC_LOW), (253, rm.REASON_TRUNC_HIGH)):
        await env.write_reg("ERR", events(0))
        mark = len(phy.bursts)
        await write_strobe(bench, 0, strobe)
        await ClockCycles(dut.clk, SETTLE)
        state = await bench.tracker(0)
        assert state["early"] < ZONE_LOW or state["late"] > ZONE_HIGH, \
            f"CS0: edges {state['early']} and {state['late']} after a write of strobe {strobe} fit the code range"
        waited = await bench.wait_failed(0)
        assert waited is not None, f"CS0: no TRAIN_FAIL {MEASURE_LIMIT} cycles after a write of strobe {strobe}"
        await ClockCycles(dut.clk, QUIET)
        reads = phy.pattern_reads(0, mark)
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
        err = await env.read_reg("ERR")
        state = await bench.tracker(0)
        dut._log.info("%s: strobe %d, edges %d and %d, TR_STATUS %s after %d cycles", TARGET, strobe,
                      state["early"], state["late"], status, waited)
        assert not reads, f"CS0: {len(reads)} pattern reads for strobe {strobe}, whose zones leave the code range"
        assert (status["fail"], status["reason"], status["done"], status["verified"]) == (1, reason, 0, 0), \
            f"CS0: TR_STATUS {status} after strobe {strobe}, expected FAIL with {rm.REASON_NAMES[reason]}"
        assert err & events(0) == 1 << rm.ERR_TRAIN_FAIL_LSB, f"ERR {err:#x}: expected TRAIN_FAIL alone of CS0"
        assert (state["tracked"], state["ok_e"], state["ok_l"]) == (0, 0, 0), f"CS0: tracker {state}"
        assert await bench.live_codes(0) == (strobe, 1, trained.deskew), f"CS0: live codes {await bench.live_codes(0)}"

    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    await bench.traffic([0], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_write_behind_own_training(dut):
    """CS1 trains while a training of CS0 waits, and firmware then writes the live codes of CS0. The training
    was queued first, so it trains the codes before the write's measurement starts, and the measurement ends
    without a report: TR_STATUS of CS0 shows the training's DONE and no VERIFIED, and the tracker holds the
    training's result as its stored set gives it."""
    bench, results = await TrainBench.trained(dut, {0: dict(base=0 * MB), 1: dict(base=1 * MB)}, tap_ps=40.0,
                                              eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]

    # CS1 TRAINS, CS0 QUEUED, THEN THE WRITE
    await env.write_reg("ERR", events(0) | events(1))
    mark = len(phy.bursts)
    await env.write_reg("TRAIN", 1 << (rm.TRAIN_START_LSB + 1))
    await env.write_reg("TRAIN", 1 << rm.TRAIN_START_LSB)
    queued = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert queued["busy"], f"CS0: TR_STATUS {queued} while its training waits behind CS1's"
    await write_strobe(bench, 0, results[0].strobe + NEAR)

    start = bench.cycle
    done = 1 << rm.ERR_TRAIN_DONE_LSB | 1 << (rm.ERR_TRAIN_DONE_LSB + 1)
    while (await env.read_reg("ERR")) & done != done:
        assert bench.cycle - start < 2 * TRAIN_BUDGET, "the two trainings did not both end"
        await ClockCycles(dut.clk, 100)
    await ClockCycles(dut.clk, QUIET)

    # THE TRAINING'S OUTCOME STANDS
    reads = phy.pattern_reads(0, mark)
    long_reads = [index for index, b in enumerate(reads) if b["bytes_read"] > VERIFY_READ_BYTES]
    after = reads[long_reads[-1] + 1 + MEASURE_READS:] if long_reads else reads
    dut._log.info("%s: CS0 had %d pattern reads, %d of them after its training's window reads", TARGET,
                  len(reads), len(after))
    assert long_reads and long_reads[0] == 0, "CS0: the training did not run before any other read of CS0"
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert (status["done"], status["verified"], status["retrained"], status["fail"], status["busy"]) == \
        (1, 0, 0, 0, 0), f"CS0: TR_STATUS {status}, the training's outcome without a later report expected"
    err = await env.read_reg("ERR")
    assert err & events(0) == 1 << rm.ERR_TRAIN_DONE_LSB, f"ERR {err:#x}: TRAIN_DONE alone expected of CS0"
    stored = await bench.read_set(0, 0)
    state = await bench.tracker(0)
    strobe, valid, deskew = await bench.live_codes(0)
    seen = (strobe, deskew, state["offset"], state["kref_e"], state["kref_l"], state["ok_e"], state["ok_l"])
    want = (stored["strobe"], stored["deskew"], stored["frac"], stored["kref_e"], stored["kref_l"], 1, 1)
    assert seen == want and valid and state["tracked"], \
        f"CS0: live codes and tracker {seen} after the training, its stored set gives {want}"
    await bench.traffic([0, 1], operations=10)
    await bench.finish()


async def wait_ack(bench, level, limit=SLEEP_LIMIT):
    start = bench.cycle
    while int(bench.dut.pwr_ack.value) != level:
        assert bench.cycle - start < limit, f"pwr_ack not {level} {limit} cycles after pwr_req changed"
        await ClockCycles(bench.dut.clk, 1)
    return bench.cycle


async def expect_measured_at_wake(bench, cs, mark, asked, fell, written, deskew, edges, drift_before, before):
    """The pattern reads of ``cs`` since burst ``mark`` are one window measurement at the written codes, run
    after the wake time and before pwr_ack fell, in place of the wake's verify, and no other measurement
    follows. The registers then hold what the model's window step gives for those reads."""
    env = bench.env
    phy = env.phy[cs >> 1]
    await ClockCycles(bench.dut.clk, QUIET)
    wakes = [b for b in phy.bursts[mark:] if b["cs"] == cs and b["kind"] == "wake"]
    reads = phy.pattern_reads(cs, mark)
    assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the sleep cycle"
    awake = wakes[0]["end"] + env.cs_cfg[cs].wake_time
    bench.log.info("%s: CS%d pwr_req rose at %d, wake pulse ended at %d, wake time over at %d, pwr_ack fell at "
                   "%d, %d pattern reads from %s to %s", TARGET, cs, asked, wakes[0]["end"], awake, fell, len(reads),
                   reads[0]["start"] if reads else None, reads[-1]["end"] if reads else None)
    early = [b for b in reads if b["start"] < awake]
    assert not early, f"CS{cs}: pattern read at cycle {early[0]['start']} in the sleep cycle, before the wake time " \
        f"ended at {awake}"
    assert len(reads) == MEASURE_READS, \
        f"CS{cs}: {len(reads)} pattern reads after the wake, one window measurement of {MEASURE_READS} expected " \
        "and the queued one ending without a report"
    assert reads[-1]["end"] < fell, \
        f"CS{cs}: the measurement ended at cycle {reads[-1]['end']}, after pwr_ack fell at {fell}, so it did not " \
        "run in place of the wake's verify"
    window = measured(env, cs, reads, written, deskew, *edges)
    await expect_loaded(bench, cs, window, written, drift_before, before)
    power = await env.read_reg("PWR_STATUS")
    assert power >> 2 * cs & 3 == 0 and not power >> (PWR_RETRAINED_LSB + cs) & 1, \
        f"CS{cs}: PWR_STATUS {power:#x} after a wake whose measurement passed"
    return window


@cocotb.test()
async def fw_write_in_sleep_cycle(dut):
    """Firmware writes the live strobe of a trained CS once just after pwr_req rises and once while the CS is
    asleep in hybrid sleep. Neither measurement runs in the sleep cycle. The wake runs the window measurement
    of the written codes in place of its verify, 32 flat reads after the wake time and before pwr_ack falls,
    reported as a passed verify and loaded as the model's window step gives, and the write's queued
    measurement then ends without a report."""
    bench, env, phy, trained = await trained_cs0(dut, log_words=True)
    await bench.traffic([0], operations=8)
    await env.write_reg("PWR_CTRL", HYBRID_CS0 << rm.PWR_MODE_LSB | PWR_HOLD << rm.PWR_HOLD_LSB)
    before = await snapshot(bench, 0)
    strobe = trained.strobe

    for when in ("entry", "asleep"):
        await env.write_reg("ERR", events(0))
        drift_before = await bench.drift(0)
        status_before = await env.read_reg("CS_TR_STATUS", 0)
        written = strobe + NEAR if when == "entry" else strobe - NEAR
        mark = len(phy.bursts)
        dut.pwr_req.value = 1
        asked = bench.cycle
        if when == "entry":
            await ClockCycles(dut.clk, ENTRY_WRITE)
            await write_strobe(bench, 0, written)
            await wait_ack(bench, 1)
        else:
            await wait_ack(bench, 1)
            await write_strobe(bench, 0, written)
        await ClockCycles(dut.clk, SETTLE)
        state = await bench.tracker(0)
        assert not state["tracked"] and not (state["ok_e"] or state["ok_l"]), \
            f"CS0: tracker {state} right after the write in the sleep cycle"
        power = await env.read_reg("PWR_STATUS")
        assert power & 3 == 2, f"CS0: PWR_STATUS {power:#x} after pwr_ack rose, asleep expected"

        # ASLEEP, NOTHING MEASURED
        await ClockCycles(dut.clk, ASLEEP)
        reads = phy.pattern_reads(0, mark)
        assert not reads, f"CS0: pattern read at cycle {reads[0]['start']} while asleep, written {when}"
        status = await env.read_reg("CS_TR_STATUS", 0)
        assert status == status_before, \
            f"CS0: TR_STATUS {status:#x} while asleep, {status_before:#x} before the sleep cycle"

        # THE WAKE MEASURES
        dut.pwr_req.value = 0
        fell = await wait_ack(bench, 0)
        window = await expect_measured_at_wake(bench, 0, mark, asked, fell, written, trained.deskew,
                                               (state["early"], state["late"]), drift_before, before)
        strobe = window.strobe
        await bench.traffic([0], operations=10)

    # TRACKING RUNS ON THE MEASURED REFERENCES
    probes = await env.read_reg("TRK_PROBES", 0)
    mark = len(phy.bursts)
    await env.write_reg("TRK_CFG", rm.trk_cfg(en=1), 0)
    await bench.traffic([0], operations=30)
    await ClockCycles(dut.clk, TRACK_SPAN)
    counted = await env.read_reg("TRK_PROBES", 0) - probes
    seen = len(phy.pattern_reads(0, mark))
    state = await bench.tracker(0)
    dut._log.info("%s: %d probes counted and %d pattern reads seen with tracking on, tracker %s", TARGET, counted,
                  seen, state)
    assert counted >= TRACK_PROBES_MIN and counted == seen, \
        f"CS0: {counted} probes counted and {seen} pattern reads seen after tracking was enabled"
    assert state["tracked"] and state["ok_e"] and state["ok_l"], f"CS0: tracker {state} with tracking on"
    await bench.expect_centred(0)
    await bench.finish()


@cocotb.test()
async def fw_write_behind_set_load(dut):
    """While CS1 trains, a commit switches CS0 from clk/4 back to clk/2, whose stored set holds references. Once
    the commit has sent its template, and so applied, firmware writes the live strobe of CS0. The switch comes
    first, so its write-back stores the written strobe without references, its set load brings references, and
    the write's queued measurement then ends without a report: no flat reads, TR_STATUS shows the switch's
    verify, and the tracker keeps the loaded references."""
    bench, results = await TrainBench.trained(dut, {0: dict(base=0 * MB), 1: dict(base=1 * MB)}, tap_ps=40.0,
                                              eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]
    quarter = await bench.switch(0, 1)
    assert quarter.full_reads and quarter.sets[1]["valid"] and quarter.sets[1]["ref_ok"], \
        f"CS0: the switch to clk/4 did not train a set with references, TR_STATUS {quarter.status}"
    half = quarter.sets[0]
    assert half["valid"] and half["ref_ok"], f"CS0: clk/2 set {half} after the switch away from it"

    # CS1 TRAINS, CS0 SWITCHES BACK, THEN THE WRITE
    await env.write_reg("ERR", events(0) | events(1))
    mark = len(phy.bursts)
    await env.write_reg("TRAIN", 1 << (rm.TRAIN_START_LSB + 1))
    cfg = env.cs_cfg[0]
    cfg.ck_div = 0
    await env.write_reg("CS_CFG", cfg.cfg_word(), 0)
    await env.write_reg("COMMIT", 1 << rm.COMMIT_CS_LSB | 1 << rm.COMMIT_SEND_LSB)
    start = bench.cycle
    while True:
        sent = [b for b in phy.bursts[mark:] if b["cs"] == 0 and b["kind"] == "reg"
                and b["word_addr"] == pm.DEV_REG_CFG]
        if sent:
            break
        assert bench.cycle - start < TRAIN_BUDGET, "CS0: the commit sent no template"
        await ClockCycles(dut.clk, 1)
    await ClockCycles(dut.clk, AFTER_SEND)
    written = quarter.strobe + NEAR
    wrote = await write_strobe(bench, 0, written)

    start = bench.cycle
    while (await env.read_reg("COMMIT")) & 1 << rm.COMMIT_CS_LSB:
        assert bench.cycle - start < 2 * TRAIN_BUDGET, "CS0: the commit did not end"
        await ClockCycles(dut.clk, 100)
    while not (await env.read_reg("ERR")) >> (rm.ERR_TRAIN_DONE_LSB + 1) & 1:
        assert bench.cycle - start < 2 * TRAIN_BUDGET, "CS1: the training did not end"
        await ClockCycles(dut.clk, 100)
    await ClockCycles(dut.clk, QUIET)

    training = [b for b in phy.pattern_reads(1, mark) if b["start"] > wrote]
    assert training, f"CS1: no training read after the write at cycle {wrote}, so the switch may have run already"

    # THE SWITCH CAME FIRST
    reads = phy.pattern_reads(0, mark)
    bus = bus_of(quarter.deskew)
    flat = [b for b in reads if b["codes"] == (written, bus)]
    stored = await bench.read_set(0, 1)
    dut._log.info("%s: template sent at cycle %d, write at %d, CS0 had %d pattern reads after it (%d at the "
                  "written codes), clk/4 set written back with strobe %d REF_OK %d", TARGET, sent[0]["end"], wrote,
                  len(reads), len(flat), stored["strobe"], stored["ref_ok"])
    assert not flat, f"CS0: {len(flat)} pattern reads at the written codes, so the write's measurement ran " \
        "before the set load or after it"
    assert (stored["strobe"], stored["ref_ok"], stored["valid"]) == (written, 0, 1), \
        f"CS0: clk/4 set {stored} after the switch, its write-back should hold the written strobe {written} " \
        "without references"
    assert len(reads) <= VERIFY_READS_MAX and all(b["bytes_read"] == VERIFY_READ_BYTES for b in reads), \
        f"CS0: {len(reads)} pattern reads of {[b['bytes_read'] for b in reads]} bytes after the write, only the " \
        "switch's verify expected"

    # NO REPORT FROM THE MEASUREMENT
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert (status["done"], status["verified"], status["retrained"], status["fail"], status["busy"]) == \
        (1, 1, 0, 0, 0), f"CS0: TR_STATUS {status}, the switch's passed verify and no later report expected"
    err = await env.read_reg("ERR")
    assert not err & events(0), f"ERR {err:#x}: no training event of CS0 expected"
    state = await bench.tracker(0)
    strobe, valid, deskew = await bench.live_codes(0)
    seen = (deskew, state["kref_e"], state["kref_l"], state["ok_e"], state["ok_l"], state["tracked"], valid)
    want = (half["deskew"], half["kref_e"], half["kref_l"], 1, 1, 1, 1)
    assert seen == want, f"CS0: live deskew and tracker {seen} after the switch, the clk/2 set gives {want}"
    await bench.traffic([0, 1], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_write_queued_at_sleep(dut):
    """Firmware writes the live strobe of CS0 while CS1 trains, so its measurement waits, and pwr_req rises before
    that training ends. The training finishes before the entry, but the queued measurement does not run in the
    sleep cycle. The wake of CS0 measures the written codes in place of its verify, CS1 is verified, and the
    queued measurement ends without a report."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB), 1: dict(base=1 * MB)}, tap_ps=40.0,
                                    eye=strict_eyes(JITTER))
    env = bench.env
    phy = env.phy[0]
    word_log(env, 0)
    results = await bench.train(0b0011)
    for cs in (0, 1):
        bench.expect_done(results[cs], ck_div=0)
    await env.write_reg("PWR_CTRL", BOTH_HYBRID << rm.PWR_MODE_LSB | PWR_HOLD << rm.PWR_HOLD_LSB)
    before = await snapshot(bench, 0)
    drift_before = await bench.drift(0)
    await env.write_reg("ERR", events(0) | events(1))

    # MEASUREMENT QUEUED BEHIND CS1, THEN pwr_req
    mark = len(phy.bursts)
    await env.write_reg("TRAIN", 1 << (rm.TRAIN_START_LSB + 1))
    written = results[0].strobe + NEAR
    await write_strobe(bench, 0, written)
    await ClockCycles(dut.clk, SETTLE)
    state = await bench.tracker(0)
    await ClockCycles(dut.clk, BEFORE_REQUEST)
    dut.pwr_req.value = 1
    asked = bench.cycle
    await wait_ack(bench, 1, limit=TRAIN_BUDGET)
    training = [b for b in phy.pattern_reads(1, mark) if b["start"] > asked]
    assert training, f"CS1: no training read after pwr_req rose at cycle {asked}, so nothing was queued then"
    err = await env.read_reg("ERR")
    assert err >> (rm.ERR_TRAIN_DONE_LSB + 1) & 1, f"ERR {err:#x}: CS1's training did not end before the entry"

    # ASLEEP, THEN THE WAKE
    await ClockCycles(dut.clk, ASLEEP)
    dut.pwr_req.value = 0
    fell = await wait_ack(bench, 0)
    await expect_measured_at_wake(bench, 0, mark, asked, fell, written, results[0].deskew,
                                  (state["early"], state["late"]), drift_before, before)
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 1))
    assert (status["verified"], status["retrained"], status["fail"]) == (1, 0, 0), \
        f"CS1: TR_STATUS {status} after its wake verify"
    await bench.traffic([0, 1], operations=10)
    await bench.finish()


@cocotb.test()
async def fw_codes_failed_then_wake(dut):
    """Firmware codes a beat off the eye fail their measurement and stay VALID and untracked. A sleep cycle
    follows, and the wake measures them in place of its verify. That measurement fails too, so unlike the one
    the write queued it is followed by a full training before pwr_ack falls: RETRAINED in TR_STATUS and
    PWR_STATUS, VERIFY_FAIL, no TRAIN_FAIL or WAKE_ERR, and trained codes."""
    bench, env, phy, trained = await trained_cs0(dut, log_words=True)
    await env.write_reg("PWR_CTRL", HYBRID_CS0 << rm.PWR_MODE_LSB | PWR_HOLD << rm.PWR_HOLD_LSB)

    # CODES THAT FAIL THEIR MEASUREMENT
    far = far_strobe(bench, 0, trained.strobe)
    await env.write_reg("ERR", events(0))
    await write_strobe(bench, 0, far)
    waited = await bench.wait_failed(0)
    assert waited is not None, f"CS0: no TRAIN_FAIL {MEASURE_LIMIT} cycles after codes a beat off the eye"
    await ClockCycles(dut.clk, QUIET)
    state = await bench.tracker(0)
    assert (state["tracked"], state["ok_e"], state["ok_l"]) == (0, 0, 0) and \
        await bench.live_codes(0) == (far, 1, trained.deskew), \
        f"CS0: tracker {state} and live codes {await bench.live_codes(0)} after the failed measurement"

    # SLEEP CYCLE
    await env.write_reg("ERR", events(0))
    mark = len(phy.bursts)
    dut.pwr_req.value = 1
    await wait_ack(bench, 1)
    await ClockCycles(dut.clk, ASLEEP)
    dut.pwr_req.value = 0
    released = bench.cycle
    fell = await wait_ack(bench, 0, limit=2 * TRAIN_BUDGET)

    # MEASURED, FAILED, RETRAINED
    reads = phy.pattern_reads(0, mark)
    wakes = [b for b in phy.bursts[mark:] if b["cs"] == 0 and b["kind"] == "wake"]
    assert len(wakes) == 1, f"CS0: {len(wakes)} wake pulses in the sleep cycle"
    awake = wakes[0]["end"] + env.cs_cfg[0].wake_time
    dut._log.info("%s: released at %d, wake time over at %d, pwr_ack fell at %d, %d pattern reads", TARGET,
                  released, awake, fell, len(reads))
    assert reads and reads[0]["start"] > awake and reads[-1]["end"] < fell, \
        f"CS0: pattern reads from {reads[0]['start'] if reads else None} to {reads[-1]['end'] if reads else None}, " \
        f"expected between the end of the wake time at {awake} and the fall of pwr_ack at {fell}"
    window = measured(env, 0, reads[:MEASURE_READS], far, trained.deskew, state["early"], state["late"])
    assert window.reason != TR_OK, "the model's window step passes the far codes, so this case checks no failure"
    following = reads[MEASURE_READS:MEASURE_READS + 1]
    assert following and following[0]["bytes_read"] > VERIFY_READ_BYTES, \
        f"CS0: the read after the wake's measurement reads {[b['bytes_read'] for b in following]} bytes, a " \
        "training's 16-byte read expected"
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert (status["done"], status["retrained"], status["verified"], status["fail"]) == (1, 1, 0, 0), \
        f"CS0: TR_STATUS {status}, a wake whose measurement fails must retrain"
    power = await env.read_reg("PWR_STATUS")
    assert power & 3 == 0 and power >> PWR_RETRAINED_LSB & 1, f"CS0: PWR_STATUS {power:#x} after the retraining"
    err = await env.read_reg("ERR")
    assert err >> rm.ERR_VERIFY_FAIL_LSB & 1 and not err >> rm.ERR_TRAIN_FAIL_LSB & 1 and \
        not err >> rm.ERR_WAKE_ERR_LSB & 1, f"ERR {err:#x}: VERIFY_FAIL without TRAIN_FAIL or WAKE_ERR expected"
    retrained = await bench.result(0, mark=phy.bursts.index(following[0]))
    bench.expect_done(retrained, ck_div=0)
    await bench.traffic([0], operations=10)
    await bench.expect_centred(0)
    await bench.finish()
