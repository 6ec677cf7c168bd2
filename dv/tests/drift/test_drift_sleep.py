import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from drift_bench import (CODE_START, PWR_STATE_ASLEEP, STROBE_LIMIT, TRAIN_CYCLES, DriftBench, DriftTraffic,
                         signed)
from env import regmap as rm

HANDSHAKE_LIMIT = 20_000
QUIET_PERIOD = 0xFFFF  # longest probe period, so that probes hardly move the strobe during the test


async def wait_ack(bench, level):
    start = bench.cycle
    while int(bench.dut.pwr_ack.value) != level:
        assert bench.cycle - start < HANDSHAKE_LIMIT, f"pwr_ack not {level} {HANDSHAKE_LIMIT} cycles after pwr_req"
        await ClockCycles(bench.dut.clk, 16)
    return bench.cycle - start


@cocotb.test()
async def drift_sleep_keeps_offset(dut):
    """A temperature step during deep power-down is applied at wake as one pending offset, and the verify's
    moves after it are counted in the drift term."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + 80_000)
    await bench.track()
    await bench.set_tracking(period=QUIET_PERIOD)
    await bench.load_predictor()
    await bench.env.write_reg("PWR_CTRL", 16 << rm.PWR_HOLD_LSB)
    traffic = DriftTraffic(bench, bench.css, gap=(20, 80))
    await traffic.run(bench.cycle + 3_000)
    await traffic.drain()
    before = {cs: await bench.strobe(cs) for cs in bench.css}
    drift = {cs: rm.trk_drift(await bench.env.read_reg("TRK_OFFSET", cs)) for cs in bench.css}

    # ENTRY
    dut.pwr_req.value = 1
    entry = await wait_ack(bench, 1)
    status = await bench.env.read_reg("PWR_STATUS")
    for cs in bench.css:
        assert status >> (2 * cs) & 3 == PWR_STATE_ASLEEP, f"CS{cs}: PWR_STATUS {status:#x} does not show it asleep"
        assert bench.env.device(cs).state == "dpd", f"CS{cs}: device is {bench.env.device(cs).state}"
        bench.mirror.lose(cs)

    # TEMPERATURE STEP WHILE ASLEEP
    code = CODE_START + 48
    table = bench.table
    change = (int(table.fixed(np.array([code]))[0]) - int(table.fixed(np.array([CODE_START]))[0])) / 256
    expected = round(change)
    bench.sensor.code = code
    await bench.sensor.reading()
    await bench.sensor.reading()
    for cs in bench.css:
        offset = signed(await bench.env.read_reg("TRK_OFFSET", cs) & 0xFFFF, 16)
        assert offset == expected, f"CS{cs}: pending offset {offset} while asleep, expected {expected}"

    # EXIT
    dut.pwr_req.value = 0
    wake = await wait_ack(bench, 0)
    bench.log.info("pwr_ack rose %d cycles after pwr_req, fell %d cycles after its release", entry, wake)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT
    for cs in bench.css:
        strobe = await bench.strobe(cs)
        register = await bench.env.read_reg("TRK_OFFSET", cs)
        offset = signed(register & 0xFFFF, 16)
        moved = rm.trk_drift(register) - drift[cs]
        status = await bench.env.read_reg("CS_TR_STATUS", cs)
        bench.log.info("CS%d: strobe %d before sleep, %d after the wake, predicted offset %d, verify moves %d",
                       cs, before[cs], strobe, expected, moved)
        assert offset == 0, f"CS{cs}: pending offset {offset} left after wake"
        assert strobe == before[cs] + expected + moved, \
            f"CS{cs}: strobe {strobe} after wake, {before[cs]} before sleep plus an offset of {expected} " \
            f"and verify moves of {moved}"
        assert status >> rm.TR_VERIFIED & 1, f"CS{cs}: TR_STATUS {status:#x} shows no passed verify after wake"

    # TRAFFIC AFTER WAKE
    await traffic.run(bench.cycle + 5_000)
    await traffic.drain()
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)
