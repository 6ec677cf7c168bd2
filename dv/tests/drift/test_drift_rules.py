import cocotb
import numpy as np

from drift_bench import (CODE_START, PRED_ERROR, STROBE_LIMIT, TRAIN_CYCLES, TRK_LIVE_LSB, DriftBench, DriftTraffic,
                         eye_curve, signed)
from pred import pred_table as pt

# Longest probe period, so that probes move the strobe by at most a tap during the test. Probing
# is left on because a period of 0 might also stop the predicted offsets.
QUIET_PERIOD = 0xFFFF


def pending(value):
    return signed(value & 0xFFFF, 16)


async def traffic_for(bench, cycles):
    traffic = DriftTraffic(bench, bench.css, gap=(20, 80))
    await traffic.run(bench.cycle + cycles)
    await traffic.drain()
    assert not traffic.errors, f"{len(traffic.errors)} read or write errors, first: {traffic.errors[0]}"


@cocotb.test()
async def drift_enable_keeps_strobe(dut):
    """Enabling the predictor or loading a table never moves a trained strobe (DR-18), and a sensor step does."""
    bench = DriftBench(dut, (0, 2))
    await bench.start(watchdog=TRAIN_CYCLES + 80_000)
    await bench.track()
    await bench.set_tracking(period=QUIET_PERIOD)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT
    trained = {cs: await bench.strobe(cs) for cs in bench.css}

    # TABLES FAR FROM ZERO AT THE TRAINING CODE
    for shift in (40.0, -30.0):
        table = pt.PredTable.from_function(lambda code, shift=shift: eye_curve(code) + shift, PRED_ERROR)
        await bench.load_predictor(table)
        await bench.sensor.reading()
        await traffic_for(bench, 3_000)
        for cs in bench.css:
            strobe = await bench.strobe(cs)
            offset = await bench.env.read_reg("TRK_OFFSET", cs)
            assert abs(strobe - trained[cs]) <= 1, \
                f"CS{cs}: strobe moved from {trained[cs]} to {strobe} after a table {shift:+} taps off was enabled"
            assert pending(offset) == 0, f"CS{cs}: pending offset {pending(offset)} after the enable"
        table_in_use = table

    # A SENSOR STEP MOVES IT BY THE PREDICTED CHANGE
    code = CODE_START + 40
    change = (int(table_in_use.fixed(np.array([code]))[0]) - int(table_in_use.fixed(np.array([CODE_START]))[0])) / 256
    expected = round(change)
    # The first bursts after the step see the eye two taps away, before the offset is applied
    for phy in bench.env.phy:
        phy.strobe_limit = None
    bench.sensor.code = code
    await bench.sensor.reading()
    await traffic_for(bench, 3_000)
    for phy in bench.env.phy:
        phy.strobe_limit = STROBE_LIMIT
    await traffic_for(bench, 1_000)
    for cs in bench.css:
        strobe = await bench.strobe(cs)
        offset = await bench.env.read_reg("TRK_OFFSET", cs)
        codes = await bench.env.read_reg("TRK_CODES", cs)
        assert abs(strobe - (trained[cs] + expected)) <= 1, \
            f"CS{cs}: strobe {strobe} after a step of {change:.3f} taps, expected {trained[cs] + expected}"
        assert pending(offset) == 0, f"CS{cs}: pending offset {pending(offset)} left after traffic"
        live = codes >> TRK_LIVE_LSB & 0xFF
        assert live == strobe, f"CS{cs}: TRK_CODES.LIVE {live} is not STROBE {strobe}"
    out = await bench.env.read_reg("PRED_OUT")
    assert out >> pt.OUT_VALID & 1 and out >> pt.OUT_CODE_LSB & 0x3FF == code, f"PRED_OUT {out:#x} after code {code}"
    assert signed(out & 0xFFFF, 16) == int(table_in_use.fixed(np.array([code]))[0]), f"PRED_OUT value {out:#x}"
    bench.env.check_models()
    bench.mirror.check_logs(ordered=False)


@cocotb.test()
async def drift_pred_registers(dut):
    """Predictor tables answer PSLVERR and keep their contents while enabled or under a partial write; unmapped words answer PSLVERR."""
    bench = DriftBench(dut, ())
    await bench.start(watchdog=40_000)
    out = await bench.env.read_reg("PRED_OUT")
    assert not out >> pt.OUT_VALID & 1, f"PRED_OUT {out:#x} valid before the predictor was enabled"

    table = bench.table
    await bench.load_predictor(table)
    locked = [pt.CELL1_BASE + 4 * 5, pt.CELL2_BASE + 4 * 77, pt.SEG_BASE + 8, pt.SEG_BASE + 16 * 63 + 12]
    for address in locked:
        await bench.write(address, 0x15, error=True)
        await bench.env.read_addr(address, error=True)
    for address in (0x1008, 0x1100, 0x11FC, 0x1C00, 0x1FFC):
        await bench.write(address, 1, error=True)
        await bench.env.read_addr(address, error=True)
    assert await bench.env.read_reg("PRED_CTRL") == 1, "PRED_CTRL.EN lost"

    # ONE READING
    bench.sensor.code = 700
    await bench.sensor.reading()
    out = await bench.env.read_reg("PRED_OUT")
    want = int(table.fixed(np.array([700]))[0])
    assert out >> pt.OUT_VALID & 1 and out >> pt.OUT_CODE_LSB & 0x3FF == 700 and signed(out & 0xFFFF, 16) == want, \
        f"PRED_OUT {out:#x}, expected code 700 and value {want}"

    # TABLES UNCHANGED, ALSO BY A PARTIAL WRITE WHILE DISABLED
    await bench.env.write_reg("PRED_CTRL", 0)
    partial = pt.SEG_BASE + 16 * 2 + 4
    await bench.env.apb.write(partial, 0x0003_FFFF, strb=0x3, error_expected=True)
    locked.append(partial)
    for address, value in table.register_writes():
        if address in locked:
            seen = await bench.read(address)
            assert seen == value, f"{address:#06x} reads {seen:#x} after a refused write, {value:#x} was loaded"
    bench.env.check_models()
