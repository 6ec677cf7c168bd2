import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from pred import pred_table as pt

CLK_NS = 3
SAMPLE_PS = CLK_NS * 500 - 100  # after the falling edge, 100 ps before the next rising edge
NUM_CH = 2
TEMP_W = 10
LATENCY_MAX = 16  # sensor reading to prediction applied by the trackers, so the predictor alone must be faster
CHECK_CODES = np.arange(pt.CODES)


def word(address):
    """Word index of a predictor register on the table port."""
    return (address - pt.PRED_BASE) >> 2


# TEST CURVES: offset in taps of the code x, and the acceptable error
CURVES = {
    "all_segments": (
        lambda x: (1.1 * np.sin(x / 120.0) + 0.005 * np.sin(x / 10.0) + x / 256
                   + 0.75 * (x >= 77) - 0.6 * (x >= 515) + 0.9 * (x >= 842)),
        0.0007,
    ),
    "one_segment": (lambda x: -4 + x / 64 + 2e-6 * x * x + 1e-9 * (x - 512) ** 3, 0.08),
    "narrow_and_wide": (lambda x: 0.5 + x / 128 + 1e-6 * (x - 600) ** 2 + 1.5 * (x >= 301), 0.02),
}


def make_table(name):
    function, error = CURVES[name]
    return pt.PredTable.from_function(function, error)


class PredBench:
    """Cycle-stepped driver and monitor of els_pred.

    Inputs are driven at the falling edge and every port is sampled just before
    the next rising edge, so a handshake is seen exactly as the design samples it.
    """

    def __init__(self, dut, seed, gate_hold=16):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gate_hold = gate_hold
        self.cycle = 0
        self.table = None
        self.enabled = 0
        self.enables = 0
        self.reloads = 0
        self.sensor = deque()  # code per cycle, None for a cycle without a reading
        self.request_queue = [deque(), deque()]  # (tag, code) per channel
        self.request = [None, None]  # (tag, code) held on the port
        self.accepted = {"sensor": deque(), 0: deque(), 1: deque()}  # (code, tag, cycle)
        self.outputs = []  # (cycle, src, ch, tag, code, value, latency)
        self.latency_max = 0
        self.sensor_latencies = set()
        self.last_code = None
        self.errors = []
        self.accepts_per_channel = [0, 0]
        self.table_op = None  # ("w", word, value) or ("r", word)
        self.read_due = []  # (cycle, word, callback)
        self.reset_low = False

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error("cycle %d: %s", self.cycle, text)

    def check(self, context):
        assert not self.errors, f"{context}: {len(self.errors)} errors, first: {self.errors[0]}"

    # START AND RESET
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self._idle_inputs()
        Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False)
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_low = False

    def _idle_inputs(self):
        dut = self.dut
        dut.dft_cg_enable.value = 0
        dut.temp_code.value = 0
        dut.temp_valid.value = 0
        dut.rg_pd_en.value = self.enabled
        dut.rg_pd_we.value = 0
        dut.rg_pd_re.value = 0
        dut.rg_pd_addr.value = 0
        dut.rg_pd_wdata.value = 0
        dut.dt_pd_req.value = 0
        dut.dt_pd_tag.value = 0
        dut.dt_pd_code.value = 0
        dut.cfg_gate_hold.value = self.gate_hold

    def forget(self):
        """Drop everything in flight, as a reset does."""
        self.sensor.clear()
        for queue in self.request_queue:
            queue.clear()
        self.request = [None, None]
        for queue in self.accepted.values():
            queue.clear()
        self.read_due = []
        self.table_op = None
        self.last_code = None
        self.enabled = 0
        self.enables = self.reloads = 0

    # ONE CYCLE
    async def step(self, reset=None):
        """One cycle; ``reset`` "assert" pulls rst_n low mid-cycle after driving, "release" raises it at the falling edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if reset == "release":
            dut.rst_n.value = 1
            self.reset_low = False

        # DRIVE
        code = self.sensor.popleft() if self.sensor else None
        dut.temp_valid.value = int(code is not None)
        dut.temp_code.value = code if code is not None else self.rng.randrange(pt.CODES)
        dut.rg_pd_en.value = self.enabled
        req = tags = codes = 0
        for ch in range(NUM_CH):
            if self.request[ch] is None and self.request_queue[ch]:
                self.request[ch] = self.request_queue[ch].popleft()
            if self.request[ch] is not None:
                tag, request_code = self.request[ch]
                req |= 1 << ch
                tags |= tag << ch
                codes |= request_code << (TEMP_W * ch)
        dut.dt_pd_req.value = req
        dut.dt_pd_tag.value = tags
        dut.dt_pd_code.value = codes
        op = self.table_op
        self.table_op = None
        dut.rg_pd_we.value = int(op is not None and op[0] == "w")
        dut.rg_pd_re.value = int(op is not None and op[0] == "r")
        if op is not None:
            dut.rg_pd_addr.value = op[1]
            dut.rg_pd_wdata.value = op[2] if op[0] == "w" else self.rng.getrandbits(32)

        # SAMPLE
        if reset == "assert":
            await Timer(700, unit="ps")
            dut.rst_n.value = 0
            self.reset_low = True
            self.forget()
        await Timer(SAMPLE_PS, unit="ps")
        if self.reset_low:
            return
        if code is not None:
            self.last_code = code
            if self.enabled:
                self.accepted["sensor"].append((code, None, self.cycle))
        ready = int(dut.pd_req_ready.value)
        taken = req & ready
        if taken == 3:
            self.error("both channel requests accepted in one cycle")
        for ch in range(NUM_CH):
            if taken >> ch & 1:
                tag, request_code = self.request[ch]
                self.accepted[ch].append((request_code, tag, self.cycle))
                self.accepts_per_channel[ch] += 1
                self.request[ch] = None
        if op is not None and op[0] == "r":
            self.read_due.append((self.cycle + 2, op[1], op[2]))
        for due in [entry for entry in self.read_due if entry[0] <= self.cycle]:
            self.read_due.remove(due)
            due[2](int(dut.pd_rdata.value))
        if int(dut.pd_reload.value):
            self.reloads += 1
        if int(dut.pd_valid.value):
            self._output()

    def _output(self):
        dut = self.dut
        src = int(dut.pd_src.value)
        ch = int(dut.pd_ch.value)
        tag = int(dut.pd_tag.value)
        code = int(dut.pd_code.value)
        value = pt.from_field(int(dut.pd_value.value), pt.OUT_W)
        queue = self.accepted[ch] if src else self.accepted["sensor"]
        if not queue:
            self.error(f"prediction (src {src}, ch {ch}, tag {tag}, code {code}) with nothing accepted")
            return
        want_code, want_tag, since = queue.popleft()
        if code != want_code or (src and tag != want_tag):
            source = f"channel {ch} request" if src else "sensor reading"
            self.error(f"{source}: prediction for code {code} tag {tag}, expected code {want_code} tag {want_tag}")
        latency = self.cycle - since
        self.latency_max = max(self.latency_max, latency)
        if not src:
            self.sensor_latencies.add(latency)
        if latency > LATENCY_MAX:
            self.error(f"prediction for code {code} came {latency} cycles after its request")
        self.outputs.append((self.cycle, src, ch, tag, code, value, latency))

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    def in_flight(self):
        return (any(self.accepted.values()) or any(r is not None for r in self.request)
                or any(self.request_queue) or self.sensor)

    async def drain(self, limit=200):
        for _ in range(limit):
            if not self.in_flight():
                await self.steps(2)
                return
            await self.step()
        self.error(f"predictions still owed after {limit} cycles")

    # TABLE PORT
    async def write(self, address, value):
        self.table_op = ("w", word(address), value)
        await self.step()

    async def read(self, address):
        result = []
        self.table_op = ("r", word(address), result.append)
        await self.step()
        while not result:
            await self.step()
        return result[0]

    async def load(self, table):
        for address, value in table.register_writes():
            await self.write(address, value)
        self.table = table

    async def verify_tables(self, table, context):
        mismatches = []
        for address, value in table.register_writes():
            seen = await self.read(address)
            if seen != value:
                mismatches.append(f"{address:#06x}: read {seen:#x}, wrote {value:#x}")
        assert not mismatches, f"{context}: {len(mismatches)} table words read back wrong, first {mismatches[0]}"

    async def set_enable(self, value):
        if value and not self.enabled:
            self.enables += 1
        self.enabled = value
        await self.steps(3)

    # SENSOR SWEEP
    async def sweep(self, codes):
        """Present one reading per cycle and return the predictions in code order."""
        first = len(self.outputs)
        self.sensor.extend(int(c) for c in codes)
        await self.drain(limit=len(codes) + 64)
        seen = [entry for entry in self.outputs[first:] if entry[1] == 0]
        assert [entry[4] for entry in seen] == [int(c) for c in codes], "sensor predictions missing or out of order"
        return np.array([entry[5] for entry in seen], dtype=np.int64)


def acceptance_checks(table, codes, values, log):
    """Check 1 against the float64 reference and check 2 against the generating curve."""
    taps = values * pt.ULP
    reference = table.reference(codes)
    off_reference = np.abs(taps - reference)
    off_curve = np.abs(taps - table.curve(codes))
    bound = table.error + pt.QUANT_ALLOWANCE
    log.info("%s; worst %.3f ULP from the reference, worst %.5f taps from the curve (bound %.5f)",
             table.describe(), off_reference.max() / pt.ULP, off_curve.max(), bound)
    bad = np.flatnonzero(off_reference > pt.ULP)
    assert not bad.size, (f"{bad.size} codes more than 1 ULP from the reference, first code {codes[bad[0]]}: "
                          f"{taps[bad[0]]:.5f} against {reference[bad[0]]:.5f} taps")
    bad = np.flatnonzero(off_curve > bound)
    assert not bad.size, (f"{bad.size} codes off the curve by more than {bound:.5f} taps, first code "
                          f"{codes[bad[0]]}: {taps[bad[0]]:.5f} against {table.curve(codes)[bad[0]]:.5f}")


async def start_bench(dut, salt, gate_hold=16):
    bench = PredBench(dut, seed=cocotb.RANDOM_SEED * 100 + salt, gate_hold=gate_hold)
    await bench.start()
    return bench


# ACCEPTANCE OVER ALL CODES
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pred_curves(dut):
    """Every code of three curves: within 1 ULP of the reference and within the error plus allowance of the curve."""
    bench = await start_bench(dut, 1)
    shapes = {
        "all_segments": lambda t: len(t.segments) == pt.MAX_SEGMENTS,
        "one_segment": lambda t: [s.width for s in t.segments] == [pt.CODES],
        "narrow_and_wide": lambda t: {1, 512} <= {s.width for s in t.segments},
    }
    for name in CURVES:
        table = make_table(name)
        assert shapes[name](table), f"curve {name} does not give the intended segmentation: {table.describe()}"
        await bench.set_enable(0)
        await bench.load(table)
        await bench.verify_tables(table, name)
        await bench.set_enable(1)
        order = CHECK_CODES if name != "all_segments" else bench.rng.sample(range(pt.CODES), pt.CODES)
        order = np.array(order)
        values = await bench.sweep(order)
        acceptance_checks(table, order, values, dut._log)
        bench.check(name)
    dut._log.info("longest sensor-to-prediction latency %d cycles", bench.latency_max)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pred_bit_exact(dut):
    """The outputs follow the specified Horner steps bit for bit, saturation included."""
    bench = await start_bench(dut, 2, gate_hold=0)
    tables = [make_table(name) for name in CURVES]
    tables.append(saturating_table())
    for table in tables:
        await bench.set_enable(0)
        await bench.load(table)
        await bench.set_enable(1)
        values = await bench.sweep(CHECK_CODES)
        want = table.fixed(CHECK_CODES)
        bad = np.flatnonzero(values != want)
        assert not bad.size, (f"{table.describe()}: {bad.size} codes differ from the Horner steps, first code "
                              f"{bad[0]}: {values[bad[0]]} against {want[bad[0]]}")
        bench.check("bit exact")


def saturating_table():
    """Hand-made segments whose C1 stage and output saturate at both ends."""
    table = make_table("one_segment")
    low, high = pt.signed_range(pt.COEF_W)
    table.segments = [
        pt.Segment(0, 9, (0.0, 0.0, 0.0), 0.0, 130000, 100000, high),  # C1 stage and output above range
        pt.Segment(512, 8, (0.0, 0.0, 0.0), 0.0, low, -100000, low),  # both below range
        pt.Segment(768, 8, (0.0, 0.0, 0.0), 0.0, -300, 5000, -20000),
    ]
    table.cell1, table.cell2, table.rails = pt.build_cascade(table.segments)
    return table


# TABLE ACCESS, ENABLE AND RELOAD
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pred_reset_values(dut):
    """After reset no sensor code is known, and the tables keep what was written before the reset."""
    bench = await start_bench(dut, 7)
    rng = bench.rng
    assert int(dut.pd_last_valid.value) == 0 and int(dut.pd_last_code.value) == 0, "a sensor code before any reading"
    addresses = ([pt.CELL1_BASE + 4 * i for i in rng.sample(range(pt.CELL1_NUM), 16)]
                 + [pt.CELL2_BASE + 4 * j for j in rng.sample(range(pt.CELL2_NUM), 16)]
                 + [pt.SEG_BASE + 16 * k + 4 * f for k in rng.sample(range(pt.MAX_SEGMENTS), 8) for f in range(4)])
    written = {}
    for address in addresses:
        if address >= pt.SEG_BASE:
            value = rng.randrange(11) if address % 16 == 12 else rng.getrandbits(pt.COEF_W)
        elif address >= pt.CELL2_BASE:
            value = rng.randrange(8)
        else:
            value = rng.randrange(32) | rng.randrange(64) << pt.CELL1_ARAIL_LSB
        await bench.write(address, value)
        written[address] = value

    # RESET, THEN READ BACK
    await bench.step(reset="assert")
    await bench.steps(3)
    await bench.step(reset="release")
    await bench.steps(3)
    assert int(dut.pd_last_valid.value) == 0 and int(dut.pd_last_code.value) == 0, "a sensor code kept across reset"
    lost = []
    for address, value in written.items():
        seen = await bench.read(address)
        if seen != value:
            lost.append(f"{address:#06x} reads {seen:#x}, written {value:#x}")
    assert not lost, f"{len(lost)} of {len(written)} table words changed across the reset, first {lost[0]}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pred_table_access(dut):
    """Tables read back what was written, and pd_reload pulses once per enable."""
    bench = await start_bench(dut, 3)
    rng = bench.rng

    # RANDOM FIELDS
    written = {}
    for _ in range(300):
        kind = rng.randrange(3)
        if kind == 0:
            address = pt.CELL1_BASE + 4 * rng.randrange(pt.CELL1_NUM)
            value = rng.randrange(32) | rng.randrange(64) << pt.CELL1_ARAIL_LSB
        elif kind == 1:
            address = pt.CELL2_BASE + 4 * rng.randrange(pt.CELL2_NUM)
            value = rng.randrange(8)
        else:
            field = rng.randrange(4)
            address = pt.SEG_BASE + 16 * rng.randrange(pt.MAX_SEGMENTS) + 4 * field
            value = rng.randrange(11) if field == 3 else rng.getrandbits(pt.COEF_W)
        await bench.write(address, value)
        written[address] = value
        if rng.random() < 0.3:
            check = rng.choice(sorted(written))
            assert await bench.read(check) == written[check], f"table word {check:#06x} lost its value"
    for address, value in written.items():
        assert await bench.read(address) == value, f"table word {address:#06x} read back wrong"

    # RELOAD PULSES
    for _ in range(3):
        await bench.set_enable(1)
        await bench.steps(rng.randrange(1, 6))
        await bench.set_enable(0)
        await bench.steps(2)
    assert bench.reloads == bench.enables == 3, f"{bench.reloads} pd_reload pulses for {bench.enables} enables"

    # LAST SENSOR CODE
    for enabled in (0, 1):
        await bench.set_enable(enabled)
        for _ in range(8):
            code = rng.randrange(pt.CODES)
            bench.sensor.append(code)
            await bench.steps(4)
            assert int(dut.pd_last_valid.value) == 1, "pd_last_valid low after a reading"
            assert int(dut.pd_last_code.value) == code, f"pd_last_code {int(dut.pd_last_code.value)}, reading was {code}"
        await bench.drain()
    bench.check("table access")


# ARBITRATION
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pred_arbitration(dut):
    """Sensor readings never wait for requests, one request is accepted per cycle, and everything is answered once."""
    bench = await start_bench(dut, 5, gate_hold=0)
    rng = bench.rng
    table = make_table("all_segments")
    await bench.load(table)
    await bench.set_enable(1)

    # BOTH CHANNELS ALWAYS REQUESTING, NO SENSOR
    for ch in range(NUM_CH):
        bench.request_queue[ch].extend((rng.randrange(2), rng.randrange(pt.CODES)) for _ in range(200))
    await bench.drain(limit=1000)
    share = min(bench.accepts_per_channel) / max(1, sum(bench.accepts_per_channel))
    assert share >= 0.25, f"one channel starves: accepts per channel {bench.accepts_per_channel}"

    # RANDOM MIX WITH READINGS, BURSTS OF READINGS AND IDLE GAPS
    for _ in range(2000):
        roll = rng.random()
        if roll < 0.3:
            bench.sensor.append(rng.randrange(pt.CODES))
        elif roll < 0.33:
            bench.sensor.extend(rng.randrange(pt.CODES) for _ in range(rng.randrange(5, 30)))
        else:
            bench.sensor.append(None)
        for ch in range(NUM_CH):
            if rng.random() < 0.25:
                bench.request_queue[ch].append((rng.randrange(2), rng.randrange(pt.CODES)))
        await bench.step()
    await bench.drain(limit=2000)

    # VALUES
    outputs = bench.outputs
    codes = np.array([entry[4] for entry in outputs])
    values = np.array([entry[5] for entry in outputs])
    assert np.all(np.abs(values * pt.ULP - table.reference(codes)) <= pt.ULP), "a prediction is off its reference"
    sensor = sum(1 for entry in outputs if entry[1] == 0)
    dut._log.info("%d predictions (%d sensor, %d requests per channel %s), longest latency %d cycles",
                  len(outputs), sensor, len(outputs) - sensor, bench.accepts_per_channel, bench.latency_max)
    bench.check("arbitration")

    # A reading that waited behind a request would show a longer latency than the others
    assert len(bench.sensor_latencies) == 1, f"sensor readings took {sorted(bench.sensor_latencies)} cycles"


# RESET
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pred_reset_mid_load(dut):
    """Reset in the middle of a table load keeps the words written before it, and an access in the first cycle
    after it works."""
    bench = await start_bench(dut, 6)
    table = make_table("all_segments")
    writes = table.register_writes()
    cut = bench.rng.randrange(100, len(writes) - 100)
    for address, value in writes[:cut]:
        await bench.write(address, value)
    bench.sensor.append(123)
    bench.table_op = ("w", word(writes[cut][0]), writes[cut][1])

    # RESET MID-CYCLE, WITH A WRITE AND A READING ON THE PORT
    await bench.step(reset="assert")
    await bench.steps(3)
    bench._idle_inputs()
    in_reset = [int(getattr(dut, name).value) for name in ("pd_valid", "pd_reload", "pd_last_valid", "pd_last_code")]
    assert in_reset == [0, 0, 0, 0], f"pd_valid, pd_reload, pd_last_valid, pd_last_code are {in_reset} in reset"

    # FIRST CYCLE AFTER RESET: A WRITE AND A READING
    address, value = writes[cut + 1]
    bench.table_op = ("w", word(address), value)
    bench.sensor.append(456)
    await bench.step(reset="release")
    await bench.steps(3)
    assert int(dut.pd_last_valid.value) == 1 and int(dut.pd_last_code.value) == 456, \
        "the reading in the first cycle after reset was not taken"
    assert await bench.read(address) == value, "the write in the first cycle after reset was lost"
    # The tables are RAM, so words written before the reset keep their values
    changed = []
    final = dict(writes[:cut])
    for earlier in sorted(final)[::7]:
        seen = await bench.read(earlier)
        if earlier != address and seen != final[earlier]:
            changed.append(f"{earlier:#06x} reads {seen:#x}, written {final[earlier]:#x}")

    # A FULL LOAD AFTERWARDS WORKS
    await bench.load(table)
    await bench.set_enable(1)
    values = await bench.sweep(CHECK_CODES)
    acceptance_checks(table, CHECK_CODES, values, dut._log)
    bench.check("reset")
    assert not changed, f"{len(changed)} table words written before the reset changed, first {changed[0]}"


# CLOCK GATE
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pred_clock_gate(dut):
    """The pipeline clock enable is low when idle and falls within the programmed hold after the last prediction."""
    bench = await start_bench(dut, 8)
    table = make_table("one_segment")
    await bench.load(table)
    await bench.set_enable(1)
    for hold in (0, 3, 16, 60):
        dut.cfg_gate_hold.value = bench.gate_hold = hold
        await bench.steps(hold + 40)
        assert int(dut.pd_gate_en.value) == 0, f"hold {hold}: pd_gate_en high while idle"

        codes = [bench.rng.randrange(pt.CODES) for _ in range(5)]
        values = await bench.sweep(codes)
        assert np.array_equal(values, table.fixed(np.array(codes))), f"hold {hold}: wrong predictions after a gated pause"
        last_output = bench.outputs[-1][0]
        while int(dut.pd_gate_en.value) and bench.cycle - last_output <= hold + 8:
            await bench.step()
        gap = bench.cycle - last_output
        assert not int(dut.pd_gate_en.value), f"hold {hold}: pd_gate_en still high {gap} cycles after the last prediction"
        assert gap >= hold, f"hold {hold}: pd_gate_en fell {gap} cycles after the last prediction"
        dut._log.info("hold %d: pd_gate_en fell %d cycles after the last prediction", hold, gap)
    bench.check("clock gate")


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def pred_reading_through_reset(dut):
    """A sensor that holds temp_valid high through reset is read from the first cycle after it."""
    bench = await start_bench(dut, 9)
    await bench.steps(4)
    bench.sensor.append(321)
    await bench.step(reset="assert")
    for _ in range(4):
        bench.sensor.append(321)
        await bench.step()
    bench.sensor.extend([654] * 3)
    await bench.step(reset="release")
    await bench.steps(2)
    assert int(dut.pd_last_valid.value) == 1, "no reading taken after reset"
    assert int(dut.pd_last_code.value) == 654, f"pd_last_code {int(dut.pd_last_code.value)}, the sensor shows 654"
