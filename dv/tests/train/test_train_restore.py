import cocotb

from env import regmap as rm
from model.psram_phy import ModelError
from train_bench import MB, SET_FIELDS, TrainBench, aligned_codes

BASES = {0: 0 * MB, 2: 2 * MB}
# Firmware codes start this far from the centre, so the first training moves R
FIRMWARE_OFFSET = {0: -9, 2: 7}
# The eye then moves this far, which the verify of a later enable adds to R but to no set
EYE_STEP = {0: 6, 2: -6}
DRIFT_RANGE = (-(1 << (rm.TS_DRIFT_W - 1)), (1 << (rm.TS_DRIFT_W - 1)) - 1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def train_restore(dut):
    """Sets saved before a reset and restored with DRIFT = saved DRIFT - saved R load the strobe the CS had."""
    bench = await TrainBench.create(dut, {}, tap_ps=40.0, watchdog=600_000)
    env = bench.env

    # TRAINED AT BOTH RATIOS
    for cs, base in BASES.items():
        strobe, deskew, _, _ = aligned_codes(bench, cs, 0)
        await bench.configure(cs, base=base, strobe=strobe + FIRMWARE_OFFSET[cs], deskew=deskew, valid=1)
    for outcome in (await bench.train(0b0101)).values():
        bench.expect_done(outcome, ck_div=0)
    for cs in BASES:
        switched = await bench.switch(cs, 1)
        assert switched.status["done"] and not switched.status["fail"], \
            f"CS{cs}: TR_STATUS {switched.status} after the switch to clk/4"
        assert switched.sets[1]["valid"], f"CS{cs}: no VALID clk/4 set after the switch"
    await bench.traffic(list(BASES), operations=8, max_length=64)

    # REFERENCES OF BOTH SIDES
    # The clk/4 training measured both references, so the verify of the enable below follows the
    # step without any tracker probe first
    for cs in BASES:
        refs = await env.read_reg("TRK_REF", cs)
        assert refs >> rm.REF_OK_E & 1 and refs >> rm.REF_OK_L & 1, \
            f"CS{cs}: TRK_REF {refs:#x} after the clk/4 training, both references expected"

    # THE EYE MOVES, AND THE VERIFY OF AN ENABLE FOLLOWS IT
    for cs, step in EYE_STEP.items():
        bench.eye(cs).step_taps += step
    for cs in BASES:
        await bench.enable_again(cs)
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
        assert status["verified"] and status["done"], f"CS{cs}: TR_STATUS {status} after the enable, expected VERIFIED"

    # FIRMWARE SAVES THE SETS AND R
    saved = {}
    for cs in BASES:
        sets = {ratio: await bench.read_set(cs, ratio) for ratio in (0, 1)}
        drift = await bench.drift(cs)
        strobe, valid, deskew = await bench.live_codes(cs)
        saved[cs] = dict(sets=sets, drift=drift, strobe=strobe)
        dut._log.info("CS%d saved: R %d, live strobe %d, clk/4 set strobe %d with DRIFT %d", cs, drift, strobe,
                      sets[1]["strobe"], sets[1]["drift"])
        assert valid, f"CS{cs}: live codes not VALID before the save"
        assert drift != sets[1]["drift"], \
            f"CS{cs}: R {drift} equals the DRIFT of the clk/4 set, so the restore rule would not be exercised"
        assert sets[1]["drift"] != 0, f"CS{cs}: the clk/4 set has DRIFT 0, so the restore rule would not be exercised"

    # RESET, THEN THE RESTORE
    await env.reset()
    for cs in BASES:
        assert await bench.drift(cs) == 0, f"CS{cs}: R is {await bench.drift(cs)} after reset"
    await env.load_templates()
    await env.load_pattern()
    restored = {}
    for cs in BASES:
        for ratio, fields in saved[cs]["sets"].items():
            drift = fields["drift"] - saved[cs]["drift"]
            assert DRIFT_RANGE[0] <= drift <= DRIFT_RANGE[1], f"CS{cs}: restored DRIFT {drift} does not fit the field"
            values = {name: fields[name] for name in SET_FIELDS}
            await bench.write_set(cs, ratio, drift=drift, **values)
            restored[(cs, ratio)] = dict(values, drift=drift)
        assert await bench.drift(cs) == 0, f"CS{cs}: R moved to {await bench.drift(cs)} before the enable"

    # THE ENABLE AT CLK/4 SWITCHES ONTO THE RESTORED SET
    off_centre = []
    for cs, base in BASES.items():
        phy = env.phy[cs >> 1]
        mark = len(phy.bursts)
        await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
        start = await bench.drift(cs)
        await bench.configure(cs, base=base, ck_div=1)
        err = await env.read_reg("ERR")
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
        strobe, valid, deskew = await bench.live_codes(cs)
        moved = await bench.drift(cs) - start
        chosen = restored[(cs, 1)]
        loaded = min(255, max(0, chosen["strobe"] + (start - chosen["drift"])))
        reads = phy.pattern_reads(cs, mark)
        dut._log.info("CS%d restored: set strobe %d with DRIFT %d, live strobe %d, verify moved %d, %d pattern reads, "
                      "TR_STATUS %s", cs, chosen["strobe"], chosen["drift"], strobe, moved, len(reads), status)
        assert valid and status["done"] and status["verified"], \
            f"CS{cs}: TR_STATUS {status}, VALID {valid} after the switch onto the restored set, expected VERIFIED"
        assert not err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1 and not err >> (rm.ERR_VERIFY_FAIL_LSB + cs) & 1, \
            f"ERR {err:#x}: the switch onto the restored set of CS{cs} failed its verify or trained"
        assert strobe - moved == loaded, \
            f"CS{cs}: live strobe {strobe} after {moved} taps of verify moves, STROBE + (R - DRIFT) is {loaded}"
        assert loaded == saved[cs]["strobe"], \
            f"CS{cs}: the restored set loads strobe {loaded}, the CS had {saved[cs]['strobe']} when it was saved"
        assert deskew == chosen["deskew"], f"CS{cs}: live deskew {deskew}, restored set {chosen['deskew']}"

        # the live codes of the reset are not VALID, so the write-back leaves the restored clk/2 set
        written_back = await bench.read_set(cs, 0)
        changed = {name: (written_back[name], value) for name, value in restored[(cs, 0)].items()
                   if written_back[name] != value}
        assert not changed, f"CS{cs}: the switch changed the restored clk/2 set: {changed}"

        # The restored strobe is the saved one, so a strobe off centre here was already off before the reset
        try:
            await bench.expect_centred(cs)
        except ModelError as error:
            verified = saved[cs]["drift"] - saved[cs]["sets"][1]["drift"]
            off_centre.append(f"{error} (the verify before the reset moved {verified} taps for an eye step of "
                              f"{EYE_STEP[cs]})")
    await bench.traffic(list(BASES), operations=10, max_length=64)
    await bench.finish()
    assert not off_centre, f"{len(off_centre)} CS off centre after the restore, first: {off_centre[0]}"
