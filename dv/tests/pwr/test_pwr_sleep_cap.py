import cocotb
from cocotb.triggers import ClockCycles

from drift.drift_bench import (DRIFT_PERIOD, PWR_STATE_ASLEEP, TRAIN_CYCLES, learned_bench, limit_address,
                               wait_ack)
from env import regmap as rm

LEARN = 40_000  # tracking under unseen drift before the sleep, long enough to learn the rate
SLEEP = 200_000  # cycles from pwr_ack rising to the release of pwr_req
CAPS = {0: 1, 2: 0}  # SLEEP_CAP written per CS, below the reset value
ACQ_STARVE = 300  # written with the caps, so that the read-back shows both fields kept apart
CARRY_MIN = 8  # taps an uncapped rate would carry through the sleep, so the cap must act
CAP_EARLY = 0.25  # taps the rate may add between the entry op and the first read of TRK_EST
CAP_OVER = 2 / 256  # one cycle's V past the cap, and the cut of F to 1/256 tap
AFTER = 10_000


@cocotb.test()
async def pwr_sleep_cap(dut):
    """SLEEP_CAP written to 1 on CS0 and 0 on CS2 after the rate has been learned. Through a sleep of 200,000
    cycles, which the rate alone would carry many taps, TRK_EST.OFFSET moves by the cap of each CS and no more
    than one cycle's V past it. The drift stops at the entry, so both wakes re-lock with a verify."""
    bench, traffic = await learned_bench(dut, tuple(CAPS), LEARN, TRAIN_CYCLES + LEARN + SLEEP + AFTER + 80_000)
    env = bench.env

    # CAPS AND RATES
    rate = {}
    for cs, cap in CAPS.items():
        await env.write_reg("TRK_LIMIT", rm.trk_limit(ACQ_STARVE, cap), cs)
        limit = await bench.read(limit_address(cs))
        assert limit == rm.trk_limit(ACQ_STARVE, cap), f"CS{cs}: TRK_LIMIT {limit:#x} after the write"
        rate[cs] = rm.trk_rate(await env.read_reg("TRK_LOOP", cs))
        carry = rate[cs] * SLEEP / (1 << 20)
        bench.log.info("CS%d: rate %d (%.2f taps per 5,000 cycles), %.0f taps over the sleep uncapped, SLEEP_CAP %d",
                       cs, rate[cs], rate[cs] * DRIFT_PERIOD / (1 << 20), carry, cap)
        assert abs(carry) > CARRY_MIN, f"CS{cs}: rate {rate[cs]} not learned, so the sleep would not test the cap"

    # SLEEP
    await env.write_reg("PWR_CTRL", 16 << rm.PWR_HOLD_LSB)
    dut.pwr_req.value = 1
    await wait_ack(bench, 1)
    asleep = bench.cycle
    status = await env.read_reg("PWR_STATUS")
    for cs in bench.css:
        assert status >> (2 * cs) & 3 == PWR_STATE_ASLEEP, f"CS{cs}: PWR_STATUS {status:#x} does not show it asleep"
        bench.mirror.lose(cs)
        eye = env.device(cs).eye
        eye.drift_plan = [(eye.drift_start, eye.drift_sign), (asleep, 0)]
    entry = {cs: (await bench.estimate(cs))[0] for cs in bench.css}
    await ClockCycles(dut.clk, SLEEP - (bench.cycle - asleep))
    carried = {cs: (await bench.estimate(cs))[0] - entry[cs] for cs in bench.css}
    bench.log.info("rate carried %s taps into F over the sleep, SLEEP_CAP %s", carried, CAPS)

    # WAKE
    dut.pwr_req.value = 0
    await wait_ack(bench, 0)
    for cs in bench.css:
        status = await env.read_reg("CS_TR_STATUS", cs)
        assert status >> rm.TR_VERIFIED & 1 and not status >> rm.TR_RETRAINED & 1, \
            f"CS{cs}: TR_STATUS {status:#x} after the wake, a passed verify expected"
    for cs, cap in CAPS.items():
        sign = 1 if rate[cs] > 0 else -1
        assert cap - CAP_EARLY <= sign * carried[cs] <= cap + CAP_OVER, \
            f"CS{cs}: the rate carried {carried[cs]:+.3f} taps into F in the sleep, SLEEP_CAP {cap}"

    figures = await bench.run_window(traffic, drift=False, cycles=AFTER)
    bench.check(figures, traffic, await bench.allowance_share(AFTER))
