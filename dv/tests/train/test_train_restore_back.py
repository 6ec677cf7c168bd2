import cocotb

from env import regmap as rm
from train_bench import MB, TrainBench

BASE = 0 * MB
SET_FIELDS = ("strobe", "deskew", "early", "late", "align", "valid", "kref_e", "kref_l", "ref_ok", "frac", "width")
VERIFY_READS = 9  # four rounds of two probes and the centre read


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def switch_back_to_restored_set(dut):
    """After a reset the enable switches onto one restored set, and the commit back loads the other one."""
    bench = await TrainBench.create(dut, {}, tap_ps=40.0, watchdog=600_000)
    env = bench.env

    # TRAINED AT BOTH RATIOS
    await bench.configure(0, base=BASE, valid=0)
    bench.expect_done((await bench.train(0b1))[0], ck_div=0)
    switched = await bench.switch(0, 1)
    assert switched.status["done"] and switched.sets[0]["valid"] and switched.sets[1]["valid"], \
        f"TR_STATUS {switched.status} after the switch to clk/4, both sets VALID expected"

    # SAVE, RESET, RESTORE
    saved = {ratio: await bench.read_set(0, ratio) for ratio in (0, 1)}
    drift = await bench.drift(0)
    await env.reset()
    await env.load_templates()
    await env.load_pattern()
    restored = {}
    for ratio, fields in saved.items():
        restored[ratio] = {name: fields[name] for name in SET_FIELDS}
        restored[ratio]["drift"] = fields["drift"] - drift
        await bench.write_set(0, ratio, **restored[ratio])

    # ENABLE AT CLK/4, A SWITCH ONTO SET 1 FROM THE RESET'S CODES
    await bench.configure(0, base=BASE, ck_div=1)
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
    assert status["done"] and status["verified"], f"TR_STATUS {status} after the enable, expected VERIFIED"
    kept = await bench.read_set(0, 0)
    changed = {name: (kept[name], value) for name, value in restored[0].items() if kept[name] != value}
    assert not changed, f"the enable's write-back of codes that are not VALID changed the clk/2 set: {changed}"

    # BACK TO CLK/2 ON THE RESTORED SET
    back = await bench.switch(0, 0)
    dut._log.info("switch back: TR_STATUS %s, %d pattern reads, %d cycles", back.status, len(back.pattern_reads),
                  back.cycles)
    assert back.status["done"] and back.status["verified"] and not back.status["retrained"], \
        f"TR_STATUS {back.status} after the switch back, expected VERIFIED without a training"
    assert not back.err >> (rm.ERR_TRAIN_DONE_LSB) & 1, f"ERR {back.err:#x}: the switch back trained"
    assert len(back.pattern_reads) <= VERIFY_READS, f"{len(back.pattern_reads)} pattern reads in the switch back"
    await bench.expect_centred(0)
    await bench.traffic([0], operations=10, max_length=64)
    await bench.finish()
