import math
import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import regmap as rm
from train_bench import MB, SENSOR_CODE, VERIFY_READS_MAX, WINDOW_READS, TrainBench, aligned_codes, edge_codes

TARGET = "test-train_tset"


def expect_verified(bench, result):
    cs = result.cs
    status = result.status
    assert status["verified"] and status["done"] and not status["retrained"] and not status["fail"], \
        f"CS{cs}: TR_STATUS {status} after a switch with a VALID set, expected VERIFIED"
    assert not result.err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, f"CS{cs}: a passed verify set ERR.TRAIN_DONE"
    assert 3 <= len(result.pattern_reads) <= VERIFY_READS_MAX, \
        f"CS{cs}: {len(result.pattern_reads)} pattern reads in the switch, expected 3 to {VERIFY_READS_MAX}"
    assert not result.full_reads, f"CS{cs}: the switch ran {len(result.full_reads)} training reads"

    # Verify time, from the first read's CS# fall to the last read's last word
    reads = result.pattern_reads
    span = max(reads[-1]["end"], reads[-1]["last_return"] or 0) - reads[0]["start"]
    bound = bench.env.cs_cfg[cs].verify_cycles(result.ratio)
    bench.log.info("CS%d: verify of the switch to CK_DIV %d took %d cycles from its first read to its last word, "
                   "bound %d", cs, result.ratio, span, bound)
    assert span <= bound, f"CS{cs}: verify of the switch took {span} cycles, bound {bound}"


def expect_measured(bench, result, strobe, deskew, edges):
    """A switch onto a set without references measures the window at its codes in place of the verify."""
    cs = result.cs
    status = result.status
    assert status["verified"] and status["done"] and not status["retrained"] and not status["fail"], \
        f"CS{cs}: TR_STATUS {status} after a switch whose window measurement passed, expected VERIFIED"
    assert not result.err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, f"CS{cs}: a passed measurement set ERR.TRAIN_DONE"
    assert not result.full_reads, f"CS{cs}: the switch ran {len(result.full_reads)} training reads"
    bench.expect_window_reads(cs, result.pattern_reads, strobe, deskew, edges)


def expect_loaded(result, stored):
    """Live codes of a set load and its verify: STROBE + (R - DRIFT) when loaded, moved by every
    round of the verify, whose moves count into R as well."""
    cs = result.cs
    strobe = stored["strobe"] + result.drift - stored["drift"]
    assert (result.strobe, result.deskew) == (strobe, stored["deskew"]), \
        f"CS{cs}: live codes {result.strobe} {result.deskew} after loading {stored}, " \
        f"drift term {result.drift_before} before the switch and {result.drift} after it"


def expect_trained(result):
    cs = result.cs
    status = result.status
    assert status["done"] and not status["fail"] and not status["verified"], \
        f"CS{cs}: TR_STATUS {status} after a switch that had to train"
    assert result.full_reads, f"CS{cs}: a switch without a usable set ran no training read"
    assert result.err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, f"CS{cs}: ERR.TRAIN_DONE not set by the switch's training"
    assert result.sets[result.ratio]["drift"] == result.drift, \
        f"CS{cs}: the new set's DRIFT {result.sets[result.ratio]['drift']}, drift term {result.drift}"


@cocotb.test()
async def tset_registers(dut):
    """Every stored set resets to zero, keeps exactly its fields, and the rest of the region is unmapped."""
    bench = await TrainBench.create(dut, {}, tap_ps=40.0)
    env = bench.env
    rng = random.Random(env.seed)
    for cs in range(rm.NUM_CS):
        for ratio in (0, 1):
            words = (await bench.read_set(cs, ratio))["words"]
            assert words == [0] * rm.TSET_WORDS, f"set ({cs}, {ratio}) reads {[hex(w) for w in words]} after reset"

    written = {}
    for cs in range(rm.NUM_CS):
        for ratio in (0, 1):
            # the two reserved words of each set read 0 whatever is written
            for word in range(rm.TSET_STRIDE // 4):
                value = rng.getrandbits(32)
                written[(cs, ratio, word)] = value & rm.TSET_WORD_MASK[word]
                await env.write_addr(rm.tset_addr(cs, ratio, word), value)
    for (cs, ratio, word), value in written.items():
        seen = await env.read_addr(rm.tset_addr(cs, ratio, word))
        assert seen == value, f"set ({cs}, {ratio}) word {word} reads {seen:#x}, wrote {value:#x} (kept bits)"

    # OUTSIDE THE EIGHT SETS
    for address in (rm.REG_TSET_BASE + rm.TSET_SETS * rm.TSET_STRIDE, 0xBFC):
        assert await env.read_addr(address, error=True) == 0
        await env.write_addr(address, 0xFFFF_FFFF, error=True)

    # RESET CLEARS THEM
    await env.reset()
    for cs in range(rm.NUM_CS):
        for ratio in (0, 1):
            words = (await bench.read_set(cs, ratio))["words"]
            assert words == [0] * rm.TSET_WORDS, \
                f"set ({cs}, {ratio}) reads {[hex(w) for w in words]} after a second reset"


@cocotb.test()
async def tset_switch(dut):
    """Training stores its set, the first switch trains the other ratio, later switches only verify."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=[40.0, 52.0])
    results = await bench.train(0b0101)
    for outcome in results.values():
        bench.expect_done(outcome, ck_div=0)
        assert not outcome.sets[1]["valid"], f"CS{outcome.cs}: training at clk/2 made the clk/4 set VALID"
    await bench.traffic(list(regions), operations=10)

    # FIRST SWITCH TO CLK/4 HAS NO SET, SO IT TRAINS
    for cs in regions:
        trained = results[cs]
        switched = await bench.switch(cs, 1)
        dut._log.info("%s: CS%d first switch to clk/4 took %d cycles with %d pattern reads",
                      TARGET, cs, switched.cycles, len(switched.pattern_reads))
        expect_trained(switched)
        kept = switched.sets[0]
        assert kept["valid"] and (kept["strobe"], kept["deskew"]) == trained.codes, \
            f"CS{cs}: set of clk/2 after write-back {kept}, live codes were {trained.codes}"
        assert (kept["early"], kept["late"]) == (trained.sets[0]["early"], trained.sets[0]["late"]), \
            f"CS{cs}: edges written back {kept['early']} {kept['late']}, trained {trained.sets[0]}"
        assert kept["align"] == SENSOR_CODE and kept["drift"] == switched.drift_before, \
            f"CS{cs}: set written back with ALIGN {kept['align']} and DRIFT {kept['drift']}, " \
            f"drift term before the switch {switched.drift_before}"
        stored = switched.sets[1]
        assert stored["valid"] and (stored["strobe"], stored["deskew"]) == (switched.strobe, switched.deskew), \
            f"CS{cs}: clk/4 set {stored} after training, live codes {switched.strobe} {switched.deskew}"
        await bench.expect_centred(cs)
    await bench.traffic(list(regions), operations=10)

    # BACK AND FORTH, VERIFY ONLY
    for ratio in (0, 1, 0, 1, 0):
        for cs in regions:
            loaded = (await bench.read_set(cs, ratio))
            switched = await bench.switch(cs, ratio)
            dut._log.info("%s: CS%d switch to ratio %d took %d cycles with %d pattern reads", TARGET, cs, ratio,
                          switched.cycles, len(switched.pattern_reads))
            expect_verified(bench, switched)
            expect_loaded(switched, loaded)
            # The verify's reading noise goes into F, so S takes a tap only where C sits near a half
            assert abs(switched.drift - switched.drift_before) <= 1, \
                f"CS{cs}: drift term moved from {switched.drift_before} to {switched.drift} on a still eye"
            await bench.expect_centred(cs)
        await bench.traffic(list(regions), operations=8)
    await bench.finish()


@cocotb.test()
async def tset_firmware(dut):
    """Firmware sets without references: a good one is loaded and measured, a bad one retrains, and an invalid
    one trains."""
    regions = {0: dict(base=0 * MB), 2: dict(base=2 * MB)}
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env

    # GOOD SET FOR CS0 AT CLK/4, MEASURED FOR WANT OF REFERENCES
    good, deskew, early, late = aligned_codes(bench, 0, 1)
    # Firmware gives the set its width, the edges' distance, and no references
    await bench.write_set(0, 1, strobe=good, deskew=deskew, early=early, late=late, align=SENSOR_CODE,
                          width=(late - early) * 256)
    switched = await bench.switch(0, 1)
    expect_measured(bench, switched, good, deskew, edge_codes(good, 0, (late - early) * 256))
    expect_loaded(switched, dict(strobe=good, deskew=deskew, drift=0))
    at_quarter = (switched.strobe, switched.deskew)
    assert not switched.sets[0]["valid"], "CS0: live codes that were not VALID were written back as VALID"
    await bench.expect_centred(0)
    await bench.traffic([0], operations=8)

    # BAD BUT VALID SET FOR CS2 AT CLK/4: ITS WINDOW MEASUREMENT FAILS
    strobe, deskew, early, late = aligned_codes(bench, 2, 1)
    wrong = strobe + math.ceil(1.3 * bench.eye(2).half_width(1))
    assert wrong <= 255
    await env.write_reg("ERR", 0xF << rm.ERR_VERIFY_FAIL_LSB)
    await bench.write_set(2, 1, strobe=wrong, deskew=deskew, early=wrong - 20, late=wrong + 20, align=SENSOR_CODE,
                          width=40 * 256)
    switched = await bench.switch(2, 1)
    dut._log.info("%s: CS2 switch with a bad set took %d cycles", TARGET, switched.cycles)
    assert switched.status["retrained"] and switched.status["done"] and not switched.status["verified"], \
        f"CS2: TR_STATUS {switched.status} after a failed window measurement"
    assert switched.full_reads, "CS2: a failed window measurement ran no training"
    bench.expect_window_reads(2, switched.pattern_reads[:WINDOW_READS], wrong, deskew,
                              edge_codes(wrong, 0, 40 * 256))
    err = await env.read_reg("ERR")
    assert err >> (rm.ERR_VERIFY_FAIL_LSB + 2) & 1, f"ERR {err:#x}: VERIFY_FAIL of CS2 not set"
    assert not err >> (rm.ERR_TRAIN_FAIL_LSB + 2) & 1, f"ERR {err:#x}: TRAIN_FAIL of CS2 set"
    await bench.expect_centred(2)
    await bench.traffic([2], operations=8)

    # CS0 BACK TO CLK/2, WHOSE SET IS NOT VALID
    switched = await bench.switch(0, 0)
    expect_trained(switched)
    bench.expect_done(await bench.result(0, mark=switched.mark), ck_div=0)
    written_back = switched.sets[1]
    assert written_back["valid"] and (written_back["strobe"], written_back["deskew"]) == at_quarter, \
        f"CS0: clk/4 set after the switch back {written_back}, live codes were {at_quarter}"
    await bench.expect_centred(0)
    await bench.traffic(list(regions), operations=10)
    await bench.finish()


@cocotb.test()
async def tset_dr08(dut):
    """DR-08: the eye moves 24 taps while the CS runs at clk/4, then a switch to clk/2 must still read correctly."""
    regions = {0: dict(base=0 * MB, tracking=True)}
    steps, spacing = 24, 1200
    bench = await TrainBench.create(dut, regions, tap_ps=40.0)
    env = bench.env
    await env.write_reg("TRK_CFG", rm.trk_cfg(period=256), 0)
    # Probes may move the live strobe while the results are read back, so only the status is checked here
    trained = (await bench.train(0b0001))[0]
    assert trained.status["done"], f"CS0: TR_STATUS {trained.status} after training"
    expect_trained(await bench.switch(0, 1))
    await bench.traffic([0], operations=5)
    stale = (await bench.read_set(0, 0))
    eye = bench.eye(0)
    assert steps > eye.half_width(0) + 2, "the step would not take the clk/2 set out of the eye"

    # DRIFT AT CLK/4 UNDER LIGHT TRAFFIC
    for _ in range(steps):
        eye.step_taps += 1
        await bench.traffic([0], operations=1, max_length=32, xip=False)
        await ClockCycles(dut.clk, spacing)
    errors = eye.centre_errors(stale["strobe"], stale["deskew"], 0, bench.cycle)
    dut._log.info("stale clk/2 set would sample at %s", " ".join(f"{error:+.1f}" for error in errors))

    # SWITCH BACK
    switched = await bench.switch(0, 0)
    path = "verified" if switched.status["verified"] else "retrained" if switched.status["retrained"] else "trained"
    drift = switched.drift_before
    dut._log.info("%s: DR-08 switch %s in %d cycles, %d pattern reads, drift term %d taps before and %d after, "
                  "strobe %d -> %d", TARGET, path, switched.cycles, len(switched.pattern_reads), drift,
                  switched.drift, stale["strobe"], switched.strobe)
    assert not switched.status["fail"], f"CS0: TR_STATUS {switched.status} after the switch"
    assert switched.status["verified"] or switched.full_reads, \
        f"CS0: TR_STATUS {switched.status}, neither verified nor trained"
    assert abs(switched.sets[1]["drift"] - drift) <= 1, \
        f"CS0: clk/4 set written back with DRIFT {switched.sets[1]['drift']}, tracker drift term {drift}"
    await bench.traffic([0], operations=20)
    bench.expect_in_eye(0)
    await bench.finish()


@cocotb.test()
async def tset_retrain_fails(dut):
    """A switch whose verify and retraining both fail leaves the CS without VALID codes."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0)
    env = bench.env
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    expect_trained(await bench.switch(0, 1))
    expect_verified(bench, await bench.switch(0, 0))

    # THE EYE MOVES PAST CODE 255 AT CLK/4
    bench.eye(0).truncate("high", ck_div=1, cycle=bench.cycle)
    switched = await bench.switch(0, 1)
    status = switched.status
    dut._log.info("%s: switch with a failing verify and retraining took %d cycles, TR_STATUS %s",
                  TARGET, switched.cycles, status)
    assert status["fail"] and not status["done"] and status["reason"] == rm.REASON_TRUNC_HIGH, \
        f"CS0: TR_STATUS {status}, expected a failure with TRUNC_HIGH"
    assert switched.full_reads, "CS0: no training ran after the failed verify"
    for name, lsb in (("VERIFY_FAIL", rm.ERR_VERIFY_FAIL_LSB), ("TRAIN_FAIL", rm.ERR_TRAIN_FAIL_LSB),
                      ("WAKE_ERR", rm.ERR_WAKE_ERR_LSB)):
        assert switched.err >> lsb & 1, f"ERR {switched.err:#x}: {name} of CS0 not set"
    assert not switched.err >> rm.ERR_TRAIN_DONE_LSB & 1, f"ERR {switched.err:#x}: TRAIN_DONE of CS0 set"
    assert not switched.sets[1]["valid"], "CS0: the clk/4 set that failed its verify is still VALID"
    assert switched.sets[0]["valid"], "CS0: the VALID clk/2 codes were not written back as VALID"
    _, valid, _ = await bench.live_codes(0)
    assert not valid, "CS0: live codes still VALID after the verify and the retraining failed"
    result = await env.sys.read(0x100, 16)
    assert result.resp == AxiResp.SLVERR, f"CS0 without VALID codes answered {result.resp}"
    env.check_models()
