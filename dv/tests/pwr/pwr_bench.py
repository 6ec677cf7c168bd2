import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from env import regmap as rm
from env.els_env import WatchdogTimeout, _responses_paused
from model import psram_phy as pm
from model import tlm
from traffic.bench import REGIONS, UNMAPPED, RandomTraffic, TrafficBench

# POWER AND PREDICTOR FIELDS
PWR_HOLD_RESET = 4
PWR_ACK = 8
PWR_RETRAINED_LSB = 12
PWR_STATUS_RESET = 0xAA
SEG_C0 = rm.REG_PRED_BASE + 0x800  # segment 0
SEG_C1 = SEG_C0 + 0x4
SEG_C2 = SEG_C0 + 0x8
SEG_LG = SEG_C0 + 0xC

PS_AWAKE, PS_ENTERING, PS_ASLEEP, PS_WAKING = range(4)
MODE_DPD, MODE_HS = 0, 1
ALL_HYBRID = 0xF

# Two synchronizer flops on pwr_req, then the cycle in which the ports close
SYNC_CYCLES = 3

# The device model reports a burst that CS# ends early, but a reset cuts the running burst on purpose
RESET_CUT_MESSAGES = ("rose inside a CK period", "CS# rose after", "register write without its data period")


def new_register(address):
    """Registers added with training, tracking, prediction and power, which the register model does not hold."""
    if rm.GLOBAL["TRAIN"] <= address <= rm.GLOBAL["PWR_STATUS"] or rm.REG_TSET_BASE <= address < 0x2000:
        return True
    return rm.REG_CS_BASE <= address < rm.REG_TMPL_BASE and address % rm.REG_CS_STRIDE >= 0x20


def strict_eyes(seed, tap_ps=None):
    """One strict eye per global CS, all at ``tap_ps`` when given, else at the tap size each PHY draws."""
    eyes = []
    for cs in range(rm.NUM_CS):
        rng = random.Random(f"eye{cs}:{seed}")
        eyes.append(pm.Eye.strict(rng, tap_ps=tap_ps) if tap_ps else "strict")
    return eyes


def last_word(burst):
    """Cycle a read burst was done with: CS# high and its last word returned."""
    return max(burst["end"], burst["last_return"] or 0)


def check_wake_times(env, log, pulses, verifies, retrained, exit_cycles):
    """The stated times of a wake of codes with references. The CS of a channel are applied and verified one
    after the other once their wake times have ended, so the n-th of them is done within n applies and verifies
    of the end of its own wake time. The exit, from pwr_req falling to pwr_ack falling, keeps to its bound.
    ``pulses`` maps each woken CS to its wake pulse, ``verifies`` to its verify reads and ``retrained`` to
    whether its verify failed. Returns the exit bound."""
    exit_bound = 0
    failures = []
    for ch in sorted({cs >> 1 for cs in pulses}):
        css = [cs for cs in sorted(pulses) if cs >> 1 == ch]
        cfgs = {cs: env.cs_cfg[cs] for cs in css}
        bound = 0
        for cs in sorted(css, key=lambda cs: last_word(verifies[cs][-1])):
            bound += rm.WAKE_APPLY_MAX + cfgs[cs].verify_cycles()
            done = last_word(verifies[cs][-1]) - (pulses[cs]["end"] + cfgs[cs].wake_time)
            log.info("CS%d: verified %d cycles after the end of its wake time, bound %d", cs, done, bound)
            if done > bound:
                failures.append(f"CS{cs}: verified {done} cycles after the end of its wake time, bound {bound}")

        channel = sum(cfg.wake_pulse + max(cfg.hmin, 1) + rm.EXIT_PULSE_EXTRA for cfg in cfgs.values())
        channel += max(cfg.wake_time for cfg in cfgs.values())
        for cs, cfg in cfgs.items():
            t_pat = cfg.pattern_read_cycles()
            channel += rm.EXIT_VERIFY_EXTRA + rm.VERIFY_READS * t_pat + retrained[cs] * rm.TRAIN_PATTERN_TIMES * t_pat
        exit_bound = max(exit_bound, channel)
    exit_bound += rm.EXIT_EXTRA
    log.info("exit took %d cycles from pwr_req falling to pwr_ack falling, bound %d", exit_cycles, exit_bound)
    assert not failures, f"{len(failures)} CS verified late, first: {failures[0]}"
    assert exit_cycles <= exit_bound, f"exit took {exit_cycles} cycles, bound {exit_bound}"
    return exit_bound


async def keep_busy(bench, seed, stop, in_flight=8):
    """Random traffic on every configured CS until ``stop`` holds an item."""
    traffic = RandomTraffic(bench, seed, window=0x2000)
    while not stop:
        await traffic.run(40, in_flight=in_flight)


class PwrScoreboard(tlm.Scoreboard):
    """Scoreboard that leaves the registers of the new units to their own tests."""

    def apb(self, cycle, address, write, wdata, strb, rdata, slverr):
        if new_register(address):
            self.cycle = cycle
            self.apb_count += 1
            return
        super().apb(cycle, address, write, wdata, strb, rdata, slverr)


class PowerWatch:
    """Samples the power handshake, the port handshakes and the chip selects once per cycle.

    Cycles are those of the PHY models, so they compare with the burst summaries.
    Values are read at the rising edge, before it updates them, which is the cycle
    the PHY models numbered at the falling edge before.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.errors = []
        self.events = []  # (cycle, name)
        self.req = 0
        self.ack = 0
        self.closing_from = None
        self.owed = 0  # accepted writes still owed W data
        self.owed_clear = 0
        self.asleep = False  # from pwr_ack rising until pwr_req falls
        self.xip_last = []  # cycles of RLAST handshakes on the XIP port
        self.b_cycles = []
        self.ar_cycles = []
        self.asleep_activity = []
        self.counts = dict(req_rise=0, req_fall=0, ack_rise=0, ack_fall=0)
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def cycle(self):
        return self.env.phy[0].cycle

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle()}: {text}")
            self.dut._log.error("power watch: cycle %d: %s", self.cycle(), text)

    def first(self, name, after=0):
        return next((cycle for cycle, event in self.events if event == name and cycle >= after), None)

    def reset(self):
        self.req = 0
        self.ack = 0
        self.asleep = False
        self.closing_from = None
        self.owed = 0

    async def _run(self):
        dut = self.dut
        pins = {name: getattr(dut, name) for name in (
            "rst_n", "pwr_req", "pwr_ack", "sys_awvalid", "sys_awready", "sys_wvalid", "sys_wready",
            "sys_wlast", "sys_arvalid", "sys_arready", "sys_bvalid", "sys_bready", "xip_arvalid",
            "xip_arready", "xip_rvalid", "xip_rready",
            "xip_rlast", "phy0_cs_n", "phy1_cs_n")}

        def value(name):
            try:
                return int(pins[name].value)
            except ValueError:
                return None

        while True:
            await RisingEdge(dut.clk)
            cycle = self.cycle()
            if value("rst_n") != 1:
                self.reset()
                continue
            req, ack = value("pwr_req"), value("pwr_ack")
            if ack is None:
                self.error("pwr_ack is X")
                ack = self.ack

            # HANDSHAKE
            if req != self.req:
                self.counts["req_rise" if req else "req_fall"] += 1
                self.events.append((cycle, "req_rise" if req else "req_fall"))
                self.asleep = self.asleep and bool(req)
            if ack != self.ack:
                name = "ack_rise" if ack else "ack_fall"
                self.counts[name] += 1
                self.events.append((cycle, name))
                self.asleep = bool(ack and req)
                if ack and self.counts["ack_rise"] > self.counts["req_rise"]:
                    self.error("pwr_ack rose without a pwr_req rise to answer")
                if not ack and self.counts["ack_fall"] > self.counts["req_fall"]:
                    self.error("pwr_ack fell without a pwr_req fall to answer")
            closed = bool(req or ack)
            if closed and self.closing_from is None:
                self.closing_from = cycle
            elif not closed:
                self.closing_from = None
            self.req, self.ack = req, ack
            settled = closed and cycle - self.closing_from > SYNC_CYCLES

            # PORTS
            if value("sys_awvalid") == 1 and value("sys_awready") == 1:
                self.owed += 1
                if settled:
                    self.error("AW accepted during a sleep cycle")
            if value("sys_wvalid") == 1 and value("sys_wready") == 1 and value("sys_wlast") == 1:
                self.owed -= 1
                if self.owed == 0:
                    self.owed_clear = cycle
            if value("xip_arvalid") == 1 and value("xip_arready") == 1:
                self.ar_cycles.append(cycle)
                if settled:
                    self.error("XIP AR accepted during a sleep cycle")
            if value("sys_arvalid") == 1 and value("sys_arready") == 1:
                self.ar_cycles.append(cycle)
                if settled and self.owed <= 0 and cycle - self.owed_clear > SYNC_CYCLES:
                    self.error("system AR accepted during a sleep cycle with no write owed data")
            if value("xip_rvalid") == 1 and value("xip_rready") == 1 and value("xip_rlast") == 1:
                self.xip_last.append(cycle)
            if value("sys_bvalid") == 1 and value("sys_bready") == 1:
                self.b_cycles.append(cycle)

            # NOTHING MOVES WHILE ASLEEP
            if self.asleep:
                for channel in range(rm.NUM_CH):
                    if value(f"phy{channel}_cs_n") != 3:
                        self.asleep_activity.append((cycle, channel))
                        if len(self.asleep_activity) == 1:
                            self.error(f"CS# low on channel {channel} while pwr_ack and pwr_req are high")


class PwrBench(TrafficBench):
    """Traffic bench with the power handshake, training and prediction helpers."""

    def __init__(self, dut, seed, eye=None, **env_args):
        super().__init__(dut, seed, eye=eye or strict_eyes(seed), **env_args)
        self.sb = PwrScoreboard(self.model, log=dut._log)
        self.model.forget_on_dpd = True
        for cs in range(rm.NUM_CS):
            self.env.device(cs).dpd_unknown = True
        self.watch = None

    async def start(self, watchdog, regions=REGIONS, trained=True, monitor=True, watch=True, **fields):
        """Bring up every CS of ``regions``, then train them all when ``trained``.

        Without ``monitor`` the port monitor stops once the configuration is
        written, for long runs whose test checks its own data.
        """
        if trained:
            fields.setdefault("valid", 0)
        await super().start(watchdog, regions=regions, **fields)
        self.dut.pwr_req.value = 0
        if not monitor:
            self.monitor.stop()
            self.monitor = None
        if watch:
            self.watch = PowerWatch(self.env).start()
        await self.env.load_pattern()
        if trained and regions:
            await self.train(sum(1 << cs for cs in regions))

    # TRAINING
    async def train(self, mask, limit=250_000, pause_monitor=True):
        """Train the CS in ``mask`` and check that every one succeeded.

        The port monitor is paused meanwhile, because pattern reads carry no
        traffic and the monitor costs most of the run time. Traffic is drained
        first, since a posted write can still wait in the controller after its
        B and a paused monitor would miss its burst.
        """
        env = self.env
        if pause_monitor and self.monitor:
            if not self.quiet():
                await self.drain()
            self.monitor.stop()
        await env.write_reg("TRAIN", mask << rm.TRAIN_START_LSB)
        waited = 0
        while (await env.read_reg("TRAIN")) & mask << rm.TRAIN_START_LSB:
            if waited > limit:
                raise WatchdogTimeout(f"training of CS mask {mask:#x} still running after {limit} cycles")
            await ClockCycles(self.dut.clk, 256)
            waited += 260
        if pause_monitor and self.monitor:
            await self.resume_monitor()
        for cs in range(rm.NUM_CS):
            if mask >> cs & 1:
                status = await env.read_reg("CS_TR_STATUS", cs)
                reason = rm.REASON_NAMES[status >> rm.TR_REASON_LSB & 7]
                assert status >> rm.TR_DONE & 1 and not status >> rm.TR_FAIL & 1, \
                    f"training of CS{cs} ended with TR_STATUS {status:#x} ({reason})"
                self.model.set_valid(cs, True)
                if cs in env.cs_cfg:
                    env.cs_cfg[cs].valid = 1
        self.log.info("training of CS mask %#x done after about %d cycles", mask, waited)

    async def resume_monitor(self):
        """Restart the port monitor at an edge with every CS# high, since it cannot join a running burst."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if str(dut.phy0_cs_n.value) == "11" and str(dut.phy1_cs_n.value) == "11":
                break
        for channel in self.monitor.phy:
            channel.abort()
        self.monitor.start()

    # PREDICTION
    async def load_linear_prediction(self, enable=True):
        """One segment over every code, P(X) = X/16 taps, which is the eye model's own sensor coefficient.

        The tables are RAM and undefined after power-up, so both cells are written to zero,
        which makes every code select segment 0.
        """
        env = self.env
        for entry in range(128):
            await env.write_addr(rm.REG_PRED_BASE + 0x200 + 4 * entry, 0)
        for entry in range(256):
            await env.write_addr(rm.REG_PRED_BASE + 0x400 + 4 * entry, 0)
        await env.write_addr(SEG_C0, 0)
        await env.write_addr(SEG_C1, 1 << 15)
        await env.write_addr(SEG_C2, 0)
        await env.write_addr(SEG_LG, 10)
        if enable:
            await env.write_reg("PRED_CTRL", 1 << rm.PRED_EN)

    # POWER HANDSHAKE
    def request(self, level):
        self.dut.pwr_req.value = level

    async def wait_ack(self, level, limit=60_000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if str(dut.pwr_ack.value) == str(level):
                return self.watch.cycle()
        raise WatchdogTimeout(f"pwr_ack not {level} within {limit} cycles")

    async def enter(self, limit=60_000):
        self.request(1)
        return await self.wait_ack(1, limit)

    async def leave(self, limit=60_000):
        self.request(0)
        return await self.wait_ack(0, limit)

    async def set_modes(self, modes, hold=PWR_HOLD_RESET):
        await self.env.write_reg("PWR_CTRL", modes << rm.PWR_MODE_LSB | hold << rm.PWR_HOLD_LSB)

    async def power_status(self):
        return await self.env.read_reg("PWR_STATUS")

    async def check_wake_clean(self, mask):
        """No verify failed, nothing retrained, and every CS of ``mask`` is awake again."""
        status = await self.power_status()
        err = await self.env.read_reg("ERR")
        for cs in range(rm.NUM_CS):
            if mask >> cs & 1:
                state = status >> 2 * cs & 3
                assert state == PS_AWAKE, f"CS{cs} in power state {state} after the wake (PWR_STATUS {status:#x})"
        assert not status >> PWR_RETRAINED_LSB & mask, f"a wake verify failed and training ran (PWR_STATUS {status:#x})"
        failed = (err >> rm.ERR_VERIFY_FAIL_LSB & mask) | (err >> rm.ERR_WAKE_ERR_LSB & mask)
        assert not failed, f"ERR {err:#x} shows a failed verify or wake"

    def add_checks(self, checks):
        super().add_checks(checks)
        errors = self.watch.errors if self.watch else []
        checks.expect(not errors, "handshake", lambda: f"{len(errors)} power handshake errors, first: {errors[0]}")

    # PHY VIEW
    def bursts(self, cs, kind=None, after=0, before=None):
        """PHY model burst summaries of ``cs`` that ended in [after, before]."""
        result = []
        for burst in self.env.phy[cs >> 1].bursts:
            if burst["cs"] != cs or burst["end"] < after or (before is not None and burst["end"] > before):
                continue
            if kind is None or burst["kind"] == kind:
                result.append(burst)
        return result

    def hold_before(self, burst):
        """max(HMIN, 1) of the CS that ended the burst before ``burst`` on its channel, which both CS# wait
        out before ``burst`` starts. With no burst before it, 1."""
        ended = [b for b in self.env.phy[burst["cs"] >> 1].bursts if b["end"] <= burst["start"]]
        last = max(ended, key=lambda b: b["end"], default=None)
        return max(last["hmin"], 1) if last is not None else 1

    def sleep_entries(self, cs, after=0, before=None):
        return [burst for burst in self.bursts(cs, "reg", after, before) if burst["word_addr"] == pm.DEV_REG_PWR]

    # PARTIAL WRITES
    async def partial_write(self, address, beats, sent, awid=0):
        """AW of ``beats`` beats with only ``sent`` W beats; returns a coroutine function that sends the rest and takes B."""
        master = self.env.sys.write_if
        await master.wait()
        data = [self.rng.getrandbits(64) for _ in range(beats)]
        paused = _responses_paused(master, "_process_write_resp_cr", master._process_write_resp)
        paused.__enter__()
        aw = master.aw_channel._transaction_obj()
        aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, address, beats - 1, 3, 1
        await master.aw_channel.send(aw)

        async def send(first, last):
            for index in range(first, last):
                w = master.w_channel._transaction_obj()
                w.wdata, w.wstrb, w.wlast = data[index], 0xFF, int(index == beats - 1)
                await master.w_channel.send(w)
            await master.w_channel.wait()

        await send(0, sent)

        async def finish():
            await send(sent, beats)
            b = await master.b_channel.recv()
            paused.__exit__(None, None, None)
            return int(b.bresp)

        return finish

    # RESET
    async def reset_now(self, cycles=5):
        """Assert rst_n at the next edge with pwr_req low; the caller releases it."""
        phys = self.env.phy
        marks = [len(phy.errors) for phy in phys]
        for phy in phys:
            phy.raise_on_error = False
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.request(0)
        self.env.cs_cfg = {}
        for phy in phys:
            phy.forget_limits()
        await ClockCycles(self.dut.clk, cycles)
        for phy, mark in zip(phys, marks):
            for error in [e for e in phy.errors[mark:] if any(text in e for text in RESET_CUT_MESSAGES)]:
                self.log.info("burst cut by reset: %s", error)
                phy.errors.remove(error)
            phy.raise_on_error = True

    async def release_with_accesses(self, label):
        """Release rst_n with a request on every port presented in the first cycle after reset ends."""
        dut = self.dut
        first = [
            self.read(0x100, 32, arid=1),
            self.fetch(UNMAPPED, 64, arid=2),
            self.write(0x200, self.data(16), awid=3),
        ]
        apb = cocotb.start_soon(self.env.read_reg("PWR_STATUS"))
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        presented = (int(dut.sys_arvalid.value), int(dut.xip_arvalid.value), int(dut.sys_awvalid.value),
                     int(dut.apb_psel.value))
        assert presented == (1, 1, 1, 1), f"{label}: requests not presented in the first cycle after reset {presented}"
        results = await self.wait(*first)
        expected = [tlm.RESP_SLVERR, tlm.RESP_DECERR, tlm.RESP_SLVERR]
        for result, resp in zip(results, expected):
            assert int(result.resp) == resp, f"{label}: first access after reset got {result.resp}, expected {tlm.RESP_NAMES[resp]}"
        status = await apb
        assert status == PWR_STATUS_RESET, f"{label}: PWR_STATUS {status:#x} after reset, expected {PWR_STATUS_RESET:#x}"
        self.check(f"{label}, first accesses after reset")
