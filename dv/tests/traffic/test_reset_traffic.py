import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from bench import REGIONS, UNMAPPED, RandomTraffic, TrafficBench
from model import tlm


# The device model reports a burst that CS# ends early, but a reset cuts the running burst on purpose.
RESET_CUT_MESSAGES = ("rose inside a CK period", "CS# rose after", "register write without its data period")


async def reset_now(bench, cycles=5):
    phys = bench.env.phy
    marks = [len(phy.errors) for phy in phys]
    for phy in phys:
        phy.raise_on_error = False
    await RisingEdge(bench.dut.clk)
    bench.dut.rst_n.value = 0
    bench.env.cs_cfg = {}
    for phy in phys:
        phy.cs_max = [None, None]
    await ClockCycles(bench.dut.clk, cycles)
    for phy, mark in zip(phys, marks):
        cut = [e for e in phy.errors[mark:] if any(text in e for text in RESET_CUT_MESSAGES)]
        for error in cut:
            bench.log.info("burst cut by reset: %s", error)
            phy.errors.remove(error)
        phy.raise_on_error = True


async def bring_up(bench):
    """Firmware after a reset: templates, then the CS configuration, whose commit wakes each device."""
    await bench.env.load_templates()
    for cs, base in REGIONS.items():
        await bench.configure(cs, base=base)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def reset_in_mid_traffic(dut):
    bench = TrafficBench(dut, seed=51)
    await bench.start(watchdog=300_000)
    bench.model.strict_wake = True

    for round_index, run_cycles in enumerate((150, 420, 777)):
        traffic = RandomTraffic(bench, 51 + round_index, window=0x2000)
        task = cocotb.start_soon(traffic.run(400, in_flight=10))
        await ClockCycles(dut.clk, run_cycles)
        task.cancel()
        await reset_now(bench)

        # first cycle after reset: the masters present their requests while rst_n rises
        first = [
            bench.read(0x100, 32, arid=1),
            bench.fetch(UNMAPPED, 64, arid=2),
            bench.write(0x200, bench.data(16), awid=3),
            bench.read(UNMAPPED + 0x40, 8, arid=4),
        ]
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        presented = (int(dut.sys_arvalid.value), int(dut.xip_arvalid.value), int(dut.sys_awvalid.value))
        assert presented == (1, 1, 1), f"round {round_index}: requests not presented in the first cycle after reset {presented}"
        results = await bench.wait(*first)
        expected = [tlm.RESP_SLVERR, tlm.RESP_DECERR, tlm.RESP_SLVERR, tlm.RESP_DECERR]
        for result, resp in zip(results, expected):
            assert int(result.resp) == resp, f"round {round_index}: first access after reset got {result.resp}, expected {tlm.RESP_NAMES[resp]}"
        bench.check(f"round {round_index} after reset")

        # devices keep what reached them; check it back through both ports
        await bring_up(bench)
        events = []
        for cs in REGIONS:
            for block in range(4):
                events.append(bench.read(REGIONS[cs] + 0x800 * block, 0x800, arid=cs))
            events.append(bench.fetch(REGIONS[cs] + 0x100 * round_index, 0x100, arid=cs))
        await bench.wait(*events)
        bench.check(f"round {round_index} data after reset")
    assert len(bench.monitor.reset_cycles) == 3, f"monitor saw {len(bench.monitor.reset_cycles)} resets"
    await bench.finish()
