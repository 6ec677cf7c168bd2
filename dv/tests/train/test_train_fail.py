import cocotb
from cocotb.triggers import RisingEdge

from env import regmap as rm
from train_bench import MB, TrainBench, strict_eyes

TARGET = "test-train_fail"
FIRMWARE_CODES = {0: (37, [10, 11, 12, 13, 14, 15, 16, 17]), 2: (141, [20, 19, 18, 17, 16, 15, 14, 13])}
JB_SETTLE = 11  # job state of the training engine that waits for a loaded set to settle
FIRMWARE_SET = dict(strobe=99, deskew=[3, 4, 5, 6, 7, 8, 9, 30], early=80, late=120, align=7, drift=-2, valid=1,
                    width=40 * 256)


async def load_previous(bench, cs, ratio):
    """Firmware codes and a firmware set, which a failed training must leave as they are. The codes are not
    VALID, because VALID codes written to an enabled CS queue a window measurement of their own."""
    strobe, deskew = FIRMWARE_CODES[cs]
    await bench.env.set_codes(cs, strobe, deskew, valid=0)
    await bench.write_set(cs, ratio, **FIRMWARE_SET)
    return dict(codes=await bench.live_codes(cs), sets={r: await bench.read_set(cs, r) for r in (0, 1)},
                eye=await bench.env.read_reg("CS_TR_EYE", cs))


async def expect_unchanged(bench, cs, before):
    assert await bench.live_codes(cs) == before["codes"], \
        f"CS{cs}: live codes {await bench.live_codes(cs)} after a failed training, before {before['codes']}"
    for ratio in (0, 1):
        words = (await bench.read_set(cs, ratio))["words"]
        assert words == before["sets"][ratio]["words"], \
            f"CS{cs}: set of ratio {ratio} changed by a failed training: {[hex(w) for w in words]}"
    assert await bench.env.read_reg("CS_TR_EYE", cs) == before["eye"], f"CS{cs}: TR_EYE changed by a failed training"


def expect_events(err, cs):
    assert err >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1, f"ERR {err:#x}: TRAIN_FAIL of CS{cs} not set"
    assert not err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, f"ERR {err:#x}: TRAIN_DONE of CS{cs} set by a failure"


@cocotb.test()
async def train_truncated(dut):
    """Windows running past code 0 at clk/2 (CS0) and past code 255 at clk/4 (CS2) fail training."""
    bench = await TrainBench.create(dut, {}, tap_ps=40.0)
    env = bench.env
    bench.eye(0).truncate("low", ck_div=0, cycle=bench.cycle)
    bench.eye(2).truncate("high", ck_div=1, cycle=bench.cycle)
    for cs, ratio in ((0, 0), (2, 1)):
        windows = [bench.eye(cs).window(bit, ratio, bench.cycle) for bit in range(8)]
        dut._log.info("CS%d windows at ratio %d: %s", cs, ratio, " ".join(f"{a:.1f}..{b:.1f}" for a, b in windows))

    # ENABLING CS2 AT CLK/4 WITH FIRMWARE CODES THAT ARE NOT VALID IS A PLAIN COMMIT, CHECKED AT THE END
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
    await bench.configure(0, base=0 * MB)
    mark = len(env.phy[1].bursts)
    strobe, deskew = FIRMWARE_CODES[2]
    await bench.configure(2, base=2 * MB, ck_div=1, strobe=strobe, deskew=deskew, valid=0)
    enabled = await bench.result(2, mark=mark)
    enable_err = await env.read_reg("ERR")

    # FIRMWARE CODES AND SETS SURVIVE BOTH FAILURES
    before = {0: await load_previous(bench, 0, 0), 2: await load_previous(bench, 2, 1)}
    results = await bench.train(0b0101)
    bench.expect_fail(results[0], rm.REASON_TRUNC_LOW)
    bench.expect_fail(results[2], rm.REASON_TRUNC_HIGH)
    err = await env.read_reg("ERR")
    for cs in (0, 2):
        dut._log.info("%s: CS%d failed with %s after %d cycles and %d pattern reads", TARGET, cs,
                      rm.REASON_NAMES[results[cs].status["reason"]], results[cs].cycles, len(results[cs].pattern_reads))
        assert results[cs].pattern_reads, f"CS{cs}: training failed without a single pattern read"
        expect_events(err, cs)
        await expect_unchanged(bench, cs, before[cs])

    # THE ENABLE KEPT THE FIRMWARE CODES AND RAN NO TRAINING
    outcome = enabled
    assert not outcome.pattern_reads, "CS2: the enabling commit with firmware codes ran pattern reads"
    assert (outcome.valid, outcome.strobe, outcome.deskew) == (0, strobe, deskew), \
        f"CS2: live codes {outcome.valid} {outcome.strobe} {outcome.deskew} after the enable, " \
        f"firmware codes were {strobe} {deskew} without VALID"
    assert not outcome.sets[1]["valid"], "CS2: the enable made the clk/4 set VALID"
    for name, lsb in (("TRAIN_FAIL", rm.ERR_TRAIN_FAIL_LSB), ("VERIFY_FAIL", rm.ERR_VERIFY_FAIL_LSB),
                      ("WAKE_ERR", rm.ERR_WAKE_ERR_LSB)):
        assert not enable_err >> (lsb + 2) & 1, f"ERR {enable_err:#x}: {name} of CS2 set, but the enable ran no training"
    env.check_models()


@cocotb.test()
async def train_timeout(dut):
    """A device whose RWDS never toggles fails training with TIMEOUT and trains once it answers again."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env
    before = await load_previous(bench, 0, 0)
    env.device(0).no_rwds = True
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)

    results = await bench.train(0b0101)
    dut._log.info("%s: silent CS0 failed after %d cycles", TARGET, results[0].cycles)
    bench.expect_fail(results[0], rm.REASON_TIMEOUT)
    err = await env.read_reg("ERR")
    expect_events(err, 0)
    assert not err >> rm.ERR_TIMEOUT_LSB & 3, f"ERR {err:#x}: TIMEOUT is for traffic reads, a training read set it"
    await expect_unchanged(bench, 0, before)
    bench.expect_done(results[2], ck_div=0)

    # BACK IN SERVICE
    env.device(0).no_rwds = False
    results = await bench.train(0b0001)
    bench.expect_done(results[0], ck_div=0)
    await bench.expect_centred(0)
    await bench.traffic(list(regions), operations=15)
    await bench.finish()


@cocotb.test()
async def train_deskew_range(dut):
    """Two DQs 40 taps apart need deskew codes outside 0 to 31, at clk/2 (CS0) and at clk/4 (CS2)."""
    skew = [-20, 20, 0, 0, 3, -3, 0, 0]
    eyes = strict_eyes({cs: dict(skew=skew, insertion=-14.0) for cs in (0, 2)})
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=28.0, eye=eyes)
    env = bench.env
    for cs, ratio in ((0, 0), (2, 1)):
        low, high = bench.model_window(cs, ratio)
        dut._log.info("CS%d common window at ratio %d: %d to %d", cs, ratio, low, high)
        assert high - low > 8, "the common window is too narrow to show a deskew failure"

    mark = len(env.phy[1].bursts)
    await bench.configure(2, base=2 * MB, ck_div=1)
    enabled = await bench.result(2, mark=mark)

    before = {0: await load_previous(bench, 0, 0), 2: await load_previous(bench, 2, 1)}
    results = await bench.train(0b0101)
    err = await env.read_reg("ERR")
    for cs, outcome in results.items():
        bench.expect_fail(outcome, rm.REASON_DESKEW_RANGE)
        expect_events(err, cs)
        await expect_unchanged(bench, cs, before[cs])

    # THE ENABLE AT CLK/4 WITHOUT VALID CODES OR A VALID SET WAS A PLAIN COMMIT
    assert not enabled.pattern_reads, "CS2: the enabling commit ran pattern reads"
    env.check_models()


@cocotb.test()
async def train_not_ready(dut):
    """A start for a disabled CS fails at once with NOT_READY and sends nothing."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0)
    env = bench.env
    results = await bench.train(0b0010, pending=False)
    outcome = results[1]
    bench.expect_fail(outcome, rm.REASON_NOT_READY)
    assert outcome.cycles < 200, f"NOT_READY took {outcome.cycles} cycles"
    assert not outcome.pattern_reads, "a training read went to a disabled CS"
    expect_events(await env.read_reg("ERR"), 1)
    status = await env.read_reg("STATUS")
    assert not status >> rm.STATUS_TRAIN_BUSY & 1, f"STATUS {status:#x}: TRAIN_BUSY after a refused start"
    env.check_models()



async def invalidate_at_settle(bench, cs, strobe):
    """Firmware writes codes without VALID once the switch's engine waits for the loaded set to settle."""
    engine = getattr(bench.dut, f"u_chan{cs >> 1}").u_train
    while int(engine.tr_job_q.value) != JB_SETTLE:
        await RisingEdge(bench.dut.clk)
    await bench.env.write_reg("CS_STROBE", strobe & 0xFF, cs)


async def tr_values(bench, cs):
    return dict(ck=await bench.env.read_reg("CS_TR_CK", cs), eye=await bench.env.read_reg("CS_TR_EYE", cs))


async def switch_with_codes_dropped(bench, cs):
    """A switch onto a VALID set whose load firmware overwrites with codes that are not VALID, so that the
    switch ends with nothing to verify."""
    await bench.write_set(cs, 1, **FIRMWARE_SET)
    strobe, _, _ = await bench.live_codes(cs)
    injector = cocotb.start_soon(invalidate_at_settle(bench, cs, strobe))
    switched = await bench.switch(cs, 1)
    assert injector.done(), f"CS{cs}: the switch never waited for its set to settle"
    bench.dut._log.info("%s: CS%d switch with its codes overwritten ended after %d cycles, TR_STATUS %s, "
                        "%d pattern reads", TARGET, cs, switched.cycles, switched.status, len(switched.pattern_reads))
    live = await bench.live_codes(cs)
    assert not switched.pattern_reads and live == (strobe, 0, FIRMWARE_SET["deskew"]), \
        f"CS{cs}: {len(switched.pattern_reads)} pattern reads and live codes {live} after the switch, the codes " \
        "without VALID came too late to end it before a verify or measurement"


def expect_kept(cs, before, after):
    assert after == before, \
        f"CS{cs}: TR_CK {after['ck']:#x} and TR_EYE {rm.tr_eye_fields(after['eye'])} after the switch, its last " \
        f"successful training left {before['ck']:#x} and {rm.tr_eye_fields(before['eye'])}"


@cocotb.test()
async def switch_after_failure_keeps_tr_eye(dut):
    """TR_CK and TR_EYE keep the values of the last successful training through a failed training and a
    switch that ends with nothing to verify."""
    eyes = strict_eyes({0: dict(insertion=-14.0)})
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=28.0, eye=eyes)
    trained = (await bench.train(0b0001))[0]
    bench.expect_done(trained, ck_div=0)
    before = await tr_values(bench, 0)

    # A TRAINING THAT FAILS AFTER ITS COMMON WINDOW
    bench.eye(0).skew = [-20, 20, 0, 0, 3, -3, 0, 0]
    failed = (await bench.train(0b0001))[0]
    bench.expect_fail(failed, rm.REASON_DESKEW_RANGE)

    await switch_with_codes_dropped(bench, 0)
    expect_kept(0, before, await tr_values(bench, 0))
    bench.env.check_models()


@cocotb.test()
async def switch_after_other_cs_keeps_tr_eye(dut):
    """The same switch of CS0 after CS1, on the same channel, has trained since CS0. CS0 keeps its own TR_CK
    and TR_EYE."""
    eyes = strict_eyes({0: dict(insertion=-14.0), 1: dict(insertion=-4.0)})
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB), 1: dict(base=2 * MB)}, tap_ps=28.0, eye=eyes)
    results = await bench.train(0b0001)
    bench.expect_done(results[0], ck_div=0)
    before = await tr_values(bench, 0)
    results = await bench.train(0b0010)
    bench.expect_done(results[1], ck_div=0)
    other = await tr_values(bench, 1)
    assert other != before, f"CS1 trained to the TR_CK and TR_EYE of CS0 ({other}), so the case shows nothing"

    await switch_with_codes_dropped(bench, 0)
    expect_kept(0, before, await tr_values(bench, 0))
    bench.env.check_models()
