"""Register block tests: map, access rules, errors, commit sequence, maintenance ops, templates,
training status, stored sets, tracker, predictor and power registers."""
import pathlib
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import regs_model as rm

CLK_NS = 3
NUM_CH = 2

# Per-CS port fields: name -> (port, width)
ACTIVE_PORTS = {
    "base": ("rg_cs_base", 20),
    "size_lg": ("rg_cs_size_lg", 4),
    "en": ("rg_cs_en", 1),
    "var_lat": ("rg_cs_var_lat", 1),
    "lat": ("rg_cs_lat", 5),
    "wrap_mode": ("rg_cs_wrap_mode", 1),
    "wrap_lg": ("rg_cs_wrap_lg", 3),
    "ck_div": ("rg_cs_ck_div", 1),
    "page_lg": ("rg_cs_page_lg", 4),
    "cs_max": ("rg_cs_cs_max", 12),
    "hmin": ("rg_cs_hmin", 4),
    "timeout": ("rg_cs_timeout", 8),
    "wake_pulse": ("rg_cs_wake_pulse", 16),
    "wake_time": ("rg_cs_wake_time", 24),
}
MAP_FIELDS = ("base", "size_lg", "en")  # a change of these flushes the XIP lines
WAKE_FIELDS = ("wake_pulse", "wake_time")  # show the committed values while a wake runs
LIVE_PORTS = {
    "strobe": ("dt_strobe", 8),
    "valid": ("dt_valid", 1),
    "deskew": ("dt_deskew", 40),
}

# Inputs from the channels, trackers, power manager and predictor, all idle at start
IDLE_INPUTS = {
    "tb_move_we": 0, "tb_move_strobe": 0, "dt_tracked": 0, "dt_early": 0, "dt_late": 0,
    "dt_pending": 0, "dt_drift": 0, "dt_probes": 0, "dt_fails": 0, "dt_starved": 0, "dt_err": 0,
    "dt_rate": 0, "dt_kref_e": 0, "dt_kref_l": 0, "dt_kref_ok": 0, "dt_offset": 0, "dt_acq": 0,
    "ma_allow_level": 0,
    "tr_busy": 0, "tr_done": 0, "tr_fail": 0, "tr_cs": 0, "tr_reason": 0, "tr_verified": 0,
    "tr_retrained": 0, "tr_taps_ck": 0, "tr_early": 0, "tr_late": 0, "tr_centre": 0,
    "tr_rxdly_we": 0, "tr_rxdly": 0, "tr_ts_we": 0, "tr_ts_idx": 0, "tr_ts_wdata": 0,
    "tr_ts_ridx": 0, "tr_sw_done": 0, "pm_close": 0, "pm_ack": 0, "pm_state": 0xAA,
    "pm_retrained": 0, "pm_vf_fail_evt": 0, "pm_wake_err_evt": 0, "pm_wake_done": 0,
    "pd_valid": 0, "pd_src": 0, "pd_code": 0, "pd_value": 0,
}


def field(dut, port, index, width):
    return int(getattr(dut, port).value) >> (index * width) & ((1 << width) - 1)


def cs_addr(cs, ofs):
    return rm.CS_BASE_ADDR + cs * rm.CS_STRIDE + ofs


class Channels:
    """Both channels as the register block sees them: idle, maintenance handshake, events."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.busy_until = [0, 0]
        self.traffic = False  # random bursts while the channel is not held
        self.chunks = [[], []]  # per channel: queue cycle of each write chunk whose data has started
        self.chunk_log = []  # (start cycle, queue cycle, ch)
        self.ready_delay = (0, 3)
        self.done_delay = (1, 12)
        self.mt_state = [None, None]
        self.mt_log = []  # (accept cycle, done cycle, ch, kind, local cs, tmpl)
        self.trace = []  # per cycle: hold bits, idle bits, active signature per CS
        self.violations = []
        self.pm_state = 0xAA  # power state per CS, as the power manager would show it
        self.wake_delay = (3, 30)
        self.wake_log = []  # (request cycle, done cycle, cs, wake pulse, wake time, verify)
        self.wake_state = {}
        self.switch_delay = (2, 40)
        self.switch_log = []  # (request cycle, done cycle, ch, local cs, old ratio, new ratio, hold)
        self.switch_state = [None, None]
        self.switch_outcome = None  # (ok, retrained, model update) reported with the next switch's end
        self.outcome_driven = False
        self.manual_wake = False  # the test answers wake and verify requests itself

    def idle(self, ch):
        return self.cycle >= self.busy_until[ch]

    def signature(self, cs):
        return tuple(field(self.dut, port, cs, width) for name, (port, width) in ACTIVE_PORTS.items()
                     if name not in WAKE_FIELDS)

    def power_and_switch(self):
        """Answer wake requests after a delay, marking the CS awake, and switch requests."""
        dut, rng = self.dut, self.rng
        wake_req = int(dut.cm_wake_req.value)
        wake_verify = int(dut.cm_wake_verify.value)
        wake_done = 0
        for cs in range(rm.NUM_CS if not self.manual_wake else 0):
            state = self.wake_state.get(cs)
            if wake_req >> cs & 1 and state is None:
                self.wake_state[cs] = state = {
                    "start": self.cycle, "wait": rng.randint(*self.wake_delay),
                    "pulse": field(dut, "rg_cs_wake_pulse", cs, 16),
                    "time": field(dut, "rg_cs_wake_time", cs, 24), "verify": wake_verify >> cs & 1}
                if not state["verify"]:
                    self.pm_state = self.pm_state & ~(3 << 2 * cs) | 3 << 2 * cs
            if state is None:
                continue
            if not wake_req >> cs & 1 or (wake_verify >> cs & 1) != state["verify"]:
                self.violations.append(f"cycle {self.cycle}: cm_wake_req[{cs}] dropped or changed")
                del self.wake_state[cs]
            elif state["wait"] == 0:
                wake_done |= 1 << cs
                self.pm_state &= ~(3 << 2 * cs)
                self.wake_log.append((state["start"], self.cycle, cs, state["pulse"], state["time"],
                                      state["verify"]))
                del self.wake_state[cs]
            else:
                state["wait"] -= 1
        if not self.manual_wake:
            dut.pm_wake_done.value = wake_done
        dut.pm_state.value = self.pm_state

        sw_req = int(dut.cm_sw_req.value)
        hold = int(dut.rg_hold.value)
        sw_done = 0
        if self.outcome_driven:
            dut.tr_done.value = 0
            dut.tr_fail.value = 0
            dut.tr_retrained.value = 0
            self.outcome_driven = False
        for ch in range(NUM_CH):
            state = self.switch_state[ch]
            if sw_req >> ch & 1 and state is None:
                state = self.switch_state[ch] = {
                    "start": self.cycle, "wait": rng.randint(*self.switch_delay),
                    "op": (ch, field(dut, "cm_sw_cs", ch, 1), field(dut, "cm_sw_old_ratio", ch, 1),
                           field(dut, "cm_sw_new_ratio", ch, 1)), "held": True}
            if state is None:
                continue
            state["held"] &= bool(hold >> ch & 1)
            if not sw_req >> ch & 1:
                self.violations.append(f"cycle {self.cycle}: cm_sw_req[{ch}] dropped")
                self.switch_state[ch] = None
            elif state["wait"] == 0:
                sw_done |= 1 << ch
                self.switch_log.append((state["start"], self.cycle) + state["op"] + (state["held"],))
                self.switch_state[ch] = None
                if self.switch_outcome is not None:
                    ok, retrained, update = self.switch_outcome
                    update()
                    dut.tr_cs.value = state["op"][1] << ch
                    dut.tr_done.value = int(ok) << ch
                    dut.tr_fail.value = int(not ok) << ch
                    dut.tr_retrained.value = retrained << ch
                    dut.tr_reason.value = 0 if ok else 1 << 4 * ch
                    self.switch_outcome = None
                    self.outcome_driven = True
            else:
                state["wait"] -= 1
        dut.tr_sw_done.value = sw_done

    async def run(self):
        dut, rng = self.dut, self.rng
        dut.ch_idle.value = 0b11
        dut.ch_mt_ready.value = 0
        dut.ch_mt_done.value = 0
        dut.ch_timeout_evt.value = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            hold = int(dut.rg_hold.value)
            wr_hold = int(dut.rg_wr_hold.value)
            valid = int(dut.rg_mt_valid.value)
            ready = 0
            done = 0
            for ch in range(NUM_CH):
                # random traffic only while the decoder is open
                if self.traffic and not hold >> ch & 1 and rng.random() < 0.1:
                    self.busy_until[ch] = max(self.busy_until[ch], self.cycle + rng.randint(1, 25))
                # write chunks start their data only while new chunks are not held, and reach
                # the queue some cycles later
                for chunk in [c for c in self.chunks[ch] if c[1] <= self.cycle]:
                    if hold >> ch & 1:
                        self.violations.append(f"cycle {self.cycle}: a write chunk of channel {ch} "
                                               f"started at cycle {chunk[0]} was held out of its queue")
                    self.chunks[ch].remove(chunk)
                    self.chunk_log.append((chunk[0], self.cycle, ch))
                    self.busy_until[ch] = max(self.busy_until[ch], self.cycle + rng.randint(1, 25))
                if self.traffic and not wr_hold >> ch & 1 and rng.random() < 0.05:
                    self.chunks[ch].append((self.cycle, self.cycle + rng.randint(1, 60)))
                state = self.mt_state[ch]
                if state is None and valid >> ch & 1:
                    state = self.mt_state[ch] = {"wait": rng.randint(*self.ready_delay)}
                if state is not None and "accepted" not in state:
                    if not valid >> ch & 1:
                        self.violations.append(f"cycle {self.cycle}: mt_valid[{ch}] dropped")
                    elif state["wait"] == 0:
                        ready |= 1 << ch
                        state["accepted"] = self.cycle
                        state["op"] = (field(dut, "rg_mt_kind", ch, 3), field(dut, "rg_mt_cs", ch, 1),
                                       field(dut, "rg_mt_tmpl", ch, 4))
                        state["wait"] = rng.randint(*self.done_delay)
                    else:
                        state["wait"] -= 1
                elif state is not None:
                    if state["wait"] == 0:
                        done |= 1 << ch
                        self.mt_log.append((state["accepted"], self.cycle, ch) + state["op"])
                        self.mt_state[ch] = None
                    else:
                        state["wait"] -= 1
            idle = sum(int(self.idle(ch)) << ch for ch in range(NUM_CH))
            self.power_and_switch()
            dut.ch_mt_ready.value = ready
            dut.ch_mt_done.value = done
            dut.ch_idle.value = idle
            # a started chunk shows from the next cycle on, as the system port's count does
            dut.sp_wr_open.value = sum(int(any(c[0] < self.cycle for c in self.chunks[ch])) << ch
                                       for ch in range(NUM_CH))
            self.trace.append((self.cycle, hold, idle, [self.signature(cs) for cs in range(rm.NUM_CS)]))


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = rm.RegModel()
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk, seednum=seed)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.chans = Channels(dut, self.rng)
        self.flushes = []  # channel-model cycle of every XIP flush pulse
        self.flush_errors = []

    async def start(self, watchdog_cycles):
        dut = self.dut
        Clock(dut.clk, CLK_NS, unit="ns").start()
        dut.ch_tt_idx.value = 0
        dut.ch_idle.value = 0b11
        dut.sp_wr_open.value = 0
        dut.ch_mt_ready.value = 0
        dut.ch_mt_done.value = 0
        dut.ch_timeout_evt.value = 0
        for name, value in IDLE_INPUTS.items():
            getattr(dut, name).value = value
        cocotb.start_soon(self.watchdog(watchdog_cycles))
        await self.reset()
        cocotb.start_soon(self.chans.run())
        cocotb.start_soon(self.watch_flush())

    def set_idle(self, idle):
        """Hold each channel busy or idle until told otherwise."""
        now = self.chans.cycle
        self.chans.busy_until = [now if idle >> ch & 1 else 10**9 for ch in range(NUM_CH)]
        self.model.ch_idle = idle

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.model.ch_idle = 0b11
        self.chans.pm_state = 0xAA

    def active_map(self):
        return tuple(field(self.dut, ACTIVE_PORTS[name][0], cs, ACTIVE_PORTS[name][1])
                     for cs in range(rm.NUM_CS) for name in MAP_FIELDS)

    async def watch_flush(self):
        """The flush is sampled at exactly the edges where the active map changes."""
        dut = self.dut
        last = None
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                last = None
                continue
            now = (self.active_map(), int(dut.rg_xip_flush.value))
            if last is not None and (last[0] != now[0]) != bool(last[1]):
                self.flush_errors.append(
                    f"cycle {self.chans.cycle}: flush {last[1]}, map {last[0]} -> {now[0]}")
            if now[1]:
                self.flushes.append(self.chans.cycle)
            last = now

    async def watchdog(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: test still running after {cycles} cycles")

    async def read_check(self, addr):
        self.model.pm_state = self.chans.pm_state
        expect, err = self.model.read(addr)
        got = await self.apb.read(addr, error_expected=err)
        assert got == expect, f"read 0x{addr:04x}: 0x{got:08x}, expected 0x{expect:08x}"
        return got

    async def write(self, addr, data, strb=0xF):
        err, effect = self.model.write(addr, data, strb)
        await self.apb.write(addr, data, strb=strb, error_expected=err)
        return effect

    def check_outputs(self):
        dut, model = self.dut, self.model
        for cs in range(rm.NUM_CS):
            expect = model.active_outputs(cs)
            for name, (port, width) in ACTIVE_PORTS.items():
                got = field(dut, port, cs, width)
                assert got == expect[name], f"CS{cs} {name}: {got}, expected {expect[name]}"
            expect = model.live_outputs(cs)
            for name, (port, width) in LIVE_PORTS.items():
                got = field(dut, port, cs, width)
                assert got == expect[name], f"CS{cs} {name}: {got}, expected {expect[name]}"
        glob = model.glob
        assert int(dut.rg_pf_depth.value) == glob[0x004] & 3
        assert int(dut.rg_wr_age.value) == glob[0x008] & 0xFF
        assert int(dut.rg_wr_wmark.value) == glob[0x008] >> 8 & 0xF
        assert int(dut.rg_ch_rxdly.value) == (glob[0x02C] & 0x1F) << 5 | (glob[0x028] & 0x1F)
        pattern = sum(glob[0x040 + 4 * i] << (32 * i) for i in range(4))
        assert int(dut.rg_pattern.value) == pattern
        assert int(dut.rg_pwr_mode.value) == glob[0x070] & 0xF
        assert int(dut.rg_pwr_hold.value) == glob[0x070] >> 8 & 0xFF
        assert int(dut.rg_pd_en.value) == model.pred_en
        for cs in range(rm.NUM_CS):
            cfg, starve = model.trk_rw[cs][rm.TRK_CFG], model.trk_rw[cs][rm.TRK_STARVE]
            assert field(dut, "rg_trk_period", cs, 16) == cfg & 0xFFFF
            assert field(dut, "rg_trk_min_eye", cs, 8) == cfg >> 16 & 0xFF
            assert field(dut, "rg_trk_auto", cs, 1) == cfg >> 24 & 1
            assert field(dut, "rg_trk_en", cs, 1) == cfg >> 25 & 1
            assert field(dut, "rg_trk_starve", cs, 16) == starve & 0xFFFF
            assert field(dut, "rg_trk_acq_shift", cs, 4) == starve >> 24 & 0xF
            acq = model.acq[cs]
            assert field(dut, "rg_trk_acq_len", cs, 5) == acq & 0x1F
            assert field(dut, "rg_trk_acq_pos_shift", cs, 4) == acq >> 8 & 0xF
            assert field(dut, "rg_trk_acq_thresh", cs, 8) == acq >> 12 & 0xFF
            assert field(dut, "rg_trk_acq_run", cs, 4) == acq >> 20 & 0xF
            assert field(dut, "rg_trk_acq_settle", cs, 4) == acq >> 24 & 0xF
            limit = model.limit[cs]
            assert field(dut, "rg_trk_acq_starve", cs, 12) == limit & 0xFFF
            assert field(dut, "rg_trk_sleep_cap", cs, 4) == limit >> 16 & 0xF
        for ch in range(NUM_CH):
            assert field(dut, "rg_allow_share", ch, 8) == model.share[ch]
            loop = model.trk_rw[cs][rm.TRK_LOOP]
            assert field(dut, "rg_trk_pos_shift", cs, 4) == loop & 0xF
            assert field(dut, "rg_trk_width_shift", cs, 4) == loop >> 12 & 0xF
            # The clamp of small shifts to 12 belongs to the tracker, so either form is accepted
            rate_shift = loop >> 4 & 0x1F
            got = field(dut, "rg_trk_rate_shift", cs, 5)
            assert got in (rate_shift, max(rate_shift, 12)), f"CS{cs} RATE_SHIFT port {got}, field {rate_shift}"

    async def wait_commit_done(self, limit=2000):
        for _ in range(limit):
            pending = await self.apb.read(rm.COMMIT)
            if pending & 0xF == 0:
                return
        raise AssertionError("commit still pending")


def watch_starts(dut):
    """Collect every nonzero value of the training start pulses, sampled at falling edges."""
    starts = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            value = int(dut.rg_tr_start.value)
            if value:
                starts.append(value)

    cocotb.start_soon(watch())
    return starts


def random_valid_cfg(rng, enable=True):
    """CFG, TIMING and WAKE_PULSE values that every commit rule accepts."""
    lat = rng.randint(3, 16)
    ck_div = rng.randint(0, 1)
    cfg = (int(enable) | rng.randint(0, 1) << 1 | rng.randint(0, 1) << 2 | ck_div << 3 | lat << 4
           | rng.randint(4, 7) << 9 | rng.randint(0, 15) << 12 | rng.randint(7, 15) << 16)
    overhead = rm.CA_PERIODS_MAX + 2 * lat + rm.TAIL_PERIODS
    periods = rng.randint(overhead + 1, 4095 >> (1 + ck_div))
    cs_max = periods << (1 + ck_div) | rng.randint(0, (1 << (1 + ck_div)) - 1)
    timeout = rng.randint(1, min(255, periods - overhead))
    timing = cs_max | rng.randint(0, 15) << 12 | timeout << 16
    wake = rng.randint(1, cs_max - 1)
    assert rm.commit_allowed(cfg, timing, wake)
    return cfg, timing, wake


def valid_cfg_at(rng, ck_div, enable=True):
    """A valid CFG, TIMING and WAKE_PULSE set with the given CK ratio."""
    while True:
        cfg, timing, wake = random_valid_cfg(rng, enable=enable)
        if cfg >> 3 & 1 == ck_div:
            return cfg, timing, wake


# TESTS

@cocotb.test()
async def reset_values(dut):
    """Every mapped register and every output holds its reset value."""
    env = Env(dut, 11)
    await env.start(20000)
    env.check_outputs()
    assert int(dut.rg_hold.value) == 0 and int(dut.rg_mt_valid.value) == 0 and int(dut.irq.value) == 0
    for addr in env.model.mapped_addresses():
        await env.read_check(addr)
    for ch in range(NUM_CH):
        assert field(dut, "rg_tt_entry", ch, 128) == 0


@cocotb.test()
async def read_write_strobes(dut):
    """Writable bits, read-only registers and byte strobes on every register."""
    env = Env(dut, 12)
    await env.start(60000)
    rng = env.rng
    addrs = [a for a in env.model.mapped_addresses() if a not in (rm.COMMIT, rm.MNT)]
    for addr in addrs:
        await env.write(addr, 0xFFFFFFFF)
        await env.read_check(addr)
        await env.write(addr, 0x00000000)
        await env.read_check(addr)
    for _ in range(600):
        addr = rng.choice(addrs)
        await env.write(addr, rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rng.choice(addrs))
    for addr in addrs:
        await env.read_check(addr)
    await FallingEdge(dut.clk)
    env.check_outputs()


@cocotb.test()
async def unmapped_offsets(dut):
    """PSLVERR at every gap of the map, including those of the set, tracker and predictor regions."""
    env = Env(dut, 13)
    await env.start(20000)
    unmapped = [0x024, 0x030, 0x03C, 0x050, 0x05C, 0x064, 0x06C, 0x078, 0x0FC, 0x12C, 0x13C,
                0x16C, 0x1FC, 0x200, 0x3FC, 0x500, 0x7FC, 0x900, 0xBFC, 0xCC8, 0xCFC, 0xFFC, 0x1008,
                0x11FC, 0x1C00, 0x1FFC, 0x2000, 0x2ABC, 0x3FFC]
    for addr in unmapped:
        assert env.model.decode(addr)[0] == "unmapped", hex(addr)
        await env.write(addr, 0xA5A5A5A5)
        await env.read_check(addr)
    for addr in env.model.mapped_addresses():
        await env.read_check(addr)
    await FallingEdge(dut.clk)
    env.check_outputs()


@cocotb.test()
async def errors_and_irq(dut):
    """Timeout events set sticky bits, W1C clears them, IRQ and irq follow IRQ_EN."""
    env = Env(dut, 14)
    await env.start(20000)
    model = env.model
    for ch in range(NUM_CH):
        await FallingEdge(dut.clk)
        dut.ch_timeout_evt.value = 1 << ch
        await FallingEdge(dut.clk)
        dut.ch_timeout_evt.value = 0
        model.err |= 1 << ch
        await env.read_check(rm.ERR)
        await env.read_check(rm.IRQ)
        assert int(dut.irq.value) == 0
    await env.write(rm.IRQ_EN, 0x1)
    await env.read_check(rm.IRQ)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await env.write(rm.ERR, 0x1, strb=0x0)  # no strobe, no clear
    await env.read_check(rm.ERR)
    await env.write(rm.ERR, 0x1)
    await env.read_check(rm.ERR)
    await env.read_check(rm.IRQ)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0
    await env.write(rm.IRQ_EN, 0x3F)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await env.write(rm.ERR, 0x3F)
    await env.read_check(rm.ERR)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0
    # status shows the channel idle bits
    for idle in (0b00, 0b01, 0b10, 0b11):
        env.set_idle(idle)
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await env.read_check(rm.STATUS)


def map_of(model, cs):
    outputs = model.active_outputs(cs)
    return tuple(outputs[name] for name in MAP_FIELDS)


async def run_commit(env, cs, cfg, timing, send, busy_cycles, wake_pulse, base=None):
    """Program one CS, commit it with the channel busy, and check the whole sequence."""
    dut, model, chans = env.dut, env.model, env.chans
    ch = cs // 2
    if base is None:
        base = env.rng.getrandbits(20) << 12
    await env.write(cs_addr(cs, 0x00), base)
    await env.write(cs_addr(cs, 0x04), cfg)
    await env.write(cs_addr(cs, 0x08), timing)
    await env.write(cs_addr(cs, 0x0C), wake_pulse)
    await env.write(cs_addr(cs, 0x10), env.rng.getrandbits(24))
    for ofs in rm.SHADOWED:
        await env.read_check(cs_addr(cs, ofs))
    await FallingEdge(dut.clk)
    env.check_outputs()  # shadow writes leave the active copy alone

    chans.busy_until[ch] = chans.cycle + busy_cycles
    mt_before = len(chans.mt_log)
    wake_before = len(chans.wake_log)
    switch_before = len(chans.switch_log)
    flush_before = len(env.flushes)
    map_before = map_of(model, cs)
    old = model.active_outputs(cs)
    new_en, new_ck_div = cfg & 1, cfg >> 3 & 1
    expect_wake = bool(new_en and not old["en"] and (chans.pm_state >> 2 * cs & 3) == 2)
    tracked = field(env.dut, "dt_tracked", cs, 1)
    set_valid = bool(model.tset[2 * cs + new_ck_div][0] >> 31 & 1)
    expect_switch = bool(new_en and new_ck_div != old["ck_div"]
                         and ((model.live[cs]["valid"] and tracked) or set_valid))
    expect_check = bool(new_en and not old["en"] and model.live[cs]["valid"] and tracked
                        and not expect_switch)
    shadow = model.shadow[cs]
    start = chans.cycle
    await env.write(rm.COMMIT, 1 << cs | (1 << (8 + cs) if send else 0))
    await env.wait_commit_done()
    applied = model.commit_cs(cs)
    for _ in range(3):
        await FallingEdge(dut.clk)
    env.check_outputs()
    flushes = len(env.flushes) - flush_before
    expect = int(applied and map_of(model, cs) != map_before)
    assert flushes == expect, f"CS{cs}: {flushes} XIP flushes, expected {expect}"
    assert not env.flush_errors, env.flush_errors[:4]
    await env.read_check(rm.ERR)
    await env.read_check(rm.COMMIT)

    trace = [t for t in chans.trace if t[0] >= start]
    changes = [i for i in range(1, len(trace)) if trace[i][3][cs] != trace[i - 1][3][cs]]
    held = [t[0] for t in trace if t[1] >> ch & 1]
    ops = chans.mt_log[mt_before:]
    checks = [w for w in chans.wake_log[wake_before:] if w[5]]
    wakes = [w for w in chans.wake_log[wake_before:] if not w[5]]
    switches = chans.switch_log[switch_before:]
    if not applied:
        assert not changes, f"CS{cs}: refused commit changed the active outputs"
        assert not ops, f"CS{cs}: refused commit sent a maintenance op"
        assert not held, f"CS{cs}: refused commit held channel {ch}"
        assert not wakes and not switches and not checks, f"CS{cs}: refused commit woke or switched"
        return False
    if expect_wake:
        assert len(wakes) == 1 and wakes[0][2] == cs, f"CS{cs}: wakes {wakes}"
        assert wakes[0][3:5] == (shadow[0x0C] & 0xFFFF, shadow[0x10] & 0xFFFFFF), \
            f"CS{cs}: wake used {wakes[0][3:5]}, not the committed values"
        assert all(t[1] >> ch & 1 for t in trace if wakes[0][0] <= t[0] <= wakes[0][1]), \
            "woke without the hold"
        assert (chans.pm_state >> 2 * cs & 3) == 0
    else:
        assert not wakes, f"CS{cs}: unexpected wake {wakes}"
    if expect_check:
        assert len(checks) == 1 and checks[0][2] == cs, f"CS{cs}: verifies {checks}"
        assert all(t[1] >> ch & 1 for t in trace if checks[0][0] <= t[0] <= checks[0][1]), \
            "verified without the hold"
    else:
        assert not checks, f"CS{cs}: unexpected verify {checks}"
    if expect_switch:
        assert len(switches) == 1, f"CS{cs}: switches {switches}"
        assert switches[0][2:] == (ch, cs & 1, old["ck_div"], new_ck_div, True), switches[0]
    else:
        assert not switches, f"CS{cs}: unexpected switch {switches}"
    assert held, "commit never held the channel"
    if changes:
        assert len(changes) == 1, f"CS{cs}: active outputs changed {len(changes)} times"
        prev = trace[changes[0] - 1]
        assert prev[1] >> ch & 1, "applied without hold"
        assert prev[2] >> ch & 1, "applied while the channel was busy"
        assert prev[0] >= start + busy_cycles, "applied before the channel drained"
        apply_cycle = prev[0]
        if wakes:
            assert apply_cycle > wakes[0][1], "applied before the wake ended"
        if switches:
            assert switches[0][0] > apply_cycle, "switch started before the apply"
        if checks:
            assert checks[0][0] > apply_cycle, "verify started before the apply"
    else:
        assert trace[0][3][cs] == trace[-1][3][cs]
        apply_cycle = None
    if send:
        assert len(ops) == 1, f"expected one configuration op, saw {ops}"
        accepted, done, op_ch, kind, local_cs, tmpl = ops[0]
        assert (op_ch, kind, local_cs, tmpl) == (ch, rm.OP_REG, cs & 1, 8 + cs), ops[0]
        assert accepted >= start + busy_cycles, "configuration op sent before the drain"
        if wakes:
            assert accepted > wakes[0][1], "configuration op sent before the wake ended"
        if apply_cycle is not None:
            assert apply_cycle > done, "applied before the configuration op ended"
    else:
        assert not ops, f"unexpected maintenance op {ops}"
    assert int(dut.rg_hold.value) == 0, "hold still up after the commit"
    return True


@cocotb.test()
async def commit_sequence(dut):
    """Hold, drain, configuration op and apply, with random traffic and handshake delays."""
    env = Env(dut, 15)
    await env.start(200000)
    env.chans.traffic = True
    rng = env.rng
    for round_ in range(16):
        cs = rng.randrange(rm.NUM_CS)
        cfg, timing, wake = random_valid_cfg(rng, enable=bool(rng.getrandbits(1)))
        assert await run_commit(env, cs, cfg, timing, send=bool(round_ % 2),
                                busy_cycles=rng.randint(0, 80), wake_pulse=wake)
    # two CS on both channels at once
    for cs in range(rm.NUM_CS):
        cfg, timing, wake = random_valid_cfg(rng)
        await env.write(cs_addr(cs, 0x04), cfg)
        await env.write(cs_addr(cs, 0x08), timing)
        await env.write(cs_addr(cs, 0x0C), wake)
    await env.write(rm.COMMIT, 0x50F)
    await env.wait_commit_done()
    for cs in range(rm.NUM_CS):
        assert env.model.commit_cs(cs)
    await FallingEdge(dut.clk)
    env.check_outputs()
    assert len(env.chans.violations) == 0, env.chans.violations


@cocotb.test()
async def commit_refusals(dut):
    """Range rules, CS# limit overhead and the RWDS timeout rule, with boundary values."""
    env = Env(dut, 16)
    await env.start(200000)
    base_cfg = 0x000A0A60
    lat_field = ~(0x1F << 4) & 0xFFFFF

    def with_lat(cfg, lat):
        return cfg & lat_field | lat << 4

    base_timing = 0x00202535
    cases = [
        ("latency 2", with_lat(base_cfg, 2), base_timing, 100, False),
        ("latency 17", with_lat(base_cfg, 17), base_timing, 100, False),
        ("latency 3", with_lat(base_cfg, 3), base_timing, 100, True),
        ("latency 16", with_lat(base_cfg, 16), base_timing, 100, True),
        ("wrap 3", base_cfg & ~(7 << 9) | 3 << 9, base_timing, 100, False),
        ("page 6", base_cfg & ~(0xF << 16) | 6 << 16, base_timing, 100, False),
        ("page 7", base_cfg & ~(0xF << 16) | 7 << 16, base_timing, 100, True),
        # clk/4, fixed latency 16, 1 us CS# limit, 64-period timeout: 83 periods, 37 overhead
        ("DR-09 timeout", with_lat(base_cfg, 16) | 1 << 3, 333 | 2 << 12 | 64 << 16, 100, False),
        ("DR-09 timeout 46", with_lat(base_cfg, 16) | 1 << 3, 333 | 2 << 12 | 46 << 16, 100, True),
        ("DR-09 timeout 47", with_lat(base_cfg, 16) | 1 << 3, 333 | 2 << 12 | 47 << 16, 100, False),
        # latency 6 at clk/2: overhead 17 periods, so CS_MAX 34 leaves none and 36 leaves one
        ("no data period", base_cfg, 34 | 1 << 16, 20, False),
        ("one data period", base_cfg, 36 | 1 << 16, 20, True),
        ("one period, timeout 2", base_cfg, 36 | 2 << 16, 20, False),
        ("CS_MAX 35 rounds down", base_cfg, 35 | 1 << 16, 20, False),
        ("zero limit", base_cfg, 0, 0, False),
        # RWDS timeout of zero periods
        ("timeout 0", base_cfg, 1333 | 2 << 12, 100, False),
        ("timeout 1", base_cfg, 1333 | 2 << 12 | 1 << 16, 100, True),
        # wake pulse against the CS# limit, in cycles
        ("wake pulse at CS_MAX", base_cfg, base_timing, 1333, False),
        ("wake pulse one below CS_MAX", base_cfg, base_timing, 1332, True),
        ("wake pulse 0xFFFF", base_cfg, base_timing, 0xFFFF, False),
        ("wake pulse above CS_MAX at clk/4", base_cfg | 1 << 3, 333 | 2 << 12 | 10 << 16, 400, False),
    ]
    for index, (name, cfg, timing, wake, allowed) in enumerate(cases):
        assert rm.commit_allowed(cfg, timing, wake) == allowed, \
            f"model disagrees with the case table: {name}"
        cs = index % rm.NUM_CS
        got = await run_commit(env, cs, cfg, timing, send=True, busy_cycles=env.rng.randint(0, 20),
                               wake_pulse=wake)
        assert got == allowed, f"{name}: applied={got}"
        dut._log.info("%s: %s", name, "applied" if got else "refused")
        await env.write(rm.ERR, 0x3C)
        env.model.err &= ~0x3C
    # a refused commit leaves the earlier active values, and a later good one still applies
    cfg, timing, wake = random_valid_cfg(env.rng)
    assert await run_commit(env, 1, cfg, timing, send=False, busy_cycles=5, wake_pulse=wake)


@cocotb.test()
async def refused_commit_sends_nothing(dut):
    """A refused commit is decided before the hold: no drain, no configuration op, no change."""
    env = Env(dut, 20)
    await env.start(60000)
    rng = env.rng
    good_cfg, good_timing, good_wake = random_valid_cfg(rng)
    bad = [
        ("latency 2", good_cfg & ~(0x1F << 4) | 2 << 4, good_timing, good_wake),
        ("no data period", good_cfg & ~(0x1F << 4 | 1 << 3) | 6 << 4, 34 | 1 << 16, 10),
        ("timeout 0", good_cfg, good_timing & ~(0xFF << 16), good_wake),
        ("wake pulse at CS_MAX", good_cfg, good_timing, good_timing & 0xFFF),
    ]
    for name, cfg, timing, wake in bad:
        assert not rm.commit_allowed(cfg, timing, wake), name
        for cs in range(rm.NUM_CS):
            # The channel never drains, so only a refusal decided up front can end the commit
            start = env.chans.cycle
            assert not await run_commit(env, cs, cfg, timing, send=True, busy_cycles=10**9,
                                        wake_pulse=wake), f"{name}: CS{cs} applied"
            dut._log.info("%s on CS%d refused after %d cycles", name, cs, env.chans.cycle - start)
            await env.write(rm.ERR, 0x3C)
            env.model.err &= ~0x3C
            env.set_idle(0b11)
    # Good values afterwards still hold, drain, send and apply
    for cs in range(rm.NUM_CS):
        assert await run_commit(env, cs, good_cfg, good_timing, send=True, busy_cycles=60,
                                wake_pulse=good_wake)
    assert not env.chans.violations, env.chans.violations


@cocotb.test()
async def mnt_refused_on_enabled_cs(dut):
    """MNT is refused for a CS whose active EN is 1 or whose commit is pending."""
    env = Env(dut, 21)
    await env.start(80000)
    chans, model, rng = env.chans, env.model, env.rng
    chans.done_delay = (5, 20)

    async def mnt_op(cs, kind, tmpl=0, strb=0xF):
        """One MNT write; returns the op it started, or None when it was refused."""
        before = len(chans.mt_log)
        err, _ = model.write(rm.MNT, cs | kind << 4 | tmpl << 8, strb)
        model.mnt_busy = False
        await env.apb.write(rm.MNT, cs | kind << 4 | tmpl << 8, strb=strb, error_expected=err)
        if err:
            await env.read_check(rm.MNT)
        for _ in range(100):
            if not await env.apb.read(rm.STATUS) & 4:
                break
        else:
            raise AssertionError("MNT stayed busy")
        for _ in range(4):
            await FallingEdge(dut.clk)
        ops = chans.mt_log[before:]
        assert len(ops) == (0 if err else 1), f"MNT CS{cs}: ops {ops}, refused={err}"
        return None if err else ops[0]

    async def commit(cs, enable):
        cfg, timing, wake = random_valid_cfg(rng, enable=enable)
        assert await run_commit(env, cs, cfg, timing, send=False, busy_cycles=rng.randint(0, 30),
                                wake_pulse=wake)

    # every CS disabled after reset: MNT goes through
    for cs in range(rm.NUM_CS):
        op = await mnt_op(cs, rm.OP_WAKE)
        assert op[2:] == (cs >> 1, rm.OP_WAKE, cs & 1, 0), op

    # CS1 and CS2 enabled: refused for them, accepted for their neighbours
    await commit(1, True)
    await commit(2, True)
    for cs, kind, tmpl in [(1, rm.OP_WAKE, 0), (1, rm.OP_REG, 9), (2, rm.OP_REG, 10), (2, rm.OP_WAKE, 0)]:
        assert await mnt_op(cs, kind, tmpl) is None, f"MNT ran on enabled CS{cs}"
        await env.read_check(rm.MNT)
    assert await mnt_op(0, rm.OP_REG, 3) is not None
    assert await mnt_op(3, rm.OP_WAKE) is not None

    # partial strobes: without PSTRB[0] the CS kept from the last accepted write decides
    op = await mnt_op(2, rm.OP_REG, 6, strb=0x2)
    assert op[2:] == (1, rm.OP_WAKE, 1, 6), op
    assert await mnt_op(1, rm.OP_REG, 6, strb=0x1) is None
    op = await mnt_op(0, rm.OP_REG, 0, strb=0x1)
    assert op[2:] == (0, rm.OP_REG, 0, 6), op

    # a disabled CS takes MNT again
    await commit(2, False)
    assert await mnt_op(2, rm.OP_REG, 11) is not None
    assert await mnt_op(0, rm.OP_REG, 3) is not None

    # pending commit: refused for its own CS until it applies, the other CS of the channel is free
    cfg, timing, wake = random_valid_cfg(rng, enable=True)
    await env.write(cs_addr(0, 0x04), cfg)
    await env.write(cs_addr(0, 0x08), timing)
    await env.write(cs_addr(0, 0x0C), wake)
    env.set_idle(0b10)
    await env.write(rm.COMMIT, 1 << 0)
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert int(dut.rg_hold.value) == 0b01, "commit did not hold channel 0"
    assert await mnt_op(0, rm.OP_WAKE) is None, "MNT ran on a CS with a pending commit"
    await env.read_check(rm.COMMIT)
    env.set_idle(0b11)
    await env.wait_commit_done()
    assert model.commit_cs(0)
    await FallingEdge(dut.clk)
    env.check_outputs()
    assert await mnt_op(0, rm.OP_WAKE) is None
    assert await mnt_op(3, rm.OP_WAKE, 7, strb=0x2) is None, "kept CS0 is enabled"

    # no op ever ran on a CS whose active EN was 1
    en = list(ACTIVE_PORTS).index("en")
    for accepted, done, ch, kind, local_cs, tmpl in chans.mt_log:
        cs = 2 * ch + local_cs
        for cycle, _, _, sig in chans.trace:
            if accepted <= cycle <= done:
                assert sig[cs][en] == 0, f"op on CS{cs} at cycle {cycle} with EN set"
    assert not chans.violations, chans.violations


@cocotb.test()
async def maintenance_ops(dut):
    """MNT starts one op, refuses writes while busy and op kinds other than REG and WAKE."""
    env = Env(dut, 17)
    await env.start(40000)
    chans, model = env.chans, env.model
    chans.done_delay = (40, 60)
    for cs, kind, tmpl in [(3, rm.OP_WAKE, 0), (0, rm.OP_REG, 5), (2, rm.OP_REG, 13), (1, rm.OP_WAKE, 7)]:
        before = len(chans.mt_log)
        value = cs | kind << 4 | tmpl << 8
        await env.write(rm.MNT, value)
        await env.read_check(rm.MNT)
        await env.read_check(rm.STATUS)
        await env.write(rm.MNT, 0x031)  # refused while busy
        await env.read_check(rm.MNT)
        for _ in range(200):
            status = await env.apb.read(rm.STATUS)
            if not status & 4:
                break
        else:
            raise AssertionError("MNT stayed busy")
        model.mnt_busy = False
        await env.read_check(rm.MNT)
        ops = chans.mt_log[before:]
        assert len(ops) == 1, ops
        assert ops[0][2:] == (cs >> 1, kind, cs & 1, tmpl), ops[0]
    for kind in (0, 1, 2, 5, 6, 7):
        await env.write(rm.MNT, kind << 4)
        await env.read_check(rm.MNT)
    # partial strobe keeps the template field of the previous write
    await env.write(rm.MNT, 0x2 | rm.OP_REG << 4 | 0xF00, strb=0x1)
    await env.read_check(rm.MNT)
    for _ in range(200):
        if not await env.apb.read(rm.STATUS) & 4:
            break
    model.mnt_busy = False
    assert chans.mt_log[-1][2:] == (1, rm.OP_REG, 0, 7), chans.mt_log[-1]
    assert not chans.violations, chans.violations


@cocotb.test()
async def template_table(dut):
    """Template words through APB with strobes, and both channel read ports one cycle later."""
    env = Env(dut, 18)
    await env.start(40000)
    rng, model = env.rng, env.model
    for word in range(rm.TMPL_WORDS):
        await env.write(rm.TMPL_BASE + 4 * word, rng.getrandbits(32))
    for _ in range(100):
        await env.write(rm.TMPL_BASE + 4 * rng.randrange(rm.TMPL_WORDS), rng.getrandbits(32),
                        strb=rng.randint(0, 15))
    for word in range(rm.TMPL_WORDS):
        await env.read_check(rm.TMPL_BASE + 4 * word)

    def entry(index):
        return sum(model.tmpl[4 * index + w] << (32 * w) for w in range(4))

    await FallingEdge(dut.clk)
    for _ in range(80):
        idx = [rng.randrange(16), rng.randrange(16)]
        dut.ch_tt_idx.value = idx[1] << 4 | idx[0]
        await FallingEdge(dut.clk)
        for ch in range(NUM_CH):
            got = field(dut, "rg_tt_entry", ch, 128)
            assert got == entry(idx[ch]), f"channel {ch} entry {idx[ch]}"


@cocotb.test()
async def xip_flush_on_remap(dut):
    """One XIP flush per applied commit that moves BASE, SIZE_LG or EN, none otherwise."""
    env = Env(dut, 22)
    await env.start(150000)
    rng, model = env.rng, env.model
    keep = 1 | 0xF << 12  # EN and SIZE_LG

    async def commit(cs, cfg, timing, wake, base, send=False):
        before = len(env.flushes)
        applied = await run_commit(env, cs, cfg, timing, send=send,
                                   busy_cycles=rng.randint(0, 40), wake_pulse=wake, base=base)
        return applied, len(env.flushes) - before

    for cs in range(rm.NUM_CS):
        cfg, timing, wake = random_valid_cfg(rng)
        cfg = cfg & ~(0xF << 12) | 2 << 12
        base = (0x100 + 0x10 * cs) << 20
        cases = [
            ("enable from reset", cfg, timing, wake, base, True, 1),
            ("same map", cfg, timing, wake, base, True, 0),
            ("BASE only", cfg, timing, wake, base + 0x4000, True, 1),
            ("SIZE_LG only", cfg & ~(0xF << 12) | 5 << 12, timing, wake, base + 0x4000, True, 1),
            ("EN off only", cfg & ~(0xF << 12 | 1) | 5 << 12, timing, wake, base + 0x4000, True, 1),
            ("EN on only", cfg & ~(0xF << 12) | 5 << 12, timing, wake, base + 0x4000, True, 1),
        ]
        # other fields: new latency, clock, wrap, page and timing under the same map
        other_cfg, other_timing, other_wake = random_valid_cfg(rng)
        other_cfg = other_cfg & ~keep | (cfg & ~(0xF << 12) | 5 << 12) & keep
        cases.append(("other fields only", other_cfg, other_timing, other_wake, base + 0x4000,
                      True, 0))
        # a refused commit moves nothing, even with a new BASE and SIZE_LG
        bad_cfg = other_cfg & ~(0x1F << 4 | 0xF << 12) | 2 << 4 | 7 << 12
        cases.append(("refused", bad_cfg, other_timing, other_wake, base + 0x8000, False, 0))
        cases.append(("BASE with send", other_cfg, other_timing, other_wake, base, True, 1))
        for name, c_cfg, c_timing, c_wake, c_base, allowed, expect in cases:
            applied, flushes = await commit(cs, c_cfg, c_timing, c_wake, c_base,
                                            send=name.endswith("send"))
            assert applied == allowed, f"CS{cs} {name}: applied={applied}"
            assert flushes == expect, f"CS{cs} {name}: {flushes} flushes, expected {expect}"
            if not applied:
                await env.write(rm.ERR, 0x3C)
                model.err &= ~0x3C

    # both CS of a channel in one COMMIT write: one flush for each CS whose map moves
    for moved in ((0, 1), (1,), ()):
        before = len(env.flushes)
        maps = [map_of(model, cs) for cs in (2, 3)]
        for index, cs in enumerate((2, 3)):
            cfg, timing, wake = random_valid_cfg(rng)
            active = model.active[cs]
            cfg = cfg & ~keep | active[0x04] & keep
            base = active[0x00] + (0x10_0000 if index in moved else 0)
            await env.write(cs_addr(cs, 0x00), base)
            await env.write(cs_addr(cs, 0x04), cfg)
            await env.write(cs_addr(cs, 0x08), timing)
            await env.write(cs_addr(cs, 0x0C), wake)
        env.chans.busy_until[1] = env.chans.cycle + rng.randint(0, 40)
        await env.write(rm.COMMIT, 0b1100)
        await env.wait_commit_done()
        assert model.commit_cs(2) and model.commit_cs(3)
        for _ in range(3):
            await FallingEdge(dut.clk)
        env.check_outputs()
        moved_now = [i for i, cs in enumerate((2, 3)) if map_of(model, cs) != maps[i]]
        assert moved_now == list(moved)
        assert len(env.flushes) - before == len(moved), f"{len(env.flushes) - before} flushes"
        if len(moved) == 2:
            assert env.flushes[-1] != env.flushes[-2], "two flushes in one cycle"
    assert not env.flush_errors, env.flush_errors[:4]
    assert not env.chans.violations, env.chans.violations


@cocotb.test()
async def template_ports_in_reset(dut):
    """Both template read ports show zero while reset is asserted, and the table is cleared after."""
    env = Env(dut, 23)
    await env.start(20000)
    for word in range(4):
        await env.write(rm.TMPL_BASE + 16 * 5 + 4 * word, 0xA5A5_0000 | word)
    await FallingEdge(dut.clk)
    dut.ch_tt_idx.value = 5 << 4 | 5
    await FallingEdge(dut.clk)
    for ch in range(NUM_CH):
        assert field(dut, "rg_tt_entry", ch, 128) != 0, f"channel {ch} entry 5 not loaded"

    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        for ch in range(NUM_CH):
            assert field(dut, "rg_tt_entry", ch, 128) == 0, f"channel {ch} entry during reset"
    dut.rst_n.value = 1
    env.model.reset()
    for _ in range(3):
        await FallingEdge(dut.clk)
        for ch in range(NUM_CH):
            assert field(dut, "rg_tt_entry", ch, 128) == 0, f"channel {ch} entry after reset"


@cocotb.test()
async def reset_mid_commit(dut):
    """Reset while a commit holds a busy channel, then an access in the first cycle after reset."""
    env = Env(dut, 19)
    await env.start(20000)
    model = env.model
    cfg, timing, wake = random_valid_cfg(env.rng)
    await env.write(cs_addr(2, 0x04), cfg)
    await env.write(cs_addr(2, 0x08), timing)
    await env.write(cs_addr(2, 0x0C), wake)
    await env.write(cs_addr(0, 0x14), 0x800000AB)
    await env.write(rm.MNT, 0 | rm.OP_WAKE << 4)
    env.chans.busy_until[1] = 10**9
    env.chans.done_delay = (10**6, 10**6)
    await env.write(rm.COMMIT, 1 << 2)
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert int(dut.rg_hold.value) == 0b10, "commit did not hold channel 1"

    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.rg_hold.value) == 0 and int(dut.rg_mt_valid.value) == 0
    env.chans.busy_until[1] = 0
    env.chans.mt_state = [None, None]
    env.chans.done_delay = (1, 5)
    model.reset()
    model.ch_idle = 0b11
    # queue the write so its setup phase is the first cycle after release
    env.apb.write_nowait(cs_addr(0, 0x14), 0x80000011)
    model.write(cs_addr(0, 0x14), 0x80000011)
    dut.rst_n.value = 1
    await env.apb.wait()
    await env.read_check(cs_addr(0, 0x14))
    await FallingEdge(dut.clk)
    env.check_outputs()
    for addr in model.mapped_addresses():
        if addr != cs_addr(0, 0x14):
            await env.read_check(addr)


@cocotb.test()
async def header_matches_map(dut):
    """The software header carries the same offsets, fields and reset values as the RTL map."""

    root = pathlib.Path(__file__).resolve().parents[3]
    vh = (root / "rtl/include/els_regmap.vh").read_text()
    hdr = (root / "sw/els_psramc_regs.h").read_text()

    def number(text):
        text = text.strip().replace("_", "")
        match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
        if match:
            return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
        return int(text, 0)

    rtl = {m.group(1): number(m.group(2)) for m in
           re.finditer(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(\w+)\s*=\s*([^;]+);", vh)}
    sw = {m.group(1): int(m.group(2).rstrip("uU"), 0) for m in
          re.finditer(r"#define\s+(ELS_\w+)\s+(0x[0-9A-Fa-f]+u?|\d+u?)\s*(?:/\*.*)?$", hdr, re.M)}
    pairs = {
        "REG_ID": "ELS_REG_ID", "REG_CTRL": "ELS_REG_CTRL", "REG_SCHED": "ELS_REG_SCHED",
        "REG_COMMIT": "ELS_REG_COMMIT", "REG_STATUS": "ELS_REG_STATUS", "REG_ERR": "ELS_REG_ERR",
        "REG_IRQ_EN": "ELS_REG_IRQ_EN", "REG_IRQ": "ELS_REG_IRQ", "REG_MNT": "ELS_REG_MNT",
        "REG_CH0": "ELS_REG_CH0", "REG_CH1": "ELS_REG_CH1", "ID_VALUE": "ELS_ID_VALUE",
        "REG_CS_BASE": "ELS_CS_BASE_ADDR", "REG_CS_STRIDE": "ELS_CS_STRIDE",
        "CSR_BASE": "ELS_CSR_BASE", "CSR_CFG": "ELS_CSR_CFG", "CSR_TIMING": "ELS_CSR_TIMING",
        "CSR_WAKE_PULSE": "ELS_CSR_WAKE_PULSE", "CSR_WAKE_TIME": "ELS_CSR_WAKE_TIME",
        "CSR_STROBE": "ELS_CSR_STROBE", "CSR_DESKEW_LO": "ELS_CSR_DESKEW_LO",
        "CSR_DESKEW_HI": "ELS_CSR_DESKEW_HI", "REG_TMPL_BASE": "ELS_REG_TMPL_BASE",
        "REG_TSET_BASE": "ELS_REG_TSET_BASE", "REG_TRK_BASE": "ELS_REG_TRK_BASE",
        "REG_PRED_BASE": "ELS_REG_PRED_BASE", "CFG_LAT_LSB": "ELS_CFG_LAT_SHIFT",
        "CFG_WRAP_LG_LSB": "ELS_CFG_WRAP_LG_SHIFT", "CFG_SIZE_LG_LSB": "ELS_CFG_SIZE_LG_SHIFT",
        "CFG_PAGE_LG_LSB": "ELS_CFG_PAGE_LG_SHIFT", "TIM_CS_MAX_LSB": "ELS_TIM_CS_MAX_SHIFT",
        "TIM_HMIN_LSB": "ELS_TIM_HMIN_SHIFT", "TIM_TIMEOUT_LSB": "ELS_TIM_TIMEOUT_SHIFT",
        "MNT_CS_LSB": "ELS_MNT_CS_SHIFT", "MNT_KIND_LSB": "ELS_MNT_KIND_SHIFT",
        "MNT_TMPL_LSB": "ELS_MNT_TMPL_SHIFT", "CH_RXDLY_LSB": "ELS_CH_RXDLY_SHIFT",
        "SCHED_WR_AGE_LSB": "ELS_SCHED_WR_AGE_SHIFT", "SCHED_WMARK_LSB": "ELS_SCHED_WMARK_SHIFT",
        "CTRL_PF_DEPTH_LSB": "ELS_CTRL_PF_DEPTH_SHIFT",
        "RST_CS_CFG": "ELS_RST_CS_CFG", "RST_CS_TIMING": "ELS_RST_CS_TIMING",
        "RST_CS_WAKE_PULSE": "ELS_RST_CS_WAKE_PULSE", "RST_CS_WAKE_TIME": "ELS_RST_CS_WAKE_TIME",
        "RST_CS_DESKEW_LO": "ELS_RST_CS_DESKEW_LO", "RST_CS_DESKEW_HI": "ELS_RST_CS_DESKEW_HI",
        "RST_CH": "ELS_RST_CH", "RST_SCHED": "ELS_RST_SCHED", "RST_CTRL": "ELS_RST_CTRL",
        "REG_TRAIN": "ELS_REG_TRAIN", "REG_PWR_CTRL": "ELS_REG_PWR_CTRL",
        "REG_PWR_STATUS": "ELS_REG_PWR_STATUS", "CSR_TR_STATUS": "ELS_CSR_TR_STATUS",
        "CSR_TR_CK": "ELS_CSR_TR_CK", "CSR_TR_EYE": "ELS_CSR_TR_EYE",
        "REG_TSET_STRIDE": "ELS_TSET_STRIDE", "REG_TRK_STRIDE": "ELS_TRK_STRIDE",
        "TRK_CFG": "ELS_TRK_CFG", "TRK_STARVE": "ELS_TRK_STARVE", "TRK_CODES": "ELS_TRK_CODES",
        "TRK_PROBES": "ELS_TRK_PROBES", "TRK_FAILS": "ELS_TRK_FAILS",
        "TRK_STARVED": "ELS_TRK_STARVED", "TRK_OFFSET": "ELS_TRK_OFFSET", "TRK_LOOP": "ELS_TRK_LOOP",
        "TRKS_ACQ_SHIFT_LSB": "ELS_TRK_ACQ_SHIFT_SHIFT",
        "TRKL_POS_SHIFT_LSB": "ELS_TRKL_POS_SHIFT_SHIFT", "TRKL_RATE_SHIFT_LSB": "ELS_TRKL_RATE_SHIFT_SHIFT",
        "TRKL_WIDTH_SHIFT_LSB": "ELS_TRKL_WIDTH_SHIFT_SHIFT", "TRKL_RATE_LSB": "ELS_TRKL_RATE_SHIFT",
        "REG_PRED_CTRL": "ELS_REG_PRED_CTRL", "REG_PRED_OUT": "ELS_REG_PRED_OUT",
        "REG_PRED_CELL1": "ELS_REG_PRED_CELL1", "REG_PRED_CELL2": "ELS_REG_PRED_CELL2",
        "REG_PRED_SEG": "ELS_REG_PRED_SEG", "REG_PRED_END": "ELS_REG_PRED_END",
        "TRS_REASON_LSB": "ELS_TRS_REASON_SHIFT", "PWR_HOLD_LSB": "ELS_PWR_HOLD_SHIFT",
        "PWR_MODE_LSB": "ELS_PWR_MODE_SHIFT", "PWRS_STATE_LSB": "ELS_PWRS_STATE_SHIFT",
        "PWRS_RETRAINED_LSB": "ELS_PWRS_RETRAINED_SHIFT", "TSW_ALIGN_LSB": "ELS_TSW_ALIGN_SHIFT",
        "TSW_EARLY_LSB": "ELS_TSW_EARLY_SHIFT", "TSW_DRIFT_LSB": "ELS_TSW_DRIFT_SHIFT",
        "TRKC_PERIOD_LSB": "ELS_TRKC_PERIOD_SHIFT", "TRKC_MIN_EYE_LSB": "ELS_TRKC_MIN_EYE_SHIFT",
        "RST_TRK_CFG": "ELS_RST_TRK_CFG", "RST_TRK_STARVE": "ELS_RST_TRK_STARVE",
        "RST_TRK_LOOP": "ELS_RST_TRK_LOOP", "RST_TRK_ACQ": "ELS_RST_TRK_ACQ", "RST_TRK_ALLOW": "ELS_RST_TRK_ALLOW",
        "REG_TRK_ACQ_BASE": "ELS_REG_TRK_ACQ_BASE", "REG_TRK_ACQ_STRIDE": "ELS_TRK_ACQ_STRIDE",
        "REG_TRK_ALLOW_BASE": "ELS_REG_TRK_ALLOW_BASE", "TRK_ACQ": "ELS_TRK_ACQ", "TRK_REF": "ELS_TRK_REF",
        "TRK_EST": "ELS_TRK_EST", "TRKA_LEN_LSB": "ELS_TRKA_LEN_SHIFT", "TRKA_POS_SHIFT_LSB": "ELS_TRKA_POS_SHIFT_SHIFT",
        "TRKA_THRESH_LSB": "ELS_TRKA_THRESH_SHIFT", "TRKA_RUN_LSB": "ELS_TRKA_RUN_SHIFT",
        "TRKA_SETTLE_LSB": "ELS_TRKA_SETTLE_SHIFT", "TRKR_KREF_E_LSB": "ELS_TRKR_KREF_E_SHIFT",
        "TRKR_KREF_L_LSB": "ELS_TRKR_KREF_L_SHIFT", "TRKE_OFFSET_LSB": "ELS_TRKE_OFFSET_SHIFT",
        "ALLOW_SHARE_LSB": "ELS_ALLOW_SHARE_SHIFT", "ALLOW_LEVEL_LSB": "ELS_ALLOW_LEVEL_SHIFT",
        "TRK_LIMIT": "ELS_TRK_LIMIT", "TRKM_ACQ_STARVE_LSB": "ELS_TRKM_ACQ_STARVE_SHIFT",
        "TRKM_SLEEP_CAP_LSB": "ELS_TRKM_SLEEP_CAP_SHIFT", "RST_TRK_LIMIT": "ELS_RST_TRK_LIMIT",
        "TSW_KREF_E_LSB": "ELS_TSW_KREF_E_SHIFT", "TSW_KREF_L_LSB": "ELS_TSW_KREF_L_SHIFT",
        "TSW_FRAC_LSB": "ELS_TSW_FRAC_SHIFT", "TSW_WIDTH_LSB": "ELS_TSW_WIDTH_SHIFT",
        "RST_PWR_CTRL": "ELS_RST_PWR_CTRL", "RST_PWR_STATUS": "ELS_RST_PWR_STATUS",
    }
    for vh_name, sw_name in pairs.items():
        assert rtl[vh_name] == sw[sw_name], f"{vh_name} {rtl[vh_name]:#x} != {sw_name} {sw[sw_name]:#x}"
    # and the register model agrees with both
    assert rm.GLOBAL_RW[0x004][2] == rtl["RST_CTRL"] and rm.GLOBAL_RW[0x008][2] == rtl["RST_SCHED"]
    assert rm.CS_REGS[0x04][2] == rtl["RST_CS_CFG"] and rm.CS_REGS[0x08][2] == rtl["RST_CS_TIMING"]
    assert rm.TRK_RW[rm.TRK_CFG][1] == rtl["RST_TRK_CFG"] and rm.GLOBAL_RW[0x070][2] == rtl["RST_PWR_CTRL"]
    assert rm.TRK_RW[rm.TRK_STARVE][1] == rtl["RST_TRK_STARVE"]
    assert rm.TRK_RW[rm.TRK_LOOP][1] == rtl["RST_TRK_LOOP"]
    assert rm.TRK_ACQ_RESET == rtl["RST_TRK_ACQ"] and rm.ALLOW_SHARE_RESET == rtl["RST_TRK_ALLOW"]
    assert rm.TRK_LIMIT_RESET == rtl["RST_TRK_LIMIT"], \
        f"TRK_LIMIT reset {rm.TRK_LIMIT_RESET:#x} in the testbench, {rtl['RST_TRK_LIMIT']:#x} in the RTL"
    # single-bit fields as masks
    bits = {"STATUS_TRAIN_BUSY": "ELS_STATUS_TRAIN_BUSY", "TRAIN_ALL": "ELS_TRAIN_ALL",
            "TRS_BUSY": "ELS_TRS_BUSY", "TRS_DONE": "ELS_TRS_DONE", "TRS_FAIL": "ELS_TRS_FAIL",
            "TRS_VERIFIED": "ELS_TRS_VERIFIED", "TRS_RETRAINED": "ELS_TRS_RETRAINED",
            "PWRS_ACK": "ELS_PWRS_ACK", "TSW_VALID": "ELS_TSW_VALID", "TRKC_AUTO": "ELS_TRKC_AUTO",
            "TRKC_EN": "ELS_TRKC_EN", "TSW_REF_OK": "ELS_TSW_REF_OK", "TRKR_OK_E": "ELS_TRKR_OK_E",
            "TRKR_OK_L": "ELS_TRKR_OK_L", "TRKE_ACQ": "ELS_TRKE_ACQ"}
    masks = {m.group(1): int(m.group(2)) for m in
             re.finditer(r"#define\s+(ELS_\w+)\s+\(1u << (\d+)\)", hdr)}
    for vh_name, sw_name in bits.items():
        assert 1 << rtl[vh_name] == 1 << masks[sw_name], f"{vh_name} {rtl[vh_name]} != {sw_name}"
    # per-CS ERR fields
    for vh_name, sw_name in (("ERR_TRAIN_FAIL_LSB", "ELS_ERR_TRAIN_FAIL"), ("ERR_TRK_LSB", "ELS_ERR_TRK"),
                             ("ERR_VERIFY_LSB", "ELS_ERR_VERIFY_FAIL"), ("ERR_WAKE_LSB", "ELS_ERR_WAKE"),
                             ("ERR_TRAIN_DONE_LSB", "ELS_ERR_TRAIN_DONE")):
        match = re.search(rf"#define\s+{sw_name}\(cs\)\s+\(1u << \((\d+) \+ \(cs\)\)\)", hdr)
        assert match and int(match.group(1)) == rtl[vh_name], f"{sw_name} against {vh_name}"
    assert sw["ELS_ERR_MASK"] == (1 << rtl["ERR_ALL_W"]) - 1


# NEW UNITS

def set_field(dut, port, index, width, value):
    """Drive one field of a packed per-CS or per-channel input."""
    mask = ((1 << width) - 1) << (index * width)
    handle = getattr(dut, port)
    handle.value = (int(handle.value) & ~mask) | ((value << (index * width)) & mask)


async def pulse(dut, **signals):
    """Drive inputs for exactly one cycle, then return them to zero."""
    await FallingEdge(dut.clk)
    for name, value in signals.items():
        getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    for name in signals:
        getattr(dut, name).value = 0


async def enable_cs(env, mask):
    """Commit every CS in mask enabled, at clk/2, through the normal drain."""
    for cs in range(rm.NUM_CS):
        if mask >> cs & 1:
            cfg, timing, wake = valid_cfg_at(env.rng, 0)
            assert await run_commit(env, cs, cfg, timing, send=False, busy_cycles=2,
                                    wake_pulse=wake)


@cocotb.test()
async def live_codes(dut):
    """STROBE and DESKEW read the live codes and a write loads all of them, keeping a tracker move."""
    env = Env(dut, 31)
    await env.start(40000)
    rng, model = env.rng, env.model
    loads = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            we = int(dut.rg_code_we.value)
            if we:
                loads.append((we, int(dut.rg_code_strobe.value), int(dut.rg_code_deskew.value),
                              int(dut.rg_code_valid.value)))

    cocotb.start_soon(watch())
    for cs in range(rm.NUM_CS):
        for ofs in rm.LIVE:
            await env.read_check(cs_addr(cs, ofs))
    for _ in range(120):
        cs = rng.randrange(rm.NUM_CS)
        ofs = rng.choice(rm.LIVE)
        strb = rng.randint(0, 15)
        before = len(loads)
        await env.write(cs_addr(cs, ofs), rng.getrandbits(32), strb=strb)
        got = loads[before:]
        if strb == 0:
            assert not got, f"PSTRB 0 loaded codes {got}"
        else:
            live = model.live[cs]
            assert got == [(1 << cs, live["strobe"], live["deskew"], live["valid"])], got
        await env.read_check(cs_addr(cs, rng.choice(rm.LIVE)))
        # a tracker move between writes is kept by a later DESKEW write
        if rng.random() < 0.4:
            moved = rng.getrandbits(8)
            await pulse(dut, tb_move_we=1 << cs, tb_move_strobe=moved)
            model.live[cs]["strobe"] = moved
            await env.write(cs_addr(cs, 0x18), rng.getrandbits(32))
            await env.read_check(cs_addr(cs, 0x14))
    await FallingEdge(dut.clk)
    env.check_outputs()


@cocotb.test()
async def training_status(dut):
    """TRAIN starts, NOT_READY for a disabled CS, outcomes in TR_STATUS, TR_CK, TR_EYE, ERR and IRQ."""
    env = Env(dut, 32)
    await env.start(120000)
    rng, model = env.rng, env.model
    starts = watch_starts(dut)

    # nothing enabled: every start fails at once with NOT_READY and sends nothing
    await env.write(rm.TRAIN, 0x1F)
    await env.read_check(rm.TRAIN)
    await env.read_check(rm.ERR)
    for cs in range(rm.NUM_CS):
        await env.read_check(cs_addr(cs, rm.TR_STATUS))
        assert model.trs[cs]["reason"] == rm.NOT_READY
    assert not starts, starts
    await env.write(rm.ERR, rm.ERR_MASK)

    await enable_cs(env, 0b1011)
    # ALL starts only the enabled CS, START of a disabled one fails alone
    await env.write(rm.TRAIN, 1 << 4)
    assert starts == [0b1011], starts
    await env.read_check(rm.TRAIN)
    starts.clear()
    await env.write(rm.TRAIN, 0b0110)
    assert starts == [0b0010], starts
    await env.read_check(rm.TRAIN)
    await env.read_check(rm.ERR)
    await env.read_check(cs_addr(2, rm.TR_STATUS))
    # no strobe on byte 0, no start
    await env.write(rm.TRAIN, 0xF, strb=0x2)
    assert starts == [0b0010], starts

    # busy bits per CS and in STATUS
    for busy in (0b0001, 0b1000, 0b0000):
        dut.tr_busy.value = busy
        model.tr_busy = busy
        await env.read_check(rm.STATUS)
        await env.read_check(cs_addr(3, rm.TR_STATUS))
        await env.read_check(cs_addr(0, rm.TR_STATUS))

    async def outcome(cs, ok, reason=0, verified=0, retrained=0):
        ch, local = cs // 2, cs & 1
        taps, early, late = rng.getrandbits(9), rng.getrandbits(8), rng.getrandbits(8)
        centre = (early + late) // 2
        await FallingEdge(dut.clk)
        set_field(dut, "tr_cs", ch, 1, local)
        set_field(dut, "tr_reason", ch, 4, reason)
        set_field(dut, "tr_verified", ch, 1, verified)
        set_field(dut, "tr_retrained", ch, 1, retrained)
        set_field(dut, "tr_taps_ck", ch, 9, taps)
        set_field(dut, "tr_early", ch, 8, early)
        set_field(dut, "tr_late", ch, 8, late)
        set_field(dut, "tr_centre", ch, 8, centre)
        set_field(dut, "tr_done" if ok else "tr_fail", ch, 1, 1)
        await FallingEdge(dut.clk)
        set_field(dut, "tr_done" if ok else "tr_fail", ch, 1, 0)
        model.tr_outcome(cs, ok, reason, verified, retrained, taps, early | late << 8 | centre << 16)

    cases = [(1, True, 0, 0, 0), (0, False, 3, 0, 0), (3, True, 0, 1, 0), (3, True, 0, 0, 1),
             (1, False, 6, 0, 1), (0, True, 0, 0, 0), (2, False, 5, 0, 0)]
    for cs, ok, reason, verified, retrained in cases + [
            (rng.randrange(4), rng.random() < 0.6, rng.randint(1, 7), 0, rng.getrandbits(1))
            for _ in range(20)]:
        if ok:
            reason = 0
        await outcome(cs, ok, reason, verified, retrained)
        for addr in (cs_addr(cs, rm.TR_STATUS), cs_addr(cs, rm.TR_CK), cs_addr(cs, rm.TR_EYE),
                     rm.TRAIN, rm.ERR):
            await env.read_check(addr)
    # both channels report in the same cycle
    await FallingEdge(dut.clk)
    dut.tr_cs.value = 0b10
    dut.tr_done.value = 0b01
    dut.tr_fail.value = 0b10
    dut.tr_reason.value = 0x10
    dut.tr_verified.value = 0
    dut.tr_retrained.value = 0
    await FallingEdge(dut.clk)
    dut.tr_done.value = 0
    dut.tr_fail.value = 0
    model.tr_outcome(0, True, taps=int(dut.tr_taps_ck.value) & 0x1FF,
                     eye=int(dut.tr_early.value) & 0xFF | (int(dut.tr_late.value) & 0xFF) << 8
                     | (int(dut.tr_centre.value) & 0xFF) << 16)
    model.tr_outcome(3, False, 1)
    for addr in [cs_addr(c, r) for c in (0, 3) for r in rm.CS_RO] + [rm.ERR]:
        await env.read_check(addr)
    # IRQ on the new bits
    await env.write(rm.IRQ_EN, 1 << rm.ERR_TRAIN_DONE)
    await env.read_check(rm.IRQ)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await env.write(rm.ERR, rm.ERR_MASK)
    await env.read_check(rm.ERR)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0

    # receive delay written by training wins a clash with APB
    await env.write(0x028, 3)
    await pulse(dut, tr_rxdly_we=0b10, tr_rxdly=21 << 5)
    model.glob[0x02C] = 21
    await env.read_check(0x02C)
    env.apb.write_nowait(0x028, 12)
    await FallingEdge(dut.clk)
    while not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)):
        await FallingEdge(dut.clk)
    dut.tr_rxdly_we.value = 0b01
    dut.tr_rxdly.value = 7
    await FallingEdge(dut.clk)
    dut.tr_rxdly_we.value = 0
    await env.apb.wait()
    model.glob[0x028] = 7
    await env.read_check(0x028)
    await FallingEdge(dut.clk)
    env.check_outputs()


TSET_W = 134


def tset_words(record):
    """Register words of one stored-set record, the two reserved words included."""
    strobe, deskew = record & 0xFF, record >> 8 & (1 << 40) - 1
    early, late = record >> 48 & 0xFF, record >> 56 & 0xFF
    align, drift, valid = record >> 64 & 0x3FF, record >> 74 & 0x1FF, record >> 83 & 1
    kref_e, kref_l = record >> 84 & 0xFFF, record >> 96 & 0xFFF
    frac, width, ref_ok = record >> 108 & 0x1FF, record >> 117 & 0xFFFF, record >> 133 & 1
    return [strobe | align << 8 | valid << 31, deskew & 0x3FFFFFFF,
            deskew >> 30 | early << 16, late | drift << 16,
            kref_e | kref_l << 16 | ref_ok << 31, frac | width << 16, 0, 0]


@cocotb.test()
async def stored_sets(dut):
    """Sets through APB with strobes, hardware writes and reads per channel, and the write clash."""
    env = Env(dut, 33)
    await env.start(60000)
    rng, model = env.rng, env.model
    words = rm.TSET_WORDS
    for index in range(rm.TSET_NUM):
        for word in range(words):
            await env.read_check(rm.TSET_BASE + rm.TSET_STRIDE * index + 4 * word)
    for _ in range(250):
        addr = rm.TSET_BASE + 4 * rng.randrange(words * rm.TSET_NUM)
        await env.write(addr, rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rm.TSET_BASE + 4 * rng.randrange(words * rm.TSET_NUM))

    def check_ports():
        for ch in range(NUM_CH):
            index = 4 * ch + field(dut, "tr_ts_ridx", ch, 2)
            seen = tset_words(field(dut, "ts_rdata", ch, TSET_W))
            assert seen == model.tset[index], f"channel {ch} set {index}: {seen}"

    for _ in range(60):
        await FallingEdge(dut.clk)
        dut.tr_ts_ridx.value = rng.getrandbits(4)
        await FallingEdge(dut.clk)
        check_ports()  # registered read of the addressed set
        ch, local = rng.randrange(NUM_CH), rng.randrange(4)
        record = rng.getrandbits(TSET_W)
        clash = rng.random() < 0.3
        set_field(dut, "tr_ts_idx", ch, 2, local)
        set_field(dut, "tr_ts_wdata", ch, TSET_W, record)
        if clash:
            # the APB access phase of a write to the same set lands in the hardware write cycle
            addr = rm.TSET_BASE + rm.TSET_STRIDE * (4 * ch + local) + 4 * rng.randrange(words)
            env.apb.write_nowait(addr, rng.getrandbits(32))
            while not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)):
                await FallingEdge(dut.clk)
        set_field(dut, "tr_ts_we", ch, 1, 1)
        await FallingEdge(dut.clk)
        dut.tr_ts_we.value = 0
        if clash:
            await env.apb.wait()
        model.tset[4 * ch + local] = tset_words(record)
        for word in range(words):
            await env.read_check(rm.TSET_BASE + rm.TSET_STRIDE * (4 * ch + local) + 4 * word)
        check_ports()


@cocotb.test()
async def tracker_registers(dut):
    """TRK_CFG and TRK_STARVE drive the trackers, the read-only words show the trackers' state."""
    env = Env(dut, 34)
    await env.start(60000)
    rng, model = env.rng, env.model
    rw = [rm.TRK_BASE + cs * rm.TRK_STRIDE + ofs for cs in range(rm.NUM_CS)
          for ofs in (rm.TRK_CFG, rm.TRK_STARVE, rm.TRK_LOOP)]
    for addr in rw:
        await env.read_check(addr)
    for _ in range(80):
        await env.write(rng.choice(rw), rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rng.choice(rw))
    await FallingEdge(dut.clk)
    env.check_outputs()
    for _ in range(20):
        values = {}
        for name, width in (("dt_tracked", 1), ("dt_early", 8), ("dt_late", 8), ("dt_pending", 16),
                            ("dt_drift", 9), ("dt_probes", 32), ("dt_fails", 32),
                            ("dt_starved", 32), ("dt_rate", 16)):
            values[name] = [rng.getrandbits(width) for _ in range(rm.NUM_CS)]
            getattr(dut, name).value = sum(v << (i * width) for i, v in enumerate(values[name]))
        live = [rng.getrandbits(8) for _ in range(rm.NUM_CS)]
        for cs in range(rm.NUM_CS):
            await pulse(dut, tb_move_we=1 << cs, tb_move_strobe=live[cs])
            model.live[cs]["strobe"] = live[cs]
            v = {name: values[name][cs] for name in values}
            model.trk_ro[cs] = {
                rm.TRK_CODES: v["dt_early"] | v["dt_late"] << 8 | live[cs] << 16 | v["dt_tracked"] << 24,
                rm.TRK_PROBES: v["dt_probes"], rm.TRK_FAILS: v["dt_fails"],
                rm.TRK_STARVED: v["dt_starved"], rm.TRK_OFFSET: v["dt_pending"] | v["dt_drift"] << 16,
                rm.TRK_LOOP: v["dt_rate"] << rm.TRK_RATE_LSB}
        for cs in range(rm.NUM_CS):
            for ofs in range(rm.TRK_CODES, rm.TRK_OFFSET + 4, 4):
                addr = rm.TRK_BASE + cs * rm.TRK_STRIDE + ofs
                await env.write(addr, rng.getrandbits(32))  # read-only, ignored
                await env.read_check(addr)

            # RATE stays read-only under a write of the settings beside it
            addr = rm.TRK_BASE + cs * rm.TRK_STRIDE + rm.TRK_LOOP
            await env.read_check(addr)
            await env.write(addr, rng.getrandbits(32))
            await env.read_check(addr)
        await FallingEdge(dut.clk)
        env.check_outputs()
    # tracker errors are sticky per CS
    await pulse(dut, dt_err=0b0101)
    model.err |= 0b0101 << rm.ERR_TRK
    await env.read_check(rm.ERR)
    await env.write(rm.ERR, 1 << rm.ERR_TRK)
    await env.read_check(rm.ERR)


def held(value, width, to):
    """A signed ``width``-bit value held to a signed ``to``-bit field, as its bits."""
    if value >> (width - 1):
        value -= 1 << width
    value = max(-(1 << (to - 1)), min((1 << (to - 1)) - 1, value))
    return value & ((1 << to) - 1)


@cocotb.test()
async def acquisition_registers(dut):
    """TRK_ACQ drives the acquisition settings, TRK_REF and TRK_EST show the trackers' references and
    estimate, and TRK_ALLOW sets the share and shows the level of each channel."""
    env = Env(dut, 37)
    await env.start(60000)
    rng, model = env.rng, env.model
    rw = [rm.ACQ_BASE + cs * rm.ACQ_STRIDE + rm.TRK_ACQ for cs in range(rm.NUM_CS)]
    rw += [rm.ALLOW_BASE + 4 * ch for ch in range(NUM_CH)]
    for addr in rw:
        await env.read_check(addr)
    for _ in range(80):
        await env.write(rng.choice(rw), rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rng.choice(rw))
    await FallingEdge(dut.clk)
    env.check_outputs()

    # Values at the ends of each range, the references past the 12-bit field both ways
    corners = {"dt_kref_e": [0x1FFFF, 0x20000, 0x007FF, 0x3F800], "dt_kref_l": [0x00800, 0x3F7FF, 0, 0x3FFFF],
               "dt_offset": [0x7FFF, 0x8000, 0, 0xFFFF]}
    for trial in range(24):
        values = {}
        for name, width in (("dt_kref_e", 18), ("dt_kref_l", 18), ("dt_kref_ok", 2), ("dt_offset", 16),
                            ("dt_acq", 1)):
            if trial == 0 and name in corners:
                values[name] = corners[name]
            else:
                values[name] = [rng.getrandbits(width) for _ in range(rm.NUM_CS)]
            getattr(dut, name).value = sum(v << (i * width) for i, v in enumerate(values[name]))
        levels = [rng.getrandbits(16) for _ in range(NUM_CH)]
        dut.ma_allow_level.value = sum(v << (16 * ch) for ch, v in enumerate(levels))
        for cs in range(rm.NUM_CS):
            v = {name: values[name][cs] for name in values}
            model.acq_ro[cs] = {
                rm.TRK_REF: (held(v["dt_kref_e"], 18, 12) | held(v["dt_kref_l"], 18, 12) << 16
                             | v["dt_kref_ok"] << 30),
                rm.TRK_EST: v["dt_offset"] | v["dt_acq"] << 16}
        model.level = levels
        for cs in range(rm.NUM_CS):
            for ofs in (rm.TRK_REF, rm.TRK_EST):
                addr = rm.ACQ_BASE + cs * rm.ACQ_STRIDE + ofs
                await env.write(addr, rng.getrandbits(32))
                await env.read_check(addr)
        for ch in range(NUM_CH):
            addr = rm.ALLOW_BASE + 4 * ch
            await env.write(addr, rng.getrandbits(32), strb=rng.randint(0, 15))
            await env.read_check(addr)
        await FallingEdge(dut.clk)
        env.check_outputs()


@cocotb.test()
async def tracker_limit_register(dut):
    """TRK_LIMIT of every CS: reset value, read-back of ACQ_STARVE and SLEEP_CAP with the unused bits at
    0, byte strobes, and each CS's word and ports apart from the others'."""
    env = Env(dut, 41)
    await env.start(60000)
    rng, model = env.rng, env.model
    addrs = [rm.ACQ_BASE + cs * rm.ACQ_STRIDE + rm.TRK_LIMIT for cs in range(rm.NUM_CS)]

    # RESET VALUE
    for cs, addr in enumerate(addrs):
        got = await env.read_check(addr)
        assert got == rm.TRK_LIMIT_RESET, f"CS{cs} TRK_LIMIT {got:#x} after reset"
    env.check_outputs()

    # EVERY BIT, UNUSED ONES READ 0
    for cs, addr in enumerate(addrs):
        for value in (0xFFFFFFFF, 0x00000000, 0xFFF0F000, 0x000F0FFF, 0x5A5A5A5A, 0xA5A5A5A5):
            await env.write(addr, value)
            got = await env.read_check(addr)
            assert got == value & rm.TRK_LIMIT_MASK, f"CS{cs} TRK_LIMIT reads {got:#x} after a write of {value:#x}"
            await FallingEdge(dut.clk)
            env.check_outputs()

    # EACH CS KEEPS ITS OWN WORD
    for _ in range(4):
        values = [rng.getrandbits(32) for _ in range(rm.NUM_CS)]
        for addr, value in zip(addrs, values):
            await env.write(addr, value)
        for cs in rng.sample(range(rm.NUM_CS), rm.NUM_CS):
            got = await env.read_check(addrs[cs])
            assert got == values[cs] & rm.TRK_LIMIT_MASK, f"CS{cs} TRK_LIMIT {got:#x}, written {values[cs]:#x}"
        await FallingEdge(dut.clk)
        env.check_outputs()
    for cs, addr in enumerate(addrs):
        others = [await env.read_check(other) for other in addrs if other != addr]
        await env.write(addr, rng.getrandbits(32), strb=rng.randint(1, 15))
        await env.read_check(addr)
        after = [await env.read_check(other) for other in addrs if other != addr]
        assert after == others, f"a write of CS{cs}'s TRK_LIMIT changed another CS's word"
        await FallingEdge(dut.clk)
        env.check_outputs()

    # BYTE STROBES, AND THE WORDS BESIDE IT UNTOUCHED
    for _ in range(60):
        addr = rng.choice(addrs)
        await env.write(addr, rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rng.choice(addrs))
    for cs in range(rm.NUM_CS):
        for ofs in (rm.TRK_ACQ, rm.TRK_REF, rm.TRK_EST, rm.TRK_LIMIT):
            await env.read_check(rm.ACQ_BASE + cs * rm.ACQ_STRIDE + ofs)
    await FallingEdge(dut.clk)
    env.check_outputs()


@cocotb.test()
async def predictor_registers(dut):
    """PRED_CTRL, PRED_OUT, table accesses with two wait states, and the table errors."""
    env = Env(dut, 35)
    await env.start(80000)
    rng, model = env.rng, env.model
    await env.read_check(rm.PRED_CTRL)
    await env.read_check(rm.PRED_OUT)
    tables = list(range(rm.PRED_TAB_LO, rm.PRED_TAB_HI, 4))
    picks = rng.sample(tables, 120) + [rm.PRED_TAB_LO, rm.PRED_TAB_HI - 4, 0x13FC, 0x1400, 0x17FC, 0x1800]
    for addr in picks:
        await env.write(addr, rng.getrandbits(32))
    for addr in picks:
        await env.read_check(addr)
    # partial strobes are refused and leave the entry alone
    for addr in picks[:10]:
        await env.write(addr, rng.getrandbits(32), strb=rng.choice([0, 1, 3, 7, 8, 0xE]))
        await env.read_check(addr)

    # a table read completes in the third access cycle
    async def access_cycles(addr, err=False):
        await FallingEdge(dut.clk)
        env.apb.read_nowait(addr, error_expected=err)
        while not int(dut.s_apb_psel.value):
            await FallingEdge(dut.clk)
        cycles = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_apb_penable.value):
                cycles += 1
                if int(dut.s_apb_pready.value):
                    break
        await env.apb.wait()
        return cycles

    assert await access_cycles(picks[0]) == 3
    assert await access_cycles(rm.PRED_CTRL) == 2
    assert await access_cycles(0x1008, err=True) == 2

    # sensor predictions show in PRED_OUT, answers to tracker requests do not
    for _ in range(10):
        value, code, src = rng.getrandbits(16), rng.getrandbits(10), rng.getrandbits(1)
        await pulse(dut, pd_valid=1, pd_src=src, pd_code=code, pd_value=value)
        if not src:
            model.pd_out(value, code)
        await env.read_check(rm.PRED_OUT)

    # enabled: every table access is an error, control and output still answer
    await env.write(rm.PRED_CTRL, 1)
    await FallingEdge(dut.clk)
    env.check_outputs()
    for addr in picks[:20]:
        await env.write(addr, rng.getrandbits(32))
        await env.read_check(addr)
    assert await access_cycles(picks[0], err=True) == 2
    await env.read_check(rm.PRED_CTRL)
    await env.write(rm.PRED_CTRL, 0)
    for addr in picks:
        await env.read_check(addr)
    await FallingEdge(dut.clk)
    env.check_outputs()


@cocotb.test()
async def power_registers(dut):
    """PWR_CTRL drives modes and hold, PWR_STATUS shows the manager, its events set ERR bits."""
    env = Env(dut, 36)
    await env.start(40000)
    rng, model = env.rng, env.model
    await env.read_check(rm.PWR_CTRL)
    await env.read_check(rm.PWR_STATUS)
    for _ in range(30):
        await env.write(rm.PWR_CTRL, rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read_check(rm.PWR_CTRL)
        await FallingEdge(dut.clk)
        env.check_outputs()
    for _ in range(20):
        state, ack, retrained = rng.getrandbits(8), rng.getrandbits(1), rng.getrandbits(4)
        env.chans.pm_state = state
        dut.pm_ack.value = ack
        dut.pm_retrained.value = retrained
        model.pm_ack, model.pm_retrained = ack, retrained
        await FallingEdge(dut.clk)
        await env.read_check(rm.PWR_STATUS)
    dut.pm_ack.value = 0
    model.pm_ack = 0
    env.chans.pm_state = 0
    await pulse(dut, pm_vf_fail_evt=0b0010, pm_wake_err_evt=0b1000)
    model.err |= 0b0010 << rm.ERR_VERIFY | 0b1000 << rm.ERR_WAKE
    await env.read_check(rm.ERR)
    await env.write(rm.IRQ_EN, 1 << (rm.ERR_WAKE + 3))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await env.write(rm.ERR, rm.ERR_MASK)
    await env.read_check(rm.ERR)


@cocotb.test()
async def commit_wake_and_switch(dut):
    """An enable from state 2 wakes first with the committed times, a ratio change switches under
    the hold, and a commit waits for its CS's training and for a sleep cycle to end."""
    env = Env(dut, 37)
    await env.start(200000)
    rng, chans, model = env.rng, env.chans, env.model
    env.chans.traffic = True

    async def commit(cs, enable, ck_div):
        cfg, timing, wake = valid_cfg_at(rng, ck_div, enable)
        return await run_commit(env, cs, cfg, timing, send=bool(rng.getrandbits(1)),
                                busy_cycles=rng.randint(0, 30), wake_pulse=wake)

    # CS 1, 2 and 3 hold valid live codes. Those of CS 2 and 3 count as tracked, so enabling
    # them without a switch verifies them, while the firmware codes of CS 1 are taken as they are.
    for cs in (1, 2, 3):
        await env.write(cs_addr(cs, 0x14), 1 << 31 | rng.getrandbits(8))
    dut.dt_tracked.value = 0b1100

    # every CS: enable at clk/4 wakes, then ratio changes; only the tracked CS 2 and 3 switch sets
    for cs in range(rm.NUM_CS):
        assert await commit(cs, True, 1)
        assert await commit(cs, True, 0)
        assert await commit(cs, True, 0)  # no change, no switch
        assert await commit(cs, False, 0)  # disabled afterwards, no switch
        assert await commit(cs, True, 1)  # awake already, so only the switch
    assert len([w for w in chans.wake_log if not w[5]]) == rm.NUM_CS, chans.wake_log
    assert len([w for w in chans.wake_log if w[5]]) == 0, chans.wake_log  # no enable verified
    # enable at the same ratio: CS 2 and 3 verify, CS 0 has no valid codes, CS 1 no tracked ones
    for cs in range(rm.NUM_CS):
        assert await commit(cs, False, 1)
        assert await commit(cs, True, 1)
    assert [w[2] for w in chans.wake_log if w[5]] == [2, 3], chans.wake_log
    assert [w[2] * 2 + w[3] for w in chans.switch_log] == [2, 2, 2, 3, 3, 3], chans.switch_log

    # a commit waits while its CS trains, but not for the other CS of the channel
    for busy_cs, commit_cs, waits in ((1, 1, True), (0, 1, False)):
        cfg, timing, wake = valid_cfg_at(rng, model.active[commit_cs][0x04] >> 3 & 1)
        for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
            await env.write(cs_addr(commit_cs, ofs), value)
        dut.tr_busy.value = 1 << busy_cs
        model.tr_busy = 1 << busy_cs
        await env.write(rm.COMMIT, 1 << commit_cs)
        for _ in range(60):
            await FallingEdge(dut.clk)
        held = int(dut.rg_hold.value) >> (commit_cs // 2) & 1
        pending = await env.apb.read(rm.COMMIT) >> commit_cs & 1
        assert bool(pending) == waits, f"CS{commit_cs} pending={pending} with CS{busy_cs} training"
        if waits:
            assert not held, "commit held the channel while its CS trained"
        dut.tr_busy.value = 0
        model.tr_busy = 0
        await env.wait_commit_done()
        assert model.commit_cs(commit_cs)

    # a failed switch reports a failed verify only when it verified a VALID stored set
    for set_valid in (True, False):
        new_ck_div = 1 - (model.active[3][0x04] >> 3 & 1)
        index = 2 * 3 + new_ck_div
        await env.write(rm.TSET_BASE + rm.TSET_STRIDE * index, int(set_valid) << 31)
        model.tset[index][0] = int(set_valid) << 31
        await env.write(rm.ERR, rm.ERR_MASK)
        model.err = 0
        chans.switch_outcome = (False, 1, lambda checked=set_valid: model.tr_outcome(
            3, False, reason=1, retrained=1, checked=checked))
        cfg, timing, wake = valid_cfg_at(rng, new_ck_div)
        assert await run_commit(env, 3, cfg, timing, send=False, busy_cycles=3, wake_pulse=wake)
        assert chans.switch_outcome is None, "the switch outcome was not reported"
        await env.read_check(rm.ERR)
        await env.read_check(cs_addr(3, rm.TR_STATUS))

    # a training queued by TRAIN holds a commit of its CS back until that training ends
    await env.write(rm.TRAIN, 1 << 0)
    cfg, timing, wake = valid_cfg_at(rng, model.active[0][0x04] >> 3 & 1)
    for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
        await env.write(cs_addr(0, ofs), value)
    await env.write(rm.COMMIT, 1 << 0)
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert await env.apb.read(rm.COMMIT) & 1, "commit ran with a training queued"
    await pulse(dut, tr_done=0b01, tr_cs=0)
    model.tr_outcome(0, True, taps=0, eye=0)
    await env.wait_commit_done()
    assert model.commit_cs(0)

    # a ratio switch waits while its CS is entering sleep or waking, a plain commit does not
    dut.dt_tracked.value = 0b1110
    for ck_div in (1 - (model.active[1][0x04] >> 3 & 1), model.active[1][0x04] >> 3 & 1):
        switch = ck_div != model.active[1][0x04] >> 3 & 1
        cfg, timing, wake = valid_cfg_at(rng, ck_div)
        for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
            await env.write(cs_addr(1, ofs), value)
        chans.pm_state = chans.pm_state & ~(3 << 2) | 3 << 2
        await env.write(rm.COMMIT, 1 << 1)
        for _ in range(60):
            await FallingEdge(dut.clk)
        pending = await env.apb.read(rm.COMMIT) >> 1 & 1
        assert bool(pending) == switch, f"ratio change {switch}: pending={pending} while waking"
        chans.pm_state &= ~(3 << 2)
        await env.wait_commit_done()
        assert model.commit_cs(1)

    # no commit starts in a sleep cycle, and one holding its channel applies after it
    for phase in ("close", "ack"):
        cfg, timing, wake = valid_cfg_at(rng, model.active[2][0x04] >> 3 & 1)
        for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
            await env.write(cs_addr(2, ofs), value)
        getattr(dut, "pm_" + phase).value = 1
        await env.write(rm.COMMIT, 1 << 2)
        for _ in range(60):
            await FallingEdge(dut.clk)
        assert await env.apb.read(rm.COMMIT) >> 2 & 1, f"commit ran during pm_{phase}"
        assert not int(dut.rg_hold.value) & 2, "commit held its channel in a sleep cycle"
        getattr(dut, "pm_" + phase).value = 0
        await env.wait_commit_done()
        assert model.commit_cs(2)
    await FallingEdge(dut.clk)
    env.check_outputs()
    assert not chans.violations, chans.violations


@cocotb.test()
async def commit_waits_for_started_chunks(dut):
    """A commit first stops new write chunks of its channel, then takes the hold only once every
    chunk whose data had started is in its queue. pm_close lets go of the stop as of a hold."""
    env = Env(dut, 43)
    await env.start(100000)
    rng, chans, model = env.rng, env.chans, env.model
    dut = env.dut

    def bit(name, ch):
        return int(getattr(dut, name).value) >> ch & 1

    cfg, timing, wake = valid_cfg_at(rng, model.active[0][0x04] >> 3 & 1)
    for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
        await env.write(cs_addr(0, ofs), value)
    chunk = [chans.cycle, 10**9]
    chans.chunks[0].append(chunk)
    await FallingEdge(dut.clk)
    start = chans.cycle
    await env.write(rm.COMMIT, 1 << 0)
    for _ in range(40):
        await FallingEdge(dut.clk)
        assert not bit("rg_hold", 0), "hold taken while a started write chunk was not queued"
    assert bit("rg_wr_hold", 0), "new write chunks of channel 0 not stopped"
    assert not bit("rg_wr_hold", 1) and not bit("rg_hold", 1)
    assert await env.apb.read(rm.COMMIT) & 1

    dut.pm_close.value = 1
    for _ in range(2):
        await FallingEdge(dut.clk)
    assert not bit("rg_wr_hold", 0), "write chunks still stopped after pm_close rose"
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert not bit("rg_wr_hold", 0) and not bit("rg_hold", 0), "commit took its channel in a sleep cycle"
    dut.pm_close.value = 0
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert not bit("rg_hold", 0), "hold taken while a started write chunk was not queued"
    assert bit("rg_wr_hold", 0), "write chunks not stopped again after pm_close fell"

    chunk[1] = chans.cycle + 5
    await env.wait_commit_done()
    assert model.commit_cs(0)
    queued = [q for s_, q, ch in chans.chunk_log if ch == 0 and s_ == chunk[0]]
    held = [t[0] for t in chans.trace if t[0] >= start and t[1] & 1]
    assert queued and held, f"chunk queued {queued}, hold cycles {held[:1]}"
    assert held[0] > queued[0], f"hold at cycle {held[0]}, the chunk queued at {queued[0]}"
    assert not bit("rg_wr_hold", 0) and not bit("rg_hold", 0)
    await FallingEdge(dut.clk)
    env.check_outputs()
    assert not chans.violations, chans.violations


@cocotb.test()
async def commit_sleep_crossings(dut):
    """A draining commit lets go of its hold when pm_close rises and drains again after pwr_ack
    falls. One past its drain sends, applies and ends before the entry, unless pwr_ack is
    already high, and then it applies once pwr_ack has fallen."""
    env = Env(dut, 41)
    await env.start(100000)
    rng, chans, model = env.rng, env.chans, env.model

    async def program(cs):
        cfg, timing, wake = valid_cfg_at(rng, 0)
        for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
            await env.write(cs_addr(cs, ofs), value)

    async def cycles(count):
        for _ in range(count):
            await FallingEdge(dut.clk)

    async def pending(cs):
        return await env.apb.read(rm.COMMIT) >> cs & 1

    def held(ch):
        return int(dut.rg_hold.value) >> ch & 1

    async def op_accepted(ch):
        for _ in range(200):
            state = chans.mt_state[ch]
            if state is not None and "accepted" in state:
                return
            await cycles(1)
        raise AssertionError(f"no configuration op accepted on channel {ch}")

    # draining when pm_close rises
    await program(3)
    env.set_idle(0b01)
    await env.write(rm.COMMIT, 1 << 3)
    await cycles(20)
    assert held(1), "commit did not hold channel 1"
    dut.pm_close.value = 1
    await cycles(2)
    assert not held(1), "a draining commit kept its hold after pm_close rose"
    env.set_idle(0b11)
    for ack in (0, 1):
        dut.pm_ack.value = ack
        for _ in range(40):
            await FallingEdge(dut.clk)
            assert not held(1), f"hold taken again with pm_close high and pwr_ack {ack}"
        assert await pending(3), f"commit ended during the sleep cycle (pwr_ack {ack})"
        env.check_outputs()
    dut.pm_close.value = 0
    dut.pm_ack.value = 0
    restart = chans.cycle
    await env.wait_commit_done()
    assert model.commit_cs(3)
    assert any(t[1] >> 1 & 1 for t in chans.trace if t[0] >= restart), "no second hold after the wake"
    await cycles(3)
    env.check_outputs()

    # past its drain when pm_close rises: the commit ends with pm_close still high
    chans.done_delay = (40, 40)
    await program(1)
    ops_before = len(chans.mt_log)
    await env.write(rm.COMMIT, 1 << 1 | 1 << 9)
    await op_accepted(0)
    dut.pm_close.value = 1
    await env.wait_commit_done()
    assert int(dut.pm_close.value) == 1
    assert model.commit_cs(1)
    await cycles(3)
    env.check_outputs()
    assert len(chans.mt_log) == ops_before + 1, "configuration op not sent exactly once"
    assert not held(0), "hold still up after the commit ended in the entry drain"
    dut.pm_close.value = 0

    # past its drain with the entry already under way: apply waits for pwr_ack to fall
    await program(0)
    await env.write(rm.COMMIT, 1 << 0 | 1 << 8)
    await op_accepted(0)
    dut.pm_close.value = 1
    dut.pm_ack.value = 1
    await cycles(80)
    assert await pending(0), "commit ended while pwr_ack was high"
    assert held(0), "a commit past its drain let go of its hold"
    env.check_outputs()
    dut.pm_close.value = 0
    dut.pm_ack.value = 0
    await env.wait_commit_done()
    assert model.commit_cs(0)
    await cycles(3)
    env.check_outputs()
    assert not chans.violations, chans.violations


# REQUESTS THAT MEET

async def write_meeting(dut, addr, data, events, strb=0xF, during=None):
    """One APB write driven on the pins, with ``events`` (input name -> value) driven for exactly
    its access cycle, and ``during`` called in that cycle. The APB master must be idle."""
    # the master drops PSEL on the rising edge after its last transfer has returned
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwrite.value = 1
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = strb
    dut.s_apb_pprot.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for name, value in events.items():
        getattr(dut, name).value = value
    await Timer(1, unit="ns")
    assert int(dut.s_apb_pready.value) == 1, "write took a wait state"
    assert int(dut.s_apb_pslverr.value) == 0, "write answered with PSLVERR"
    if during is not None:
        during()
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0  # the master sets PWRITE only for its writes
    for name in events:
        getattr(dut, name).value = 0


@cocotb.test()
async def err_set_meets_clear(dut):
    """A W1C write of an ERR bit in the cycle the hardware sets it leaves the bit set, while the
    other bits of the write clear."""
    env = Env(dut, 41)
    await env.start(40000)
    model = env.model
    await env.write(rm.IRQ_EN, rm.ERR_MASK)

    async def fill():
        # every bit set through its own source, one cycle each
        await pulse(dut, ch_timeout_evt=0b11, dt_err=0b1111, pm_vf_fail_evt=0b1111,
                    pm_wake_err_evt=0b1111)
        await pulse(dut, tr_done=0b11, tr_cs=0b10)
        await pulse(dut, tr_fail=0b11, tr_cs=0b01, tr_reason=0x11)
        await pulse(dut, tr_done=0b11, tr_cs=0b01)
        await pulse(dut, tr_fail=0b11, tr_cs=0b10, tr_reason=0x11)
        for cs in range(rm.NUM_CS):
            model.tr_outcome(cs, True)
            model.tr_outcome(cs, False, reason=1)
        model.err |= 0b11 | 0xF << rm.ERR_TRK | 0xF << rm.ERR_VERIFY | 0xF << rm.ERR_WAKE
        await env.read_check(rm.ERR)

    # (event inputs for the access cycle, ERR bits they set)
    cases = [
        (dict(ch_timeout_evt=0b01), 1 << 0),
        (dict(ch_timeout_evt=0b10), 1 << 1),
        (dict(dt_err=0b0100), 1 << (rm.ERR_TRK + 2)),
        (dict(pm_vf_fail_evt=0b1000), 1 << (rm.ERR_VERIFY + 3)),
        (dict(pm_wake_err_evt=0b0001), 1 << (rm.ERR_WAKE + 0)),
        (dict(tr_fail=0b01, tr_cs=0b00, tr_reason=0x3), 1 << (rm.ERR_TRAIN_FAIL + 0)),
        (dict(tr_done=0b10, tr_cs=0b10), 1 << (rm.ERR_TRAIN_DONE + 3)),
    ]
    for events, bits in cases:
        await fill()
        await write_meeting(dut, rm.ERR, rm.ERR_MASK, events)
        model.err = bits
        await env.read_check(rm.ERR)
        await env.read_check(rm.IRQ)
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, f"irq low with ERR 0x{bits:07x} enabled"
        await env.write(rm.ERR, rm.ERR_MASK)
        model.err = 0
        await env.read_check(rm.ERR)

    # a refused commit sets REFUSED in the cycle its check ends, four cycles after the write
    await env.write(cs_addr(2, 0x08), 0)  # TIMEOUT 0 is refused
    model.shadow[2][0x08] = 0
    await write_meeting(dut, rm.COMMIT, 1 << 2, {})
    seen = []
    await write_meeting(dut, rm.ERR, rm.ERR_MASK, {},
                        during=lambda: seen.append(int(dut.u_regs.u_commit.cm_refuse.value)))
    assert seen == [1], "the ERR write missed the cycle of the refusal"
    model.err = 1 << (2 + 2)
    await env.read_check(rm.ERR)
    await env.read_check(rm.COMMIT)


@cocotb.test()
async def train_start_meets_end(dut):
    """A TRAIN.START write in the cycle its CS's training ends is a new request: it reaches the
    engine and the bit reads 1 until the next end."""
    env = Env(dut, 42)
    await env.start(40000)
    model = env.model
    await enable_cs(env, 0b0010)
    await env.write(rm.TRAIN, 1 << 1)
    await env.read_check(rm.TRAIN)
    starts = []
    await write_meeting(dut, rm.TRAIN, 1 << 1, dict(tr_done=0b01, tr_cs=0b01),
                        during=lambda: starts.append(int(dut.rg_tr_start.value)))
    assert starts == [0b0010], f"rg_tr_start {starts}"
    model.tr_outcome(1, True)
    model.train |= 1 << 1
    await env.read_check(rm.TRAIN)
    await env.read_check(rm.ERR)
    await pulse(dut, tr_done=0b01, tr_cs=0b01)
    model.tr_outcome(1, True)
    await env.read_check(rm.TRAIN)


@cocotb.test()
async def train_start_while_running(dut):
    """A TRAIN.START write while its CS's training runs queues one more training, so the bit
    reads 1 until that second training has ended."""
    env = Env(dut, 43)
    await env.start(40000)
    await enable_cs(env, 0b0010)
    starts = watch_starts(dut)
    await env.write(rm.TRAIN, 1 << 1)
    dut.tr_busy.value = 1 << 1  # the engine has taken the request and trains CS 1
    for _ in range(20):
        await FallingEdge(dut.clk)
    await env.write(rm.TRAIN, 1 << 1)
    assert starts == [0b0010, 0b0010], f"rg_tr_start {starts}"
    await pulse(dut, tr_done=0b01, tr_cs=0b01)  # the first training ends, the second is queued
    got = await env.apb.read(rm.TRAIN)
    assert got & 0xF == 0b0010, f"TRAIN 0x{got:08x} after the first of two trainings ended"
    await pulse(dut, tr_done=0b01, tr_cs=0b01)
    dut.tr_busy.value = 0
    got = await env.apb.read(rm.TRAIN)
    assert got & 0xF == 0, f"TRAIN 0x{got:08x} after both trainings ended"


@cocotb.test()
async def train_start_in_sleep_meets_end(dut):
    """A TRAIN.START written in a sleep cycle while its CS trains waits in the engine until the wake
    has ended, so the bit reads 1 after the running training ends and until the waiting one ends."""
    env = Env(dut, 46)
    await env.start(40000)
    await enable_cs(env, 0b0010)
    await env.write(rm.TRAIN, 1 << 1)
    dut.tr_busy.value = 1 << 1  # the engine trains CS 1
    for _ in range(20):
        await FallingEdge(dut.clk)
    dut.pm_close.value = 1
    await env.write(rm.TRAIN, 1 << 1)  # held in the engine outside tr_busy
    await FallingEdge(dut.clk)
    dut.tr_busy.value = 0
    await pulse(dut, tr_done=0b01, tr_cs=0b01)  # the running training ends in the sleep cycle
    for _ in range(20):
        await FallingEdge(dut.clk)
    got = await env.apb.read(rm.TRAIN)
    assert got & 0xF == 0b0010, f"TRAIN 0x{got:08x} in the sleep cycle, with a training still held"
    dut.pm_close.value = 0
    await FallingEdge(dut.clk)  # the engine queues the held start at the end of this cycle
    dut.tr_busy.value = 1 << 1
    for _ in range(20):
        await FallingEdge(dut.clk)
    got = await env.apb.read(rm.TRAIN)
    assert got & 0xF == 0b0010, f"TRAIN 0x{got:08x} after the wake, with the held training queued"
    dut.tr_busy.value = 0
    await pulse(dut, tr_done=0b01, tr_cs=0b01)
    got = await env.apb.read(rm.TRAIN)
    assert got & 0xF == 0, f"TRAIN 0x{got:08x} after the held training ended"


def active_lat(dut, cs):
    return field(dut, "rg_cs_lat", cs, 5)


def cfg_with_lat(cfg, lat):
    return cfg & ~(0x1F << 4) | lat << 4


@cocotb.test()
async def commit_write_while_pending(dut):
    """A COMMIT.CS write for a CS whose commit has been taken joins it: the values taken at the
    start are applied, its SEND bit is dropped, and no second commit follows."""
    env = Env(dut, 44)
    await env.start(40000)
    rng, chans = env.rng, env.chans
    cfg, timing, wake = valid_cfg_at(rng, 0)
    cfg = cfg_with_lat(cfg, 8)
    for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
        await env.write(cs_addr(1, ofs), value)
    chans.busy_until[0] = 10**9
    await env.write(rm.COMMIT, 1 << 1)
    for _ in range(30):
        await FallingEdge(dut.clk)
    assert int(dut.rg_hold.value) & 1, "commit did not hold channel 0"
    # shadow values after the snapshot, and a second request with SEND
    await env.write(cs_addr(1, 0x04), cfg_with_lat(cfg, 5))
    ops_before = len(chans.mt_log)
    await env.write(rm.COMMIT, 1 << 1 | 1 << 9)
    got = await env.apb.read(rm.COMMIT)
    assert got & 0xF0F == 0x202, f"COMMIT 0x{got:08x} while pending"
    chans.busy_until[0] = chans.cycle
    await env.wait_commit_done()
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert active_lat(dut, 1) == 8, f"LAT {active_lat(dut, 1)}, expected the first snapshot's 8"
    assert len(chans.mt_log) == ops_before, f"the dropped SEND sent {chans.mt_log[ops_before:]}"
    assert int(dut.rg_hold.value) == 0
    got = await env.apb.read(rm.COMMIT)
    assert got & 0xF0F == 0, f"COMMIT 0x{got:08x} after the end"
    # a write once the bit reads 0 commits the new shadow values
    await env.write(rm.COMMIT, 1 << 1)
    await env.wait_commit_done()
    assert active_lat(dut, 1) == 5, f"LAT {active_lat(dut, 1)}, expected 5"


@cocotb.test()
async def commit_write_meets_end(dut):
    """A COMMIT.CS write in the cycle the commit of that CS ends starts a new commit, which takes
    the shadow values of that time."""
    env = Env(dut, 45)
    await env.start(40000)
    rng, chans = env.rng, env.chans
    chans.manual_wake = True
    dut.pm_wake_done.value = 0
    chans.pm_state &= ~(3 << 4)  # CS 2 awake, so its enable only verifies
    await env.write(cs_addr(2, 0x14), 1 << 31 | 0x40)
    dut.dt_tracked.value = 1 << 2
    cfg, timing, wake = valid_cfg_at(rng, 0)
    cfg = cfg_with_lat(cfg, 9)
    for ofs, value in ((0x04, cfg), (0x08, timing), (0x0C, wake)):
        await env.write(cs_addr(2, ofs), value)
    await env.write(rm.COMMIT, 1 << 2)
    for _ in range(200):
        await FallingEdge(dut.clk)
        if int(dut.cm_wake_req.value) >> 2 & 1:
            break
    assert int(dut.cm_wake_verify.value) >> 2 & 1, "the enable did not ask for its verify"
    assert active_lat(dut, 2) == 9
    await env.write(cs_addr(2, 0x04), cfg_with_lat(cfg, 4))
    finish = []
    await write_meeting(dut, rm.COMMIT, 1 << 2, dict(pm_wake_done=1 << 2),
                        during=lambda: finish.append(int(dut.u_regs.u_commit.cm_finish.value)))
    assert finish == [1], "the write missed the cycle in which the commit ended"
    await FallingEdge(dut.clk)
    got = await env.apb.read(rm.COMMIT)
    assert got & 0xF == 1 << 2 or active_lat(dut, 2) == 4, \
        f"COMMIT 0x{got:08x} and LAT {active_lat(dut, 2)}: the write was lost"
    await env.wait_commit_done()
    assert active_lat(dut, 2) == 4, f"LAT {active_lat(dut, 2)}, expected the new 4"
