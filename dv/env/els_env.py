"""Top-level testbench harness for els_psramc.

Typical use::

    env = ElsEnv(dut, seed=1)
    await env.start()                      # clock, inputs, PHY models, reset
    env.start_watchdog(40_000)
    await env.load_templates()
    await env.configure_cs(0, base=0x0000_0000)
    await env.sys.write(0x10, b"\\x01\\x02")
    data = (await env.sys.read(0x10, 2)).data

Ports: ``env.sys`` (cocotbext-axi AxiMaster on ``sys_``), ``env.xip``
(AxiMasterRead on ``xip_``), ``env.apb`` (cocotbext-apb ApbMaster on ``apb_``).
PHY models: ``env.phy[channel]`` (:class:`model.psram_phy.PsramPhy`), devices by
global CS through ``env.device(cs)``. Global CS index ``cs`` is
``2 * channel + local select``.
"""

import logging
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster, AxiMasterRead, AxiReadBus, AxiResp

from env import regmap as rm
from model import psram_phy as pm

CLK_NS = 3
SENSOR_CODE = 512  # harness sensor code at start
SENSOR_PERIOD = 64  # cycles between harness sensor readings
PRED_LATENCY = 16  # cycles from temp_valid to the prediction at the trackers
CLOSED_IN_RESET = ("xip_arready", "sys_awready", "sys_wready", "sys_arready", "apb_pready",
                   "xip_rvalid", "sys_rvalid", "sys_bvalid", "irq", "pwr_ack")


class WatchdogTimeout(AssertionError):
    """The test ran past its cycle budget."""


class CommitRefused(AssertionError):
    """A commit came back with ERR.REFUSED set for its CS."""


@dataclass
class CsConfig:
    """Firmware view of one CS. Sizes and limits are in the register units."""

    cs: int
    base: int = 0
    size_lg: int = 8  # region is 4 KB << size_lg
    enable: int = 1
    var_lat: int = 0
    lat: int = 6
    wrap_mode: int = 0
    wrap_lg: int = 5
    ck_div: int = 0
    page_lg: int = 10
    cs_max: int = 1333
    hmin: int = 2
    timeout: int = 32
    wake_pulse: int = None  # 80 cycles, cut to CS_MAX - 1 under a smaller CS# limit
    wake_time: int = 1200
    strobe: int = 0
    deskew: list = field(default_factory=lambda: [pm.DESKEW_HOME] * 8)
    valid: int = 1

    def __post_init__(self):
        # A commit is refused unless WAKE_PULSE < CS_MAX, so a short CS# limit takes a shorter pulse
        if self.wake_pulse is None:
            self.wake_pulse = max(1, min(80, self.cs_max - 1))

    @property
    def region_bytes(self):
        return 4096 << self.size_lg

    @property
    def channel(self):
        return self.cs >> 1

    @property
    def local(self):
        return self.cs & 1

    def contains(self, address):
        return self.base <= address < self.base + self.region_bytes

    def offset(self, address):
        """Device byte offset of a system address."""
        return address & (self.region_bytes - 1)

    def device_cfg(self):
        wrap = 1 << self.wrap_lg if 4 <= self.wrap_lg <= 7 else 32
        return pm.device_cfg(self.lat, not self.var_lat, wrap)

    def cfg_word(self):
        return rm.cs_cfg(self.enable, self.var_lat, self.wrap_mode, self.ck_div, self.lat,
                         self.wrap_lg, self.size_lg, self.page_lg)

    def timing_word(self):
        return rm.cs_timing(self.cs_max, self.hmin, self.timeout)

    def latency_periods(self, collision=False):
        """Latency periods the controller must count: fixed mode always twice."""
        return 2 * self.lat if (not self.var_lat or collision) else self.lat

    def data_periods_limit(self):
        """Data periods a burst may carry under the CS# limit, by the splitter's rule."""
        periods = self.cs_max >> (1 + self.ck_div)
        return periods - (rm.CA_PERIODS_MAX + 2 * self.lat + rm.TAIL_PERIODS)

    # PATTERN READ TIMES
    def pattern_read_cycles(self, ck_div=None):
        """T_pat: one pattern read with the return of its words and its compare, at ``ck_div`` or the CS's own."""
        period = 2 * (1 + (self.ck_div if ck_div is None else ck_div))
        return (pm.CA_BEATS // 2 + 2 * self.lat + 8 + 6) * period + max(self.hmin, 1) + 48

    def measurement_cycles(self, ck_div=None):
        """Longest window measurement of codes without references, from its start to the load."""
        return rm.MEASURE_READS * self.pattern_read_cycles(ck_div) + rm.MEASURE_EXTRA

    def verify_cycles(self, ck_div=None):
        """Longest short verify: four rounds and the centre read."""
        return rm.VERIFY_READS * self.pattern_read_cycles(ck_div) + rm.VERIFY_EXTRA


def project_templates(device_cfgs=None):
    """Template table for the project's CA layout, as {entry: 128-bit value}.

    ``device_cfgs`` maps a global CS to the value its CFG template (8 + cs) writes.
    """
    def access(cmd, read):
        return rm.template(ca=cmd << 56, beats=pm.CA_BEATS, lo_pos=24, lo_w=27, use_lat=1,
                           data_rd=1 if read else 0, data_wr=0 if read else 1)

    def reg_write(reg, value):
        return rm.template(ca=pm.CMD_REG_WR << 56 | reg << 24, beats=pm.CA_BEATS,
                           reg_data=value, reg_wr=1)

    table = {
        rm.TMPL_RD: access(pm.CMD_RD, True),
        rm.TMPL_WR: access(pm.CMD_WR, False),
        rm.TMPL_WRAP_RD: access(pm.CMD_WRAP_RD, True),
        rm.TMPL_WRAP_WR: access(pm.CMD_WRAP_WR, False),
        rm.TMPL_PAT_RD: access(pm.CMD_PAT_RD, True),
        rm.TMPL_DPD: reg_write(pm.DEV_REG_PWR, pm.PWR_DPD),
        rm.TMPL_HS: reg_write(pm.DEV_REG_PWR, pm.PWR_HS),
    }
    for cs in range(rm.NUM_CS):
        value = (device_cfgs or {}).get(cs, pm.CFG_POWER_UP)
        table[rm.TMPL_CFG_BASE + cs] = reg_write(pm.DEV_REG_CFG, value)
    return table


def pause_generator(rng, probability, burst=(1, 1)):
    """Endless pause pattern for cocotbext-axi: paused with ``probability``, for a random run length."""
    while True:
        if rng.random() < probability:
            for _ in range(rng.randint(*burst)):
                yield True
        else:
            yield False


class ElsEnv:
    """Harness around one els_psramc instance.

    Arguments: ``seed`` (all model randomness derives from it), ``eye``
    ("default", "strict", or a list of four of these or :class:`model.psram_phy.Eye`,
    one per global CS),
    ``rx_delay`` (cycles, or None to draw 4 to 10 per channel), ``verbose``
    (keep the masters' per-transfer log lines).

    The harness drives every input from the first cycle and holds ``rst_n`` low
    until :meth:`start` ends, so a random start state given to the simulator for
    a test needs nothing here.
    """

    def __init__(self, dut, seed=1, eye="default", rx_delay=None, verbose=False):
        self.dut = dut
        self.verbose = verbose
        self.seed = seed
        self.log = dut._log
        self.clock = None
        self._watchdog = None
        eyes = eye if isinstance(eye, (list, tuple)) else [eye] * rm.NUM_CS
        self.phy = [pm.PsramPhy(dut, ch, seed=seed, rx_delay=rx_delay, eye=eyes[2 * ch:2 * ch + 2])
                    for ch in range(rm.NUM_CH)]
        self.cs_cfg = {}
        self.temp_code = SENSOR_CODE  # reported at the next reading
        self.sensor_period = SENSOR_PERIOD
        self.sensor_readings = 0
        self._sensor = None
        self._sensor_driven = None  # last code the harness put on temp_code
        self.reset_port_errors = []  # ports found open during reset
        self.check_reset_ports = True  # fail start() on any of them

    @classmethod
    async def bring_up(cls, dut, regions, watchdog=50_000, seed=None, **kwargs):
        """Create, start and reset the harness, load the templates and commit ``regions``.

        ``regions`` maps a global CS to the :class:`CsConfig` fields of that CS.
        """
        env = cls(dut, seed=test_seed() if seed is None else seed, **kwargs)
        await env.start()
        env.start_watchdog(watchdog)
        await env.load_templates()
        for cs, fields in regions.items():
            await env.configure_cs(cs, **fields)
        return env

    # START AND RESET
    async def start(self, reset_cycles=8):
        """Start the clock, drive safe inputs, attach the masters and models, then reset."""
        dut = self.dut
        # A falling edge on rst_n, because a random start state may already hold it low
        dut.rst_n.value = 1
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        dut.pwr_req.value = 0
        dut.temp_code.value = self.temp_code
        dut.temp_valid.value = 0
        dut.dft_cg_enable.value = 0
        for ch in range(rm.NUM_CH):
            getattr(dut, f"phy{ch}_rx_valid").value = 0
            getattr(dut, f"phy{ch}_rwds_in").value = 0
            getattr(dut, f"phy{ch}_dq_in").value = 0
        self._idle_axi_inputs()
        dut.clk.value = 0
        await Timer(1, unit="ns")
        self.clock = Clock(dut.clk, CLK_NS, unit="ns", impl="gpi")
        self.clock.start(start_high=False)
        self._sensor = cocotb.start_soon(self._run_sensor())

        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=self.seed)
        self.apb.timeout_max = 2000
        self.sys = AxiMaster(AxiBus.from_prefix(dut, "sys"), dut.clk, dut.rst_n,
                             reset_active_level=False)
        self.xip = AxiMasterRead(AxiReadBus.from_prefix(dut, "xip"), dut.clk, dut.rst_n,
                                 reset_active_level=False)
        if not self.verbose:
            for log in (self.apb.log, self.sys.write_if.log, self.sys.read_if.log, self.xip.log):
                log.setLevel(logging.WARNING)
        for phy in self.phy:
            for device in phy.devices:
                device.eye.set_temperature(self.temp_code)
            phy.start()
        cocotb.start_soon(self._watch_reset_ports())
        await self.reset(reset_cycles)
        if self.check_reset_ports and self.reset_port_errors:
            raise AssertionError(f"ports open during reset: {self.reset_port_errors[0]}")

    async def _watch_reset_ports(self):
        """Note every READY, VALID and interrupt output that is high while rst_n is low, once per reset.

        Each cycle is sampled half a nanosecond before its rising edge, because an
        asynchronous reset must close the ports before the next edge.
        """
        dut = self.dut
        noted = False
        # Sampling starts after the first edge. With a random start state the internal
        # reset may already be low at time zero, and the simulator then clears its
        # flops only at the first edge, which the hardware would not do.
        await RisingEdge(dut.clk)
        await Timer(CLK_NS * 1000 - 500, unit="ps")
        while True:
            if dut.rst_n.value == 0:
                high = [name for name in CLOSED_IN_RESET if str(getattr(dut, name).value) != "0"]
                if high and not noted:
                    noted = True
                    self.reset_port_errors.append(
                        f"{cocotb.utils.get_sim_time('ns'):.1f} ns: {', '.join(high)} high during reset")
            else:
                noted = False
            await RisingEdge(dut.clk)
            await Timer(CLK_NS * 1000 - 500, unit="ps")

    def _idle_axi_inputs(self):
        dut = self.dut
        for name in ("sys_awvalid", "sys_wvalid", "sys_arvalid", "xip_arvalid",
                     "apb_psel", "apb_penable"):
            getattr(dut, name).value = 0
        for name in ("sys_bready", "sys_rready", "xip_rready"):
            getattr(dut, name).value = 1

    async def reset(self, cycles=8):
        """Hold rst_n low for ``cycles`` clock cycles and release it after a rising edge.

        Usable in mid-traffic: the AXI masters drop what they hold, the PHY models
        drop words in flight, and the harness forgets the committed configuration.
        """
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.cs_cfg = {}
        for phy in self.phy:
            phy.forget_limits()
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    def start_watchdog(self, cycles):
        """Fail the test if it is still running ``cycles`` clock cycles from now."""
        if self._watchdog is not None:
            self._watchdog.cancel()

        async def bark():
            await Timer(cycles * CLK_NS, unit="ns")
            raise WatchdogTimeout(f"test still running after {cycles} cycles")

        self._watchdog = cocotb.start_soon(bark())

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, predicate, limit=100_000, step=1):
        """Wait until ``predicate()`` is true, checking every ``step`` cycles; fail after ``limit``."""
        waited = 0
        while not predicate():
            if waited >= limit:
                raise WatchdogTimeout(f"condition not met within {limit} cycles")
            await ClockCycles(self.dut.clk, step)
            waited += step

    async def wait_idle(self, limit=50_000):
        """Poll STATUS until both channels are idle and no maintenance op is pending."""
        waited = 0
        idle = 3 << rm.STATUS_IDLE_LSB
        while (await self.read_reg("STATUS")) & (idle | 1 << rm.STATUS_MNT_BUSY) != idle:
            if waited > limit:
                raise WatchdogTimeout(f"channels not idle after {limit} cycles")
            await ClockCycles(self.dut.clk, 8)
            waited += 10

    # REGISTERS
    async def write_reg(self, name, value, cs=None, error=False):
        await self.apb.write(rm.reg_addr(name, cs), value & 0xFFFF_FFFF, error_expected=error)

    async def read_reg(self, name, cs=None, error=False):
        data = await self.apb.read(rm.reg_addr(name, cs), error_expected=error)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def write_addr(self, address, value, error=False):
        await self.apb.write(address, value & 0xFFFF_FFFF, error_expected=error)

    async def read_addr(self, address, error=False):
        data = await self.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def write_template(self, entry, value):
        for word, part in enumerate(rm.template_words(value)):
            await self.write_addr(rm.tmpl_addr(entry, word), part)

    async def load_templates(self, device_cfgs=None):
        """Program the whole template table with the project's CA layout."""
        for entry, value in project_templates(device_cfgs).items():
            await self.write_template(entry, value)

    async def load_pattern(self, pattern=pm.PATTERN):
        for word in range(4):
            await self.write_reg(f"PATTERN{word}", int.from_bytes(pattern[4 * word:4 * word + 4], "little"))

    # CS CONFIGURATION
    async def configure_cs(self, cs, send=True, commit=True, expect_refused=False, wake=False, **fields):
        """Write every shadow register of ``cs`` from a :class:`CsConfig` and commit it.

        With ``wake`` a CS that the harness knows as enabled is disabled by a commit
        first. The enabling commit then wakes the device itself when the power
        manager holds it as possibly asleep, as after reset, with the committed
        wake pulse and wake time.

        With ``send`` the CFG template (8 + cs) is rewritten with the matching device
        CFG value and the commit sends it to the device before the new settings apply.
        The PHY model is told the CS# limit once the commit has been accepted.
        """
        cfg = CsConfig(cs=cs, **fields)
        if wake and self.enabled(cs):
            await self.disable_cs(cs)
        await self.write_reg("CS_BASE", rm.cs_base(cfg.base), cs)
        await self.write_reg("CS_CFG", cfg.cfg_word(), cs)
        await self.write_reg("CS_TIMING", cfg.timing_word(), cs)
        await self.write_reg("CS_WAKE_PULSE", cfg.wake_pulse, cs)
        await self.write_reg("CS_WAKE_TIME", cfg.wake_time, cs)
        await self.set_codes(cs, cfg.strobe, cfg.deskew, cfg.valid)
        if send:
            entry = rm.TMPL_CFG_BASE + cs
            await self.write_template(entry, project_templates({cs: cfg.device_cfg()})[entry])
        if commit:
            refused = await self.commit(1 << cs, (1 << cs) if send else 0, expect_refused=expect_refused)
            if not refused:
                self.cs_cfg[cs] = cfg
                self.phy[cfg.channel].set_cs_max(cfg.local, cfg.cs_max)
                self.phy[cfg.channel].set_cs_hmin(cfg.local, cfg.hmin)
                self.phy[cfg.channel].set_page_lg(cfg.local, cfg.page_lg)
        return cfg

    async def set_codes(self, cs, strobe, deskew, valid=1):
        """Write the live strobe and deskew codes of ``cs``; they apply from its next burst."""
        low, high = rm.deskew_words(deskew)
        await self.write_reg("CS_DESKEW_LO", low, cs)
        await self.write_reg("CS_DESKEW_HI", high, cs)
        await self.write_reg("CS_STROBE", (valid << rm.STROBE_VALID) | (strobe & 0xFF), cs)
        if cs in self.cs_cfg:
            self.cs_cfg[cs].strobe, self.cs_cfg[cs].deskew, self.cs_cfg[cs].valid = strobe, list(deskew), valid

    async def commit(self, mask, send_mask=0, expect_refused=False, limit=20_000):
        """Request a commit and poll COMMIT until it is no longer pending.

        Returns the mask of refused CSs. Raises :class:`CommitRefused` when a CS was
        refused and ``expect_refused`` is false, or when none was and it is true.
        """
        refused_mask = mask << rm.ERR_REFUSED_LSB
        await self.write_reg("ERR", refused_mask)
        await self.write_reg("COMMIT", (mask << rm.COMMIT_CS_LSB) | (send_mask << rm.COMMIT_SEND_LSB))
        waited = 0
        while (await self.read_reg("COMMIT")) & (mask << rm.COMMIT_CS_LSB):
            if waited > limit:
                raise WatchdogTimeout(f"COMMIT {mask:#x} still pending after {limit} cycles")
            await ClockCycles(self.dut.clk, 8)
            waited += 10
        refused = ((await self.read_reg("ERR")) >> rm.ERR_REFUSED_LSB) & mask
        if refused and not expect_refused:
            raise CommitRefused(f"commit of CS mask {mask:#x} refused ({refused:#x})")
        if expect_refused and refused != mask:
            raise CommitRefused(f"commit of CS mask {mask:#x} was expected to be refused, got {refused:#x}")
        return refused

    async def mnt(self, cs, kind, tmpl=0, limit=20_000, error=False):
        """Run one maintenance op through MNT and wait until BUSY clears.

        With ``error`` the write must be answered with PSLVERR, and a clear BUSY must
        stay clear. MNT is accepted only for a CS that is disabled and has no commit
        pending.
        """
        if error:
            busy = (await self.read_reg("MNT")) >> rm.MNT_BUSY & 1
            await self.write_reg("MNT", rm.mnt(cs, kind, tmpl), error=True)
            status = await self.read_reg("MNT")
            assert busy or not status >> rm.MNT_BUSY & 1, f"refused MNT write to CS{cs} set BUSY ({status:#x})"
            return
        await self.write_reg("MNT", rm.mnt(cs, kind, tmpl))
        waited = 0
        while (await self.read_reg("MNT")) >> rm.MNT_BUSY & 1:
            if waited > limit:
                raise WatchdogTimeout(f"MNT op on CS{cs} still busy after {limit} cycles")
            await ClockCycles(self.dut.clk, 8)
            waited += 10

    async def send_device_cfg(self, cs, value=None):
        """Write the device CFG register of ``cs`` through the MNT register path."""
        if value is None:
            value = self.cs_cfg[cs].device_cfg() if cs in self.cs_cfg else pm.CFG_POWER_UP
        entry = rm.TMPL_CFG_BASE + cs
        await self.write_template(entry, project_templates({cs: value})[entry])
        await self.mnt(cs, rm.OP_REG, entry)

    async def power_down(self, cs, hybrid=False):
        """Send the deep power-down (or hybrid sleep) entry sequence through MNT.

        The CS must be disabled already (see :meth:`sleep`).
        """
        await self.mnt(cs, rm.OP_REG, rm.TMPL_HS if hybrid else rm.TMPL_DPD)

    async def sleep(self, cs, hybrid=False):
        """Put an enabled device to sleep as firmware must: commit EN = 0, which drains its queue, then MNT."""
        if self.enabled(cs):
            await self.disable_cs(cs)
        await self.power_down(cs, hybrid)

    def enabled(self, cs):
        """The CS is enabled by the last commit the harness made."""
        return cs in self.cs_cfg and bool(self.cs_cfg[cs].enable)

    async def disable_cs(self, cs):
        """Commit EN = 0 for ``cs`` and keep every other setting of its last commit.

        The commit drains the channel's queue first, so the CS's own traffic ends
        before the CS is disabled.
        """
        fields = dict(vars(self.cs_cfg[cs])) if cs in self.cs_cfg else {}
        fields.pop("cs", None)
        fields["enable"] = 0
        return await self.configure_cs(cs, send=False, **fields)

    async def wake(self, cs, wait=True):
        """Send a wake pulse through MNT and, with ``wait``, let the device's wake time pass."""
        await self.mnt(cs, rm.OP_WAKE)
        if wait:
            device = self.device(cs)
            await self.wait_for(lambda: device.state != "waking" or self.phy[cs >> 1].cycle >= device.wake_at,
                                limit=device.wake_time + 100)

    # RAW BURSTS
    async def raw_read(self, address, arlen, arsize=3, arburst=1, arid=0, port="sys"):
        """Issue one AR exactly as given, bypassing the master's burst rules, and collect its R beats.

        Returns a list of (rid, rresp, rlast, rdata) for ``arlen + 1`` beats. The
        port's master must be idle. Its response task is stopped meanwhile, since
        it would reject beats of a burst it did not issue.
        """
        master = self.sys.read_if if port == "sys" else self.xip
        await master.wait()
        ar = master.ar_channel._transaction_obj()
        ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = arid, address, arlen, arsize, arburst
        beats = []
        with _responses_paused(master, "_process_read_resp_cr", master._process_read_resp):
            await master.ar_channel.send(ar)
            for _ in range(arlen + 1):
                r = await master.r_channel.recv()
                beats.append((int(r.rid), AxiResp(int(r.rresp)), int(r.rlast), int(r.rdata)))
        return beats

    async def raw_write(self, address, awlen, data=None, awsize=3, awburst=1, awid=0, strobe=0xFF):
        """Issue one AW and its ``awlen + 1`` W beats exactly as given; return (bid, bresp).

        ``data`` is a list of 64-bit beat values, random when not given.
        """
        master = self.sys.write_if
        await master.wait()
        if data is None:
            rng = random.Random(f"raw:{self.seed}:{address}:{awlen}")
            data = [rng.getrandbits(64) for _ in range(awlen + 1)]
        aw = master.aw_channel._transaction_obj()
        aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, address, awlen, awsize, awburst
        with _responses_paused(master, "_process_write_resp_cr", master._process_write_resp):
            await master.aw_channel.send(aw)
            for index, value in enumerate(data):
                w = master.w_channel._transaction_obj()
                w.wdata, w.wstrb, w.wlast = value, strobe, int(index == len(data) - 1)
                await master.w_channel.send(w)
            b = await master.b_channel.recv()
        return int(b.bid), AxiResp(int(b.bresp))

    # MODELS AND MEASUREMENTS
    def device(self, cs):
        return self.phy[cs >> 1].device(cs)

    def cs_for(self, address):
        """Global CS that decodes ``address``, lowest index first, or None."""
        for cs in sorted(self.cs_cfg):
            cfg = self.cs_cfg[cs]
            if cfg.enable and cfg.contains(address):
                return cs
        return None

    def model_errors(self):
        return [error for phy in self.phy for error in phy.errors]

    def check_models(self):
        """Raise if any PHY or device model recorded a violation."""
        errors = self.model_errors()
        if errors:
            raise pm.ModelError(f"{len(errors)} model violations, first: {errors[0]}")

    def snapshot(self):
        """Counters of both PHYs, for :meth:`since`."""
        return [dict(phy.stats, bursts=len(phy.bursts)) for phy in self.phy]

    def since(self, mark):
        """Counter increments per channel since ``mark``, plus the new burst summaries."""
        result = []
        for phy, old in zip(self.phy, mark):
            delta = {key: phy.stats[key] - old[key] for key in phy.stats}
            delta["bursts"] = phy.bursts[old["bursts"]:]
            result.append(delta)
        return result

    # TEMPERATURE SENSOR
    def set_temperature(self, code):
        """Move every eye to ``code`` now. The controller sees the code at the next sensor reading."""
        self.temp_code = code
        for phy in self.phy:
            for device in phy.devices:
                device.eye.set_temperature(code)

    def stop_sensor(self):
        """Stop the harness sensor, for a test that drives temp_code and temp_valid itself."""
        if self._sensor is not None:
            self._sensor.cancel()
            self._sensor = None
        self.dut.temp_valid.value = 0

    async def next_reading(self):
        """Wait for the next sensor reading and for its prediction to reach the trackers."""
        target = self.sensor_readings + 1
        while self.sensor_readings < target:
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, PRED_LATENCY)

    async def _run_sensor(self):
        """One-cycle temp_valid strobe with ``temp_code`` every ``sensor_period`` cycles, reset or not.

        A test that drives temp_code itself without stop_sensor() takes the sensor over, because
        the harness stops at its next reading when the pin holds a code it did not drive.
        """
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self._sensor_driven is not None and int(dut.temp_code.value) != self._sensor_driven:
                self._sensor = None
                return
            self._sensor_driven = self.temp_code
            dut.temp_code.value = self.temp_code
            dut.temp_valid.value = 1
            await FallingEdge(dut.clk)
            dut.temp_valid.value = 0
            self.sensor_readings += 1
            await ClockCycles(dut.clk, self.sensor_period - 1, rising=False)

    # BACKPRESSURE
    def set_backpressure(self, ready=0.0, valid=0.0, burst=(1, 4)):
        """Random stalls: ``ready`` on RREADY and BREADY of both ports, ``valid`` gaps on AW, W, AR."""
        rng = random.Random(f"bp:{self.seed}:{ready}:{valid}")
        sinks = [self.sys.read_if.r_channel, self.sys.write_if.b_channel, self.xip.r_channel]
        sources = [self.sys.write_if.aw_channel, self.sys.write_if.w_channel,
                   self.sys.read_if.ar_channel, self.xip.ar_channel]
        for sink in sinks:
            sink.set_pause_generator(pause_generator(rng, ready, burst) if ready else None)
        for source in sources:
            source.set_pause_generator(pause_generator(rng, valid, burst) if valid else None)


class _responses_paused:
    """Stop a cocotbext-axi response task for the duration of a ``with`` block and restart it after."""

    def __init__(self, master, attribute, process):
        self.master, self.attribute, self.process = master, attribute, process

    def __enter__(self):
        task = getattr(self.master, self.attribute)
        if task is not None:
            task.cancel()
        setattr(self.master, self.attribute, None)

    def __exit__(self, *exc):
        setattr(self.master, self.attribute, cocotb.start_soon(self.process()))
        return False


def test_seed(default=1):
    """Seed of the run: COCOTB_RANDOM_SEED as set by the test runner, or ``default``."""
    try:
        return int(os.environ.get("COCOTB_RANDOM_SEED", default))
    except ValueError:
        return default
