"""Predictor unit tests: table access, pipeline results against the integer model, request merging, enable and clock gate."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import pred_model as pm

CLK_NS = 3
LATENCY = 9  # taken request to broadcast
WORD_CTRL = 0
WORD_OUT = 1
NUM_CH = 2


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.expected = []  # accepted requests in pipeline order: (cycle, src, ch, tag, code)
        self.results = 0
        self.last_valid_cycle = None
        self.last_sensor = None
        self.prev_code = None
        self.gate_log = []
        self.arbiter = pm.Arbiter(NUM_CH)
        self.sensor_taken = 0
        self.most_waits = [0] * NUM_CH  # cycles without a sensor code that a channel request waited

    async def start(self, hold=16):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.dft_cg_enable.value = 0
        dut.cfg_gate_hold.value = hold
        dut.temp_code.value = 0
        dut.temp_valid.value = 0
        dut.rg_pd_en.value = 0
        dut.rg_pd_we.value = 0
        dut.rg_pd_re.value = 0
        dut.rg_pd_addr.value = 0
        dut.rg_pd_wdata.value = 0
        dut.dt_pd_req.value = 0
        dut.dt_pd_tag.value = 0
        dut.dt_pd_code.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def write(self, word, value):
        dut = self.dut
        dut.rg_pd_we.value = 1
        dut.rg_pd_addr.value = word
        dut.rg_pd_wdata.value = value
        await FallingEdge(dut.clk)
        dut.rg_pd_we.value = 0
        await FallingEdge(dut.clk)

    async def read(self, word):
        dut = self.dut
        dut.rg_pd_re.value = 1
        dut.rg_pd_addr.value = word
        await FallingEdge(dut.clk)
        dut.rg_pd_re.value = 0
        await FallingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.pd_rdata.value)
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pd_rdata.value) == value, f"read data of word {word:#x} not held"
        await FallingEdge(dut.clk)
        return value

    async def load(self, tables):
        for word, value in tables.words():
            await self.write(word, value)

    async def enable(self, on):
        dut = self.dut
        dut.rg_pd_en.value = int(on)
        reloads = 0
        for _ in range(3):
            await ReadOnly()
            reloads += int(dut.pd_reload.value)
            await FallingEdge(dut.clk)
        assert reloads == (1 if on else 0), f"pd_reload pulsed {reloads} times"

    def check_result(self, tables):
        dut = self.dut
        self.gate_log.append((self.cycle, int(dut.pd_gate_en.value)))
        if not int(dut.pd_valid.value):
            return
        assert self.expected, f"cycle {self.cycle}: result with no request"
        cycle, src, ch, tag, code = self.expected.pop(0)
        got = (int(dut.pd_src.value), int(dut.pd_code.value))
        assert got == (src, code), f"cycle {self.cycle}: got src/code {got}, want {(src, code)}"
        if src:
            got = (int(dut.pd_ch.value), int(dut.pd_tag.value))
            assert got == (ch, tag), f"cycle {self.cycle}: got ch/tag {got}, want {(ch, tag)}"
        else:
            self.last_sensor = (code, tables.predict(code))
        want = tables.predict(code)
        got = pm.signed(int(dut.pd_value.value), pm.PRED_W)
        assert got == want, f"cycle {self.cycle}: code {code} value {got}, want {want}"
        assert self.cycle - cycle == LATENCY, f"latency {self.cycle - cycle}"
        self.results += 1
        self.last_valid_cycle = self.cycle

    async def traffic(self, tables, cycles, sensor_rate, req_rate, codes=None, disable_at=None, gap=0):
        """Drive the sensor and both channels; check every grant and broadcast against the models.
        A swept code is given every gap + 1 cycles."""
        dut, rng = self.dut, self.rng
        req = [None] * NUM_CH  # (tag, code) held until taken
        sweep = list(codes) if codes else []
        en_prev = int(dut.rg_pd_en.value)  # the enable as the pipeline sees it, one cycle late
        waits = [0] * NUM_CH
        for step in range(cycles):
            if disable_at is not None and step == disable_at:
                dut.rg_pd_en.value = 0
            if sweep:
                sensor = step % (gap + 1) == 0
                code = sweep.pop(0) if sensor else 0
            else:
                sensor = rng.random() < sensor_rate
                code = rng.randrange(1024)
            dut.temp_valid.value = int(sensor)
            dut.temp_code.value = code
            for ch in range(NUM_CH):
                if req[ch] is None and rng.random() < req_rate:
                    req[ch] = (rng.randrange(2), rng.randrange(1024))
            dut.dt_pd_req.value = sum(1 << ch for ch in range(NUM_CH) if req[ch])
            dut.dt_pd_tag.value = sum((req[ch][0] if req[ch] else 0) << ch for ch in range(NUM_CH))
            dut.dt_pd_code.value = sum((req[ch][1] if req[ch] else 0) << (10 * ch) for ch in range(NUM_CH))
            await ReadOnly()
            self.cycle += 1
            ready = int(dut.pd_req_ready.value)
            if self.prev_code is not None:
                assert int(dut.pd_last_code.value) == self.prev_code, "pd_last_code"
                assert int(dut.pd_last_valid.value) == 1
            taken_code, taken_ch, want_ready = self.arbiter.cycle(
                bool(en_prev), code if sensor else None, [r is not None for r in req])
            asking = sum(1 << ch for ch in range(NUM_CH) if req[ch])
            assert ready & asking == want_ready & asking, f"cycle {self.cycle}: ready {ready:#b}, model {want_ready:#b}"
            if not en_prev:
                assert ready == 0, "channel ready while disabled"
            if taken_code is not None:
                self.expected.append((self.cycle, 0, 0, 0, taken_code))
                self.sensor_taken += 1
            for ch in range(NUM_CH):
                if ch == taken_ch:
                    self.expected.append((self.cycle, 1, ch, req[ch][0], req[ch][1]))
                    req[ch] = None
                    waits[ch] = 0
                elif req[ch] and en_prev and not sensor:
                    waits[ch] += 1
                    self.most_waits[ch] = max(self.most_waits[ch], waits[ch])
            if disable_at is not None and step == disable_at:
                # Everything taken in the last eight cycles is dropped
                self.expected = [e for e in self.expected if e[0] <= self.cycle - (LATENCY - 1)]
            self.check_result(tables)
            if sensor:
                self.prev_code = code
            en_prev = int(dut.rg_pd_en.value)
            await FallingEdge(self.dut.clk)
        dut.temp_valid.value = 0
        dut.dt_pd_req.value = 0
        for _ in range(LATENCY + 2):
            await ReadOnly()
            self.cycle += 1
            self.check_result(tables)
            en_prev = int(dut.rg_pd_en.value)
            await FallingEdge(dut.clk)
        return waits


async def setup(dut, seed, hold=16):
    rng = random.Random(seed)
    bench = Bench(dut, rng)
    await bench.start(hold)
    return bench, rng


@cocotb.test()
async def table_access(dut):
    """Every table register reads back what was written, reserved bits as zero."""
    bench, rng = await setup(dut, 11)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    for word, value in tables.words():
        got = await bench.read(word)
        assert got == value, f"word {word:#x}: read {got:#x}, wrote {value:#x}"
    # Bits outside the fields are dropped
    await bench.write(0x80, 0xFFFF_FFFF)
    assert await bench.read(0x80) == 0x3F1F
    await bench.write(0x100, 0xFFFF_FFFF)
    assert await bench.read(0x100) == 0x7
    await bench.write(0x203, 0xFFFF_FFFF)
    assert await bench.read(0x203) == 0xF
    await bench.write(0x202, 0xFFFF_FFFF)
    assert await bench.read(0x202) == 0x3FFFF
    assert await bench.read(WORD_OUT) == 0, "PRED_OUT valid before any prediction"


@cocotb.test()
async def all_codes_random_tables(dut):
    """All 1,024 codes every other cycle, with both channels competing."""
    bench, rng = await setup(dut, 12)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    await bench.enable(True)
    await bench.traffic(tables, 2048 + 40, 0.0, 0.5, codes=range(1024), gap=1)
    assert bench.sensor_taken == 1024
    assert bench.results >= 1024
    assert not bench.expected, f"{len(bench.expected)} requests never answered"


@cocotb.test()
async def all_codes_segmented(dut):
    """A real recursive segmentation and its cascade, all codes, then PRED_OUT."""
    bench, rng = await setup(dut, 13)
    tables, segments = pm.segmented_tables(rng)
    dut._log.info("%d segments", len(segments))
    await bench.load(tables)
    await bench.enable(True)
    await bench.traffic(tables, 1024, 0.0, 0.0, codes=rng.sample(range(1024), 1024))
    assert bench.results == 1024 and not bench.expected
    await bench.enable(False)
    code, value = bench.last_sensor
    want = 1 << 31 | code << 16 | (value & 0xFFFF)
    got = await bench.read(WORD_OUT)
    assert got == want, f"PRED_OUT {got:#x}, want {want:#x}"
    assert await bench.read(WORD_CTRL) == 0


@cocotb.test()
async def merged_requests(dut):
    """Sensor and both channels at random rates: one request a cycle, nothing lost, fair turns."""
    bench, rng = await setup(dut, 14)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    await bench.enable(True)
    for sensor_rate, req_rate in ((0.3, 0.3), (0.1, 0.9), (0.6, 0.8), (0.0, 1.0)):
        start = bench.results
        await bench.traffic(tables, 600, sensor_rate, req_rate)
        assert not bench.expected, "requests never answered"
        assert bench.results > start
    assert max(bench.most_waits) <= 1, f"longest channel wait {bench.most_waits}"


@cocotb.test()
async def disable_in_flight(dut):
    """A disable drops every request in the pipeline, and a new enable reloads cleanly."""
    bench, rng = await setup(dut, 15)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    for _ in range(3):
        await bench.enable(True)
        bench.expected = []
        await bench.traffic(tables, 60, 0.5, 0.5, disable_at=40)
        assert not bench.expected
        # Nothing comes out later
        for _ in range(20):
            await ReadOnly()
            assert int(dut.pd_valid.value) == 0, "result after disable"
            assert int(dut.pd_req_ready.value) == 0, "ready while disabled"
            await FallingEdge(dut.clk)


@cocotb.test()
async def clock_gate_hold(dut):
    """The pipeline clock enable falls exactly the hold time after the last edge it was needed for."""
    bench, rng = await setup(dut, 16, 0)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    await bench.enable(True)
    for hold in (0, 3, 16, 1):
        dut.cfg_gate_hold.value = hold
        for _ in range(3):
            bench.last_valid_cycle = None
            bench.gate_log = []
            await bench.traffic(tables, rng.randrange(1, 30), 0.5, 0.2)
            last = bench.last_valid_cycle
            for _ in range(hold + 6):
                await ReadOnly()
                bench.cycle += 1
                bench.check_result(tables)
                await FallingEdge(dut.clk)
            history = [(c, en) for c, en in bench.gate_log if last is not None and c >= last]
            if last is None:
                continue
            # The result register took its value at the end of the cycle
            # before the result, which is the last edge needed.
            fall = min(c for c, en in history if not en)
            assert fall == last + hold, f"hold {hold}: gate fell {fall - last} cycles after the result"
            assert all(not en for c, en in history if c >= fall), f"hold {hold}: gate rose while idle"
    # A table access needs the clock as well
    await bench.enable(False)
    dut.cfg_gate_hold.value = 2
    for _ in range(8):
        await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pd_gate_en.value) == 0
    await FallingEdge(dut.clk)
    await bench.write(0x200, 5)
    assert await bench.read(0x200) == 5


@cocotb.test()
async def sensor_first(dut):
    """Sensor codes every cycle against two busy channels: every code is taken in its own cycle with the
    same latency, the channels wait for the run to end, and then alternate."""
    bench, rng = await setup(dut, 17)
    tables = pm.random_tables(rng)
    await bench.load(tables)
    await bench.enable(True)
    codes = [rng.randrange(1024) for _ in range(400)]
    await bench.traffic(tables, 400, 0.0, 1.0, codes=codes)
    assert not bench.expected
    assert (bench.sensor_taken, bench.results) == (400, 400)
    assert bench.last_sensor[0] == codes[-1], "the last sensor code was not evaluated"

    # Codes with gaps: the channels take every free cycle in turn
    for _ in range(20):
        gap = rng.randrange(2, 6)
        start = bench.results
        waits = await bench.traffic(tables, gap * 8, 0.0, 1.0, codes=[rng.randrange(1024) for _ in range(8)],
                                    gap=gap - 1)
        assert bench.results - start == gap * 8, "a free cycle went unused"
        assert max(waits) <= 1
    assert not bench.expected
