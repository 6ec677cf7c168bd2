import time

import cocotb
from cocotb.triggers import ClockCycles

from drift.drift_bench import (DRIFT_PERIOD, PWR_STATE_ASLEEP, SLEEP_CAP_LSB, SLEEP_CAP_MASK, TRAIN_CYCLES,
                               VERIFY_READS_MAX, learned_bench, limit_address, wait_ack)
from env import regmap as rm
from pwr_bench import check_wake_times

LEARN = 40_000  # tracking under unseen drift before the sleep, long enough to learn the rate
SLEEP = 1_000_000  # cycles from pwr_ack rising to the release of pwr_req
DRIFT_IN_SLEEP = 25_000  # five more taps of drift into the sleep, above the reset SLEEP_CAP, then none
STEP = 48  # sensor codes, about two and a half taps, half way through the sleep
AFTER = 10_000
RELOCK_BUDGET = 4000
CARRY_MIN = 40  # taps an uncapped rate would carry through the sleep, so the cap must act
CAP_EARLY = 0.25  # taps the rate may add between the entry op and the first read of TRK_EST
CAP_OVER = 2 / 256  # one cycle's V past the cap, and the cut of F to 1/256 tap


def bursts_of(bench, cs, kind, after, before):
    """PHY burst summaries of ``cs`` and ``kind`` that ended in [after, before]."""
    return [b for b in bench.env.phy[cs >> 1].bursts
            if b["cs"] == cs and b["kind"] == kind and after <= b["end"] <= before]


@cocotb.test()
async def pwr_relock_long(dut):
    """A deep power-down of a million cycles after the rate has been learned, with five taps of unseen drift
    that stops early in the sleep and a sensor step half way. The sleep cap keeps the rate from carrying the
    estimate out of the verify's reach (TR-20), so each CS re-locks within 4,000 cycles of the end of its wake
    time without a training, and traffic after the wake compares with every burst within 2 taps."""
    wall = time.monotonic()
    bench, traffic = await learned_bench(dut, (0, 2), LEARN, TRAIN_CYCLES + LEARN + SLEEP + AFTER + 80_000)
    env = bench.env

    # RATE AND CAP BEFORE THE SLEEP
    rate = {}
    cap = {}
    for cs in bench.css:
        rate[cs] = rm.trk_rate(await env.read_reg("TRK_LOOP", cs))
        limit = await bench.read(limit_address(cs))
        cap[cs] = limit >> SLEEP_CAP_LSB & SLEEP_CAP_MASK
        carry = rate[cs] * SLEEP / (1 << 20)
        bench.log.info("CS%d: rate %d (%.2f taps per 5,000 cycles), %.0f taps over the sleep uncapped, TRK_LIMIT "
                       "%#x (SLEEP_CAP %d)", cs, rate[cs], rate[cs] * DRIFT_PERIOD / (1 << 20), carry, limit, cap[cs])
        assert abs(carry) > CARRY_MIN, f"CS{cs}: rate {rate[cs]} not learned, so the sleep would not test the cap"

    # SLEEP
    await env.write_reg("PWR_CTRL", 16 << rm.PWR_HOLD_LSB)
    dut.pwr_req.value = 1
    await wait_ack(bench, 1)
    status = await env.read_reg("PWR_STATUS")
    asleep = bench.cycle
    sleep_wall = time.monotonic()
    for cs in bench.css:
        assert status >> (2 * cs) & 3 == PWR_STATE_ASLEEP, f"CS{cs}: PWR_STATUS {status:#x} does not show it asleep"
        assert env.device(cs).state == "dpd", f"CS{cs}: device is {env.device(cs).state}"
        bench.mirror.lose(cs)
    release = asleep + SLEEP
    for cs in bench.css:
        eye = env.device(cs).eye
        eye.drift_plan = [(eye.drift_start, 1), (asleep + DRIFT_IN_SLEEP, 0), (release, 1)]
    before = {cs: env.device(cs).eye.offset(asleep) for cs in bench.css}

    # No burst runs in the sleep, so the live strobe stays and TRK_EST.OFFSET moves only by what the rate adds
    # to F until the step. The sum counts from the entry op, a little before the first read.
    entry = {cs: (await bench.estimate(cs))[0] for cs in bench.css}
    await ClockCycles(dut.clk, SLEEP // 2)
    carried = {cs: (await bench.estimate(cs))[0] - entry[cs] for cs in bench.css}
    bench.log.info("rate carried %s taps into F over the first half of the sleep, SLEEP_CAP %s", carried, cap)
    bench.sensor.code += STEP
    await ClockCycles(dut.clk, release - bench.cycle)
    slept = time.monotonic()
    moved = {cs: env.device(cs).eye.offset(bench.cycle) - before[cs] for cs in bench.css}

    # WAKE
    released = bench.cycle
    dut.pwr_req.value = 0
    await wait_ack(bench, 0, step=1)
    fell = bench.cycle
    relock = {}
    pulses = {}
    verifies = {}
    retrained = {}
    for cs in bench.css:
        wakes = bursts_of(bench, cs, "wake", released, fell)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the exit"
        pulses[cs] = wakes[0]
        ready = wakes[0]["end"] + env.cs_cfg[cs].wake_time
        reads = bursts_of(bench, cs, "pattern", wakes[0]["end"], fell)
        assert reads, f"CS{cs}: no verify read before pwr_ack fell"
        relock[cs] = reads[-1]["end"] - ready
        verifies[cs] = reads
        strobe = await bench.strobe(cs)
        deskew = await bench.deskew(cs)
        status = await env.read_reg("CS_TR_STATUS", cs)
        bench.log.info("CS%d: eye moved %+.2f taps in the sleep, %d verify reads, re-lock %d cycles from the end of "
                       "the wake time to the end of the verify, strobe %d against the model's centre %.2f, "
                       "TR_STATUS %#x", cs, moved[cs], len(reads), relock[cs], strobe, bench.centre(cs, deskew),
                       status)
        retrained[cs] = status >> rm.TR_RETRAINED & 1
        assert not status >> rm.TR_RETRAINED & 1, f"CS{cs}: TR_STATUS {status:#x}, the wake ran a full training"
        assert status >> rm.TR_VERIFIED & 1, f"CS{cs}: TR_STATUS {status:#x} shows no passed verify"
        assert len(reads) <= VERIFY_READS_MAX, f"CS{cs}: {len(reads)} verify reads, at most {VERIFY_READS_MAX}"
    err = await env.read_reg("ERR")
    mask = sum(1 << cs for cs in bench.css)
    assert not (err >> rm.ERR_VERIFY_FAIL_LSB | err >> rm.ERR_WAKE_ERR_LSB) & mask, \
        f"ERR {err:#x} shows a failed verify or wake"
    bench.log.info("pwr_relock_long: re-lock %s cycles, pwr_req fall to pwr_ack fall %d cycles, wall time %.0f s "
                   "to the wake, %.0f s of it asleep", relock, fell - released, slept - wall, slept - sleep_wall)
    for cs, cycles in relock.items():
        assert cycles <= RELOCK_BUDGET, f"CS{cs}: re-lock took {cycles} cycles, budget {RELOCK_BUDGET}"
    check_wake_times(env, bench.log, pulses, verifies, retrained, fell - released)
    for cs in bench.css:
        sign = 1 if rate[cs] > 0 else -1
        assert cap[cs] - CAP_EARLY <= sign * carried[cs] <= cap[cs] + CAP_OVER, \
            f"CS{cs}: the rate carried {carried[cs]:+.3f} taps into F in the sleep, SLEEP_CAP {cap[cs]}"

    # TRAFFIC AFTER THE WAKE
    figures = await bench.run_window(traffic, drift=False, cycles=AFTER)
    bench.check(figures, traffic, await bench.allowance_share(AFTER))
    bench.log.info("pwr_relock_long: wall time %.0f s", time.monotonic() - wall)
