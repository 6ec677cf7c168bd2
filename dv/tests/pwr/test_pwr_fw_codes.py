import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import regmap as rm
from model import psram_phy as pm
from pwr_bench import ALL_HYBRID, MODE_DPD, PS_AWAKE, PWR_RETRAINED_LSB, REGIONS, PwrBench

TARGET = "test-pwr_fw_codes"
SEED = 91
FIRMWARE_STROBE = 1 << rm.STROBE_VALID  # code 0, VALID
BLOCKS = ((0x100, 512), (0x1830, 200), (0x3F00, 64))
SLEEP_CYCLES = 1500


async def write_blocks(bench):
    written = {}
    for offset, length in BLOCKS:
        data = bench.data(length)
        written[REGIONS[0] + offset] = data
        await bench.wait(bench.write(REGIONS[0] + offset, data, awid=1))
    return written


async def read_blocks(bench, written, when):
    for address, data in written.items():
        result = (await bench.wait(bench.read(address, len(data), arid=2)))[0]
        assert result.resp == AxiResp.OKAY, f"CS0: read at {address:#x} {when} answered {result.resp}"
        assert result.data == data, f"CS0: read at {address:#x} {when} returned wrong data"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def fw_codes_sleep(dut):
    """CS0 enabled after reset with firmware codes (strobe 0, every deskew 16, VALID) on the default eye goes
    through a hybrid and then a deep sleep cycle: the codes are kept, no ERR bit is set, the data kept by
    the hybrid sleep reads back with OKAY and new data after the deep one does too."""
    bench = PwrBench(dut, seed=SEED, eye="default")
    await bench.start(watchdog=600_000, regions={0: REGIONS[0]}, trained=False, strobe=0, valid=1)
    env = bench.env
    deskew = rm.deskew_words([pm.DESKEW_HOME] * 8)

    async def codes():
        return (await env.read_reg("CS_STROBE", 0), await env.read_reg("CS_DESKEW_LO", 0),
                await env.read_reg("CS_DESKEW_HI", 0))

    firmware = (FIRMWARE_STROBE, *deskew)
    enabled = await codes()
    assert enabled == firmware, \
        f"CS0: STROBE and DESKEW read {[hex(v) for v in enabled]} after the enable, firmware wrote " \
        f"{[hex(v) for v in firmware]}"
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
    written = await write_blocks(bench)
    await read_blocks(bench, written, "before the sleep")
    await bench.drain()

    for modes, state in ((ALL_HYBRID, "hs"), (MODE_DPD, "dpd")):
        # ONE SLEEP CYCLE
        await bench.set_modes(modes)
        await bench.enter()
        assert env.device(0).state == state, f"CS0 is {env.device(0).state} while pwr_ack is high, {state} expected"
        await ClockCycles(dut.clk, SLEEP_CYCLES)
        released = bench.watch.cycle()
        fell = await bench.leave()

        # THE CODES ARE KEPT
        after = await codes()
        status = await env.read_reg("CS_TR_STATUS", 0)
        err = await env.read_reg("ERR")
        power = await bench.power_status()
        pattern = bench.bursts(0, "pattern", released, fell)
        bench.log.info("%s: %s wake took %d cycles with %d pattern reads; STROBE %#x DESKEW %#x %#x, TR_STATUS %#x, "
                       "ERR %#x, PWR_STATUS %#x", TARGET, state, fell - released, len(pattern), *after, status, err,
                       power)
        assert after == firmware, \
            f"CS0: STROBE and DESKEW read {[hex(v) for v in after]} after the {state} wake, firmware wrote " \
            f"{[hex(v) for v in firmware]} (TR_STATUS {status:#x}, ERR {err:#x})"
        assert not err, f"ERR {err:#x} after the {state} wake, TR_STATUS {status:#x}"
        assert power & 3 == PS_AWAKE and not power >> PWR_RETRAINED_LSB & 1, \
            f"CS0: PWR_STATUS {power:#x} after the {state} wake"

        # THE DATA READS BACK, WRITTEN AGAIN AFTER A DEEP POWER-DOWN
        if state == "dpd":
            written = await write_blocks(bench)
        await read_blocks(bench, written, f"after the {state} wake")
        await bench.drain()
    await bench.finish()
