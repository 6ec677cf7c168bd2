import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from chan_model import default_templates
from model import psram_phy as pm

CLK_NS = 3
WATCHDOG = 600000
ALLOW_FRAC = 12


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= (value & ((1 << width) - 1)) << (index * width)
    return out


class PhyView:
    """The channel's ``phy_*`` ports under the ``phy0_*`` names the PHY model binds to."""

    def __init__(self, dut):
        self._dut = dut
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self._log = dut._log

    def __getattr__(self, name):
        if name.startswith("phy0_"):
            return getattr(self._dut, "phy_" + name[5:])
        raise AttributeError(name)


class CsConfig:
    def __init__(self, **kw):
        self.en = 1
        self.var_lat = 0
        self.lat = 6
        self.ck_div = 0
        self.cs_max = 4000
        self.hmin = 2
        self.timeout = 32
        for key, value in kw.items():
            setattr(self, key, value)


class Burst:
    """One CS# assertion as the channel's own ports show it, in testbench cycles."""

    def __init__(self, cs, fall):
        self.cs = cs
        self.fall = fall
        self.rise = None
        self.last_word = None
        self.summary = None

    @property
    def probe(self):
        return self.summary is not None and self.summary["kind"] == "pattern" and self.summary["data_periods"] == 4


class AllowEnv:
    """Channel with the PHY and device model, stored sets, and a record of every burst and of the
    allowance level in every cycle."""

    def __init__(self, dut, seed, cfg=None, share=77):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = [CsConfig(**(cfg or {})) for _ in range(2)]
        self.phy = pm.PsramPhy(PhyView(dut), 0, seed=seed, eye="strict")
        self.share = share
        self.table = default_templates()
        self.sets = [0] * 4
        self.ts_ridx_prev = 0
        self.tt_prev = 0
        self.cycle = 0
        self.levels = []  # allowance level in whole cycles, one entry per testbench cycle
        self.bursts = []
        self.matched = 0
        self.ends = []
        self.cs_n_prev = 3

    # START
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLK_NS, unit="ns").start()
        idle = dict(
            ch_id=0, dft_cg_enable=0, cfg_gate_hold=16, rg_tr_start=0, cm_sw_req=0, cm_sw_cs=0,
            cm_sw_old_ratio=0, cm_sw_new_ratio=0, pm_vf_req=0, ts_rdata=0, cfg_trk_period=0,
            cfg_trk_starve=pack([256, 256], 16), cfg_trk_min_eye=pack([8, 8], 8), cfg_trk_auto=0,
            cfg_trk_en=0, rg_code_we=0, rg_code_strobe=0, rg_code_deskew=0, rg_code_valid=0, pd_en=0,
            pd_valid=0, pd_src=0, pd_ch=0, pd_tag=0, pd_code=0, pd_value=0, pd_reload=0, pd_last_code=0,
            pd_req_ready=1, pm_block=0, pm_op_valid=0, pm_op_kind=0, pm_op_cs=0, pm_op_tmpl=0,
            pm_apply=0, pm_hold=0, pm_close=0, enq_valid=0, enq_write=0, enq_src=0, enq_tag=0, enq_cs=0,
            enq_addr=0, enq_len=0, enq_wrap_lg=0, wb_load=0, wb_push=0, wb_data=0, wb_strb=0, rb_pop=0,
            mt_valid=0, mt_kind=0, mt_cs=0, mt_tmpl=0, tt_entry=0, cfg_wrap_mode=0,
            cfg_wrap_lg=pack([5, 5], 3), cfg_page_lg=pack([10, 10], 4), cfg_wake_pulse=pack([80, 80], 16),
            cfg_rxdly=10, cfg_wr_age=4, cfg_wr_wmark=0, cfg_pattern=int.from_bytes(pm.PATTERN, "little"),
            cfg_allow_share=self.share)
        idle.update(self.loop_settings())
        for name, value in idle.items():
            getattr(dut, name).value = value
        self.apply_cfg()
        dut.rst_n.value = 0
        self.phy.start()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())
        cocotb.start_soon(self.monitor())
        await self.wait_cycles(40)

    @staticmethod
    def loop_settings():
        """Tracker settings at their reset values, for both CS."""
        return dict(cfg_trk_pos_shift=pack([1, 1], 4), cfg_trk_rate_shift=pack([15, 15], 5),
                    cfg_trk_width_shift=pack([4, 4], 4), cfg_trk_acq_shift=pack([1, 1], 4),
                    cfg_trk_acq_len=pack([14, 14], 5), cfg_trk_acq_pos_shift=pack([1, 1], 4),
                    cfg_trk_acq_thresh=pack([12, 12], 8), cfg_trk_acq_run=pack([2, 2], 4),
                    cfg_trk_acq_settle=pack([2, 2], 4), cfg_trk_acq_starve=pack([256, 256], 12),
                    cfg_trk_sleep_cap=pack([3, 3], 4))

    def apply_cfg(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_en.value = pack([c.en for c in cfg], 1)
        dut.cfg_var_lat.value = pack([c.var_lat for c in cfg], 1)
        dut.cfg_lat.value = pack([c.lat for c in cfg], 5)
        dut.cfg_ck_div.value = pack([c.ck_div for c in cfg], 1)
        dut.cfg_cs_max.value = pack([c.cs_max for c in cfg], 12)
        dut.cfg_hmin.value = pack([c.hmin for c in cfg], 4)
        dut.cfg_timeout.value = pack([c.timeout for c in cfg], 8)
        for local, (device, c) in enumerate(zip(self.phy.devices, cfg)):
            device.cfg = pm.device_cfg(c.lat, fixed=not c.var_lat)
            self.phy.set_cs_max(local, c.cs_max)
            self.phy.set_cs_hmin(local, c.hmin)

    def tracking(self, period, cs_mask=0b11):
        dut = self.dut
        dut.cfg_trk_period.value = pack([period if cs_mask >> cs & 1 else 0 for cs in range(2)], 16)
        dut.cfg_trk_en.value = cs_mask

    # EVERY CYCLE
    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG, "watchdog"
            index = int(dut.ch_tt_idx.value)
            dut.tt_entry.value = self.table.get(self.tt_prev, 0)
            self.tt_prev = index
            if int(dut.tr_ts_we.value):
                self.sets[int(dut.tr_ts_idx.value)] = int(dut.tr_ts_wdata.value)
            dut.ts_rdata.value = self.sets[self.ts_ridx_prev]
            self.ts_ridx_prev = int(dut.tr_ts_ridx.value)
            # the registers hand the measured receive delay back to the channel
            if int(dut.tr_rxdly_we.value):
                dut.cfg_rxdly.value = int(dut.tr_rxdly.value)
            if int(dut.tr_done.value) or int(dut.tr_fail.value):
                self.ends.append((self.cycle, int(dut.tr_cs.value), bool(int(dut.tr_done.value))))
            dut.rb_pop.value = int(dut.rb_valid.value)

    async def monitor(self):
        """Bursts and allowance level, read once every input of the cycle has settled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.levels.append(int(dut.ma_allow_level.value))
            self.watch_bursts()

    @property
    def now(self):
        """Index of the latest monitored cycle, the time base of ``levels`` and ``bursts``."""
        return len(self.levels) - 1

    def watch_bursts(self):
        dut = self.dut
        cs_n = int(dut.phy_cs_n.value)
        if self.cs_n_prev == 3 and cs_n != 3:
            self.bursts.append(Burst(0 if cs_n == 2 else 1, self.now))
        elif self.cs_n_prev != 3 and cs_n == 3:
            self.bursts[-1].rise = self.now
        self.cs_n_prev = cs_n
        if int(dut.phy_rx_valid.value) and self.bursts:
            self.bursts[-1].last_word = self.now
        # the PHY model lists every CS# assertion in the same order once it has ended
        while self.matched < min(len(self.bursts), len(self.phy.bursts)):
            self.bursts[self.matched].summary = self.phy.bursts[self.matched]
            self.matched += 1

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # TRAINING
    async def train(self, cs):
        dut = self.dut
        before = len(self.ends)
        await FallingEdge(dut.clk)
        dut.rg_tr_start.value = 1 << cs
        await FallingEdge(dut.clk)
        dut.rg_tr_start.value = 0
        while len(self.ends) == before:
            await FallingEdge(dut.clk)
        cycle, tr_cs, ok = self.ends[before]
        assert ok and tr_cs == cs, f"training of CS{cs} failed"
        await self.wait_cycles(8)
        return cycle

    def probes(self, since=0):
        return [burst for burst in self.bursts if burst.fall >= since and burst.probe and burst.last_word]

    def channel_time(self, burst):
        """Cycles a probe pays for: from its CS# fall until both CS# have been high for max(HMIN, 1) cycles
        and its last word came at least 5 cycles before, or until the next CS# fall if that is earlier."""
        hmin = max(self.cfg[burst.cs].hmin, 1)
        end = max(burst.rise + hmin, burst.last_word + 5)
        later = [other.fall for other in self.bursts if other.fall > burst.fall]
        if later:
            end = min(end, later[0])
        return end - burst.fall

    def bound(self, cs):
        """B of a CS: its probe CS# limit L plus the longest return and drain after CS# rises."""
        c = self.cfg[cs]
        ratio = 4 if c.ck_div else 2
        limit = min(c.cs_max, (2 * c.lat + 10) * ratio + 1)
        return limit + 36 - ratio

    def cap(self):
        return max(self.bound(cs) for cs in range(2) if self.cfg[cs].en)

    def check_phy(self):
        assert not self.phy.errors, "PHY model: " + "; ".join(self.phy.errors[:5])
