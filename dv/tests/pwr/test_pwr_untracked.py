import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from model import tlm
from pwr_bench import ALL_HYBRID, REGIONS, PwrBench

ALL_CS = 0xF
FAIL_BITS = (rm.ERR_TRAIN_FAIL_LSB, rm.ERR_VERIFY_FAIL_LSB, rm.ERR_WAKE_ERR_LSB)


async def codes(bench):
    return {cs: (await bench.env.read_reg("CS_STROBE", cs), await bench.env.read_reg("CS_TR_STATUS", cs))
            for cs in REGIONS}


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def firmware_codes_kept_across_sleep(dut):
    """Codes written after reset carry no eye width, so the wake keeps them untracked and the data stays readable."""
    bench = PwrBench(dut, seed=91, eye="default")
    await bench.start(watchdog=800_000, trained=False)
    env = bench.env
    bench.model.strict_wake = True
    await bench.set_modes(ALL_HYBRID)

    # DATA UNDER THE WRITTEN CODES
    written = {}
    for cs, base in REGIONS.items():
        written[cs] = bench.data(256)
        await bench.wait(bench.write(base + 0x100, written[cs], awid=cs))
    await bench.drain()
    before = await codes(bench)
    for cs, (strobe, _) in before.items():
        assert strobe >> rm.STROBE_VALID & 1, f"CS{cs}: STROBE {strobe:#x} lost VALID before the sleep"

    # SLEEP CYCLE
    await bench.enter()
    await ClockCycles(dut.clk, 1000)
    released = bench.watch.cycle()
    fell = await bench.leave()
    assert all(env.device(cs).state == "awake" for cs in REGIONS), "a device is not awake after the exit"

    # CODES KEPT AS THEY ARE
    after = await codes(bench)
    err = await env.read_reg("ERR")
    failed = [(name, bit) for name, bit in zip(("TRAIN_FAIL", "VERIFY_FAIL", "WAKE_ERR"), FAIL_BITS)
              if err >> bit & ALL_CS]
    assert not failed, f"ERR {err:#x} after the wake: {failed}"
    for cs in REGIONS:
        assert after[cs] == before[cs], \
            f"CS{cs}: STROBE, TR_STATUS {after[cs][0]:#x}, {after[cs][1]:#x} after the wake, " \
            f"{before[cs][0]:#x}, {before[cs][1]:#x} before it"
        reads = bench.bursts(cs, "pattern", released, fell)
        assert not reads, f"CS{cs}: {len(reads)} pattern reads in the wake of codes without an eye width"

    # DATA SERVED AFTER THE WAKE
    results = await bench.wait(*[bench.read(base + 0x100, 256, arid=cs) for cs, base in REGIONS.items()])
    for cs, result in zip(REGIONS, results):
        assert int(result.resp) == tlm.RESP_OKAY, f"CS{cs}: read after the wake answered {int(result.resp)}"
        assert bytes(result.data) == written[cs], f"CS{cs}: read after the wake returned other bytes"
    bench.log.info("pwr_untracked: exit took %d cycles with the written codes kept", fell - released)
    await bench.finish()
