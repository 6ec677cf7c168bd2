import math
import os
import random
import re

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.checks import Checks
from env.els_env import ElsEnv, WatchdogTimeout, test_seed
from env.mirror import Mirror
from drift.drift_trace import DriftTrace
from pred import pred_table as pt

MB = 1 << 20
WINDOW = 100_000  # cycles of traffic the drift target is measured over
DRIFT_PERIOD = 5_000  # cycles per tap of drift
STROBE_LIMIT = 2  # taps from the eye centre
PROBE_SHARE_MAX = 0.02
SHARE_ONE = 4096  # TRK_ALLOW.SHARE of a whole cycle per cycle
TRAIN_CYCLES = 45_000  # per device, the training budget with some margin for the polling
SENSOR_PERIOD = 500
CODE_START = 512
PRED_ERROR = 1.0 / 32
PERIOD_DEFAULT = rm.TRK_PERIOD_RESET  # one device per channel at clk/2
STARVE = 8192

# Runs start from training. With DRIFT_START=sets they load the model's centre codes as a stored
# set instead, through a ratio switch, for runs where training is not available.
START_BY = os.environ.get("DRIFT_START", "train")
# DRIFT_TRACE=1 polls the tracker through every window, logs each strobe miss split into its parts and
# writes drift_trace.json beside the results. "python3 drift_trace.py FILE" splits the misses again, and
# "python3 drift_trace.py FILE TAPS" every burst farther than TAPS from the eye centre
TRACE = bool(os.environ.get("DRIFT_TRACE"))
EDGES = "jitter"  # eye edges of the drift runs, +DRIFT_EDGES=flat for the flat half-pass zone
SIGNS = ("late", "random")  # drift direction of every eye, +DRIFT_SIGNS=random to draw one per device
GAP_MIN = 20  # shortest gap between new transactions when +DRIFT_GAP sets the mean
# Offer process of the traffic. "gap" waits a uniform gap between offers and drops an offer that finds the
# in-flight limit reached. "cycle" (+DRIFT_OFFER=cycle) offers with probability one over the mean gap in
# every cycle and holds an offer that finds the limit reached until a transaction completes. Offers still
# held when the run ends are withdrawn.
OFFERS = ("gap", "cycle")
PHASES = ("start", "random")  # first drift step one period into the window, +DRIFT_PHASE=random to draw it
SENSORS = ("steps", "flat")  # sensor code of test_drift_clk4, +DRIFT_SENSOR=flat to hold it at its start value

TRK_LIVE_LSB = 16  # TRK_CODES fields above EARLY and LATE
TRK_TRACKED = 24
PWR_STATE_ASLEEP = 2

# TRK_LIMIT, word +0xC of the acquisition block
TRK_LIMIT_OFFSET = 0xC
ACQ_STARVE_MASK = 0xFFF
SLEEP_CAP_LSB = 16
SLEEP_CAP_MASK = 0xF

MEASURE_READS = 32  # flat reads of the window measurement, two zones of 8 codes read twice
ACQ_POLL = 500  # cycles between reads of TRK_EST and TRK_STARVED in a window


def signed(value, width):
    return pt.from_field(value, width)


def run_seed():
    """Seed of the run: +DRIFT_SEED=N when a test target names its own, else the make seed."""
    value = cocotb.plusargs.get("DRIFT_SEED")
    return int(value) if value is not None else test_seed()


def run_edges():
    return cocotb.plusargs.get("DRIFT_EDGES", EDGES)


def run_signs():
    signs = cocotb.plusargs.get("DRIFT_SIGNS", SIGNS[0])
    if signs not in SIGNS:
        raise ValueError(f"DRIFT_SIGNS must be one of {SIGNS}, not {signs}")
    return signs


def run_phase():
    phase = cocotb.plusargs.get("DRIFT_PHASE", PHASES[0])
    if phase not in PHASES:
        raise ValueError(f"DRIFT_PHASE must be one of {PHASES}, not {phase}")
    return phase


def run_sensor():
    sensor = cocotb.plusargs.get("DRIFT_SENSOR", SENSORS[0])
    if sensor not in SENSORS:
        raise ValueError(f"DRIFT_SENSOR must be one of {SENSORS}, not {sensor}")
    return sensor


def run_load():
    """Traffic settings of run_target from +DRIFT_GAP (mean cycles between new transactions),
    +DRIFT_OUTSTANDING (transactions in flight on both ports together) and +DRIFT_OFFER (one of OFFERS),
    the DriftTraffic defaults otherwise."""
    load = {}
    offer = cocotb.plusargs.get("DRIFT_OFFER")
    if offer is not None:
        if offer not in OFFERS:
            raise ValueError(f"DRIFT_OFFER must be one of {OFFERS}, not {offer}")
        load["offer"] = offer
    gap = cocotb.plusargs.get("DRIFT_GAP")
    if gap is not None:
        load["gap"] = (GAP_MIN, 2 * int(gap) - GAP_MIN)
    outstanding = cocotb.plusargs.get("DRIFT_OUTSTANDING")
    if outstanding is not None:
        load["in_flight"] = int(outstanding)
    return load


def limit_address(cs):
    return rm.REG_TRK_ACQ_BASE + cs * rm.REG_TRK_ACQ_STRIDE + TRK_LIMIT_OFFSET


def unpack_deskew(bus):
    return [bus >> (5 * bit) & 0x1F for bit in range(8)]


def loop_settings(devices_per_channel, ck_div, rate_shift, doublings=0):
    """PERIOD and RATE_SHIFT as firmware programs them from the reset RATE_SHIFT: the probe period grows
    with the devices that share a channel and with the CK period, so that probes keep the same share of
    channel time, and RATE_SHIFT rises by one for each doubling of PERIOD."""
    doublings += (devices_per_channel * (1 + ck_div)).bit_length() - 1
    return dict(period=PERIOD_DEFAULT << doublings, rate_shift=rate_shift + doublings)


def eye_curve(code):
    """Eye shift in taps against the sensor code, the same curve the predictor is loaded with."""
    code = np.asarray(code, dtype=np.float64)
    return (code - CODE_START) / 20 + 1.5e-5 * (code - CODE_START) ** 2


class Sensor:
    """Temperature sensor: one reading every ``period`` cycles, and the eyes follow the code it reports."""

    def __init__(self, env, code=CODE_START, period=SENSOR_PERIOD):
        self.env = env
        self.trace = None
        self.code = code
        self.period = period
        self.reported = None
        self.readings = 0
        self._task = None

    def start(self):
        self.env.stop_sensor()
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            code = int(self.code)
            if code != self.reported:
                for phy in self.env.phy:
                    for device in phy.devices:
                        device.eye.set_temperature(code)
                if self.trace is not None:
                    self.trace.note_sensor(self.env.phy[0].cycle, code)
            self.reported = code
            self.readings += 1
            dut.temp_code.value = code
            dut.temp_valid.value = 1
            await FallingEdge(dut.clk)
            dut.temp_valid.value = 0
            await ClockCycles(dut.clk, self.period - 1, rising=False)

    async def reading(self):
        """Wait until the current code has been reported and predicted."""
        target = self.readings + 1
        while self.readings < target:
            await ClockCycles(self.env.dut.clk, 8)
        await ClockCycles(self.env.dut.clk, 32)


class DriftTraffic:
    """Random reads and writes from both ports on every tracked device, checked against the mirror.

    Each CS has a read-write area of blocks, where a block never has a write in flight together
    with any other access, and a read-only area that is never written and serves XIP reads.
    """

    BLOCK = 256
    BLOCKS = 32
    RO_OFFSET = 0x8000
    RO_BYTES = 0x4000

    def __init__(self, bench, css, gap=(20, 200), in_flight=4, xip_share=0.3, write_share=0.35, lengths=None,
                 offer=OFFERS[0]):
        self.bench = bench
        self.env = bench.env
        self.rng = random.Random(f"drift-traffic:{bench.seed}:{css}")
        self.offer_rng = random.Random(f"drift-offers:{bench.seed}:{css}")
        self.css = list(css)
        self.gap = gap  # in "cycle" offers only the mean counts
        self.offer = offer
        self.in_flight_max = in_flight
        self.xip_share = xip_share
        self.write_share = write_share
        self.lengths = lengths or (2, 8, 16, 32, 64, 100, 128, 256)
        self.in_flight = 0
        self.busy = {}  # (cs, block) -> "w" or number of reads in flight
        self.counts = dict(write=0, read=0, xip=0)
        self.dropped = 0  # transactions flushed by a reset
        self.errors = []

        # Offer counts of the last run
        self.offered = 0
        self.started = 0
        self.waiting = 0
        self.waiting_max = 0
        self.withdrawn = 0
        self.issues = []  # cycle of every transaction that reached a port

    def base(self, cs):
        return self.env.cs_cfg[cs].base

    def _length(self, limit):
        return min(self.rng.choice(self.lengths), limit)

    def _free_block(self, for_write):
        for _ in range(8):
            key = (self.rng.choice(self.css), self.rng.randrange(self.BLOCKS))
            state = self.busy.get(key)
            if state is None or (not for_write and state != "w"):
                return key
        return None

    async def _write(self, key):
        cs, block = key
        length = self._length(self.BLOCK)
        address = self.base(cs) + block * self.BLOCK + self.rng.randrange(self.BLOCK - length + 1)
        data = bytes(self.rng.randrange(256) for _ in range(length))
        self.bench.mirror.write(address, data)
        result = await self.env.sys.write(address, data, awid=self.rng.randrange(8))
        if result is None:
            self.dropped += 1
        elif result.resp != AxiResp.OKAY:
            self.errors.append(f"write of {length} bytes at {address:#x} answered {result.resp}")
        self.counts["write"] += 1

    async def _read(self, key, port):
        if key is None:
            cs = self.rng.choice(self.css)
            length = self._length(self.RO_BYTES)
            address = self.base(cs) + self.RO_OFFSET + self.rng.randrange(self.RO_BYTES - length + 1)
            if (address & 0xFFF) + length > 0x1000:
                address = (address & ~0xFFF) + 0x1000 - length
        else:
            cs, block = key
            length = self._length(self.BLOCK)
            address = self.base(cs) + block * self.BLOCK + self.rng.randrange(self.BLOCK - length + 1)
        expected = self.bench.mirror.expect(address, length)
        if port == "xip":
            result = await self.env.xip.read(address, length, arid=self.rng.randrange(16))
        else:
            result = await self.env.sys.read(address, length, arid=self.rng.randrange(8))
        self.counts["xip" if port == "xip" else "read"] += 1
        if result is None:
            self.dropped += 1
        elif result.resp != AxiResp.OKAY:
            self.errors.append(f"{port} read of {length} bytes at {address:#x} answered {result.resp}")
        elif result.data != expected:
            wrong = sum(a != b for a, b in zip(result.data, expected))
            first = next(k for k, (a, b) in enumerate(zip(result.data, expected)) if a != b)
            self.errors.append(f"cycle {self.bench.cycle}: {port} read at {address:#x}: {wrong} of {length} bytes "
                               f"wrong, first at +{first}: {result.data[first]:#04x} against {expected[first]:#04x}")

    async def _run_one(self):
        roll = self.rng.random()
        key = None
        try:
            if roll < self.write_share:
                key = self._free_block(True)
                if key is None:
                    return
                self.busy[key] = "w"
                self.issues.append(self.bench.cycle)
                await self._write(key)
            elif roll < self.write_share + self.xip_share:
                self.issues.append(self.bench.cycle)
                await self._read(None, "xip")
            elif self.rng.random() < 0.5:
                key = self._free_block(False)
                if key is None:
                    return
                self.busy[key] = self.busy.get(key, 0) + 1
                self.issues.append(self.bench.cycle)
                await self._read(key, "sys")
            else:
                self.issues.append(self.bench.cycle)
                await self._read(None, "sys")
        finally:
            self.in_flight -= 1
            if key is not None:
                state = self.busy.pop(key)
                if state != "w" and state > 1:
                    self.busy[key] = state - 1
            self._dispatch()

    def _start(self):
        self.in_flight += 1
        self.started += 1
        cocotb.start_soon(self._run_one())

    def _dispatch(self):
        while self.waiting and self.in_flight < self.in_flight_max:
            self.waiting -= 1
            self._start()

    def _offer_gap(self):
        """Cycles to the next offer when each cycle offers with probability one over the mean gap."""
        chance = 2 / (self.gap[0] + self.gap[1])
        return 1 + int(math.log(1.0 - self.offer_rng.random()) / math.log(1.0 - chance))

    async def run(self, until_cycle):
        clk = self.env.dut.clk
        self.offered = self.started = self.waiting_max = self.withdrawn = 0
        self.issues = []
        if self.offer == "cycle":
            while True:
                await ClockCycles(clk, self._offer_gap())
                if self.bench.cycle >= until_cycle:
                    self.withdrawn, self.waiting = self.waiting, 0
                    break
                self.offered += 1
                self.waiting += 1
                self.waiting_max = max(self.waiting_max, self.waiting)
                self._dispatch()
            return
        while self.bench.cycle < until_cycle:
            self.offered += 1
            if self.in_flight < self.in_flight_max:
                self._start()
            await ClockCycles(clk, self.rng.randint(*self.gap))

    def load(self):
        """Offers, issues and the mean cycles between issues of the last run."""
        issues = self.issues
        mean = (issues[-1] - issues[0]) / (len(issues) - 1) if len(issues) > 1 else float("nan")
        return dict(offered=self.offered, started=self.started, issued=len(issues), mean_gap=mean,
                    waiting_max=self.waiting_max, withdrawn=self.withdrawn)

    async def drain(self, limit=30_000):
        waited = 0
        while self.in_flight:
            if waited > limit:
                raise WatchdogTimeout(f"{self.in_flight} transactions still open {limit} cycles after the traffic stopped")
            await ClockCycles(self.env.dut.clk, 16)
            waited += 16
        # B is posted, so the last writes may still be queued when their responses are in
        await self.env.wait_idle()


class DriftBench:
    """One els_psramc with strict eyes that follow the sensor curve, a sensor, and the tracking set-up."""

    def __init__(self, dut, css, ck_div=0, var_lat=0, flush_on_reset=True, tap_ps=None, rx_delay=None,
                 start_by=START_BY, edges=None):
        self.dut = dut
        self.edges = edges or run_edges()
        self.start_by = start_by
        self.residuals = None  # per-DQ offsets from the centre that a set load leaves, in whole taps
        self.seed = run_seed()
        self.css = list(css)
        self.log = dut._log
        self.rng = random.Random(f"drift:{self.seed}")
        self.env = ElsEnv(dut, seed=self.seed, eye="strict", rx_delay=rx_delay)
        for phy in self.env.phy:
            phy.flush_on_reset = flush_on_reset
            if tap_ps is not None:
                phy.set_tap(tap_ps)
            for device in phy.devices:
                device.eye.temp_curve = eye_curve
                device.eye.set_edges(self.edges)
        self.log.info("seed %d, %s eye edges (jitter %.2f tap rms), tap size %s ps", self.seed, self.edges,
                      self.env.phy[0].devices[0].eye.jitter,
                      " and ".join(f"{phy.devices[0].eye.tap_ps:.1f}" for phy in self.env.phy))
        self.drift_signs = {device.cs: 1 for phy in self.env.phy for device in phy.devices}
        if run_signs() == "random":
            draw = random.Random(f"drift-signs:{self.seed}")
            self.drift_signs = {cs: draw.choice((-1, 1)) for cs in sorted(self.drift_signs)}
            self.log.info("drift signs %s", ", ".join(f"CS{cs} {sign:+d}" for cs, sign in self.drift_signs.items()))
        self.drift_first = {cs: DRIFT_PERIOD for cs in self.drift_signs}  # cycles from the window start to the first step
        if run_phase() == "random":
            draw = random.Random(f"drift-phase:{self.seed}")
            self.drift_first = {cs: draw.randrange(DRIFT_PERIOD) for cs in sorted(self.drift_first)}
        self.fields = dict(ck_div=ck_div, var_lat=var_lat, lat=6, size_lg=8)
        self.sensor = Sensor(self.env)
        self.trace = DriftTrace(self) if TRACE else None
        self.sensor.trace = self.trace
        self.table = pt.PredTable.from_function(eye_curve, PRED_ERROR)
        self.mirror = None
        self.train_cycles = None
        self.rate_shift_reset = None
        self.load_marks = None  # burst count of each channel before the set loads of track()
        self.measured = set()  # (channel, start) of the reads of window measurements, which are not probes
        self.acq_log = {}  # cs -> [(cycle, acquiring, TRK_STARVED)] polled in the last window
        self.watching = False

    @property
    def cycle(self):
        return self.env.phy[0].cycle

    def channels(self):
        return sorted({cs >> 1 for cs in self.css})

    # BRING-UP
    async def start(self, watchdog):
        env = self.env
        await env.start()
        self._share_apb()
        env.start_watchdog(watchdog)
        self.rate_shift_reset = (await env.read_reg("TRK_LOOP", 0)) >> rm.TRK_RATE_SHIFT_LSB & 0x1F
        self.sensor.start()
        for phy in env.phy:
            phy.check_probe_return = True
        await env.load_templates()
        await env.load_pattern()
        for cs in self.css:
            if self.start_by == "sets":
                # Disabled at the other ratio, so that enabling it later switches the ratio and loads a set
                fields = {**self.fields, "ck_div": 1 - self.fields["ck_div"]}
                await env.configure_cs(cs, base=cs * MB, valid=0, enable=0, **fields)
            else:
                await env.configure_cs(cs, base=cs * MB, valid=0, **self.fields)
        self.mirror = Mirror(env)

    def _share_apb(self):
        """Serialize APB accesses. The master hands a read result to whichever reader looks first, so a
        poll running beside a test's own register accesses would take the other's data. A flag polled each
        cycle stands in for a lock, because a task cancelled just as a lock is handed to it would keep it."""
        apb = self.env.apb
        clk = self.dut.clk
        read, write = apb.read, apb.write
        busy = [False]

        async def locked(access, *args, **kwargs):
            while busy[0]:
                await ClockCycles(clk, 1)
            busy[0] = True
            try:
                return await access(*args, **kwargs)
            finally:
                busy[0] = False

        async def locked_read(*args, **kwargs):
            return await locked(read, *args, **kwargs)

        async def locked_write(*args, **kwargs):
            return await locked(write, *args, **kwargs)

        apb.read, apb.write = locked_read, locked_write

    async def read(self, address):
        return await self.env.read_addr(address)

    async def write(self, address, value, error=False):
        await self.env.write_addr(address, value, error=error)

    async def track(self):
        """Bring every CS to trained, tracked codes."""
        if self.start_by == "sets":
            await self.load_sets()
        else:
            await self.train()
        for cs in self.css:
            codes = await self.env.read_reg("TRK_CODES", cs)
            assert codes >> TRK_TRACKED & 1, \
                f"CS{cs}: TRK_CODES {codes:#x} does not show TRACKED after {self.start_by}"
            strobe = await self.env.read_reg("CS_STROBE", cs)
            assert strobe >> rm.STROBE_VALID & 1, f"CS{cs}: STROBE {strobe:#x} is not VALID after {self.start_by}"
            self.env.cs_cfg[cs].valid = 1
            deskew = await self.deskew(cs)
            self.log.info("CS%d: live strobe %d, deskew %s, eye centre %.1f, edges %d and %d", cs, strobe & 0xFF,
                          deskew, self.centre(cs, deskew), codes & 0xFF, codes >> 8 & 0xFF)

    async def estimate(self, cs):
        """Centre estimate minus live strobe in taps, and whether the CS acquires, from TRK_EST."""
        value = await self.env.read_reg("TRK_EST", cs)
        offset = signed(value >> rm.EST_OFFSET_LSB & (1 << rm.EST_OFFSET_W) - 1, rm.EST_OFFSET_W)
        return offset / 256, bool(value >> rm.EST_ACQ & 1)

    async def deskew(self, cs):
        packed = await self.env.read_reg("CS_DESKEW_LO", cs) | (await self.env.read_reg("CS_DESKEW_HI", cs)) << 30
        return [packed >> (5 * bit) & 0x1F for bit in range(8)]

    async def strobe(self, cs):
        return await self.env.read_reg("CS_STROBE", cs) & 0xFF

    def centre(self, cs, deskew):
        """Strobe code of the model's eye centre for these deskew codes."""
        phy = self.env.phy[cs >> 1]
        return self.env.device(cs).eye.centre_strobe(deskew, self.env.cs_cfg[cs].ck_div, phy.cycle)

    async def train(self):
        env = self.env
        await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
        start = self.cycle
        await env.write_reg("TRAIN", 1 << rm.TRAIN_ALL)
        per_channel = max(sum(1 for cs in self.css if cs >> 1 == ch) for ch in self.channels())
        limit = start + TRAIN_CYCLES * per_channel

        # A commit that enabled a CS at clk/4 may have trained it already, so TR_STATUS can show
        # DONE before this training starts. TRAIN.START tells when every queued training has ended.
        mask = sum(1 << cs for cs in self.css) << rm.TRAIN_START_LSB
        while (await env.read_reg("TRAIN")) & mask:
            if self.cycle > limit:
                raise WatchdogTimeout(f"training not finished {self.cycle - start} cycles after TRAIN.ALL")
            await ClockCycles(self.dut.clk, 100)
        for cs in self.css:
            status = await env.read_reg("CS_TR_STATUS", cs)
            assert not status >> rm.TR_FAIL & 1, \
                f"CS{cs}: training failed, reason {rm.REASON_NAMES[status >> rm.TR_REASON_LSB & 7]}"
            assert status >> rm.TR_DONE & 1, f"CS{cs}: TR_STATUS {status:#x} shows no finished training"
        self.train_cycles = self.cycle - start
        self.log.info("TRAIN.ALL finished %d cycles after the write", self.train_cycles)

    def set_words(self, cs, ratio, drift=0):
        """Stored-set words with the model's centre codes at ``ratio`` for the eye as it stands, with the common
        window between the 50% points of the edges as a training measures it, and no references. Returns
        the words, the strobe and the deskew codes."""
        eye = self.env.device(cs).eye
        centres = [eye.centre_code(bit, ratio, self.cycle) for bit in range(8)]
        strobe = round((max(centres) + min(centres)) / 2)
        residuals = self.residuals or [0] * 8
        deskew = [round(16 + strobe - centre + residual) for centre, residual in zip(centres, residuals)]

        codes = [eye.centre_code(bit, ratio, self.cycle, deskew[bit]) for bit in range(8)]
        half = eye.half_width(ratio) + eye.edge_noise / 2
        early, late = max(codes) - half, min(codes) + half
        frac = round(256 * ((early + late) / 2 - strobe))
        words = rm.tset_words(strobe, deskew, max(0, round(early)), min(255, round(late)), self.sensor.code,
                              drift=drift, frac=frac, width=round(256 * (late - early)), ref_ok=0)
        return words, strobe, deskew

    async def write_set(self, cs, ratio, drift=0):
        words, strobe, deskew = self.set_words(cs, ratio, drift)
        for word, value in enumerate(words):
            await self.write(rm.tset_addr(cs, ratio, word), value)
        return strobe, deskew

    def burst_marks(self):
        return [len(phy.bursts) for phy in self.env.phy]

    async def load_sets(self):
        """Stored sets with the model's centre codes, loaded by a commit that switches the CK ratio."""
        env = self.env
        self.load_marks = self.burst_marks()
        for cs in self.css:
            cfg = env.cs_cfg[cs]
            strobe, deskew = await self.write_set(cs, self.fields["ck_div"])
            await env.configure_cs(cs, send=False, base=cfg.base, valid=1, strobe=strobe, deskew=deskew,
                                   **self.fields)

    def measurement(self, cs, mark, ratio, deskew):
        """Check that the first pattern reads of ``cs`` at ``ratio`` since burst ``mark`` of its channel are the
        window measurement of a set load without references: 32 flat reads at the loaded ``deskew``, two
        zones of 8 codes each read twice, all before the first read or write of the CS at that ratio.
        Returns the strobe codes of the reads and the cycle the last one ended."""
        bursts = [b for b in self.env.phy[cs >> 1].bursts[mark:] if b["cs"] == cs and b["ck_div"] == ratio]
        traffic = next((b for b in bursts if b["kind"] in ("read", "write")), None)
        reads = [b for b in bursts if b["kind"] == "pattern"][:MEASURE_READS]
        codes = [b["codes"][0] for b in reads]
        self.log.info("CS%d: %d pattern reads after the load before any other, strobe codes %s", cs, len(reads),
                      codes)
        assert len(reads) == MEASURE_READS, \
            f"CS{cs}: {len(reads)} pattern reads after the load, the window measurement takes {MEASURE_READS}"
        for b in reads:
            assert b["data_periods"] == 4, f"CS{cs}: a read of {b['data_periods']} data periods after the load"
            assert unpack_deskew(b["codes"][1]) == list(deskew), \
                f"CS{cs}: a pattern read after the load at deskew {unpack_deskew(b['codes'][1])}, the loaded " \
                f"codes are {list(deskew)}, so a ladder probe or a verify round came before the measurement"
        half = MEASURE_READS // 2
        for zone in (codes[:half], codes[half:]):
            expected = [zone[0] + k // 2 for k in range(half)]
            assert zone == expected, f"CS{cs}: zone read at {zone}, every code of 8 twice expected"
        if traffic is not None:
            assert traffic["start"] > reads[-1]["end"], \
                f"CS{cs}: a {traffic['kind']} burst at cycle {traffic['start']} before the measurement ended " \
                f"at cycle {reads[-1]['end']}"

        # Measurement time, from the first read's CS# fall to the return of the last read's words
        last = reads[-1]
        span = max(last["end"], last["last_return"] or 0) - reads[0]["start"]
        bound = self.env.cs_cfg[cs].measurement_cycles(ratio)
        self.log.info("CS%d: window measurement at CK_DIV %d took %d cycles from its first read to its last "
                      "word, bound %d", cs, ratio, span, bound)
        assert span <= bound, f"CS{cs}: window measurement at CK_DIV {ratio} took {span} cycles, bound {bound}"
        self.measured.update((cs >> 1, b["start"]) for b in reads)
        return codes, reads[-1]["end"]

    async def check_loaded(self, cs):
        """After a set load without references: a passed measurement, which reports as a verify, both references
        taken, TRACKED, acquiring, and no training."""
        refs = await self.env.read_reg("TRK_REF", cs)
        codes = await self.env.read_reg("TRK_CODES", cs)
        status = await self.env.read_reg("CS_TR_STATUS", cs)
        _, acquiring = await self.estimate(cs)
        self.log.info("CS%d after the load: TRK_REF %#x, TRK_CODES %#x, TR_STATUS %#x%s", cs, refs, codes, status,
                      ", acquiring" if acquiring else "")
        assert refs >> rm.REF_OK_E & 1 and refs >> rm.REF_OK_L & 1, \
            f"CS{cs}: TRK_REF {refs:#x} does not show both references taken after the load"
        assert codes >> TRK_TRACKED & 1, f"CS{cs}: TRK_CODES {codes:#x} does not show TRACKED after the load"
        assert status >> rm.TR_VERIFIED & 1 and not status >> rm.TR_RETRAINED & 1 and not status >> rm.TR_FAIL & 1, \
            f"CS{cs}: TR_STATUS {status:#x} shows no passed measurement after the load"
        assert acquiring, f"CS{cs}: no acquisition after the load"

    def devices_per_channel(self):
        return max(sum(1 for cs in self.css if cs >> 1 == ch) for ch in self.channels())

    async def set_tracking(self, css=None, starve=STARVE, acq_shift=None, pos_shift=None, rate_shift=None,
                           width_shift=None, **fields):
        """TRK_STARVE, TRK_LOOP and TRK_CFG of every CS. Shifts not given keep the values they hold."""
        env = self.env
        for cs in css or self.css:
            held = await env.read_reg("TRK_STARVE", cs)
            acq = held >> rm.TRK_ACQ_SHIFT_LSB & 0xF if acq_shift is None else acq_shift
            await env.write_reg("TRK_STARVE", rm.trk_starve(starve, acq_shift=acq), cs)
            held = await env.read_reg("TRK_LOOP", cs)
            shifts = [held >> rm.TRK_POS_SHIFT_LSB & 0xF if pos_shift is None else pos_shift,
                      held >> rm.TRK_RATE_SHIFT_LSB & 0x1F if rate_shift is None else rate_shift,
                      held >> rm.TRK_WIDTH_SHIFT_LSB & 0xF if width_shift is None else width_shift]
            await env.write_reg("TRK_LOOP", rm.trk_loop(*shifts), cs)
            await env.write_reg("TRK_CFG", rm.trk_cfg(**fields), cs)

    async def set_firmware_tracking(self, doublings=0, **fields):
        """Tracking as firmware sets it for this bench's devices per channel and CK ratio, with the probe
        period doubled ``doublings`` more times."""
        settings = loop_settings(self.devices_per_channel(), self.fields["ck_div"], self.rate_shift_reset, doublings)
        settings.update(fields)
        self.log.info("tracking with PERIOD %d and RATE_SHIFT %d", settings["period"], settings["rate_shift"])
        await self.set_tracking(**settings)

    async def load_predictor(self, table=None, enable=True):
        table = table or self.table
        await self.env.write_reg("PRED_CTRL", 0)
        for address, value in table.register_writes():
            await self.write(address, value)
        if enable:
            await self.env.write_reg("PRED_CTRL", 1 << rm.PRED_EN)

    # MEASUREMENTS
    async def watch_acquisitions(self):
        """Poll TRK_EST.ACQ and TRK_STARVED of every CS into acq_log while ``watching`` holds."""
        self.acq_log = {cs: [] for cs in self.css}
        while self.watching:
            for cs in self.css:
                _, acquiring = await self.estimate(cs)
                starved = await self.env.read_reg("TRK_STARVED", cs)
                self.acq_log[cs].append((self.cycle, acquiring, starved))
            await ClockCycles(self.dut.clk, ACQ_POLL)

    def boundary_probes(self, cs):
        """Probes of ``cs`` that took a burst boundary between the first and last poll of the window, split
        by TRK_EST.ACQ at the polls on either side: acquiring at both, at neither, or at one."""
        split = dict(acquiring=0, tracking=0, unclear=0)
        samples = self.acq_log.get(cs, [])
        for (_, was, before), (_, now, after) in zip(samples, samples[1:]):
            key = "acquiring" if was and now else "tracking" if not was and not now else "unclear"
            split[key] += (after - before) & 0xFFFF_FFFF
        return split

    def acquisitions(self, cs):
        """Spans (first, last) of polls of the window that showed ``cs`` acquiring."""
        spans = []
        for cycle, acquiring, _ in self.acq_log.get(cs, []):
            if acquiring and spans and spans[-1][1] is None:
                continue
            if acquiring:
                spans.append([cycle, None])
            elif spans and spans[-1][1] is None:
                spans[-1][1] = cycle
        return [(first, last) for first, last in spans]

    async def counters(self):
        result = {}
        for cs in self.css:
            result[cs] = dict(probes=await self.env.read_reg("TRK_PROBES", cs),
                              fails=await self.env.read_reg("TRK_FAILS", cs),
                              starved=await self.env.read_reg("TRK_STARVED", cs),
                              codes=await self.env.read_reg("TRK_CODES", cs),
                              offset=await self.env.read_reg("TRK_OFFSET", cs),
                              rate=rm.trk_rate(await self.env.read_reg("TRK_LOOP", cs)))
        return result

    def is_probe(self, ch, burst):
        return burst["kind"] == "pattern" and (ch, burst["start"]) not in self.measured

    async def allowance_share(self, cycles, ratios=None):
        """Largest probe share the allowance lets through in a window of ``cycles`` cycles run at the CK ratios
        ``ratios`` (those configured by default): SHARE / 4096 plus the largest cap in force. Windows shorter
        than the 100,000 cycles of the drift target are held to this."""
        share = 0
        for ch in self.channels():
            share = max(share, await self.env.read_reg("TRK_ALLOW", ch) >> rm.ALLOW_SHARE_LSB & 0xFF)
        cap = 0
        for cs in self.css:
            cfg = self.env.cs_cfg[cs]
            for ck_div in ratios or (cfg.ck_div,):
                period = 2 * (1 + ck_div)
                cap = max(cap, min(cfg.cs_max, (2 * cfg.lat + 10) * period + 1) + 36 - period)
        return share / SHARE_ONE + cap / cycles

    def probe_bursts(self, first, last):
        """Tracker probes per channel, the pattern reads that started in [first, last) less those of window
        measurements."""
        return {ch: [b for b in self.env.phy[ch].bursts if self.is_probe(ch, b) and first <= b["start"] < last]
                for ch in self.channels()}

    def probe_time(self, ch, first, last):
        """Channel time of the tracker probes of a channel that started in [first, last), each counted until
        the next op could start."""
        phy = self.env.phy[ch]
        bursts = phy.bursts
        total = 0
        for index, burst in enumerate(bursts):
            if self.is_probe(ch, burst) and first <= burst["start"] < last:
                following = bursts[index + 1]["start"] if index + 1 < len(bursts) else None
                total += phy.channel_time(burst, following)
        return total

    async def run_window(self, traffic, scenario=None, drift=True, cycles=WINDOW):
        """Traffic for ``cycles`` cycles with the strobe check on; returns the figures of the window."""
        env = self.env
        before = await self.counters()
        start = self.cycle
        for phy in env.phy:
            phy.strobe_limit = STROBE_LIMIT
            phy.strobe_defer = True
            phy.strobe_worst = {}
            phy.strobe_checked = 0
            phy.strobe_distances = {}
            phy.strobe_misses = []
            for device in phy.devices:
                if drift:
                    device.eye.drift_period = DRIFT_PERIOD
                    device.eye.drift_start = start + self.drift_first[device.cs] - DRIFT_PERIOD
                    device.eye.drift_sign = self.drift_signs[device.cs]
        if drift:
            self.log.info("eyes drift one tap every %d cycles from cycle %d, first steps %s", DRIFT_PERIOD, start,
                          ", ".join(f"CS{cs} +{first}" for cs, first in self.drift_first.items()))
        self.watching = True
        watch = cocotb.start_soon(self.watch_acquisitions())
        trace = cocotb.start_soon(self.trace.poll()) if self.trace else None
        task = cocotb.start_soon(scenario(start, start + cycles)) if scenario else None
        await traffic.run(start + cycles)
        end = self.cycle
        if task is not None:
            task.cancel()
        await traffic.drain()
        self.watching = False
        await watch
        if trace is not None:
            await trace
        after = await self.counters()
        counted = self.cycle
        for phy in env.phy:
            phy.strobe_limit = None
            phy.strobe_defer = False

        figures = dict(start=start, end=end, cycles=end - start, probe_share={}, worst={}, counters={}, mean={},
                       checked=sum(phy.strobe_checked for phy in env.phy),
                       misses=[text for phy in env.phy for text in phy.strobe_misses])
        figures["busy"] = {}
        figures["probe_low"] = {}
        for ch, probes in self.probe_bursts(start, end).items():
            figures["probe_share"][ch] = self.probe_time(ch, start, end) / (end - start)
            figures["probe_low"][ch] = sum(b["low_cycles"] for b in probes) / (end - start)
            busy = sum(b["low_cycles"] for b in env.phy[ch].bursts if start <= b["start"] < end)
            figures["busy"][ch] = busy / (end - start)
        bursts = self.probe_bursts(start, counted)
        for cs in self.css:
            figures["worst"][cs] = env.phy[cs >> 1].strobe_worst.get(cs, 0.0)
            distances = env.phy[cs >> 1].strobe_distances.get(cs, [])
            figures["mean"][cs] = sum(distances) / len(distances) if distances else 0.0
            figures["counters"][cs] = {key: after[cs][key] - before[cs][key] for key in ("probes", "fails", "starved")}
            figures["counters"][cs]["pattern_bursts"] = sum(1 for b in bursts[cs >> 1] if b["cs"] == cs)
            figures["counters"][cs]["starved_total"] = after[cs]["starved"]
            figures["counters"][cs]["boundary"] = self.boundary_probes(cs)
        figures["rate"] = {cs: after[cs]["rate"] for cs in self.css}
        self.report(figures, traffic)
        if self.trace is not None:
            self.trace.report(figures)
        return figures

    def report(self, figures, traffic):
        log = self.log
        log.info("window of %d cycles from cycle %d: %d writes, %d system reads, %d XIP reads, %d sensor readings, "
                 "code now %d", figures["cycles"], figures["start"], traffic.counts["write"], traffic.counts["read"],
                 traffic.counts["xip"], self.sensor.readings, self.sensor.code)
        load = traffic.load()
        log.info("DRIFT LOAD: %s offers, %d offered, %d issued, one issued every %.1f cycles on average, %d dropped "
                 "at %d in flight, %d withdrawn at the end of the window, %d without a free block, at most %d offers "
                 "waiting", traffic.offer, load["offered"], load["issued"], load["mean_gap"],
                 load["offered"] - load["started"] - load["withdrawn"], traffic.in_flight_max, load["withdrawn"],
                 load["started"] - load["issued"], load["waiting_max"])
        for ch, share in figures["probe_share"].items():
            log.info("channel %d: probes took %.2f%% of channel time in full (%.2f%% with CS# low), all bursts "
                     "%.1f%% with CS# low", ch, 100 * share, 100 * figures["probe_low"][ch], 100 * figures["busy"][ch])
        log.info("%d read and write bursts measured, %d of them more than %d taps from the eye centre",
                 figures["checked"], len(figures["misses"]), STROBE_LIMIT)
        for text in figures["misses"][:5]:
            log.info("  %s", text)
        into = [int(re.search(r"at cycle (\d+)", text).group(1)) - figures["start"] for text in figures["misses"]]
        if into:
            log.info("the misses fall %d to %d cycles into the window", min(into), max(into))
        for cs in self.css:
            count = figures["counters"][cs]
            log.info("CS%d: worst strobe distance %+.2f taps, mean %+.2f, %d probes (%d pattern bursts), %d failed, "
                     "%d starved, rate %d (%.2f taps per 5,000 cycles)", cs, figures["worst"][cs], figures["mean"][cs],
                     count["probes"], count["pattern_bursts"], count["fails"], count["starved"], figures["rate"][cs],
                     figures["rate"][cs] * DRIFT_PERIOD / (1 << 20))
        for cs in self.css:
            count = figures["counters"][cs]
            spans = [f"{first}-{'end' if last is None else last}" for first, last in self.acquisitions(cs)]
            log.info("CS%d: %d probes took a burst boundary since reset, %d in the window: %d acquiring, %d "
                     "tracking, %d across a change of TRK_EST.ACQ (polled every %d cycles); acquiring at %s",
                     cs, count["starved_total"], count["starved"], count["boundary"]["acquiring"],
                     count["boundary"]["tracking"], count["boundary"]["unclear"], ACQ_POLL,
                     ", ".join(spans) or "none")
        worst = max(figures["worst"], key=lambda cs: abs(figures["worst"][cs]))
        share = max(figures["probe_share"], key=figures["probe_share"].get)
        boundary = ", ".join(
            f"CS{cs} {count['starved_total']} ({count['starved']} in the window, {count['boundary']['acquiring']} "
            f"acquiring)" for cs, count in figures["counters"].items())
        log.info("DRIFT FIGURES: worst %+.2f taps (CS%d), %d of %d bursts past %d taps, probe share %.2f%% "
                 "(channel %d), boundary probes %s, %s edges", figures["worst"][worst], worst, len(figures["misses"]),
                 figures["checked"], STROBE_LIMIT, 100 * figures["probe_share"][share], share, boundary, self.edges)

    def check(self, figures, traffic, share_limit=PROBE_SHARE_MAX, strobe=True):
        """The drift target and the invariants of the window: models clean, no miscompare, the strobe within the
        limit (checked per burst by the PHY model), nothing dropped, every write on its device once and in
        order, TRK_PROBES against the PHY, and the probe share. With ``strobe`` false the strobe distances are
        only reported. Every check runs, and the failed ones are reported together."""
        checks = Checks()
        checks.run("models", self.env.check_models)
        errors = traffic.errors
        checks.expect(not errors, "data", lambda: f"{len(errors)} read or write errors, first: {errors[0]}")
        misses = figures["misses"]
        checks.expect(not strobe or not misses, "strobe", lambda: f"{len(misses)} of {figures['checked']} bursts "
                      f"with the strobe off centre, first: {misses[0]}")
        checks.expect(not traffic.dropped, "dropped", f"{traffic.dropped} transactions dropped")
        checks.run("write log", self.mirror.check_logs, ordered=False)
        for cs in self.css:
            count = figures["counters"][cs]
            checks.expect(count["probes"] > 0, "probes", f"CS{cs}: no probe ran in the window")
            checks.expect(abs(count["probes"] - count["pattern_bursts"]) <= 1, "probes",
                          f"CS{cs}: TRK_PROBES counted {count['probes']}, the PHY saw {count['pattern_bursts']} "
                          f"pattern reads")
        if share_limit is not None:
            for ch, share in figures["probe_share"].items():
                checks.expect(share <= share_limit, "share", f"channel {ch}: probes took {100 * share:.2f}% of "
                              f"channel time, limit {100 * share_limit:.2f}%")
        checks.finish()


# SENSOR SCENARIOS
def random_steps(bench, low=CODE_START - 50, high=CODE_START + 160, every=(3_000, 8_000), size=(4, 12)):
    """The sensor code steps up or down by a few codes at random times."""
    async def scenario(start, end):
        rng = random.Random(f"steps:{bench.seed}")
        while True:
            await ClockCycles(bench.dut.clk, rng.randint(*every))
            step = rng.randint(*size) * rng.choice((-1, 1))
            code = bench.sensor.code + step
            if not low <= code <= high:
                code = bench.sensor.code - step
            bench.sensor.code = code
    return scenario


def ramp_with_steps(bench, taps_per_cycle=1.0 / DRIFT_PERIOD, every=(3_000, 8_000), size=(4, 12)):
    """A temperature ramp that moves the eye one tap every 5,000 cycles, plus random steps of the code."""
    curve = eye_curve(np.arange(pt.CODES))

    async def scenario(start, end):
        rng = random.Random(f"ramp:{bench.seed}")
        base = float(eye_curve(bench.sensor.code))
        offset = 0
        next_step = start + rng.randint(*every)
        while True:
            await ClockCycles(bench.dut.clk, 50)
            cycle = bench.cycle
            if cycle >= next_step:
                step = rng.randint(*size) * rng.choice((-1, 1))
                offset = offset + step if abs(offset + step) <= 40 else offset - step
                next_step = cycle + rng.randint(*every)
            target = base + (cycle - start) * taps_per_cycle
            ramp_code = int(np.argmin(np.abs(curve - target)))
            bench.sensor.code = int(np.clip(ramp_code + offset, 0, pt.CODES - 1))
    return scenario


def with_steps(bench, extra, steps=random_steps):
    """The sensor steps of ``steps`` together with the coroutine ``extra(start, end)``."""
    async def scenario(start, end):
        task = cocotb.start_soon(steps(bench)(start, end))
        try:
            await extra(start, end)
            await ClockCycles(bench.dut.clk, max(1, end - bench.cycle + 1))
        finally:
            task.cancel()
    return scenario


async def run_target(dut, css, scenario, drift=True, share_limit=PROBE_SHARE_MAX, cycles=WINDOW, tracking=None,
                     prepare=None, after_track=None, **fields):
    """Tracking as firmware sets it, training, the predictor, then the drift window with its checks.

    ``prepare(bench)`` runs before reset and ``after_track(bench)`` once the codes are tracked.
    Returns the bench and the figures of the window.
    """
    bench = DriftBench(dut, css, **fields)
    if prepare is not None:
        prepare(bench)
    await bench.start(watchdog=TRAIN_CYCLES * bench.devices_per_channel() + cycles + 60_000)
    await bench.set_firmware_tracking(**(tracking or {}))
    await bench.track()
    if after_track is not None:
        await after_track(bench)
    await bench.load_predictor()
    traffic = DriftTraffic(bench, css, **run_load())
    figures = await bench.run_window(traffic, scenario(bench), drift=drift, cycles=cycles)
    bench.check(figures, traffic, share_limit)
    return bench, figures


# DEEP POWER-DOWN
HANDSHAKE_LIMIT = 20_000
VERIFY_READS_MAX = 9


async def wait_ack(bench, level, step=4):
    start = bench.cycle
    while int(bench.dut.pwr_ack.value) != level:
        assert bench.cycle - start < HANDSHAKE_LIMIT, f"pwr_ack not {level} {HANDSHAKE_LIMIT} cycles after pwr_req"
        await ClockCycles(bench.dut.clk, step)
    return bench.cycle - start


async def deep_sleep(bench, cycles, step=0):
    """Every device in deep power-down for ``cycles`` cycles from pwr_ack, the sensor code stepped by ``step``
    half way through, then the wake. Returns the verify reads per CS, counted from the release of pwr_req
    to the fall of pwr_ack."""
    env = bench.env
    await env.write_reg("PWR_CTRL", 16 << rm.PWR_HOLD_LSB)
    bench.dut.pwr_req.value = 1
    await wait_ack(bench, 1)
    status = await env.read_reg("PWR_STATUS")
    for cs in bench.css:
        assert status >> (2 * cs) & 3 == PWR_STATE_ASLEEP, f"CS{cs}: PWR_STATUS {status:#x} does not show it asleep"
        assert env.device(cs).state == "dpd", f"CS{cs}: device is {env.device(cs).state}"
        bench.mirror.lose(cs)
    asleep = bench.cycle
    await ClockCycles(bench.dut.clk, cycles // 2)
    bench.sensor.code += step
    await ClockCycles(bench.dut.clk, cycles - cycles // 2)
    eye_moved = {cs: env.device(cs).eye.offset(bench.cycle) - env.device(cs).eye.offset(asleep) for cs in bench.css}

    first = {ch: len(env.phy[ch].bursts) for ch in bench.channels()}
    bench.dut.pwr_req.value = 0
    wake = await wait_ack(bench, 0)
    reads = {cs: sum(1 for b in env.phy[cs >> 1].bursts[first[cs >> 1]:] if b["cs"] == cs and b["kind"] == "pattern")
             for cs in bench.css}
    bench.log.info("asleep %d cycles, eyes moved %s taps, pwr_ack fell %d cycles after the release, "
                   "verify reads %s", cycles, {cs: round(moved, 2) for cs, moved in eye_moved.items()}, wake, reads)
    for cs in bench.css:
        status = await env.read_reg("CS_TR_STATUS", cs)
        assert status >> rm.TR_VERIFIED & 1, f"CS{cs}: TR_STATUS {status:#x} shows no passed verify after the wake"
        assert reads[cs] <= VERIFY_READS_MAX, f"CS{cs}: {reads[cs]} verify reads, at most {VERIFY_READS_MAX}"
    return reads


async def learned_bench(dut, css, learn, watchdog):
    """A bench whose CS have trained, tracked and learned the drift's rate over ``learn`` cycles of traffic."""
    bench = DriftBench(dut, css)
    await bench.start(watchdog=watchdog)
    await bench.set_firmware_tracking()
    await bench.track()
    await bench.load_predictor()
    traffic = DriftTraffic(bench, bench.css)
    figures = await bench.run_window(traffic, drift=True, cycles=learn)
    bench.check(figures, traffic, await bench.allowance_share(learn), strobe=False)
    return bench, traffic


async def sleep_run(dut, css, sleep, step=0, learn=40_000, after=10_000):
    """Tracking under unseen drift long enough to learn the rate, a deep power-down of ``sleep`` cycles
    with the sensor code stepped by ``step`` in it, then traffic with every burst after the wake's verify
    held to the strobe target. The strobe is only reported before the sleep, where the drift targets
    decide. Returns the bench and the verify reads per CS."""
    bench = DriftBench(dut, css)
    await bench.start(watchdog=TRAIN_CYCLES * bench.devices_per_channel() + learn + sleep + after + 80_000)
    await bench.set_firmware_tracking()
    await bench.track()
    await bench.load_predictor()
    traffic = DriftTraffic(bench, css)
    figures = await bench.run_window(traffic, drift=True, cycles=learn)
    bench.check(figures, traffic, strobe=False)
    reads = await deep_sleep(bench, sleep, step)
    figures = await bench.run_window(traffic, drift=False, cycles=after)
    bench.check(figures, traffic)
    return bench, reads
