from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from model.tlm import (
    CA_PERIODS,
    CMD_LINEAR,
    CMD_PATTERN,
    CMD_READ,
    CMD_REG,
    CS_PER_CH,
    DEV_REG_CFG,
    DEV_REG_PWR,
    DEV_WRAP_BYTES,
    NUM_CH,
    POWER_DPD,
    POWER_HS,
    POWER_UNKNOWN,
    POWER_WAKING,
    XIP_LINE,
    lead_bytes,
)


RESET_SYNC_EDGES = 2
LEAD_MAX = 128  # a resume lead stays inside the smallest page
RECENT_READS = 8  # linear reads per CS whose stopping bytes a lead may resume
ORPHAN_GRACE = 40  # cycles after a start or reset in which a word with no period is taken as stale


def _int(signal):
    value = signal.value
    try:
        return int(value)
    except ValueError:
        return None


@dataclass
class PhyBurst:
    channel: int
    cs: int
    t_low: int
    t_high: int = None
    periods: list = field(default_factory=list)  # (dq_out, dq_oe, rwds_out, rwds_oe)
    period_cycles: list = field(default_factory=list)  # monitor cycle of each ck_en
    kind: str = ""
    command: int = None
    address: int = None  # device byte offset
    data_periods: int = 0
    linear: bool = True
    rwds: dict = field(default_factory=dict)  # period index -> returned RWDS levels
    targets: list = field(default_factory=list)  # device byte ranges that reads waited for at CS# fall
    reads: list = field(default_factory=list)  # the reads of those ranges
    window: int = None  # first returned word whose RWDS counts

    @property
    def low_cycles(self):
        return self.t_high - self.t_low

    def wants(self, offset, scoreboard):
        return any(low <= offset < high for low, high in self.targets) or scoreboard.prefetch_line(self.cs, offset)

    def delivered(self):
        """Device bytes the burst brought from its first byte on, or None while a word is still to come.

        One byte per RWDS level change from word ``window`` on, with the level before it taken as 0."""
        if self.window is None:
            return 0
        level, count = 0, 0
        for index in range(self.window, len(self.periods)):
            levels = self.rwds.get(index)
            if levels is None:
                return None
            for beat in range(2):
                bit = levels >> beat & 1
                count += bit != level
                level = bit
        return count


class PhyChannelMonitor:
    """Decodes CS# bursts of one channel with the device's own CA layout and checks them."""

    def __init__(self, scoreboard, channel, rx_delay=None):
        self.sb = scoreboard
        self.channel = channel
        self.burst = None
        self.last_rise = None
        self.last_cs = None
        self.rx_delay = rx_delay  # measured at the first burst when not given
        self.sent = {}  # cycle of a period -> (burst, index) until its word returns
        self.quiet_until = ORPHAN_GRACE
        self.cycle = 0
        self.recent = {}  # cs -> (byte it resumed, burst, known) of its last linear reads

    def sample(self, cycle, cs_n, ck_en, get_data, rx_valid=False, rwds=0):
        self.cycle = cycle
        if rx_valid:
            self._returned(cycle, rwds)
        if cs_n is None:
            self.sb.error(f"ch{self.channel}: CS# is X")
            return
        low = [(~cs_n >> i) & 1 for i in range(CS_PER_CH)]
        if sum(low) > 1:
            self.sb.error(f"ch{self.channel}: both CS# low")
        if self.burst is not None and not low[self.burst.cs % CS_PER_CH]:
            self.burst.t_high = cycle
            self.last_rise = cycle
            self.last_cs = self.burst.cs
            self._finish(self.burst)
            self.burst = None
        if self.burst is None and any(low):
            local = low.index(1)
            cs = self.channel * CS_PER_CH + local
            if self.last_rise is not None:
                hmin = max(1, self.sb.model.cfg[self.last_cs].hmin)
                if cycle - self.last_rise < hmin:
                    self.sb.error(f"ch{self.channel}: CS# high {cycle - self.last_rise} cycles, minimum {hmin}")
            self.burst = PhyBurst(self.channel, cs, cycle, targets=self.sb.read_targets(cs),
                                  reads=self.sb.reads_waiting(cs))
        if ck_en:
            if self.burst is None:
                self.sb.error(f"ch{self.channel}: CK period with both CS# high")
            else:
                self.sent[cycle] = (self.burst, len(self.burst.periods))
                self.burst.periods.append(get_data())
                self.burst.period_cycles.append(cycle)

    def _returned(self, cycle, rwds):
        """Give a returned word to the period sent ``rx_delay`` cycles earlier."""
        if self.rx_delay is None and self.sent and cycle > self.quiet_until:
            self.rx_delay = cycle - min(self.sent)
        entry = self.sent.pop(cycle - self.rx_delay, None) if self.rx_delay is not None else None
        if entry is None:
            if cycle > self.quiet_until:
                self.sb.error(f"ch{self.channel}: returned word with no period {self.rx_delay} cycles before")
            return
        burst, index = entry
        burst.rwds[index] = rwds
        for sent in [c for c in self.sent if c < cycle - self.rx_delay]:
            del self.sent[sent]

    def abort(self):
        self.burst = None
        self.last_rise = None
        self.sent.clear()
        self.recent.clear()
        self.quiet_until = self.cycle + ORPHAN_GRACE

    def _finish(self, burst):
        model = self.sb.model
        cfg = model.cfg[burst.cs]
        device = model.devices[burst.cs]
        if not burst.periods:
            burst.kind = "wake"
            if device.power in (POWER_DPD, POWER_HS) or (device.power == POWER_UNKNOWN and model.strict_wake):
                device.power = POWER_WAKING
                device.ready_at = burst.t_high + device.wake_time
            self._keep(burst)
            return
        if burst.low_cycles > cfg.cs_max:
            self.sb.error(f"cs {burst.cs}: CS# low {burst.low_cycles} cycles, limit {cfg.cs_max}")
        if not device.may_access(burst.t_low, model.strict_wake):
            self.sb.error(f"cs {burst.cs}: accessed while {device.power} (ready at {device.ready_at})")
        if len(burst.periods) < CA_PERIODS:
            self.sb.error(f"cs {burst.cs}: burst of {len(burst.periods)} periods, shorter than CA")
            return
        ca = [p[0] for p in burst.periods[:CA_PERIODS]]
        command = ca[0] & 0xFF
        word = ((ca[0] >> 8) & 0xFF) << 24 | (ca[1] & 0xFF) << 16 | ((ca[1] >> 8) & 0xFF) << 8 | (ca[2] & 0xFF)
        burst.command = command
        burst.address = 2 * word
        burst.linear = bool(command & CMD_LINEAR)
        if command & CMD_REG and not command & CMD_READ:
            burst.kind = "reg"
            self._register_write(burst, word)
        elif not command & CMD_READ:
            burst.kind = "write"
            self._write(burst, word, cfg, device)
        else:
            burst.kind = "pattern" if command & CMD_PATTERN else "read"
            latency = 2 * device.latency if device.fixed else device.latency
            burst.data_periods = max(0, len(burst.periods) - CA_PERIODS - latency)
            burst.window = CA_PERIODS + device.latency
            if burst.kind == "read" and burst.linear:
                self._read_start(burst, cfg)
        self._keep(burst)

    def _read_start(self, burst, cfg):
        """A linear read starts at a word holding a byte that a read waits for, or it is the lead of a resume.

        A lead starts ``lead_bytes`` before its page end, and a recent linear read of its CS stopped at a byte past
        the lead's first word and inside the page, which a read waits for. A lead burst that brings none of its
        piece's bytes leaves the stopping byte to the next resume. The ``strict_resume`` checks follow in
        ``_strict_start``."""
        start = burst.address
        page_end = (start // cfg.page + 1) * cfg.page
        recent = self.recent.setdefault(burst.cs, deque(maxlen=RECENT_READS))
        points = [self._stop(resumed, previous) for resumed, previous, _certain in recent]
        wanted = burst.wants(start, self.sb) or burst.wants(start + 1, self.sb)
        inside = []
        if not wanted:
            inside = [point for point in points
                      if point is not None and start + 2 <= point < page_end and burst.wants(point, self.sb)]
        resumed, certain = None, not self.sb.strict_resume
        if self.sb.strict_resume:
            inside, resumed, certain = self._strict_start(burst, cfg, recent, points, wanted, inside, page_end)
        if not wanted or inside:
            problems = []
            if not inside:
                shown = ", ".join("none" if point is None else f"{point:#x}" for point in points) or "none"
                problems.append(f"no recent read of the CS stopped at a byte from {start + 2:#x} to "
                                f"{page_end - 1:#x} that a read waits for (stopped at {shown})")
            if self.rx_delay is not None:
                expected = lead_bytes(self.rx_delay, cfg.ck_div)
                if page_end - start != expected:
                    problems.append(f"{page_end - start} bytes before its page end, not {expected}")
            if page_end - start > LEAD_MAX:
                problems.append(f"{page_end - start} bytes before its page end, more than {LEAD_MAX}")
            if problems:
                what = ("resumes the read that stopped at byte {last:#x} ahead of that byte" if wanted
                        else "starts at no byte a read waits for")
                self.sb.error(f"cs {burst.cs}: read burst from byte {start:#x} at cycle {burst.t_low} "
                              f"{what.format(last=points[-1] if points else None)} and is no resume lead: "
                              f"{', '.join(problems)}")
            else:
                resumed, certain = min(inside), True
                self.sb.lead_bursts += 1
        recent.append((resumed, burst, certain))

    @staticmethod
    def _stop(resumed, burst):
        """Byte at which a burst left its read: past its last byte brought, or the byte it resumed if it brought
        none of its piece."""
        reached = burst.delivered()
        point = None if reached is None else burst.address + reached
        if resumed is not None:
            point = resumed if point is None else max(resumed, point)
        return point

    def _strict_start(self, burst, cfg, recent, points, wanted, inside, page_end):
        """Resume rules for a test that runs one read of the CS at a time. Returns the lead candidates, the byte
        the burst resumes (None if it is no resume) and whether that is certain.

        A burst resumes the byte at which the last linear read of its CS stopped when that byte lies inside its
        page and a read waits for it. A burst that starts ahead of that byte's word is its lead, unless it starts
        a page, an XIP line or the range of a read that the last burst did not wait for. A burst that starts at
        the word of that byte is its resume when no split rule could have ended a piece there: the byte lies
        inside the page and inside a read's range but not at its start, and the last burst carried fewer bytes
        than the CS# limit allows. A resume whose byte's word lies less than a lead from the page end starts at
        the lead, except after a resume that brought no byte of its piece, which is followed by a resume without
        a lead."""
        start = burst.address
        if not recent:
            return inside, None, True
        last = points[-1]
        resumed, previous, certain = recent[-1]
        empty = None
        if certain:
            empty = resumed is not None and (last is None or last <= resumed)
        if last is None:
            return inside, None, True
        if not burst.wants(last, self.sb) or not last < page_end <= last + cfg.page:
            return [], None, True

        # Resume of the last stop only
        inside = []
        fresh = [span for read, span in zip(burst.reads, burst.targets)
                 if not any(read is other for other in previous.reads)]
        first = start % cfg.page == 0 or any(low & ~1 == start for low, _high in fresh) \
            or start % XIP_LINE == 0 and self.sb.prefetch_line(burst.cs, start)
        if start < last & ~1 and not first:
            inside = [last]
        if inside and empty:
            self.sb.error(f"cs {burst.cs}: read burst from byte {start:#x} at cycle {burst.t_low} takes a lead after "
                          f"a resume that brought no byte of its piece")
        if start != last & ~1:
            return inside, None, True

        split = first or last - previous.address >= cfg.burst_limit() \
            or not any(low < last < high for low, high in burst.targets)
        if split:
            return inside, None, False
        if self.rx_delay is not None and empty is False and page_end - lead_bytes(self.rx_delay, cfg.ck_div) < start:
            self.sb.error(f"cs {burst.cs}: read burst from byte {start:#x} at cycle {burst.t_low} resumes the read "
                          f"that stopped at byte {last:#x}, {page_end - start} bytes before its page end, without its "
                          f"lead of {lead_bytes(self.rx_delay, cfg.ck_div)} bytes")
        return inside, last, True

    def _keep(self, burst):
        self.sb.phy_burst(self.channel, burst)

    def _register_write(self, burst, register):
        if len(burst.periods) <= CA_PERIODS:
            self.sb.error(f"cs {burst.cs}: register write without data period")
            return
        dq = burst.periods[CA_PERIODS][0]
        value = (dq & 0xFF) << 8 | (dq >> 8) & 0xFF
        device = self.sb.model.devices[burst.cs]
        if register == DEV_REG_CFG:
            device.latency = value & 0x1F
            device.fixed = bool(value & 0x20)
            device.wrap_bytes = DEV_WRAP_BYTES[(value >> 6) & 3]
        elif register == DEV_REG_PWR:
            if value == 1:
                device.power = POWER_DPD
                self.sb.model.lose_contents(burst.cs)
                self.sb.phy_memory[burst.cs] = {}
            elif value == 2:
                device.power = POWER_HS

    def _write(self, burst, word, cfg, device):
        data = [p for p in burst.periods[CA_PERIODS:] if p[3]]
        first = next((i for i, p in enumerate(burst.periods[CA_PERIODS:]) if p[3]), None)
        if first is not None:
            allowed = {2 * device.latency} if device.fixed else {device.latency, 2 * device.latency}
            if first not in allowed:
                self.sb.error(f"cs {burst.cs}: write data after {first} latency periods, expected {sorted(allowed)}")
        burst.data_periods = len(data)
        words = device.wrap_bytes // 2
        offsets = []
        for k, (dq, _oe, masks, _rwds_oe) in enumerate(data):
            if burst.linear:
                current = word + k
            else:
                low = word & ~(words - 1)
                current = low + (word - low + k) % words
            for beat in range(2):
                if (masks >> beat) & 1:
                    continue
                offset = 2 * current + beat
                offsets.append(offset)
                self.sb.phy_write_byte(burst.t_high, burst.cs, offset, (dq >> (8 * beat)) & 0xFF)
        if offsets and burst.linear:
            page = cfg.page
            if min(offsets) // page != max(offsets) // page:
                self.sb.error(f"cs {burst.cs}: write burst {min(offsets):#x}..{max(offsets):#x} crosses a page")
        if 2 * len(data) > cfg.burst_limit():
            self.sb.error(f"cs {burst.cs}: write burst of {len(data)} data periods, limit {cfg.burst_limit() // 2}")


class PortMonitor:
    """Samples every handshake of both AXI ports and both PHYs once per clock."""

    def __init__(self, dut, scoreboard, clock=None, reset=None, rx_delay=None):
        self.dut = dut
        self.sb = scoreboard
        self.clock = clock if clock is not None else dut.clk
        self.reset = reset if reset is not None else dut.rst_n
        self.cycle = 0
        delays = rx_delay if rx_delay is not None else [None] * NUM_CH
        self.phy = [PhyChannelMonitor(scoreboard, ch, delays[ch]) for ch in range(NUM_CH)]
        self.in_reset = False
        self.reset_tail = 0
        self.reset_cycles = []
        scoreboard.phy_attached = True
        self._task = None
        d = dut
        self.sys = {
            name: getattr(d, f"sys_{name}")
            for name in (
                "awid awaddr awlen awsize awburst awvalid awready wdata wstrb wlast wvalid wready "
                "bid bresp bvalid bready arid araddr arlen arsize arburst arvalid arready "
                "rid rdata rresp rlast rvalid rready"
            ).split()
        }
        self.xip = {
            name: getattr(d, f"xip_{name}")
            for name in "arid araddr arlen arsize arburst arvalid arready rid rdata rresp rlast rvalid rready".split()
        }
        self.apb = {name: getattr(d, f"apb_{name}") for name in "paddr psel penable pwrite pwdata pstrb prdata pready pslverr".split()}
        self.phy_signals = [
            {
                name: getattr(d, f"phy{ch}_{name}")
                for name in "cs_n ck_en dq_out dq_oe rwds_out rwds_oe rx_valid rwds_in".split()
            }
            for ch in range(NUM_CH)
        ]

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    @staticmethod
    def _fire(channel, valid, ready):
        return _int(channel[valid]) == 1 and _int(channel[ready]) == 1

    async def _run(self):
        sb = self.sb
        s = self.sys
        x = self.xip
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            cycle = self.cycle
            sb.cycle = cycle
            rst = _int(self.reset)
            if rst == 0:
                if not self.in_reset:
                    self.in_reset = True
                    self.reset_cycles.append(cycle)
                    sb.reset()
                    for phy in self.phy:
                        phy.abort()
                self.reset_tail = RESET_SYNC_EDGES
                self._check_quiet_in_reset()
                continue
            self.in_reset = False

            # the synchronizer keeps the logic in reset for two more edges
            if self.reset_tail:
                self.reset_tail -= 1
                self._check_quiet_in_reset()
                continue

            # responses first, so a slot freed in this cycle is free for a request in it
            if self._fire(s, "bvalid", "bready"):
                sb.sys_b(cycle, _int(s["bid"]), _int(s["bresp"]))
            if self._fire(s, "rvalid", "rready"):
                sb.sys_r(cycle, _int(s["rid"]), _int(s["rdata"]), _int(s["rresp"]), _int(s["rlast"]))
            if self._fire(x, "rvalid", "rready"):
                sb.xip_r(cycle, _int(x["rid"]), _int(x["rdata"]), _int(x["rresp"]), _int(x["rlast"]))

            # requests
            if self._fire(s, "awvalid", "awready"):
                sb.sys_aw(cycle, _int(s["awid"]), _int(s["awaddr"]), _int(s["awlen"]), _int(s["awsize"]), _int(s["awburst"]))
            if self._fire(s, "wvalid", "wready"):
                sb.sys_w(cycle, _int(s["wdata"]), _int(s["wstrb"]), _int(s["wlast"]))
            if self._fire(s, "arvalid", "arready"):
                sb.sys_ar(cycle, _int(s["arid"]), _int(s["araddr"]), _int(s["arlen"]), _int(s["arsize"]), _int(s["arburst"]))
            if self._fire(x, "arvalid", "arready"):
                sb.xip_ar(cycle, _int(x["arid"]), _int(x["araddr"]), _int(x["arlen"]), _int(x["arsize"]), _int(x["arburst"]))

            # apb
            a = self.apb
            if _int(a["psel"]) == 1 and _int(a["penable"]) == 1 and _int(a["pready"]) == 1:
                sb.apb(cycle, _int(a["paddr"]), _int(a["pwrite"]) == 1, _int(a["pwdata"]), _int(a["pstrb"]), _int(a["prdata"]), _int(a["pslverr"]))

            # phys
            for ch in range(NUM_CH):
                p = self.phy_signals[ch]
                ck_en = _int(p["ck_en"])
                self.phy[ch].sample(
                    cycle,
                    _int(p["cs_n"]),
                    ck_en == 1,
                    lambda p=p: (_int(p["dq_out"]) or 0, _int(p["dq_oe"]), _int(p["rwds_out"]) or 0, _int(p["rwds_oe"]) == 1),
                    _int(p["rx_valid"]) == 1,
                    _int(p["rwds_in"]) or 0,
                )

    def _check_quiet_in_reset(self):
        for port, channel, names in (
            ("sys", self.sys, ("awready", "wready", "arready", "bvalid", "rvalid")),
            ("xip", self.xip, ("arready", "rvalid")),
            ("apb", self.apb, ("pready",)),
        ):
            for name in names:
                if _int(channel[name]) != 0:
                    self.sb.error(f"{port}_{name} not low during reset")
        for ch in range(NUM_CH):
            cs_n = _int(self.phy_signals[ch]["cs_n"])
            if cs_n != 0b11:
                self.sb.error(f"ch{ch}: CS# {cs_n} during reset")
