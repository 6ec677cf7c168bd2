"""Reset synchronizer tests: asynchronous assertion, release on the second clock edge."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLK_NS = 4


async def release_edges(dut, limit=8):
    """Release rst_n between two edges and count rising edges until rst_n_sync is high."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    assert int(dut.rst_n_sync.value) == 0, "released without a clock edge"
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        if int(dut.rst_n_sync.value) == 1:
            return edge
    return None


@cocotb.test(timeout_time=10, timeout_unit="us")
async def assert_async_release_second_edge(dut):
    """rst_n_sync falls with rst_n between edges and rises on the second edge after release."""
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rst_n_sync.value) == 0, "not in reset before the first clock edge"
    Clock(dut.clk, CLK_NS, unit="ns").start()
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.rst_n_sync.value) == 0, "reset released while rst_n is low"

    assert await release_edges(dut) == 2, "release not on the second clock edge"
    for _ in range(4):
        await RisingEdge(dut.clk)
        assert int(dut.rst_n_sync.value) == 1, "reset asserted without rst_n"

    # assert between two edges, hold for a few more edges, release again
    for low_edges in (0, 1, 5):
        await FallingEdge(dut.clk)
        await Timer(CLK_NS // 4, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        assert int(dut.rst_n_sync.value) == 0, "assertion waited for a clock edge"
        for _ in range(low_edges):
            await RisingEdge(dut.clk)
        edge = await release_edges(dut)
        assert edge == 2, f"release on edge {edge} after {low_edges} edges in reset, expected 2"
