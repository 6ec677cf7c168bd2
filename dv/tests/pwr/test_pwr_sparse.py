import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ClockCycles, RisingEdge

from env.els_env import test_seed
from pwr_bench import REGIONS, PwrBench

READ_EVERY = 20_000
WINDOW = 200_000
READ_BYTES = 32
LOW_TARGET = 0.95
SENSOR_EVERY = 5_000


def scopes(handle, path="", depth=3):
    """Every instance and generate scope below ``handle`` as (path, handle), ``depth`` levels deep."""
    if depth == 0:
        return
    for child in handle:
        if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            name = f"{path}.{child._name}" if path else child._name
            yield name, child
            yield from scopes(child, name, depth - 1)


def find_enables(dut, unit_word):
    """Signals whose names end in ``gate_en`` in the scopes whose path holds ``unit_word``."""
    found = {}
    for path, scope in scopes(dut):
        if unit_word not in path.lower() or isinstance(scope, HierarchyArrayObject):
            continue
        for handle in scope:
            if not isinstance(handle, (HierarchyObject, HierarchyArrayObject)) and handle._name.endswith("gate_en"):
                found[f"{path}.{handle._name}"] = handle
    return found


def gate_enables(dut):
    """The two channel datapath enables, the XIP line store enable and the predictor pipeline enable."""
    channels = {path: signal for path, signal in find_enables(dut, "chan").items()
                if path.endswith("ch_gate_en") and path.split(".")[-2].startswith("u_chan")}
    assert len(channels) == 2, f"channel gate enables found: {sorted(channels)}"
    enables = dict(sorted(channels.items()))
    for unit_word in ("xip", "pred"):
        found = find_enables(dut, unit_word)
        assert found, f"no clock-gate enable found in the {unit_word} unit"
        enables.update(sorted(found.items()))
    return enables


async def count_high(dut, enables, cycles, counts):
    signals = list(enables.items())
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        for name, signal in signals:
            if str(signal.value) != "0":
                counts[name] += 1


async def sensor(dut, code):
    """A sensor that reports every few thousand cycles, in place of the harness sensor."""
    while True:
        await ClockCycles(dut.clk, SENSOR_EVERY - 1)
        dut.temp_code.value = code
        dut.temp_valid.value = 1
        await RisingEdge(dut.clk)
        dut.temp_valid.value = 0


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def sparse_reads(dut):
    """One 32-byte read every 20,000 cycles for 200,000 cycles, tracker and predictor at their defaults."""
    bench = PwrBench(dut, seed=test_seed())
    await bench.start(watchdog=3_000_000, monitor=False, watch=False)
    env = bench.env
    enables = gate_enables(dut)
    env.stop_sensor()
    cocotb.start_soon(sensor(dut, env.temp_code))

    expected = {}
    for index, cs in enumerate(REGIONS):
        address = REGIONS[cs] + 0x100 * (index + 1)
        expected[address] = bench.data(READ_BYTES)
        await bench.wait(bench.write(address, expected[address], awid=cs))
    probes = [await env.read_reg("TRK_PROBES", cs) for cs in REGIONS]
    await ClockCycles(dut.clk, 2000)

    counts = {name: 0 for name in enables}
    counter = cocotb.start_soon(count_high(dut, enables, WINDOW, counts))
    addresses = list(expected)
    reads = []
    for index in range(WINDOW // READ_EVERY):
        address = addresses[index % len(addresses)]
        reads.append((address, bench.read(address, READ_BYTES, arid=index % 8)))
        await ClockCycles(dut.clk, READ_EVERY)
    await counter
    for index, (address, event) in enumerate(reads):
        [result] = await bench.wait(event)
        assert result.data == expected[address], f"read {index} at {address:#x}: {result.data.hex()}"
    probes = [await env.read_reg("TRK_PROBES", cs) - before for cs, before in zip(REGIONS, probes)]

    for name, high in counts.items():
        bench.log.info("pwr_sparse: %s high %d of %d cycles, low %.2f%%", name, high, WINDOW, 100.0 * (1 - high / WINDOW))
    bench.log.info("pwr_sparse: tracker probes per CS over the run %s", probes)
    for name, high in counts.items():
        assert 1 - high / WINDOW >= LOW_TARGET, f"{name} low only {100.0 * (1 - high / WINDOW):.2f}% of the time"
    env.check_models()
