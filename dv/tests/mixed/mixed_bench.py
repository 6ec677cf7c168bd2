import os
import random
from collections import deque
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge

from env import regmap as rm
from env.els_env import WatchdogTimeout
from model import tlm, tlm_regs
from pwr.pwr_bench import PS_ASLEEP, PS_AWAKE, PWR_ACK, PwrBench, PwrScoreboard
from traffic.bench import REGIONS, UNMAPPED, RandomTraffic

# PROGRESS BOUNDS, in cycles
# A sleep cycle or a ratio switch may hold traffic behind a full training of both
# CS of a channel (40,000 cycles each at most), so the hang bounds leave room for
# two trainings plus the wake time and the verify reads.
TRAIN_BOUND = 40_000
ENTRY_BOUND = 2 * TRAIN_BOUND + 20_000
EXIT_BOUND = 2 * TRAIN_BOUND + 20_000
AGE_BOUND = 3 * TRAIN_BOUND + 30_000
COMMIT_BOUND = 3 * TRAIN_BOUND + 30_000

# SENSOR
CODE_START = 512
CODE_RANGE = (400, 640)
SENSOR_PERIOD = 1_000

# ERR BITS THAT NO RUN MAY SET
# The eye model keeps every window inside the code range at both ratios and every device
# drives RWDS, so no training, retraining or traffic read can fail.
ERR_NEVER_MASK = 0x3 << rm.ERR_TIMEOUT_LSB | 0xF << rm.ERR_TRAIN_FAIL_LSB | 0xF << rm.ERR_TRK_ERR_LSB \
    | 0xF << rm.ERR_WAKE_ERR_LSB
IRQ_ENABLES = 0x3 | 0xF << rm.ERR_REFUSED_LSB | 0xF << rm.ERR_TRAIN_FAIL_LSB | 0xF << rm.ERR_WAKE_ERR_LSB \
    | 0xF << rm.ERR_TRAIN_DONE_LSB

TR_DONE_MASK = 1 << rm.TR_DONE | 1 << rm.TR_FAIL | 0xF << rm.TR_REASON_LSB


class LockedApb:
    """Serializes APB transfers of concurrent tasks, because the master pairs read results by order."""

    def __init__(self, apb):
        self.apb = apb
        self.lock = Lock()

    async def read(self, *args, **kwargs):
        async with self.lock:
            return await self.apb.read(*args, **kwargs)

    async def write(self, *args, **kwargs):
        async with self.lock:
            return await self.apb.write(*args, **kwargs)

    def __getattr__(self, name):
        return getattr(self.apb, name)


class MixedScoreboard(PwrScoreboard):
    """Adds the port-wide B order and the age of every outstanding transaction."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.aw_order = deque()

    def apb(self, cycle, address, write, wdata, strb, rdata, slverr):
        # The register model must see training starts and the predictor enable, which make the
        # live codes move, even though the base class leaves those registers unchecked.
        if write and address & tlm_regs.ADDRESS_MASK in (tlm_regs.TRAIN, tlm_regs.PRED_CTRL):
            enabled = [cs for cs in range(tlm.NUM_CS) if self.model.cfg[cs].enabled]
            self.regs.write(address, wdata, strb, slverr, enabled)
        super().apb(cycle, address, write, wdata, strb, rdata, slverr)

    def sys_aw(self, cycle, wid, addr, length, size, burst):
        txn = super().sys_aw(cycle, wid, addr, length, size, burst)
        self.aw_order.append(txn)
        return txn

    def sys_b(self, cycle, bid, resp):
        if self.aw_order:
            oldest = self.aw_order[0]
            if oldest.wid != bid:
                self.error(f"B id {bid} while the oldest write without B is id {oldest.wid} at {oldest.addr:#x} "
                           f"(B must follow AW order over all IDs)")
            queue = self.sys_writes.get(bid)
            if queue:
                self.aw_order.remove(queue[0])
        super().sys_b(cycle, bid, resp)

    def reset(self):
        super().reset()
        self.aw_order.clear()

    def oldest_start(self):
        starts = [txn.t_aw for queue in self.sys_writes.values() for txn in queue]
        starts += [txn.t_ar for queue in self.sys_reads.values() for txn in queue]
        starts += [txn.t_ar for txn in self.xip_reads]
        return min(starts) if starts else None

    def touches(self, cs):
        """Some accepted transaction of ``cs`` has not answered, or a byte is still owed to its device."""
        txns = [txn for queue in self.sys_writes.values() for txn in queue]
        txns += [txn for queue in self.sys_reads.values() for txn in queue]
        txns += list(self.xip_reads)
        return any(txn.cs == cs for txn in txns) or bool(self.device_fifo[cs])


class HandshakeRules:
    """The pwr_req/pwr_ack four-phase rules, the device state at each edge of pwr_ack and the hang bounds.

    Sampled at every rising edge, with cycles counted as the PHY models count them.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.errors = []
        self.req = 0
        self.ack = 0
        self.entry_owed = False  # a pwr_req rise has not been answered by a pwr_ack rise yet
        self.exit_owed = False  # pwr_req fell after pwr_ack rose
        self.req_rise = None
        self.req_fall = None
        self.req_rises = 0
        self.ack_rises = 0
        self.ack_falls = 0
        self.crossings = dict(withdrawn=0, raised_again=0)
        self.modes = 0
        self.entry_bound = ENTRY_BOUND
        self.enabled = set()
        self.unsure = set()  # CS whose EN commit is pending, so their sleep state is not judged
        self._check_awake_at = None
        self._task = None

    def cycle(self):
        return self.bench.env.phy[0].cycle

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle()}: {text}")
            self.dut._log.error("handshake rules: cycle %d: %s", self.cycle(), text)

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def asleep(self):
        """A sleep cycle is in progress: from pwr_req rising until pwr_ack falls."""
        return bool(self.req or self.ack or self.entry_owed or self.exit_owed)

    def clear(self):
        self.req = 0
        self.ack = 0
        self.entry_owed = False
        self.exit_owed = False
        self.req_rise = None
        self.req_fall = None
        self._check_awake_at = None

    async def _run(self):
        dut = self.dut
        bench = self.bench
        while True:
            await RisingEdge(dut.clk)
            cycle = self.cycle()
            if str(dut.rst_n.value) != "1":
                if str(dut.pwr_ack.value) != "0":
                    self.error("pwr_ack high during reset")
                self.clear()
                continue
            try:
                req, ack = int(dut.pwr_req.value), int(dut.pwr_ack.value)
            except ValueError:
                self.error("pwr_req or pwr_ack is X")
                continue

            # REQUEST EDGES
            if req and not self.req:
                self.req_rise = cycle
                self.req_rises += 1
                if self.ack:
                    self.crossings["raised_again"] += 1
                else:
                    self.entry_owed = True
            if not req and self.req:
                self.req_fall = cycle
                if self.ack:
                    self.exit_owed = True
                elif self.entry_owed:
                    self.crossings["withdrawn"] += 1

            # ACKNOWLEDGE EDGES
            if ack and not self.ack:
                self.ack_rises += 1
                if not self.entry_owed:
                    self.error("pwr_ack rose with no pwr_req rise to answer")
                self.entry_owed = False
                self.exit_owed = not req
                self._entered(cycle)
            if not ack and self.ack:
                self.ack_falls += 1
                if not self.exit_owed:
                    self.error("pwr_ack fell with no pwr_req fall to answer")
                self.exit_owed = False
                if req:
                    self.entry_owed = True  # raised again before the exit ended: a new entry follows
                self._check_awake_at = cycle + 2
            self.req, self.ack = req, ack

            # DEVICES AFTER THE WAKE
            if self._check_awake_at is not None and cycle >= self._check_awake_at:
                self._check_awake_at = None
                for cs in sorted(self.enabled - self.unsure):
                    state = bench.env.device(cs).state
                    if state != "awake":
                        self.error(f"CS{cs} is {state} after pwr_ack fell")

            # HANG BOUNDS
            if self.entry_owed and self.req_rise is not None and cycle - self.req_rise > self.entry_bound:
                self.error(f"pwr_ack has not risen {self.entry_bound} cycles after pwr_req rose")
                self.req_rise = None
            if self.exit_owed and self.req_fall is not None and cycle - self.req_fall > EXIT_BOUND:
                self.error(f"pwr_ack has not fallen {EXIT_BOUND} cycles after pwr_req fell")
                self.req_fall = None
            if cycle % 256 == 0:
                oldest = bench.sb.oldest_start()
                if oldest is not None and bench.monitor is not None and bench.monitor.cycle - oldest > AGE_BOUND:
                    self.error(f"a transaction accepted at monitor cycle {oldest} has not answered in {AGE_BOUND} cycles")

    def _entered(self, cycle):
        """Every enabled CS has taken its sleep template and no written byte is still owed to a device."""
        bench = self.bench
        owed = bench.sb.owed_device_bytes()
        if owed:
            self.error(f"pwr_ack rose with {owed} written bytes not yet on their devices")
        for cs in sorted(self.enabled - self.unsure):
            want = "hs" if self.modes >> cs & 1 else "dpd"
            state = bench.env.device(cs).state
            if state != want:
                self.error(f"CS{cs} is {state} when pwr_ack rose, PWR_CTRL.MODE asks for {want}")


class MixedTraffic(RandomTraffic):
    """Random traffic on both ports over a small window of the CS in ``targets``.

    XIP reads walk lines in order half of the time, so some hit a prefetched line.
    Each event is kept with its CS, so a CS can be drained before its region changes.
    """

    def __init__(self, bench, seed, targets, window=0x800, **kwargs):
        super().__init__(bench, seed, window=window, **kwargs)
        self.targets = set(targets)
        self.pending = []  # (cs, event)
        self.cursor = {cs: REGIONS[cs] for cs in REGIONS}
        self.stopped = False
        self._cs = None

    def _address(self, length):
        rng = self.rng
        cs = self._cs
        offset = rng.randrange(self.window - length)
        address = REGIONS[cs] + offset
        if (address & 0xFFF) + length > 0x1000:
            address = (address & ~0xFFF) + 0x1000 - length
        return address

    def _shape(self, write):
        rng = self.rng
        if rng.random() < 0.2:
            return super()._shape(write)
        size = rng.choice([0, 2, 3, 3, 3, 3])
        length = rng.choice([1, 2, 3, 5, 8, 16, 24, 32, 64, 64, 100, 128, 200, 520])
        length = min(length, 64 << size)
        address = self._address(length)
        if rng.random() < 0.5:
            address &= ~((1 << size) - 1)
        return address, length, size, tlm.BURST_INCR

    def issue(self, choices):
        """Start one transaction to a CS of ``choices``; returns its event.

        Most system IDs are kept to one channel, because a read or write of an ID that is
        outstanding on the other channel holds every later request of the port.
        """
        rng = self.rng
        bench = self.bench
        cs = self._cs = rng.choice(choices)
        roll = rng.random()
        if roll < self.xip_share * 0.5:
            base = REGIONS[cs]
            line = self.cursor[cs]
            self.cursor[cs] = line + 64 if line + 128 - base <= self.window else base
            length = rng.choice([8, 32, 64, 64, 128])
            offset = rng.randrange(0, 64, 8) if length < 64 else 0
            return bench.fetch(line + offset, length, arid=rng.randrange(16))
        port = "xip" if roll < self.xip_share else ("write" if roll < self.xip_share + self.write_share else "read")
        address, length, size, burst = self._shape(port == "write")
        error = rng.random()
        if error < self.error_rate / 2:
            address = UNMAPPED + (address & 0xFFFF)
        elif error < self.error_rate:
            burst = tlm.BURST_FIXED
            length = min(length, 16 << size)
        ident = rng.randrange(8) if rng.random() < 0.3 else (cs >> 1) * 4 + rng.randrange(4)
        if port == "write":
            return bench.write(address, bench.data(length), awid=ident, size=size, burst=burst)
        if port == "read":
            return bench.read(address, length, arid=ident, size=size, burst=burst)
        return bench.fetch(address, length, arid=rng.randrange(16), size=size, burst=burst)

    def idle_for(self, cs):
        self.pending = [(owner, event) for owner, event in self.pending if not event.is_set()]
        return not any(owner == cs for owner, _event in self.pending) and not self.bench.sb.touches(cs)

    async def run_forever(self, in_flight=12, per_cs=5):
        """Keep traffic going; a CS whose traffic is held takes at most ``per_cs`` of the slots."""
        rng = self.rng
        clk = self.bench.dut.clk
        while not self.stopped:
            self.pending = [(cs, event) for cs, event in self.pending if not event.is_set()]
            held = {cs: sum(1 for owner, _event in self.pending if owner == cs) for cs in self.targets}
            choices = sorted(cs for cs in self.targets if held[cs] < per_cs)
            if len(self.pending) >= in_flight or not choices:
                await ClockCycles(clk, 4)
                continue
            event = self.issue(choices)
            self.pending.append((self._cs, event))
            if rng.random() < 0.05:
                await ClockCycles(clk, rng.randrange(1, 40))
            else:
                await RisingEdge(clk)

    async def settle(self, limit=AGE_BOUND):
        self.stopped = True
        waited = 0
        while any(not event.is_set() for _cs, event in self.pending):
            if waited > limit:
                raise WatchdogTimeout(f"traffic not answered {limit} cycles after it stopped")
            await ClockCycles(self.bench.dut.clk, 16)
            waited += 16


class MixedBench(PwrBench):
    """Power bench with random traffic, firmware actions and sleep cycles running at once."""

    def __init__(self, dut, seed, css=(0, 1, 2, 3), **env_args):
        super().__init__(dut, seed, **env_args)
        self.sb = MixedScoreboard(self.model, log=dut._log)
        self.css = tuple(css)
        self.rng = random.Random(f"mixed:{seed}")
        self.rules = None
        self.traffic = None
        self.traffic_task = None
        self.power_task = None
        self.sensor_task = None
        self.code = CODE_START
        self.ck_div = {cs: 0 for cs in self.css}
        self.enabled = set(self.css)
        self.err_expected = 0  # ERR bits that must be set now
        self.committing = False
        self.fields = {}
        self.counts = {}
        self.resets = 0

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    async def start(self, watchdog, **fields):
        self.fields = dict(fields)
        await super().start(watchdog, regions={cs: REGIONS[cs] for cs in self.css}, **fields)
        self.env.apb = LockedApb(self.env.apb)
        self.rules = HandshakeRules(self).start()
        self.rules.enabled = set(self.css)
        # The bench drives the sensor itself, so a harness that has its own sensor stops it
        self.env.stop_sensor()
        self.dut.temp_valid.value = 0
        await self.firmware_after_reset(load_tables=True)

    async def firmware_after_reset(self, load_tables):
        """Interrupt enables and the predictor. The tables survive a reset, so they are loaded only once."""
        env = self.env
        await env.write_reg("IRQ_EN", IRQ_ENABLES)
        await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
        self.err_expected = 0
        if load_tables:
            await self.load_linear_prediction(enable=False)
        await self.report_code(self.code)
        await env.write_reg("PRED_CTRL", 1 << rm.PRED_EN)

    # SENSOR
    async def report_code(self, code):
        """One sensor reading, with the eyes moved to the code before the controller sees it."""
        dut = self.dut
        self.code = code
        for phy in self.env.phy:
            for device in phy.devices:
                device.eye.set_temperature(code)
        await FallingEdge(dut.clk)
        dut.temp_code.value = code
        dut.temp_valid.value = 1
        await FallingEdge(dut.clk)
        dut.temp_valid.value = 0

    async def sensor(self):
        while True:
            await ClockCycles(self.dut.clk, SENSOR_PERIOD)
            await self.report_code(self.code)

    # TRAFFIC
    def start_traffic(self, seed, **kwargs):
        self.traffic = MixedTraffic(self, seed, self.enabled | set(self.css), **kwargs)
        self.traffic_task = cocotb.start_soon(self.traffic.run_forever())

    async def keep_away(self, cs, limit=AGE_BOUND):
        """Stop new traffic to ``cs`` and wait until nothing of it is outstanding."""
        self.traffic.targets.discard(cs)
        waited = 0
        while not self.traffic.idle_for(cs):
            if waited > limit:
                raise WatchdogTimeout(f"traffic to CS{cs} not drained after {limit} cycles")
            await ClockCycles(self.dut.clk, 16)
            waited += 16

    # COMMITS
    def cfg_word(self, cs, enable=None, ck_div=None):
        cfg = self.env.cs_cfg[cs]
        return rm.cs_cfg(cfg.enable if enable is None else enable, cfg.var_lat, cfg.wrap_mode,
                         cfg.ck_div if ck_div is None else ck_div, cfg.lat, cfg.wrap_lg, cfg.size_lg, cfg.page_lg)

    async def commit_cs(self, cs, enable=None, ck_div=None, send=False, refused=False):
        """Write CFG of ``cs`` and commit it, leaving the live codes alone; returns the cycles it took."""
        env = self.env
        self.rules.unsure.add(cs)
        if ck_div is not None and not refused:
            # Until the switch ends, bursts at either ratio may run, so the model takes the longer clk/2 limit
            self.model.cfg[cs] = replace(self.model.cfg[cs], ck_div=0)
        await env.write_reg("CS_CFG", self.cfg_word(cs, enable, ck_div), cs)
        start = self.cycle
        self.committing = True
        await env.commit(1 << cs, (1 << cs) if send else 0, expect_refused=refused, limit=COMMIT_BOUND)
        self.committing = False
        took = self.cycle - start
        if not refused:
            cfg = env.cs_cfg[cs]
            if enable is not None:
                cfg.enable = enable
            if ck_div is not None:
                cfg.ck_div = ck_div
            self.model.cfg[cs] = replace(self.model.cfg[cs], enabled=bool(cfg.enable), ck_div=cfg.ck_div)
            self.ck_div[cs] = cfg.ck_div
            if cfg.enable:
                self.enabled.add(cs)
            else:
                self.enabled.discard(cs)
            self.rules.enabled = set(self.enabled)
        self.rules.unsure.discard(cs)
        return took

    # CHECKS
    async def check_interrupt(self, context):
        """IRQ is ERR & IRQ_EN, irq follows IRQ, and ERR holds exactly the events the run caused."""
        env = self.env
        before = await env.read_reg("IRQ")
        await RisingEdge(self.dut.clk)
        pin = int(self.dut.irq.value)
        after = await env.read_reg("IRQ")
        err = await env.read_reg("ERR")
        enables = await env.read_reg("IRQ_EN")
        if before and not pin:
            self.rules.error(f"{context}: irq low while IRQ read {before:#x}")
        if not after and pin:
            self.rules.error(f"{context}: irq high while IRQ read 0 just after")
        if after & ~(err & enables):
            self.rules.error(f"{context}: IRQ {after:#x} has bits outside ERR {err:#x} & IRQ_EN {enables:#x}")
        if err & ERR_NEVER_MASK:
            self.rules.error(f"{context}: ERR {err:#x} shows a timeout, failed training, tracker error or wake error")
        missing = self.err_expected & ~err
        if missing:
            self.rules.error(f"{context}: ERR {err:#x} lacks the expected bits {missing:#x}")
        return err

    async def clear_err(self, bits):
        await self.env.write_reg("ERR", bits)
        self.err_expected &= ~bits
        err = await self.env.read_reg("ERR")
        if err & bits & (0xF << rm.ERR_REFUSED_LSB):
            self.rules.error(f"ERR {err:#x}: REFUSED bits {bits:#x} not cleared by writing one")

    def add_checks(self, checks):
        super().add_checks(checks)
        errors = self.rules.errors if self.rules else []
        checks.expect(not errors, "rules", lambda: f"{len(errors)} rule errors, first: {errors[0]}")

    # RESET
    async def reset_under_traffic(self):
        """Reset with traffic running, then firmware brings every CS up again and retrains it."""
        self.resets += 1
        self.traffic.stopped = True
        if self.traffic_task:
            self.traffic_task.cancel()
        await self.reset_now()
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)
        self.check("first cycles after reset")
        self.ck_div = {cs: 0 for cs in self.css}
        self.enabled = set(self.css)
        self.rules.enabled = set(self.css)
        await self.env.load_templates()
        await self.env.load_pattern()
        for cs in self.css:
            await self.configure(cs, base=REGIONS[cs], **{**self.fields, "valid": 0})
        await self.train(sum(1 << cs for cs in self.css), pause_monitor=False)
        await self.firmware_after_reset(load_tables=False)


class Conductor:
    """Random firmware and SoC actions at random moments, each checked against the specification."""

    ACTIONS = (("temperature", 6), ("commit", 3), ("refused", 1), ("ratio", 2), ("train", 1), ("tset", 1),
               ("toggle", 2), ("not_ready", 1), ("status", 2))

    def __init__(self, bench, seed, gap=(300, 2500), actions=None, reset_at=()):
        self.bench = bench
        self.rng = random.Random(f"conductor:{seed}")
        self.gap = gap
        self.weights = dict(actions or self.ACTIONS)
        self.reset_at = sorted(reset_at)

    async def run(self, cycles):
        bench = self.bench
        end = bench.cycle + cycles
        names = sorted(self.weights)
        weights = [self.weights[name] for name in names]
        while bench.cycle < end or self.reset_at:
            await ClockCycles(bench.dut.clk, self.rng.randint(*self.gap))
            if self.reset_at and bench.cycle >= self.reset_at[0]:
                self.reset_at.pop(0)
                await self.reset()
                continue
            name = self.rng.choices(names, weights)[0]
            bench.count(name)
            bench.log.info("mixed: cycle %d: %s (%d reads, %d writes so far, %d in flight)", bench.cycle, name,
                           bench.sb.read_count, bench.sb.write_count, len(bench.traffic.pending))
            await getattr(self, name)()
            bench.check(f"after {name} at cycle {bench.cycle}")

    async def temperature(self):
        bench = self.bench
        step = self.rng.randint(4, 16) * self.rng.choice((-1, 1))
        code = bench.code + step
        if not CODE_RANGE[0] <= code <= CODE_RANGE[1]:
            code = bench.code - step
        await bench.report_code(code)

    def pick(self, enabled=True):
        pool = sorted(bench_cs for bench_cs in self.bench.css if (bench_cs in self.bench.enabled) == enabled)
        return self.rng.choice(pool) if pool else None

    async def commit(self):
        cs = self.rng.choice(self.bench.css)
        await self.bench.commit_cs(cs, send=self.rng.random() < 0.5)

    async def refused(self):
        """A commit whose shadow TIMEOUT is 0 is refused and sets ERR.REFUSED, which raises irq."""
        bench = self.bench
        env = bench.env
        cs = self.rng.choice(bench.css)
        cfg = env.cs_cfg[cs]
        await env.write_reg("CS_TIMING", rm.cs_timing(cfg.cs_max, cfg.hmin, 0), cs)
        await bench.commit_cs(cs, refused=True)
        bench.err_expected |= 1 << (rm.ERR_REFUSED_LSB + cs)
        await env.write_reg("CS_TIMING", cfg.timing_word(), cs)
        await bench.check_interrupt(f"refused commit of CS{cs}")
        await bench.clear_err(1 << (rm.ERR_REFUSED_LSB + cs))
        await bench.check_interrupt(f"REFUSED of CS{cs} cleared")

    async def ratio(self):
        """Flip CK_DIV of an enabled CS. The first switch to a ratio trains, later ones load the stored set."""
        bench = self.bench
        cs = self.pick()
        if cs is None:
            return
        ratio = 1 - bench.ck_div[cs]
        stored = await bench.env.read_addr(rm.tset_addr(cs, ratio, 0)) >> rm.TS_VALID & 1
        sleeps = bench.rules.req_rises
        took = await bench.commit_cs(cs, ck_div=ratio, send=True)
        status = await bench.env.read_reg("CS_TR_STATUS", cs)
        strobe = await bench.env.read_reg("CS_STROBE", cs)
        alone = bench.rules.req_rises == sleeps and not bench.rules.asleep()
        bench.log.info("mixed: CS%d switched to ratio %d in %d cycles, stored set %s, TR_STATUS %#x%s", cs, ratio, took,
                       "valid" if stored else "not valid", status, "" if alone else ", a sleep cycle overlapped")
        if status & TR_DONE_MASK != 1 << rm.TR_DONE or not strobe >> rm.STROBE_VALID & 1:
            bench.rules.error(f"CS{cs} after the switch to ratio {ratio}: TR_STATUS {status:#x}, STROBE {strobe:#x}")
        paths = status >> rm.TR_VERIFIED & 3
        # MIXED_AVOID=switch only logs the known path-bit miss, so a sweep can look past it
        report = bench.log.warning if "switch" in os.environ.get("MIXED_AVOID", "") else bench.rules.error
        if alone and not stored and paths:
            report(f"CS{cs}: switch to ratio {ratio} with no valid stored set left TR_STATUS {status:#x}, "
                   f"a plain training leaves VERIFIED and RETRAINED at 0")
        if alone and stored and paths not in (1, 2):
            bench.rules.error(f"CS{cs}: switch to ratio {ratio} with a valid stored set left TR_STATUS {status:#x}, "
                              f"exactly one of VERIFIED and RETRAINED expected")

    async def train(self):
        bench = self.bench
        cs = self.pick()
        if cs is None:
            return
        await bench.train(1 << cs, limit=COMMIT_BOUND, pause_monitor=False)
        bench.err_expected |= 1 << (rm.ERR_TRAIN_DONE_LSB + cs)
        await bench.check_interrupt(f"training of CS{cs}")
        await bench.clear_err(0xF << rm.ERR_TRAIN_DONE_LSB | 0xF << rm.ERR_VERIFY_FAIL_LSB)

    async def not_ready(self):
        """A training start for a disabled CS fails at once with NOT_READY."""
        bench = self.bench
        cs = self.pick(enabled=False)
        if cs is None:
            return
        await bench.env.write_reg("TRAIN", 1 << cs)
        status = await bench.env.read_reg("CS_TR_STATUS", cs)
        train = await bench.env.read_reg("TRAIN")
        if status & (TR_DONE_MASK | 1 << rm.TR_BUSY) != 1 << rm.TR_FAIL | rm.REASON_NOT_READY << rm.TR_REASON_LSB \
                or train >> cs & 1:
            bench.rules.error(f"training start for disabled CS{cs}: TR_STATUS {status:#x}, TRAIN {train:#x}")
        err = await bench.env.read_reg("ERR")
        if not err >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1:
            bench.rules.error(f"training start for disabled CS{cs} left ERR.TRAIN_FAIL clear ({err:#x})")
        await bench.env.write_reg("ERR", 1 << (rm.ERR_TRAIN_FAIL_LSB + cs))

    async def tset(self):
        """Firmware saves a stored set and writes it back, as a save and restore would."""
        env = self.bench.env
        cs = self.rng.choice(self.bench.css)
        ratio = self.rng.randrange(2)
        words = [await env.read_addr(rm.tset_addr(cs, ratio, word)) for word in range(4)]
        for word, value in enumerate(words):
            await env.write_addr(rm.tset_addr(cs, ratio, word), value)

    async def toggle(self):
        """Disable an enabled CS or enable a disabled one, with no traffic to it outstanding."""
        bench = self.bench
        cs = self.rng.choice(bench.css)
        enable = 0 if cs in bench.enabled else 1
        if enable == 0 and len(bench.enabled) == 1:
            return
        await bench.keep_away(cs)
        await bench.commit_cs(cs, enable=enable, send=bool(enable))
        bench.traffic.targets.add(cs)
        if enable:
            status = await bench.env.read_reg("CS_TR_STATUS", cs)
            if status & TR_DONE_MASK != 1 << rm.TR_DONE:
                bench.rules.error(f"CS{cs} enabled again with TR_STATUS {status:#x}")

    async def status(self):
        await self.bench.check_interrupt("status check")

    async def reset(self):
        bench = self.bench
        bench.log.info("mixed: cycle %d: reset under traffic", bench.cycle)
        bench.count("reset")
        if bench.power_task:
            bench.power_task.cancel()
        await bench.reset_under_traffic()
        bench.start_traffic(self.rng.randrange(1 << 30))
        bench.power_task = cocotb.start_soon(PowerDriver(bench, self.rng.randrange(1 << 30)).run())


class PowerDriver:
    """Sleep cycles at random moments: plain, withdrawn before pwr_ack, raised again before the exit ends,
    and started during an XIP burst or while a write still owes data."""

    KINDS = ("plain", "plain", "withdrawn", "raised_again", "xip", "owed")

    def __init__(self, bench, seed, gap=(2_000, 8_000), kinds=None):
        self.bench = bench
        self.rng = random.Random(f"power:{seed}")
        self.gap = gap
        self.kinds = list(kinds) if kinds else None  # taken in turn when given, else drawn

    async def wait_ack(self, level, bound):
        dut = self.bench.dut
        for _ in range(bound):
            await RisingEdge(dut.clk)
            if str(dut.pwr_ack.value) == str(level):
                return
        raise WatchdogTimeout(f"pwr_ack not {level} within {bound} cycles")

    async def settle(self):
        """Lower pwr_req and let any sleep cycle in progress end."""
        bench = self.bench
        if bench.rules.entry_owed:
            await self.wait_ack(1, bench.rules.entry_bound)
        bench.request(0)
        await self.wait_ack(0, EXIT_BOUND)

    async def trigger(self, kind, limit=5_000):
        dut = self.bench.dut
        sb = self.bench.sb
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if kind == "xip" and str(dut.xip_rvalid.value) == "1" and str(dut.xip_rlast.value) == "0":
                return True
            if kind == "owed" and sb.sys_aw_waiting_data:
                return True
        return False

    async def run(self):
        while True:
            await ClockCycles(self.bench.dut.clk, self.rng.randint(*self.gap))
            await self.sleep_cycle()

    async def sleep_cycle(self, kind=None):
        """One sleep cycle of ``kind``, or of the next kind in turn or drawn."""
        bench = self.bench
        env = bench.env
        rng = self.rng
        modes = rng.randrange(16)
        await env.write_reg("PWR_CTRL", modes << rm.PWR_MODE_LSB | 16 << rm.PWR_HOLD_LSB)
        bench.rules.modes = modes
        if kind is None:
            kind = self.kinds.pop(0) if self.kinds else rng.choice(self.KINDS)
        if kind in ("xip", "owed") and not await self.trigger(kind):
            kind = "plain"
        # MIXED_AVOID=commit keeps sleep cycles out of commits, so a sweep can look past that known hang
        while "commit" in os.environ.get("MIXED_AVOID", "") and bench.committing:
            await ClockCycles(bench.dut.clk, 16)
        bench.count(f"sleep {kind}")
        bench.log.info("mixed: cycle %d: sleep cycle (%s), modes %#x", bench.cycle, kind, modes)
        bench.request(1)
        if kind == "withdrawn":
            await ClockCycles(bench.dut.clk, rng.randint(1, 60))
            bench.request(0)
            await self.wait_ack(1, bench.rules.entry_bound)
            await self.wait_ack(0, EXIT_BOUND)
            return
        await self.wait_ack(1, bench.rules.entry_bound)
        bench.log.info("mixed: cycle %d: pwr_ack rose", bench.cycle)
        await self.asleep_status()
        await ClockCycles(bench.dut.clk, rng.randint(100, 2_000))
        bench.request(0)
        if kind == "raised_again":
            await ClockCycles(bench.dut.clk, rng.randint(1, 400))
            bench.request(1)
            await self.wait_ack(0, EXIT_BOUND)
            await self.wait_ack(1, bench.rules.entry_bound)
            await ClockCycles(bench.dut.clk, rng.randint(50, 500))
            bench.request(0)
        await self.wait_ack(0, EXIT_BOUND)
        bench.log.info("mixed: cycle %d: sleep cycle ended", bench.cycle)
        await self.awake_status()

    async def asleep_status(self):
        bench = self.bench
        status = await bench.power_status()
        if str(bench.dut.pwr_req.value) != "1":
            return
        if not status >> PWR_ACK & 1:
            bench.rules.error(f"PWR_STATUS {status:#x} while asleep lacks ACK")
        for cs in sorted(bench.rules.enabled - bench.rules.unsure):
            state = status >> 2 * cs & 3
            if state != PS_ASLEEP:
                bench.rules.error(f"CS{cs} in power state {state} while asleep (PWR_STATUS {status:#x})")

    async def awake_status(self):
        bench = self.bench
        status = await bench.power_status()
        if str(bench.dut.pwr_req.value) != "0" or str(bench.dut.pwr_ack.value) != "0":
            return
        for cs in sorted(bench.rules.enabled - bench.rules.unsure):
            state = status >> 2 * cs & 3
            if state != PS_AWAKE:
                bench.rules.error(f"CS{cs} in power state {state} after the wake (PWR_STATUS {status:#x})")


async def run_mixed(dut, seed, cycles, css=(0, 1, 2, 3), ready=0.3, valid=0.25, reset_at=(), actions=None,
                    power_gap=(2_000, 8_000), action_gap=(300, 2_500), sleep_kinds=None, entry_bound=ENTRY_BOUND,
                    **fields):
    """Bring up, train, then ``cycles`` of random traffic with firmware actions and sleep cycles; drain and check."""
    bench = MixedBench(dut, seed, css=css)
    await bench.start(watchdog=cycles * 4 + 400_000, **fields)
    bench.rules.entry_bound = entry_bound
    bench.sensor_task = cocotb.start_soon(bench.sensor())
    bench.env.set_backpressure(ready=ready, valid=valid, burst=(1, 6))
    bench.start_traffic(seed)
    bench.power_task = cocotb.start_soon(PowerDriver(bench, seed, gap=power_gap, kinds=sleep_kinds).run())
    conductor = Conductor(bench, seed, gap=action_gap, actions=actions,
                          reset_at=[bench.cycle + at for at in reset_at])
    await conductor.run(cycles)

    # WIND DOWN
    bench.power_task.cancel()
    driver = PowerDriver(bench, seed)
    await driver.settle()
    if not bench.rules.ack_rises:
        # The reset can cut the only sleep cycle of a run before pwr_ack rises, so one more runs here
        await driver.sleep_cycle("plain")
    await bench.traffic.settle()
    bench.clear_backpressure()
    bench.sensor_task.cancel()
    await bench.check_interrupt("end of run")
    await bench.finish(limit=AGE_BOUND)
    bench.rules.stop()
    bench.check("end of run")
    summary = ", ".join(f"{name} {count}" for name, count in sorted(bench.counts.items()))
    bench.log.info("mixed seed %d: %d reads, %d writes checked; actions: %s; crossings %s; pwr_ack rose %d times",
                   seed, bench.sb.read_count, bench.sb.write_count, summary, bench.rules.crossings, bench.rules.ack_rises)
    assert bench.sb.read_count + bench.sb.write_count > 0, "no transaction was checked"
    assert bench.rules.ack_rises > 0, "no sleep cycle completed"
    return bench
