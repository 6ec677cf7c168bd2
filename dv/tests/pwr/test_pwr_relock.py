import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from env.els_env import test_seed
from model import tlm
from pwr_bench import ALL_HYBRID, MODE_DPD, MODE_HS, REGIONS, PwrBench, strict_eyes

LATENCY = 16
RELOCK_BUDGET = 4000
VERIFY_READS_MAX = 9
SEARCH_READS = 5
SIDE_INSET = 2  # verify side reads at E + 2 and L - 2
WAKE_TIME = 1200  # the harness default
TEMP_STEP = 160  # ten taps at the eye's 1/16 tap per code
STEP_TAPS = 10  # the linear table's prediction of the step
ALL_CS = 0xF


def deskew_codes(low, high):
    """Eight 5-bit deskew codes from CS_DESKEW_LO and CS_DESKEW_HI, DQ0 first."""
    bus = (high << 30 | low) & (1 << 40) - 1
    return [bus >> 5 * bit & 0x1F for bit in range(8)]


def read_result(eye, strobe, deskew, ck_div, cycle):
    """Pass, fail or noisy for a pattern read at these codes, from the eye model."""
    half = eye.half_width(ck_div)
    outside = max(abs(eye.position(bit, strobe, deskew[bit], ck_div, cycle)) - half for bit in range(8))
    if outside <= 0:
        return "pass"
    return "noisy" if outside <= eye.edge_noise else "fail"


def expected_reads(results):
    """Read counts a short verify may take with these centre and side results."""
    if results[0] != "pass":
        return set()
    counts = set()
    sides = [[True] if result == "pass" else [False] if result == "fail" else [True, False]
             for result in results[1:]]
    for early in sides[0]:
        for late in sides[1]:
            if early and late:
                counts.add(3)
            elif early != late:
                counts.add(3 + SEARCH_READS)
    return counts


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
        asleep[cs] = dict(early=codes & 0xFF, late=codes >> 8 & 0xFF, strobe=codes >> 16 & 0xFF,
                          deskew=deskew, pending=rm.signed(offset & 0xFFFF, 16), drift=rm.trk_drift(offset))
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
    for cs in REGIONS:
        wakes = bench.bursts(cs, "wake", released, fell)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the exit"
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
    for cs in REGIONS:
        status = await env.read_reg("CS_TR_STATUS", cs)
        assert status >> rm.TR_VERIFIED & 1, f"CS{cs}: TR_STATUS {status:#x} does not show a passed verify"
    for cs, reads, cycles in figures:
        assert reads <= VERIFY_READS_MAX, f"CS{cs}: {reads} verify reads, at most {VERIFY_READS_MAX} allowed"
        assert cycles <= RELOCK_BUDGET, f"CS{cs}: re-lock took {cycles} cycles, budget {RELOCK_BUDGET}"

    # WAKE APPLY AND VERIFY
    # The whole offset moves E, L and S before the first read, and the step matches the eye's shift
    for cs, reads in verifies.items():
        before = asleep[cs]
        strobe = before["strobe"] + STEP_TAPS
        sides = sorted([before["early"] + STEP_TAPS + SIDE_INSET, before["late"] + STEP_TAPS - SIDE_INSET])
        ck_div = reads[0]["ck_div"]
        eye = env.device(cs).eye
        results = [read_result(eye, point, before["deskew"], ck_div, reads[0]["start"]) for point in [strobe] + sides]
        counts = expected_reads(results)
        bench.log.info("pwr_relock: CS%d verify at %d, sides %s, model %s, reads seen %d, probed after the wake %s",
                       cs, strobe, sides, results, len(reads), probed[cs])
        assert counts, f"CS{cs}: the moved strobe {strobe} is {results[0]} in the model eye, so no verify can pass"
        assert len(reads) in counts, f"CS{cs}: {len(reads)} verify reads, the model eye gives {sorted(counts)}"
        seen = [burst["codes"] for burst in reads]
        assert all(deskew_codes(bus & (1 << 30) - 1, bus >> 30) == before["deskew"] for _, bus in seen), \
            f"CS{cs}: deskew codes changed in the verify"
        assert seen[0][0] == strobe, f"CS{cs}: centre read at strobe {seen[0][0]}, expected {strobe}"
        assert sorted(code for code, _ in seen[1:3]) == sides, \
            f"CS{cs}: side reads at {[code for code, _ in seen[1:3]]}, expected {sides}"

        # Registers just after pwr_ack fell, unless a probe has run since
        codes, offset = awake[cs]
        assert rm.signed(offset & 0xFFFF, 16) == 0, f"CS{cs}: offset {offset & 0xFFFF:#x} still pending after the wake"
        if len(reads) == 3 and not probed[cs]:
            moved = dict(early=before["early"] + STEP_TAPS, late=before["late"] + STEP_TAPS, strobe=strobe)
            found = dict(early=codes & 0xFF, late=codes >> 8 & 0xFF, strobe=codes >> 16 & 0xFF)
            assert found == moved, f"CS{cs}: codes {found} after the wake, expected {moved}"
            assert rm.trk_drift(offset) == before["drift"], \
                f"CS{cs}: drift term {rm.trk_drift(offset)} after the wake, {before['drift']} before"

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
