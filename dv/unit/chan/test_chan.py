from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from chan_env import BaseEnv, check_entry_words, drive_idle_inputs, load_codes, pack
from chan_model import (CMD_REG_WR, CPL_CUT, CPL_OK, CPL_TIMEOUT, OP_REG, OP_WAKE, TMPL_REG,
                        byte_order, bytes_at_cut, cut_periods, default_templates,
                        expected_read_words, template, write_words)
from model.tlm import lead_bytes

SRC_SYS, SRC_XIP_FILL, SRC_XIP_PF = range(3)


class Entry:
    def __init__(self, cs, addr, count, write=False, wrap_lg=0, src=SRC_SYS, tag=0, data=None,
                 strobe=None):
        self.cs = cs
        self.addr = addr
        self.count = count
        self.write = write
        self.wrap_lg = wrap_lg
        self.src = src
        self.tag = tag
        self.order = byte_order(addr, count, wrap_lg)
        self.data = data
        self.strobe = strobe


class ChanEnv(BaseEnv):
    """Feeds queue entries and write words, drains the read buffer, plays the template table."""

    def __init__(self, dut, seed, **kw):
        super().__init__(dut, seed, **kw)
        self.enq = deque()
        self.wb = deque()
        self.wb_announced = False
        self.rb_words = []
        self.table = default_templates()
        self.tt_prev = 0
        self.mt = deque()
        self.mt_done = 0
        self.rb_stall = 0.0
        self.reads = []
        self.page_lg = 10
        self.wrap_mode = 0

    def apply_cfg(self):
        super().apply_cfg()
        dut = self.dut
        dut.cfg_wrap_mode.value = pack([self.wrap_mode] * 2, 1)
        dut.cfg_page_lg.value = pack([self.page_lg] * 2, 4)
        dut.cfg_rxdly.value = 10
        dut.cfg_wr_age.value = 4
        dut.cfg_wr_wmark.value = 0

    async def start(self):
        dut = self.dut
        self.start_clock()
        drive_idle_inputs(dut)
        self.apply_cfg()
        for name in ("enq_valid", "wb_load", "wb_push", "rb_pop", "mt_valid", "phy_rx_valid",
                     "dft_cg_enable"):
            getattr(dut, name).value = 0
        dut.phy_rwds_in.value = 0
        dut.phy_dq_in.value = 0
        dut.tt_entry.value = 0
        self.drive_enq(None)
        dut.wb_data.value = 0
        dut.wb_strb.value = 0
        dut.mt_kind.value = 0
        dut.mt_cs.value = 0
        dut.mt_tmpl.value = 0
        dut.rst_n.value = 0
        await self.wait_cycles(4)
        dut.rst_n.value = 1
        # live codes come from the tracker, loaded as firmware would before any traffic
        for cs, c in enumerate(self.cfg):
            await load_codes(dut, cs, c.strobe, c.deskew)
        self.model = [bytearray(d.mem) for d in self.phy.devices]
        cocotb.start_soon(self.loop())

    def enter_reset(self):
        """Assert rst_n and drop every entry, write word and maintenance request not yet taken."""
        self.dut.rst_n.value = 0
        self.phy.controller_reset()
        self.enq.clear()
        self.wb.clear()
        self.mt.clear()

    def forget_results(self):
        """Take the device contents as the new model and drop every read result collected so far."""
        self.model = [bytearray(d.mem) for d in self.phy.devices]
        self.rb_words.clear()
        self.reads.clear()
        self.xw.clear()

    def drive_enq(self, entry):
        dut = self.dut
        dut.enq_valid.value = 0 if entry is None else 1
        if entry is None:
            return
        dut.enq_write.value = int(entry.write)
        dut.enq_src.value = entry.src
        dut.enq_tag.value = entry.tag
        dut.enq_cs.value = entry.cs
        dut.enq_addr.value = entry.addr
        dut.enq_len.value = entry.count - 1
        dut.enq_wrap_lg.value = entry.wrap_lg

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.tick()
            self.phy_step()
            if int(dut.rst_n.value) == 0:
                for name in ("rb_pop", "enq_valid", "wb_load", "wb_push", "mt_valid"):
                    getattr(dut, name).value = 0
                self.wb_announced = False
                continue
            idx = int(dut.ch_tt_idx.value)
            dut.tt_entry.value = self.table.get(self.tt_prev, 0)
            self.tt_prev = idx
            if int(dut.xw_valid.value):
                self.xw.append((int(dut.xw_line.value), int(dut.xw_word.value),
                                int(dut.xw_data.value), int(dut.xw_err.value)))
            if int(dut.timeout_evt.value):
                self.timeouts += 1
            if int(dut.mt_done.value):
                self.mt_done += 1
            pop = int(dut.rb_valid.value) and self.rng.random() >= self.rb_stall
            if pop:
                self.rb_words.append((int(dut.rb_data.value), int(dut.rb_err.value)))
            dut.rb_pop.value = int(bool(pop))
            # a write entry is queued only once all of its words sit in the write buffer
            head = self.enq[0] if self.enq else None
            if head is not None and head[1] > 0:
                head = None
            self.drive_enq(head[0] if head else None)
            # as in the system port, a word is announced on wb_load a cycle before its push
            if self.wb and self.wb_announced:
                dut.wb_push.value = 1
                dut.wb_data.value = self.wb[0][0]
                dut.wb_strb.value = self.wb[0][1]
            else:
                dut.wb_push.value = 0
            self.wb_announced = bool(self.wb)
            dut.wb_load.value = int(self.wb_announced)
            if self.mt:
                dut.mt_valid.value = 1
                dut.mt_kind.value, dut.mt_cs.value, dut.mt_tmpl.value = self.mt[0]
            else:
                dut.mt_valid.value = 0
            await Timer(1, unit="ns")
            if head is not None and int(dut.enq_ready.value):
                self.enq.popleft()
            if self.wb and int(dut.wb_push.value) and int(dut.wb_ready.value):
                self.wb.popleft()
                for item in self.enq:
                    if item[1] > 0:
                        item[1] -= 1
                        break
            if self.mt and int(dut.mt_ready.value):
                self.mt.popleft()

    def read(self, entry):
        # reads see every write queued before them and none queued after
        entry.snapshot = bytes(self.model[entry.cs])
        self.reads.append(entry)
        self.enq.append([entry, 0])

    def write(self, entry):
        if entry.data is None:
            entry.data = bytes(self.rng.getrandbits(8) for _ in entry.order)
        words = write_words(entry.order, entry.data, entry.strobe)
        self.wb.extend(words)
        mem = self.model[entry.cs]
        for i, a in enumerate(entry.order):
            if entry.strobe is None or entry.strobe[i]:
                mem[a] = entry.data[i]
        self.enq.append([entry, len(words)])

    async def drain(self, limit=100000):
        quiet = 0
        waited = 0
        while quiet < 30:
            await FallingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, "channel did not drain"
            busy = self.enq or self.wb or self.mt or not int(self.dut.ch_idle.value) or \
                int(self.dut.rb_valid.value)
            quiet = 0 if busy else quiet + 1

    def check_reads(self, error_entries=()):
        """Read-buffer words must follow the system reads in queue order."""
        words = list(self.rb_words)
        for entry in self.reads:
            if entry.src != SRC_SYS:
                continue
            count = len(expected_read_words(entry.order, entry.snapshot))
            mine = words[:count]
            words = words[count:]
            check_entry_words(entry, mine, entry.snapshot, expect_err=entry in error_entries)
            if entry in error_entries:
                assert all(err for _, err in mine), "timed-out read returned a word without error"
        assert not words, f"{len(words)} read-buffer words beyond the reads"
        self.rb_words.clear()
        self.reads = [e for e in self.reads if e.src != SRC_SYS]

    def check_memory(self):
        for cs in range(2):
            dev = self.phy.devices[cs].mem
            model = self.model[cs]
            bad = [a for a in range(len(model)) if dev[a] != model[a]]
            assert not bad, f"cs{cs}: {len(bad)} bytes differ, first at {bad[0]:#x}"


async def start_env(dut, seed, rx_delay=7, **cfg):
    env = ChanEnv(dut, seed, rx_delay=rx_delay)
    for c in env.cfg:
        for key, value in cfg.items():
            setattr(c, key, value)
    await env.start()
    return env


async def traffic(env, rounds, max_len=256, cs_list=(0, 1)):
    rng = env.rng
    for _ in range(rounds):
        cs = rng.choice(cs_list)
        n = rng.randint(1, max_len)
        addr = rng.randrange(0, 0x8000)
        env.write(Entry(cs, addr, n, write=True))
        await env.drain()
        env.read(Entry(cs, addr, n, tag=rng.randrange(8)))
        env.read(Entry(cs, rng.randrange(0, 0x8000), rng.randint(1, max_len)))
        await env.drain()
        env.check_reads()
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def linear_clk2_lat6(dut):
    env = await start_env(dut, 31)
    await traffic(env, 10)


@cocotb.test()
async def linear_clk4_lat16(dut):
    env = await start_env(dut, 32, lat=16, ck_div=1, rx_delay=12)
    env.rb_stall = 0.3
    await traffic(env, 6)


@cocotb.test()
async def variable_latency_collisions(dut):
    env = await start_env(dut, 33, var_lat=1, lat=5)
    for collide in (False, True):
        for dev in env.phy.devices:
            dev.collide_all = collide
        await traffic(env, 3, max_len=96)
    counts = sorted({b["lat_count"] for d in env.phy.devices for b in d.bursts if "lat_count" in b})
    assert counts == [5, 10], f"device latency counts seen: {counts}"


@cocotb.test()
async def odd_start_and_length(dut):
    env = await start_env(dut, 34)
    for addr, n in ((0x101, 1), (0x202, 1), (0x303, 2), (0x405, 3), (0x507, 9), (0x6F1, 31)):
        env.write(Entry(0, addr, n, write=True))
        await env.drain()
        env.read(Entry(0, addr, n))
        env.read(Entry(0, addr - 1, n + 2))
        await env.drain()
        env.check_reads()
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def chained_bursts(dut):
    env = await start_env(dut, 35)
    base = 0x2000
    bursts_before = len(env.phy.devices[0].bursts)
    for i in range(4):
        env.write(Entry(0, base + 64 * i, 64, write=True))
    await env.drain()
    writes = len(env.phy.devices[0].bursts) - bursts_before
    for i in range(4):
        env.read(Entry(0, base + 64 * i, 64, tag=i))
    await env.drain()
    reads = len(env.phy.devices[0].bursts) - bursts_before - writes
    env.check_reads()
    env.check_memory()
    env.check_phy()
    assert writes < 4 and reads < 4, f"no chaining: {writes} write and {reads} read bursts"
    for burst in env.phy.devices[0].bursts[bursts_before:]:
        gapless = 3 + burst["lat_count"] + burst["data_periods"]
        assert burst["periods"] == gapless, "chained burst with a gap"


@cocotb.test()
async def device_wrap_and_xip(dut):
    env = await start_env(dut, 36, wrap_lg=5)
    env.wrap_mode = 1
    env.apply_cfg()
    for addr in (0x3008, 0x3014, 0x303E):
        env.write(Entry(0, addr, 32, wrap_lg=5, write=True))
        await env.drain()
        env.read(Entry(0, addr, 32, wrap_lg=5))
        env.read(Entry(0, addr & ~31, 32))
        await env.drain()
        env.check_reads()
    # XIP fill, critical word first, as linear pieces around the 64-byte line
    env.read(Entry(1, 0x4028, 64, wrap_lg=6, src=SRC_XIP_FILL, tag=3))
    await env.drain()
    words = {(line, word): (data, err) for line, word, data, err in env.xw}
    assert len(env.xw) == 8, f"{len(env.xw)} XIP words"
    for word in range(8):
        data, err = words[(3, word)]
        expect = int.from_bytes(env.model[1][0x4000 + 8 * word:0x4008 + 8 * word], "little")
        assert not err and data == expect, f"XIP word {word}"
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def rwds_pauses(dut):
    env = await start_env(dut, 37)
    for pauses in ({5}, {2, 3, 4, 5}, set(range(30, 44)), {60, 61, 100}):
        env.phy.devices[1].pause_beats = pauses
        env.read(Entry(1, 0x5123, 150))
        await env.drain()
        env.check_reads()
    env.check_phy()


@cocotb.test()
async def cut_at_cs_limit(dut):
    # 301 cycles of CS# hold CA, 12 latency and 135 data periods, so long pauses force cuts
    env = await start_env(dut, 38, cs_max=301)
    env.phy.devices[0].pause_beats = set(range(20, 60))
    env.read(Entry(0, 0x6001, 255))
    await env.drain()
    env.check_reads()
    env.check_phy()
    lows = [b["low_cycles"] for b in env.phy.devices[0].bursts]
    assert len(lows) >= 2 and max(lows) <= 301, f"bursts {lows}"


@cocotb.test()
async def never_toggles(dut):
    env = await start_env(dut, 39, timeout=24)
    env.phy.devices[0].never_toggle = True
    bad = Entry(0, 0x7003, 300)
    env.read(bad)
    await env.drain()
    env.check_reads(error_entries=(bad,))
    assert env.timeouts == 1
    env.phy.devices[0].never_toggle = False
    env.read(Entry(0, 0x7003, 300))
    await env.drain()
    env.check_reads()
    env.check_phy()


@cocotb.test()
async def never_toggles_slow(dut):
    # clk/4, latency 16 and a short CS# limit: each piece is cut before the timeout ends it
    env = await start_env(dut, 40, lat=16, ck_div=1, cs_max=220, timeout=40, rx_delay=13)
    env.phy.devices[1].never_toggle = True
    bad = Entry(1, 0x1000, 128)
    env.read(bad)
    await env.drain(limit=60000)
    env.check_reads(error_entries=(bad,))
    assert env.timeouts == 1
    env.check_phy()


@cocotb.test()
async def register_write_and_wake(dut):
    env = await start_env(dut, 41, var_lat=1)
    env.table[TMPL_REG] = template(CMD_REG_WR, reg=(0, 0x20 | 9 | (1 << 6)))
    env.mt.append((OP_WAKE, 1, 0))
    await env.drain()
    assert env.mt_done == 1 and env.phy.devices[1].wakes == [env.cfg[1].wake_pulse]

    # refresh collision on the first access after wake
    env.phy.devices[1].collide_next = [True]
    await traffic(env, 1, cs_list=(1,))
    first = env.phy.devices[1].bursts[0]
    assert first["collide"] and first["lat_count"] == 2 * env.cfg[1].lat

    env.mt.append((OP_REG, 0, TMPL_REG))
    await env.drain()
    assert env.mt_done == 2, f"{env.mt_done} maintenance completions"
    assert env.phy.devices[0].reg_writes == [(0, 0x69)]
    env.cfg[0].lat = 9
    env.cfg[0].var_lat = 0
    env.apply_cfg()
    await traffic(env, 2, cs_list=(0,))


@cocotb.test()
async def datapath_clock_gate(dut):
    env = await start_env(dut, 43)
    env.read(Entry(0, 0x800, 16))
    last_active = None
    fell = None
    for cycle in range(400):
        await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
        if int(dut.ch_active.value):
            last_active = cycle
            fell = None
        elif fell is None and not int(dut.ch_gate_en.value):
            fell = cycle
    env.check_reads()
    assert last_active is not None and fell is not None, "datapath clock never gated"
    assert fell - last_active == 17, f"gate fell {fell - last_active} cycles after the last activity"
    toggles = 0
    for _ in range(8):
        await Timer(1, unit="ns")
        toggles += int(dut.gclk.value)
    assert toggles == 0, "gated clock runs while idle"
    dut.dft_cg_enable.value = 1
    for _ in range(8):
        await Timer(1, unit="ns")
        toggles += int(dut.gclk.value)
    dut.dft_cg_enable.value = 0
    assert toggles >= 3, "test enable does not open the gate"


@cocotb.test()
async def datapath_clock_gate_hold(dut):
    # the idle hold follows PWR_CTRL.HOLD, counted the same way as the default of 16 above. The
    # enable is registered, so even a hold of 0 leaves it high in the cycle after the last use.
    env = await start_env(dut, 44)
    for hold in (5, 0, 40):
        dut.cfg_gate_hold.value = hold
        env.read(Entry(1, 0x400 + 64 * hold, 24))
        last_active = None
        fell = None
        for cycle in range(500):
            await FallingEdge(dut.clk)
            await Timer(1, unit="ns")
            if int(dut.ch_active.value):
                last_active = cycle
                fell = None
            elif fell is None and not int(dut.ch_gate_en.value):
                fell = cycle
        env.check_reads()
        assert last_active is not None and fell is not None, "datapath clock never gated"
        assert fell - last_active == max(hold, 1) + 1, \
            f"hold {hold}: gate fell {fell - last_active} cycles after the last activity"
    dut.cfg_gate_hold.value = 16


@cocotb.test()
async def reset_mid_burst(dut):
    # the PHY keeps returning the words of the burst cut short, some after reset has ended
    env = await start_env(dut, 42, rx_delay=24)
    for start in (Entry(0, 0x100, 400), Entry(1, 0x200, 300, write=True)):
        if start.write:
            env.write(start)
        else:
            env.read(start)
        await env.wait_cycles(150)
        env.enter_reset()
        await env.wait_cycles(3)
        # codes go home in reset: every deskew code 16, strobe 0
        assert int(dut.phy_deskew_code.value) == sum(16 << (5 * i) for i in range(8))
        assert int(dut.phy_strobe_code.value) == 0
        dut.rst_n.value = 1
        assert env.phy.in_flight, "no word in flight across the reset"
        env.forget_results()
        # the first entry arrives in the first cycle after reset
        await traffic(env, 2)


@cocotb.test()
async def wrap_fill_cut(dut):
    # an XIP fill through a device wrap command, cut at the CS# limit in the middle of the wrap
    env = await start_env(dut, 44, wrap_lg=6, cs_max=101)
    env.wrap_mode = 1
    env.apply_cfg()
    env.phy.devices[0].pause_beats = set(range(16, 36))
    env.read(Entry(0, 0x2028, 64, wrap_lg=6, src=SRC_XIP_FILL, tag=6))
    await env.drain()
    words = {(line, word): (data, err) for line, word, data, err in env.xw}
    assert len(env.xw) == 8, f"{len(env.xw)} XIP words"
    for word in range(8):
        data, err = words[(6, word)]
        expect = int.from_bytes(env.model[0][0x2000 + 8 * word:0x2008 + 8 * word], "little")
        assert not err and data == expect, f"XIP word {word}"
    assert len(env.phy.devices[0].bursts) >= 2, "the wrap was not cut"
    env.check_phy()


@cocotb.test()
async def random_stress(dut):
    env = await start_env(dut, 45, var_lat=1, lat=4)
    env.rb_stall = 0.25
    rng = env.rng
    for dev in env.phy.devices:
        dev.collide_next = [rng.random() < 0.3 for _ in range(400)]
        dev.pause_beats = {rng.randrange(200) for _ in range(3)}
    for _ in range(12):
        for _ in range(rng.randint(1, 6)):
            cs = rng.randrange(2)
            addr = rng.randrange(0, 0x1000)
            if rng.random() < 0.4:
                # a write entry never crosses its 512-byte chunk
                count = rng.randint(1, 512 - (addr & 511))
                strobe = [rng.random() < 0.9 for _ in range(count)]
                env.write(Entry(cs, addr, count, write=True, strobe=strobe))
            else:
                env.read(Entry(cs, addr, rng.randint(1, 600), tag=rng.randrange(8)))
        await env.drain()
        env.check_reads()
    env.check_memory()
    env.check_phy()


async def watch_completions(env, out):
    """Record the read path's completions as (status, bytes), seen inside the channel."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if int(dut.rst_n.value) and int(dut.u_rdp.rp_cpl_valid.value):
            out.append((int(dut.u_rdp.rp_cpl_status.value), int(dut.u_rdp.rp_cpl_bytes.value)))


@cocotb.test()
async def chained_cut_and_timeout(dut):
    # 128 bytes at 0x000 with 32 at 0x080 chained behind. The pauses cut the burst inside the first
    # entry, so the second is cut with no byte while the first keeps its partial word.
    env = await start_env(dut, 46, cs_max=200)
    cpls = []
    cocotb.start_soon(watch_completions(env, cpls))
    dev = env.phy.devices[0]
    pauses = set(range(40, 85))
    dev.pause_beats = pauses
    got = bytes_at_cut(0x000, 128, cut_periods(200, 2) - 3 - 12, pauses)
    env.read(Entry(0, 0x000, 128))
    env.read(Entry(0, 0x080, 32))
    env.read(Entry(0, 0x300, 24))
    await env.drain()
    env.check_reads()
    assert cpls[:2] == [(CPL_CUT, got), (CPL_CUT, 0)], f"completions {cpls}"
    assert cpls[2] == (CPL_OK, 128 - got), f"completions {cpls}"

    # a timeout in the first entry fails it alone: the device comes back for the resume of the second
    dev.pause_beats = set()
    for c in env.cfg:
        c.cs_max = 4000
        c.timeout = 12
    env.apply_cfg()
    cpls.clear()
    dev.never_toggle = True
    bad = Entry(0, 0x1000, 48)
    env.read(bad)
    env.read(Entry(0, 0x1030, 40))
    while env.timeouts == 0:
        await FallingEdge(dut.clk)
    dev.never_toggle = False
    await env.drain()
    env.check_reads(error_entries=(bad,))
    assert cpls[:2] == [(CPL_TIMEOUT, 0), (CPL_CUT, 0)], f"completions {cpls}"
    assert env.timeouts == 1
    env.check_phy()


@cocotb.test()
async def random_cuts_and_pauses(dut):
    # short CS# limit, 256-byte pages and random pause beats, so pieces are cut, resumed, chained
    # and end at page ends after odd pauses
    env = await start_env(dut, 47, cs_max=301, rx_delay=9)
    env.page_lg = 8
    env.apply_cfg()
    env.rb_stall = 0.2
    cpls = []
    cocotb.start_soon(watch_completions(env, cpls))
    rng = env.rng
    for _ in range(10):
        for dev in env.phy.devices:
            dev.pause_beats = {rng.randrange(120) for _ in range(rng.randint(0, 12))}
        for _ in range(rng.randint(2, 6)):
            cs = rng.randrange(2)
            addr = rng.randrange(0, 0x1000)
            if rng.random() < 0.3:
                count = rng.randint(1, 512 - (addr & 511))
                env.write(Entry(cs, addr, count, write=True))
            else:
                env.read(Entry(cs, addr, rng.randint(1, 400), tag=rng.randrange(8)))
        await env.drain()
        env.check_reads()
    env.check_memory()
    env.check_phy()
    statuses = {status for status, _ in cpls}
    assert statuses == {CPL_OK, CPL_CUT}, f"completion kinds {statuses}"


@cocotb.test()
async def page_end_customer_case(dut):
    # Fixed latency 6, 512-byte pages, CS_MAX 66 (D = 16) and TIMEOUT 12 at clk/2 with receive
    # delay 10. The device pauses 18 beats after the first data beat of every read burst. The
    # 24-byte read up to the page end at 0xDFF is one piece, cut with 16 bytes in 17 data periods.
    # Its resume starts the lead before the page end and completes the read.
    env = await start_env(dut, 51, lat=6, cs_max=66, timeout=12, hmin=2, rx_delay=10)
    env.page_lg = 9
    env.apply_cfg()
    cpls = []
    cocotb.start_soon(watch_completions(env, cpls))
    dev = env.phy.devices[0]
    pauses = set(range(1, 19))
    dev.pause_beats = pauses
    bursts = len(dev.bursts)
    env.read(Entry(0, 0xDE8, 24))
    await env.drain()
    dev.pause_beats = set()
    env.check_reads()
    got = bytes_at_cut(0xDE8, 24, cut_periods(66, 2) - 15, pauses)
    assert cpls == [(CPL_CUT, got), (CPL_OK, 24 - got)], f"completions {cpls}"
    assert env.timeouts == 0
    starts = [2 * burst["waddr"] for burst in dev.bursts[bursts:]]
    assert starts == [0xDE8, 0xE00 - lead_bytes(10, 0)], f"bursts from {[hex(a) for a in starts]}"
    env.check_phy()


@cocotb.test()
async def reset_stray_word(dut):
    # A word of a burst cut by reset comes back once the datapath gate has closed again. The
    # channel drops it and every later transfer is right.
    env = await start_env(dut, 47, rx_delay=10)
    for delay in range(1, 7):
        env.read(Entry(0, 0x100 + 0x80 * delay, 64))
        while not int(dut.phy_ck_en.value):
            await FallingEdge(dut.clk)
        await env.wait_cycles(delay)
        env.enter_reset()
        await env.wait_cycles(2)
        dut.rst_n.value = 1
        assert env.phy.in_flight, "no word in flight across the reset"
        for cs, c in enumerate(env.cfg):
            await load_codes(dut, cs, c.strobe, c.deskew)
        env.forget_results()
        await traffic(env, 1)


async def watch_burst_codes(env, state, errors):
    """Compare the PHY codes of every burst with the live codes of its CS when its CS# falls.
    A code change that takes effect at the very edge at which CS# falls may go to this burst or
    the next, so the codes of the cycle before count too."""
    dut = env.dut
    live = deque(maxlen=2)
    prev_cs_n = 3
    while not state["stop"]:
        await FallingEdge(dut.clk)
        state["cycle"] += 1
        strobe = int(dut.dt_strobe.value)
        deskew = int(dut.dt_deskew.value)
        live.append([(strobe >> (8 * cs) & 0xFF, deskew >> (40 * cs) & ((1 << 40) - 1)) for cs in range(2)])
        cs_n = int(dut.phy_cs_n.value)
        if prev_cs_n == 3 and cs_n != 3:
            cs = 0 if cs_n == 2 else 1
            carried = (int(dut.phy_strobe_code.value), int(dut.phy_deskew_code.value))
            recent = [codes[cs] for codes in live]
            state["starts"].append((state["cycle"], cs))
            if carried not in recent:
                errors.append(f"cycle {state['cycle']}: CS{cs} burst carries strobe {carried[0]}, "
                              f"live strobe {recent[-1][0]}")
        prev_cs_n = cs_n


@cocotb.test()
async def code_writes_follow_bursts(dut):
    # Firmware rewrites the codes of CS0 every 30 to 200 cycles while both CS run back-to-back
    # traffic. A burst carries the codes its CS has when its CS# falls.
    env = await start_env(dut, 48, rx_delay=4)
    rng = env.rng
    state = {"starts": [], "writes": [], "cycle": 0, "stop": False}
    errors = []

    async def writer():
        while not state["stop"]:
            await env.wait_cycles(rng.randint(30, 200))
            await load_codes(dut, 0, rng.randrange(256), rng.getrandbits(40))
            state["writes"].append(state["cycle"])

    cocotb.start_soon(writer())
    cocotb.start_soon(watch_burst_codes(env, state, errors))
    for _ in range(40):
        for _ in range(rng.randint(6, 12)):
            cs = rng.randrange(2)
            addr = rng.randrange(0, 0x1000)
            if rng.random() < 0.5:
                count = rng.randint(1, min(48, 512 - (addr & 511)))
                env.write(Entry(cs, addr, count, write=True))
            else:
                env.read(Entry(cs, addr, rng.randint(1, 48), tag=rng.randrange(8)))
        await env.drain()
        env.check_reads()
    state["stop"] = True
    soon = sum(1 for start, cs in state["starts"]
               if cs == 0 and any(2 <= start - write <= 10 for write in state["writes"]))
    assert not errors, f"{len(errors)} bursts with old codes, first: {errors[0]}"
    assert soon >= 10, f"only {soon} CS0 bursts started soon after a code write"
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def code_write_at_burst_start(dut):
    # A code write of CS0 is made 0 to 7 cycles after the channel's sequencer takes a CS0 op,
    # so that it meets the burst in every cycle of its start up to CS# falling.
    env = await start_env(dut, 49, rx_delay=4)
    rng = env.rng
    state = {"starts": [], "cycle": 0, "stop": False}
    errors = []
    cocotb.start_soon(watch_burst_codes(env, state, errors))
    for offset in range(8):
        for write in (True, False):
            entry = Entry(0, 0x200 + 0x40 * offset, 16, write=write)
            if write:
                env.write(entry)
            else:
                env.read(entry)
            while True:
                await FallingEdge(dut.clk)
                if int(dut.sc_op_valid.value) and int(dut.sq_op_ready.value):
                    break
            await env.wait_cycles(offset)
            await load_codes(dut, 0, rng.randrange(256), rng.getrandbits(40))
            await env.drain()
            env.check_reads()
    state["stop"] = True
    assert len(state["starts"]) >= 16, f"{len(state['starts'])} bursts"
    assert not errors, f"{len(errors)} bursts with old codes, first: {errors[0]}"
    env.check_memory()
    env.check_phy()


def cs0_codes(dut):
    return (int(dut.dt_strobe.value) & 0xFF, int(dut.dt_deskew.value) & ((1 << 40) - 1))


async def cs0_accept(dut):
    """Steps to the cycle in which the sequencer takes a CS0 op, and returns."""
    while True:
        await FallingEdge(dut.clk)
        if int(dut.sc_op_valid.value) and int(dut.sq_op_ready.value) and not int(dut.sc_op_cs.value):
            return


async def cs0_fall(dut, cycle):
    """Steps on from the given cycle to the first cycle with CS0's CS# low, and returns that
    cycle with the codes at the PHY then."""
    while int(dut.phy_cs_n.value) & 1:
        await FallingEdge(dut.clk)
        cycle += 1
    return cycle, (int(dut.phy_strobe_code.value), int(dut.phy_deskew_code.value))


JB_SET_CLAMP = 10
KIND_SWITCH = 1
TS_DESKEW_LSB, TS_VALID = 8, 83


def plant_load(dut, strobe, deskew):
    """The training engine takes the last step of a stored-set load of CS0 in this cycle, so
    its load stage passes the set to the tracker in the next. The engine holds traffic while
    it runs a job, so no path from the channel's ports brings a load next to a waiting burst,
    and the step is set directly instead, with a valid set of no eye width and no references.
    The engine then settles and ends the job without a verify."""
    train = dut.u_train
    train.u_load.ld_set_q.value = strobe | deskew << TS_DESKEW_LSB | 1 << TS_VALID
    train.u_load.ld_set_strobe_q.value = strobe
    train.tr_kind_q.value = KIND_SWITCH
    train.tr_cs_q.value = 0
    train.tr_job_q.value = JB_SET_CLAMP


@cocotb.test()
async def code_write_two_cycles_before_cs(dut):
    # A firmware write of CS0's strobe, of its deskew, or a load of both, is taken 0 to 4
    # cycles before a waiting CS0 burst would let its CS# fall. The burst must carry the new
    # codes if they belong to the CS in the cycle before CS# falls, the old ones otherwise.
    env = await start_env(dut, 50, rx_delay=4)
    rng = env.rng
    hold_max = {"strobe": 2, "deskew": 2, "load": 3}
    errors = []

    # Unhindered start of a short read, from the op being taken to CS# falling
    env.read(Entry(0, 0x100, 16))
    await cs0_accept(dut)
    base, _ = await cs0_fall(dut, 0)
    await env.drain()
    env.check_reads()

    for kind in ("strobe", "deskew", "load"):
        for offset in range(5):
            old = cs0_codes(dut)
            strobe, deskew = old
            if kind != "deskew":
                strobe = (old[0] + rng.randint(1, 255)) & 0xFF
            if kind != "strobe":
                deskew = old[1] ^ (rng.getrandbits(40) | 1)
            new = (strobe, deskew)
            env.read(Entry(0, 0x200 + 0x40 * offset, 16))
            await cs0_accept(dut)

            # The codes belong to the CS from cycle `owned` on
            owned = base - offset
            cycle = 0
            while cycle < owned - 1:
                await FallingEdge(dut.clk)
                cycle += 1
            if kind == "load":
                assert int(dut.dt_drift.value) & 0x1FF == 0, "CS0 has a drift term"
                plant_load(dut, strobe, deskew)
                await FallingEdge(dut.clk)
                cycle += 1
            else:
                dut.rg_code_we.value = 1
                dut.rg_code_strobe.value = strobe
                dut.rg_code_deskew.value = deskew
                dut.rg_code_valid.value = 1
                await FallingEdge(dut.clk)
                cycle += 1
                dut.rg_code_we.value = 0
            fall, carried = await cs0_fall(dut, cycle)

            want = new if fall - 1 >= owned else old
            case = f"{kind} {offset} cycles ahead"
            dut._log.info("%s: CS# falls %d cycles late with the %s codes", case, fall - base,
                          "new" if carried == new else "old" if carried == old else "other")
            if carried != want:
                errors.append(f"{case}: CS# falls {fall - base} cycles late with strobe "
                              f"{carried[0]}, {'new' if want == new else 'old'} strobe {want[0]}, "
                              f"deskew {'matches' if carried[1] == want[1] else 'differs'}")
            if not 0 <= fall - base <= hold_max[kind]:
                errors.append(f"{case}: CS# falls {fall - base} cycles late")
            await env.drain()
            env.check_reads()
            assert cs0_codes(dut) == new, f"{case}: live codes {cs0_codes(dut)} after the burst"
    assert not errors, f"{len(errors)} bursts with wrong codes, first: {'; '.join(errors[:4])}"
    env.check_memory()
    env.check_phy()
