import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import regmap as rm
from model import psram_phy as pm
from pwr_bench import ALL_HYBRID, PS_AWAKE, PWR_RETRAINED_LSB, REGIONS, PwrBench

TARGET = "test-pwr_fw_codes"
SEED = 91
FIRMWARE_STROBE = 1 << rm.STROBE_VALID  # code 0, VALID
BLOCKS = ((0x100, 512), (0x1830, 200), (0x3F00, 64))
SLEEP_CYCLES = 1500


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def fw_codes_sleep(dut):
    """CS0 enabled after reset with firmware codes (strobe 0, every deskew 16, VALID) on the default eye goes
    through a hybrid sleep cycle: the codes are kept and its data reads back with OKAY."""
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
        f"CS0: STROBE and DESKEW read {[hex(v) for v in enabled]} after the enable, firmware wrote {[hex(v) for v in firmware]}"
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)

    # DATA, READ BACK ONCE BEFORE THE SLEEP
    written = {}
    for offset, length in BLOCKS:
        data = bench.data(length)
        written[REGIONS[0] + offset] = data
        await bench.wait(bench.write(REGIONS[0] + offset, data, awid=1))
    for address, data in written.items():
        result = (await bench.wait(bench.read(address, len(data), arid=2)))[0]
        assert result.resp == AxiResp.OKAY and result.data == data, \
            f"CS0: read at {address:#x} before the sleep answered {result.resp}"
    await bench.drain()

    # ONE HYBRID SLEEP CYCLE
    await bench.set_modes(ALL_HYBRID)
    await bench.enter()
    assert env.device(0).state == "hs", f"CS0 is {env.device(0).state} while pwr_ack is high, hybrid sleep expected"
    await ClockCycles(dut.clk, SLEEP_CYCLES)
    released = bench.watch.cycle()
    fell = await bench.leave()

    # THE CODES ARE KEPT
    after = await codes()
    status = await env.read_reg("CS_TR_STATUS", 0)
    err = await env.read_reg("ERR")
    power = await bench.power_status()
    pattern = bench.bursts(0, "pattern", released, fell)
    bench.log.info("%s: wake took %d cycles with %d pattern reads; STROBE %#x DESKEW %#x %#x, TR_STATUS %#x, ERR %#x, "
                   "PWR_STATUS %#x", TARGET, fell - released, len(pattern), *after, status, err, power)
    assert after == firmware, \
        f"CS0: STROBE and DESKEW read {[hex(v) for v in after]} after the wake, firmware wrote " \
        f"{[hex(v) for v in firmware]} (TR_STATUS {status:#x}, ERR {err:#x})"
    assert not err, f"ERR {err:#x} after the wake, TR_STATUS {status:#x}"
    assert power & 3 == PS_AWAKE and not power >> PWR_RETRAINED_LSB & 1, f"CS0: PWR_STATUS {power:#x} after the wake"

    # THE DATA READS BACK
    for address, data in written.items():
        result = (await bench.wait(bench.read(address, len(data), arid=3)))[0]
        assert result.resp == AxiResp.OKAY, f"CS0: read at {address:#x} after the wake answered {result.resp}"
        assert result.data == data, f"CS0: read at {address:#x} after the wake returned wrong data"
    await bench.finish()
