import random

from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBurstType

from env.checks import Checks
from env.els_env import ElsEnv
from model import psram_phy as pm
from model import tlm
from model.tlm_monitor import PortMonitor

MB = 1 << 20
REGIONS = {0: 0x0000_0000, 1: 0x0010_0000, 2: 0x0020_0000, 3: 0x0030_0000}
UNMAPPED = 0x4000_0000
BURSTS = {tlm.BURST_FIXED: AxiBurstType.FIXED, tlm.BURST_INCR: AxiBurstType.INCR, tlm.BURST_WRAP: AxiBurstType.WRAP}


class TrafficBench:
    """One els_psramc with the harness, the model and the scoreboard attached."""

    def __init__(self, dut, seed, **env_args):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(f"traffic:{seed}")
        self.env = ElsEnv(dut, seed=seed, **env_args)
        self.model = tlm.ControllerModel(fill=self._fill)
        self.sb = tlm.Scoreboard(self.model, log=dut._log)
        self.monitor = None
        self.log = dut._log

    def _fill(self, cs, offset):
        device = self.env.device(cs)
        return pm.fill_byte(cs, offset % device.size, device.epoch)

    async def start(self, watchdog, regions=REGIONS, overrides=None, **fields):
        await self.env.start()
        self.env.start_watchdog(watchdog)
        for cs in range(tlm.NUM_CS):
            self.model.devices[cs].wake_time = self.env.device(cs).wake_time
        self.monitor = PortMonitor(self.dut, self.sb, rx_delay=[phy.rx_delay for phy in self.env.phy]).start()

        # The master queues two AW and two W items by default, which keeps it from
        # issuing more AWs while W is held back.
        for channel in (self.env.sys.write_if.aw_channel, self.env.sys.write_if.w_channel):
            channel.queue_occupancy_limit = -1
        await self.env.load_templates()
        for cs, base in regions.items():
            await self.configure(cs, base=base, **{**fields, **(overrides or {}).get(cs, {})})

    @property
    def cycle(self):
        return self.monitor.cycle

    # CONFIGURATION
    async def configure(self, cs, **fields):
        """Configure and commit one CS through the harness and give the model the same settings."""
        fields.setdefault("size_lg", 8)
        cfg = await self.env.configure_cs(cs, **fields)
        expected = model_config(cfg)
        written = tlm.CsConfig(**self.sb.regs.cs_fields(cs))
        assert written == expected, f"CS {cs}: registers hold {written}, configuration asked for {expected}"
        self.model.configure(cs, expected)
        return cfg

    async def set_valid(self, cs, valid):
        cfg = self.env.cs_cfg.get(cs)
        strobe = cfg.strobe if cfg else 0
        await self.env.write_reg("CS_STROBE", (int(valid) << 31) | strobe, cs)
        await ClockCycles(self.dut.clk, 2)
        self.model.set_valid(cs, bool(valid))
        if cfg:
            cfg.valid = int(valid)

    # BACKPRESSURE
    def channels(self):
        port = self.env.sys
        return [port.write_if.aw_channel, port.write_if.w_channel, port.write_if.b_channel,
                port.read_if.ar_channel, port.read_if.r_channel, self.env.xip.ar_channel, self.env.xip.r_channel]

    @staticmethod
    def hold(channel, pattern):
        channel.set_pause_generator(pattern)

    @staticmethod
    def release(channel):
        # Removing a pause generator leaves the channel in its last state, so clear it too.
        channel.set_pause_generator(None)
        channel.pause = False

    def clear_backpressure(self):
        for channel in self.channels():
            self.release(channel)

    # TRAFFIC
    def data(self, count):
        return bytes(self.rng.randrange(256) for _ in range(count))

    def write(self, address, data, awid=0, size=3, burst=tlm.BURST_INCR):
        """Start a system write; returns the event that its response sets."""
        return self.env.sys.init_write(address, data, awid=awid, size=size, burst=BURSTS[burst])

    def read(self, address, length, arid=0, size=3, burst=tlm.BURST_INCR):
        return self.env.sys.init_read(address, length, arid=arid, size=size, burst=BURSTS[burst])

    def fetch(self, address, length, arid=0, size=3, burst=tlm.BURST_INCR):
        return self.env.xip.init_read(address, length, arid=arid, size=size, burst=BURSTS[burst])

    async def wait(self, *events):
        for event in events:
            await event.wait()
        return [event.data for event in events]

    def quiet(self):
        reads, writes = self.sb.outstanding()
        return (
            not reads
            and not writes
            and self.env.sys.idle()
            and self.env.xip.idle()
            and not self.sb.owed_device_bytes()
            and all(phy.idle() for phy in self.env.phy)
        )

    async def drain(self, limit=50_000):
        """Wait until every transaction has answered and every written byte reached its device."""
        waited = 0
        while not self.quiet():
            if waited >= limit:
                reads, writes = self.sb.outstanding()
                raise AssertionError(
                    f"traffic not drained after {limit} cycles: {reads} reads, {writes} writes, "
                    f"{self.sb.owed_device_bytes()} bytes owed to devices"
                )
            await ClockCycles(self.dut.clk, 16)
            waited += 16
        await ClockCycles(self.dut.clk, 4)

    async def next_cycle_of(self, predicate, limit=20_000):
        """Wait for the first rising edge at which predicate() holds."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if predicate():
                return self.cycle
        raise AssertionError(f"condition not met within {limit} cycles")

    def check(self, context=""):
        """Fail on any scoreboard or device model error seen so far, naming every check that failed."""
        checks = Checks(context)
        self.add_checks(checks)
        checks.finish()

    def add_checks(self, checks):
        checks.run("models", self.env.check_models)
        errors = self.sb.errors
        checks.expect(not errors, "scoreboard",
                      lambda: f"{len(errors)} scoreboard errors, first:\n" + "\n".join(errors[:10]))

    async def finish(self, limit=50_000):
        await self.drain(limit)
        self.sb.final_check()
        self.check("final")
        kinds = {}
        for bursts in self.sb.phy_bursts:
            for burst in bursts:
                name = burst.kind if burst.linear or burst.kind in ("wake", "reg") else f"wrap {burst.kind}"
                kinds[name] = kinds.get(name, 0) + 1
        self.log.info(
            "scoreboard: %d reads, %d writes, %d APB transfers checked; PHY bursts %s; %d resume leads",
            self.sb.read_count,
            self.sb.write_count,
            self.sb.apb_count,
            ", ".join(f"{name} {count}" for name, count in sorted(kinds.items())),
            self.sb.lead_bursts,
        )
        if self.sb.race_outcomes:
            races = ", ".join(f"{port} {outcome} {count}" for (port, outcome), count in sorted(self.sb.race_outcomes.items()))
            self.log.info("reads that met a write in flight: %s", races)
        if self.monitor:
            self.monitor.stop()


def model_config(cfg):
    """The model's view of a harness CS configuration."""
    return tlm.CsConfig(
        base=cfg.base & 0xFFFF_F000,
        size_lg=cfg.size_lg,
        enabled=bool(cfg.enable),
        valid=bool(cfg.valid),
        var_lat=bool(cfg.var_lat),
        wrap_mode=bool(cfg.wrap_mode),
        ck_div=cfg.ck_div,
        lat=cfg.lat,
        wrap_lg=cfg.wrap_lg,
        page_lg=cfg.page_lg,
        cs_max=cfg.cs_max,
        hmin=cfg.hmin,
        timeout=cfg.timeout,
        wake_pulse=cfg.wake_pulse,
        wake_time=cfg.wake_time,
    )


class RandomTraffic:
    """Random mixed traffic on both ports over a small window of every configured CS.

    The window is small, so reads and writes meet on the same bytes and lines.
    """

    def __init__(self, bench, seed, window=0x4000, max_bytes=512, error_rate=0.02, xip_share=0.3, write_share=0.4):
        self.bench = bench
        self.rng = random.Random(f"random-traffic:{seed}")
        self.window = window
        self.max_bytes = max_bytes
        self.error_rate = error_rate
        self.xip_share = xip_share
        self.write_share = write_share
        self.issued = 0

    def _address(self, length):
        rng = self.rng
        cs = rng.choice(sorted(self.bench.env.cs_cfg) or [0])
        offset = rng.randrange(self.window - length)
        address = REGIONS.get(cs, 0) + offset
        if (address & 0xFFF) + length > 0x1000:
            address = (address & ~0xFFF) + 0x1000 - length
        return address

    def _shape(self, write):
        rng = self.rng
        burst = tlm.BURST_WRAP if rng.random() < 0.2 else tlm.BURST_INCR
        if burst == tlm.BURST_WRAP:
            size = rng.choice([0, 1, 2, 3])
            beats = rng.choice([2, 4, 8, 16])
            length = beats << size
            if write and length < 8:
                size, beats, length = 3, 2, 16
            address = self._address(length)
            base = address & ~(length - 1)
            address = base + rng.randrange(beats) * (1 << size)
            if (address & 0xFFF) + length > 0x1000:
                address = base  # the master splits a wrap that runs past 4 KB in address order
            return address, length, size, burst
        size = rng.choice([0, 1, 2, 3, 3, 3])
        length = rng.choice([1, 2, 3, 5, 8, 16, 24, 64, 100, 128, 256, self.max_bytes])
        length = min(length, 256 << size)
        address = self._address(length)
        if rng.random() < 0.5:
            address &= ~((1 << size) - 1)
        return address, length, size, burst

    def issue(self):
        """Start one random transaction; returns its event."""
        bench = self.bench
        rng = self.rng
        self.issued += 1
        roll = rng.random()
        port = "xip" if roll < self.xip_share else ("write" if roll < self.xip_share + self.write_share else "read")
        address, length, size, burst = self._shape(port == "write")
        error = rng.random()
        if error < self.error_rate / 2:
            address = UNMAPPED + (address & 0xFFFF)
        elif error < self.error_rate:
            burst = tlm.BURST_FIXED
            length = min(length, 16 << size)
        if port == "write":
            return bench.write(address, bench.data(length), awid=rng.randrange(8), size=size, burst=burst)
        if port == "read":
            return bench.read(address, length, arid=rng.randrange(8), size=size, burst=burst)
        return bench.fetch(address, length, arid=rng.randrange(16), size=size, burst=burst)

    async def run(self, count, in_flight=12):
        pending = []
        for _ in range(count):
            if len(pending) >= in_flight:
                await pending.pop(0).wait()
            pending.append(self.issue())
            if self.rng.random() < 0.1:
                await ClockCycles(self.bench.dut.clk, self.rng.randrange(1, 40))
        for event in pending:
            await event.wait()
