import cocotb

from env import regmap as rm
from train_bench import MB, SET_FIELDS, TrainBench

TARGET = "test-train_restore_switch"
EYE_STEP = 6  # taps, followed by a verify that adds its move to R and to no set
SWITCH_EVENTS = (("TRAIN_DONE", rm.ERR_TRAIN_DONE_LSB), ("TRAIN_FAIL", rm.ERR_TRAIN_FAIL_LSB),
                 ("VERIFY_FAIL", rm.ERR_VERIFY_FAIL_LSB), ("WAKE_ERR", rm.ERR_WAKE_ERR_LSB))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def restore_switch_back(dut):
    """Both sets of CS0 saved, a reset, both restored with DRIFT = saved DRIFT - saved R, an enable onto the
    clk/4 set and a commit back to clk/2: the second switch loads and verifies the restored clk/2 set."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=40.0, watchdog=600_000)
    env = bench.env

    # TRAINED AT CLK/2, THEN SWITCHED TO CLK/4
    bench.expect_done((await bench.train(0b0001))[0], ck_div=0)
    switched = await bench.switch(0, 1)
    assert switched.status["done"] and not switched.status["fail"], \
        f"CS0: TR_STATUS {switched.status} after the switch to clk/4"
    assert switched.sets[0]["valid"] and switched.sets[1]["valid"], "CS0: both sets VALID expected after the switch"
    await bench.traffic([0], operations=8, max_length=64)

    # THE EYE MOVES AND AN ENABLE VERIFIES, SO R NO LONGER MATCHES THE DRIFT OF EITHER SET
    bench.eye(0).step_taps += EYE_STEP
    await bench.enable_again(0)
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert status["verified"] and status["done"], f"CS0: TR_STATUS {status} after the enable, expected VERIFIED"

    # SAVE, RESET, RESTORE
    saved = {ratio: await bench.read_set(0, ratio) for ratio in (0, 1)}
    saved_drift = await bench.drift(0)
    assert all(saved[ratio]["drift"] != saved_drift for ratio in (0, 1)), \
        f"CS0: R {saved_drift} equals a set's DRIFT, so the restore rule would not be exercised"
    await env.reset()
    await env.load_templates()
    await env.load_pattern()
    restored = {}
    for ratio, fields in saved.items():
        values = {name: fields[name] for name in SET_FIELDS}
        values["drift"] = fields["drift"] - saved_drift
        await bench.write_set(0, ratio, **values)
        restored[ratio] = values
        dut._log.info("CS0 restored set %d: strobe %d, DRIFT %d, deskew %s", ratio, values["strobe"],
                      values["drift"], values["deskew"])

    # ENABLE ONTO THE CLK/4 SET
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
    await bench.configure(0, base=0 * MB, ck_div=1)
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    _, valid, _ = await bench.live_codes(0)
    after_enable = await bench.read_set(0, 0)
    dut._log.info("%s: enable at clk/4 gave TR_STATUS %s, VALID %d; clk/2 set then reads VALID %d strobe %d, "
                  "word 0 %#x", TARGET, status, valid, after_enable["valid"], after_enable["strobe"],
                  after_enable["words"][0])
    assert status["done"] and status["verified"] and valid, \
        f"CS0: TR_STATUS {status}, VALID {valid} after the enable onto the restored clk/4 set"

    # COMMIT BACK TO CLK/2
    back = await bench.switch(0, 0)
    chosen = restored[0]
    loaded = min(255, max(0, chosen["strobe"] + (back.drift_before - chosen["drift"])))
    moved = back.drift - back.drift_before
    dut._log.info("%s: switch back took %d cycles, %d pattern reads (%d of training), TR_STATUS %s, ERR %#x, "
                  "strobe %d after a verify move of %d, restored set loads %d", TARGET, back.cycles,
                  len(back.pattern_reads), len(back.full_reads), back.status, back.err, back.strobe, moved, loaded)
    events = [name for name, lsb in SWITCH_EVENTS if back.err >> lsb & 1]
    assert not back.full_reads and not events, \
        f"CS0: the switch back ran {len(back.full_reads)} training reads, ERR {back.err:#x} shows {events}"
    assert back.status["done"] and back.status["verified"] and not back.status["fail"], \
        f"CS0: TR_STATUS {back.status} after the switch back, expected VERIFIED"
    assert back.strobe - moved == loaded and back.deskew == chosen["deskew"], \
        f"CS0: live codes {back.strobe} {back.deskew} after {moved} taps of verify moves, the restored clk/2 set " \
        f"loads {loaded} {chosen['deskew']}"
    await bench.expect_centred(0)
    await bench.traffic([0], operations=10, max_length=64)
    await bench.finish()
