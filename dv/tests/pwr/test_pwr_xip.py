import cocotb
from cocotb.triggers import ClockCycles

from model import tlm
from pwr_bench import ALL_HYBRID, REGIONS, PwrBench

ALL_CS = 0xF
LINE = 64
DEEP_CS = 1
HYBRID_CS = 0


def reads_cover(bursts, cs, address):
    """Some device read among ``bursts`` returned the byte at system ``address`` of ``cs``."""
    offset = address - REGIONS[cs]
    return any(b["kind"] == "read" and 2 * b["word_addr"] <= offset < 2 * b["word_addr"] + b["bytes_read"]
               for b in bursts)


def bursts_since(bench, cs, marks):
    return [b for b in bench.env.phy[cs >> 1].bursts[marks[cs >> 1]:] if b["cs"] == cs]


def marks_of(bench):
    return [len(phy.bursts) for phy in bench.env.phy]


async def fetch_line(bench, cs, address, arid):
    """One XIP line read, returned once the device bursts it caused have ended and been recorded."""
    [result] = await bench.wait(bench.fetch(address, LINE, arid=arid))
    assert int(result.resp) == tlm.RESP_OKAY, f"CS{cs}: XIP read of {address:#x} answered {result.resp}"
    await bench.drain()
    return bytes(result.data)


async def fill_lines(bench, addresses):
    """Write a line at each address, read it through XIP, then read it again as a hit."""
    written = {}
    for cs, address in addresses.items():
        written[cs] = bench.data(LINE)
        await bench.wait(bench.write(address, written[cs], awid=cs))
    await bench.drain()
    for cs, address in addresses.items():
        data = await fetch_line(bench, cs, address, arid=cs)
        assert data == written[cs], f"CS{cs}: first XIP read of {address:#x} did not return the written line"
    marks = marks_of(bench)
    for cs, address in addresses.items():
        data = await fetch_line(bench, cs, address, arid=cs)
        assert data == written[cs], f"CS{cs}: second XIP read of {address:#x} did not return the written line"
        assert not reads_cover(bursts_since(bench, cs, marks), cs, address), \
            f"CS{cs}: the second XIP read of {address:#x} reached the device, so no line was held"
    return written


async def sleep_cycle(bench, states):
    await bench.enter()
    seen = {cs: bench.env.device(cs).state for cs in states}
    assert seen == states, f"device states while asleep {seen}, expected {states}"
    await ClockCycles(bench.dut.clk, 2000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def line_stale_after_deep_power_down(dut):
    """A line of a CS in deep power-down is refetched after the wake, one of a CS in hybrid sleep keeps its data."""
    bench = PwrBench(dut, seed=71)
    # Lost bytes read as the fill of the next epoch, so the model checks every byte after the wake
    bench.model.forget_on_dpd = False
    for cs in range(len(REGIONS)):
        bench.env.device(cs).dpd_unknown = False
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID & ~(1 << DEEP_CS))
    env = bench.env

    addresses = {HYBRID_CS: REGIONS[HYBRID_CS] + 0x1000, DEEP_CS: REGIONS[DEEP_CS] + 0x1000}
    written = await fill_lines(bench, addresses)
    await sleep_cycle(bench, {cs: "dpd" if cs == DEEP_CS else "hs" for cs in REGIONS})

    marks = marks_of(bench)
    address = addresses[DEEP_CS]
    offset = bench.model.cfg[DEEP_CS].offset(address)
    expected = env.device(DEEP_CS).read_bytes(offset, LINE)
    assert expected != written[DEEP_CS], "the device model kept the line through deep power-down"
    data = await fetch_line(bench, DEEP_CS, address, arid=DEEP_CS)
    assert data == expected, (f"CS{DEEP_CS}: XIP read after deep power-down returned {data.hex()}, "
                              f"the device holds {expected.hex()}")
    assert reads_cover(bursts_since(bench, DEEP_CS, marks), DEEP_CS, address), \
        f"CS{DEEP_CS}: the XIP read of {address:#x} after deep power-down did not reach the device"

    # the hybrid-sleep line may have gone stale with the other CS, but its data is kept
    data = await fetch_line(bench, HYBRID_CS, addresses[HYBRID_CS], arid=HYBRID_CS)
    assert data == written[HYBRID_CS], f"CS{HYBRID_CS}: XIP read after hybrid sleep lost the written line"
    bench.check("after the wake")
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def line_kept_in_hybrid_sleep(dut):
    """With every CS in hybrid sleep the lines stay valid and hit after the wake with the kept data."""
    bench = PwrBench(dut, seed=72)
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID)

    # one CS per channel, so the demanded lines and their prefetches fit the eight lines
    addresses = {cs: REGIONS[cs] + 0x2000 for cs in (0, 2)}
    written = await fill_lines(bench, addresses)
    await sleep_cycle(bench, {cs: "hs" for cs in REGIONS})

    marks = marks_of(bench)
    for cs, address in addresses.items():
        data = await fetch_line(bench, cs, address, arid=cs)
        assert data == written[cs], f"CS{cs}: XIP read after hybrid sleep returned {data.hex()}"
        assert not reads_cover(bursts_since(bench, cs, marks), cs, address), \
            f"CS{cs}: the line of {address:#x} did not stay valid through hybrid sleep"
    await bench.finish()
