import cocotb
from cocotb.triggers import ClockCycles

from env import regmap as rm
from env.els_env import WatchdogTimeout
from mixed_bench import EXIT_BOUND, MixedBench, PowerDriver

# No training or verify runs here, so the entry waits only for queued traffic and two
# register writes per channel.
ENTRY_LIMIT = 20_000


async def sleep_in_commit(dut, seed, traffic, delay=20):
    """pwr_req rises ``delay`` cycles after the APB write that commits CS0 with SEND.

    The commit holds channel 0, so the entry and the wake must run around it, and the
    commit applies once pwr_ack has fallen.
    """
    bench = MixedBench(dut, seed, css=(0, 2))
    await bench.start(watchdog=400_000)
    env = bench.env
    if traffic:
        bench.start_traffic(seed)
        await ClockCycles(dut.clk, 1_500)
    await env.write_reg("CS_CFG", bench.cfg_word(0), 0)
    await env.write_reg("COMMIT", 1 << rm.COMMIT_CS_LSB | 1 << rm.COMMIT_SEND_LSB)
    await ClockCycles(dut.clk, delay)
    pending = await env.read_reg("COMMIT")
    bench.request(1)
    asked = bench.cycle
    driver = PowerDriver(bench, seed)
    try:
        await driver.wait_ack(1, ENTRY_LIMIT)
    except WatchdogTimeout:
        reads, writes = bench.sb.outstanding()
        commit = await env.read_reg("COMMIT")
        status = await env.read_reg("STATUS")
        raise AssertionError(f"pwr_ack still low {ENTRY_LIMIT} cycles after pwr_req rose during the commit of CS0: "
                             f"{reads} reads and {writes} writes outstanding, COMMIT {commit:#x}, STATUS {status:#x}")
    bench.log.info("pwr_ack rose %d cycles after pwr_req, COMMIT read %#x before the request", bench.cycle - asked,
                   pending)
    await ClockCycles(dut.clk, 500)
    bench.request(0)
    await driver.wait_ack(0, EXIT_BOUND)
    waited = 0
    while (await env.read_reg("COMMIT")) & 1:
        assert waited < 60_000, "the commit of CS0 did not end after the wake"
        await ClockCycles(dut.clk, 64)
        waited += 64
    if traffic:
        await bench.traffic.settle()
    await bench.finish()
    bench.check("after the commit")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def sleep_in_commit_quiet(dut):
    """A commit holds channel 0 with no traffic when pwr_req rises."""
    await sleep_in_commit(dut, 311, traffic=False)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def sleep_in_commit_traffic(dut):
    """A commit holds channel 0 with traffic held behind it when pwr_req rises."""
    await sleep_in_commit(dut, 312, traffic=True)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def switch_without_stored_set(dut):
    """A trained CS switches to clk/4, whose stored set is not VALID, so a plain training runs.

    That training leaves VERIFIED and RETRAINED at 0 and sets neither VERIFY_FAIL nor WAKE_ERR.
    The old ratio's set is written back and the new ratio's set is written by the training.
    """
    bench = MixedBench(dut, 313, css=(0, 2))
    await bench.start(watchdog=300_000)
    env = bench.env
    stored = await env.read_addr(rm.tset_addr(2, 1, 0))
    assert not stored >> rm.TS_VALID & 1, f"set of CS2 at clk/4 is VALID before any switch ({stored:#x})"
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)

    took = await bench.commit_cs(2, ck_div=1, send=True)
    status = await env.read_reg("CS_TR_STATUS", 2)
    err = await env.read_reg("ERR")
    sets = [await env.read_addr(rm.tset_addr(2, ratio, 0)) >> rm.TS_VALID & 1 for ratio in (0, 1)]
    bench.log.info("switch took %d cycles: TR_STATUS %#x, ERR %#x, sets VALID %s", took, status, err, sets)
    assert status >> rm.TR_DONE & 1 and not status >> rm.TR_FAIL & 1, f"switch training failed: TR_STATUS {status:#x}"
    assert sets == [1, 1], f"stored sets of CS2 after the switch: VALID {sets}, expected both"
    assert not err >> (rm.ERR_VERIFY_FAIL_LSB + 2) & 1 and not err >> (rm.ERR_WAKE_ERR_LSB + 2) & 1, \
        f"a switch to a set that is not VALID set VERIFY_FAIL or WAKE_ERR (ERR {err:#x})"
    assert not status >> rm.TR_VERIFIED & 3, \
        f"a switch to a set that is not VALID left TR_STATUS {status:#x}, VERIFIED and RETRAINED must be 0"

    address = 0x0020_0100
    data = bench.data(64)
    await bench.wait(bench.write(address, data, awid=1))
    [result] = await bench.wait(bench.read(address, 64, arid=1))
    assert result.data == data, "read back at clk/4 differs"
    await bench.finish()
    bench.check("after the switch")
