import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from env.els_env import test_seed
from model import tlm
from pwr_bench import ALL_HYBRID, MODE_DPD, MODE_HS, REGIONS, PwrBench, check_wake_times, strict_eyes

LATENCY = 16
RELOCK_BUDGET = 4000
VERIFY_READS_MAX = 9
PROBE_PERIODS = 4  # 8-byte verify reads
RUNG_HALF = 4
WAKE_TIME = 1200  # the harness default
TEMP_STEP = 160  # ten taps at the eye's 1/16 tap per code
STEP_TAPS = 10  # the linear table's prediction of the step
ALL_CS = 0xF


def deskew_codes(low, high):
    """Eight 5-bit deskew codes from CS_DESKEW_LO and CS_DESKEW_HI, DQ0 first."""
    bus = (high << 30 | low) & (1 << 40) - 1
    return [bus >> 5 * bit & 0x1F for bit in range(8)]


def ladder(deskew):
    """Deskew codes of a ladder probe: DQ i at D_i + 4 - i, or D_i where that leaves 0 to 31."""
    return [code + RUNG_HALF - bit if 0 <= code + RUNG_HALF - bit <= 31 else code
            for bit, code in enumerate(deskew)]


async def relock(dut, tap_ps, mode=MODE_DPD):
    """Two trained devices per channel at fixed latency 16 sleep while the sensor steps, then re-lock."""
    seed = test_seed()
    bench = PwrBench(dut, seed=seed, eye=strict_eyes(seed, tap_ps))
    await bench.start(watchdog=1_500_000, lat=LATENCY, monitor=False)
    env = bench.env

    # PREDICTOR WITH A LINEAR TABLE
    await bench.load_linear_prediction()
    await env.next_reading()
    out = await env.read_reg("PRED_OUT")
    code = env.temp_code
    # Checked after the figures are taken, so that a wrong prediction still shows its effect on the re-lock
    predicted = out >> 31 and (out >> 16 & 0x3FF) == code and (out & 0xFFFF) == 16 * code

    written = {}
    for cs, base in REGIONS.items():
        written[cs] = bench.data(64)
        [result] = await bench.wait(bench.write(base + 0x100, written[cs], awid=cs))
        assert int(result.resp) == tlm.RESP_OKAY

    # SLEEP, STEP THE SENSOR, WAKE
    await bench.set_modes(ALL_HYBRID if mode == MODE_HS else MODE_DPD)
    asked = bench.watch.cycle()
    await bench.enter()
    state = "hs" if mode == MODE_HS else "dpd"
    assert all(env.device(cs).state == state for cs in REGIONS), f"not every device is in state {state}"
    label = "hybrid sleep" if mode == MODE_HS else "deep power-down"

    # Tracking has stopped, so these are the codes the wake starts from
    asleep = {}
    for cs in REGIONS:
        codes = await env.read_reg("TRK_CODES", cs)
        deskew = deskew_codes(await env.read_reg("CS_DESKEW_LO", cs), await env.read_reg("CS_DESKEW_HI", cs))
        offset = await env.read_reg("TRK_OFFSET", cs)
        refs = await env.read_reg("TRK_REF", cs)
        asleep[cs] = dict(early=codes & 0xFF, late=codes >> 8 & 0xFF, strobe=codes >> 16 & 0xFF,
                          deskew=deskew, pending=rm.signed(offset & 0xFFFF, 16), drift=rm.trk_drift(offset),
                          kref_early=rm.signed(refs & 0xFFF, 12) if refs >> rm.REF_OK_E & 1 else None,
                          kref_late=rm.signed(refs >> 16 & 0xFFF, 12) if refs >> rm.REF_OK_L & 1 else None)

        # Probe code of each side at its last tracker probe, None while the side has no reference
        probes = [b["codes"][0] for b in bench.bursts(cs, "pattern", 0, asked)
                  if b["data_periods"] == PROBE_PERIODS and deskew_codes(b["codes"][1] & (1 << 30) - 1,
                                                                         b["codes"][1] >> 30) == ladder(deskew)]
        asleep[cs]["probe_early"] = next((q for q in reversed(probes) if q < asleep[cs]["strobe"]), None)
        asleep[cs]["probe_late"] = next((q for q in reversed(probes) if q > asleep[cs]["strobe"]), None)
        assert asleep[cs]["pending"] == 0, f"CS{cs}: pending offset {asleep[cs]['pending']} before the step"

    await ClockCycles(dut.clk, 500)
    env.set_temperature(code + TEMP_STEP)
    await ClockCycles(dut.clk, 1500)
    for cs in REGIONS:
        pending = rm.signed(await env.read_reg("TRK_OFFSET", cs) & 0xFFFF, 16)
        assert pending == STEP_TAPS, f"CS{cs}: pending offset {pending} after the step, the table gives {STEP_TAPS}"
    released = bench.watch.cycle()
    fell = await bench.leave(limit=120_000)
    awake = {}
    for cs in REGIONS:
        awake[cs] = (await env.read_reg("TRK_CODES", cs), await env.read_reg("TRK_OFFSET", cs))
    probed = {cs: bool(bench.bursts(cs, "pattern", fell + 1)) for cs in REGIONS}

    # FIGURES
    figures = []
    verifies = {}
    pulses = {}
    for cs in REGIONS:
        wakes = bench.bursts(cs, "wake", released, fell)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the exit"
        pulses[cs] = wakes[0]
        ready = wakes[0]["end"] + WAKE_TIME
        reads = bench.bursts(cs, "pattern", wakes[0]["end"], fell)
        assert reads, f"CS{cs}: no verify read before pwr_ack fell"
        verifies[cs] = reads
        figures.append((cs, len(reads), reads[-1]["end"] - ready))
        bench.log.info("pwr_relock: %s, tap %d ps, CS%d: %d verify reads, %d cycles from the end of the wake time "
                       "to the end of the verify", label, tap_ps, cs, len(reads), reads[-1]["end"] - ready)
    bench.log.info("pwr_relock: %s, tap %d ps, pwr_req fall to pwr_ack fall %d cycles", label, tap_ps, fell - released)

    assert predicted, f"PRED_OUT {out:#x} for code {code}, the table gives {16 * code:#x}"
    await bench.check_wake_clean(ALL_CS)
    retrained = {}
    for cs in REGIONS:
        status = await env.read_reg("CS_TR_STATUS", cs)
        retrained[cs] = status >> rm.TR_RETRAINED & 1
        assert status >> rm.TR_VERIFIED & 1, f"CS{cs}: TR_STATUS {status:#x} does not show a passed verify"
    for cs, reads, cycles in figures:
        assert reads <= VERIFY_READS_MAX, f"CS{cs}: {reads} verify reads, at most {VERIFY_READS_MAX} allowed"
        assert cycles <= RELOCK_BUDGET, f"CS{cs}: re-lock took {cycles} cycles, budget {RELOCK_BUDGET}"
    check_wake_times(env, bench.log, pulses, verifies, retrained, fell - released)

    # WAKE APPLY AND VERIFY
    # The predicted step matches the eye's shift, so the first round of probes lies at the probe
    # codes of the two sides moved by the step. A side with its reference probes at E + K, where
    # its last tracker probe stood, and the rate carries the estimate through the sleep, which may
    # move a code by one tap more. The result of that last probe moved E once more after its code
    # was picked, which allows a second tap. Without a tracker probe since the training, E + K
    # comes from the edge code and the reference, each rounded, so two taps are allowed there as
    # well. A side without a reference probes two taps outside its edge code. A round moves E and
    # L together, so every round keeps the spacing of the first, give or take the rounding of
    # each code.
    for cs, reads in verifies.items():
        before = asleep[cs]
        seen = [(code, deskew_codes(bus & (1 << 30) - 1, bus >> 30)) for code, bus in (b["codes"] for b in reads)]
        bench.log.info("pwr_relock: CS%d verify reads at %s, edges %d..%d before the step, probed after the wake %s",
                       cs, [code for code, _ in seen], before["early"], before["late"], probed[cs])
        assert len(reads) % 2 == 1, f"CS{cs}: {len(reads)} verify reads, rounds of two probes and a centre read expected"
        assert all(b["data_periods"] == PROBE_PERIODS for b in reads), f"CS{cs}: a verify read is not 8 bytes"
        probes = seen[:-1]
        assert all(deskew == ladder(before["deskew"]) for _, deskew in probes), \
            f"CS{cs}: probe deskew codes {[d for _, d in probes]}, the ladder gives {ladder(before['deskew'])}"
        assert seen[-1][1] == before["deskew"], f"CS{cs}: centre read with deskew {seen[-1][1]}"
        for side, seen_code, outside in (("early", probes[0][0], -2), ("late", probes[1][0], 2)):
            last, kref = before[f"probe_{side}"], before[f"kref_{side}"]
            if last is not None:
                expect, slack = last, 2
            elif kref is not None:
                expect, slack = before[side] + round(kref / 256), 2
            else:
                expect, slack = before[side] + outside, 1
            assert abs(seen_code - (expect + STEP_TAPS)) <= slack, \
                f"CS{cs}: first {side} probe at {seen_code}, expected {expect} moved by {STEP_TAPS} " \
                f"(edge code {before[side]}, last tracker probe {last})"
        spacing = [probes[k + 1][0] - probes[k][0] for k in range(0, len(probes), 2)]
        assert max(spacing) - min(spacing) <= 1, \
            f"CS{cs}: probe pairs at {[code for code, _ in probes]} do not keep their spacing"

        # Registers just after pwr_ack fell
        codes, offset = awake[cs]
        assert rm.signed(offset & 0xFFFF, 16) == 0, f"CS{cs}: offset {offset & 0xFFFF:#x} still pending after the wake"
        if not probed[cs]:
            strobe = codes >> 16 & 0xFF
            assert seen[-1][0] == strobe, f"CS{cs}: centre read at {seen[-1][0]}, live strobe {strobe} after the wake"

    # DATA AFTER THE WAKE
    for cs, base in REGIONS.items():
        [old] = await bench.wait(bench.read(base + 0x100, 64, arid=cs))
        assert int(old.resp) == tlm.RESP_OKAY, f"CS{cs}: read after the wake answered {old.resp}"
        if mode == MODE_HS:
            assert old.data == written[cs], f"CS{cs}: hybrid sleep lost data, read {old.data.hex()}"
        else:
            assert old.data != written[cs], f"CS{cs}: deep power-down kept the data"
        data = bench.data(64)
        await bench.wait(bench.write(base + 0x180, data, awid=cs))
        [new] = await bench.wait(bench.read(base + 0x180, 64, arid=cs))
        assert new.data == data, f"CS{cs}: read back {new.data.hex()} after the wake, wrote {data.hex()}"
    env.check_models()
    bench.check("after the wake")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def relock_tap28(dut):
    await relock(dut, 28)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def relock_tap40(dut):
    await relock(dut, 40)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def relock_tap52(dut):
    await relock(dut, 52)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def relock_hybrid_tap40(dut):
    await relock(dut, 40, MODE_HS)
