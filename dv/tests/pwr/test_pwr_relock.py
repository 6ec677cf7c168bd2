import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from env.els_env import test_seed
from model import tlm
from pwr_bench import ALL_HYBRID, MODE_DPD, MODE_HS, REGIONS, PwrBench, strict_eyes

LATENCY = 16
RELOCK_BUDGET = 4000
VERIFY_READS = 9
WAKE_TIME = 1200  # the harness default
TEMP_STEP = 160  # ten taps at the eye's 1/16 tap per code
ALL_CS = 0xF


async def relock(dut, tap_ps, mode=MODE_DPD):
    """Two trained devices per channel at fixed latency 16 sleep while the sensor steps, then re-lock."""
    seed = test_seed()
    bench = PwrBench(dut, seed=seed, eye=strict_eyes(seed, tap_ps))
    await bench.start(watchdog=1_500_000, lat=LATENCY, monitor=False)
    env = bench.env

    # PREDICTOR WITH A LINEAR TABLE
    await bench.load_linear_prediction()
    await ClockCycles(dut.clk, 32)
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
    await ClockCycles(dut.clk, 500)
    env.set_temperature(code + TEMP_STEP)
    await ClockCycles(dut.clk, 1500)
    released = bench.watch.cycle()
    fell = await bench.leave(limit=120_000)

    # FIGURES
    figures = []
    for cs in REGIONS:
        wakes = bench.bursts(cs, "wake", released, fell)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the exit"
        ready = wakes[0]["end"] + WAKE_TIME
        reads = bench.bursts(cs, "pattern", wakes[0]["end"], fell)
        assert reads, f"CS{cs}: no verify read before pwr_ack fell"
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
        assert reads <= VERIFY_READS, f"CS{cs}: {reads} verify reads, at most {VERIFY_READS} allowed"
        assert cycles <= RELOCK_BUDGET, f"CS{cs}: re-lock took {cycles} cycles, budget {RELOCK_BUDGET}"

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
