import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from env import regmap as rm
from model import psram_phy as pm

CLK_NS = 3
LIMIT = rm.trk_limit_fields(rm.TRK_LIMIT_RESET)  # the tracker limits at their reset values
WATCHDOG = 400000

# Op kinds, template slots and reason codes as the specification numbers them
OP_RD, OP_WR, OP_PAT, OP_REG, OP_WAKE = range(5)
TMPL_RD, TMPL_WR, TMPL_PAT_RD = 0, 1, 4
TR_OK, NO_WINDOW, TRUNC_LOW, TRUNC_HIGH, NO_CK, DESKEW_RANGE, TIMEOUT, NOT_READY = range(8)

# Template entry fields
TF_BEATS = 64
TF_LO_POS = 68
TF_LO_W = 74
TF_USE_LAT = 112
TF_DATA_WR = 113
TF_DATA_RD = 114

# Stored set record
TS_STROBE = 0
TS_DESKEW = 8
TS_EARLY = 48
TS_LATE = 56
TS_ALIGN = 64
TS_DRIFT = 74
TS_VALID = 83
TS_KREF_E = 84
TS_KREF_L = 96
TS_FRAC = 108
TS_WIDTH = 117
TS_REF_OK = 133
KREF_W = 12
FRAC_W = 9
WIDTH_W = 16
MOVE_W = 18  # verify move, signed taps with 8 fraction bits
FX_ONE = 256  # edge fractions carry 8 bits


def template(cmd, rd=False, wr=False):
    """Command in CA beat 0, word address in beats 1 to 4, as the device model decodes them."""
    return ((cmd << 56) | (6 << TF_BEATS) | (24 << TF_LO_POS) | (27 << TF_LO_W) | (1 << TF_USE_LAT)
            | (int(wr) << TF_DATA_WR) | (int(rd) << TF_DATA_RD))


TEMPLATES = {
    TMPL_RD: template(pm.CMD_RD, rd=True),
    TMPL_WR: template(pm.CMD_WR, wr=True),
    TMPL_PAT_RD: template(pm.CMD_PAT_RD, rd=True),
}


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= (value & ((1 << width) - 1)) << (index * width)
    return out


def unpack(value, width, count):
    return [(value >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def set_record(strobe, deskew, early, late, align=0, drift=0, valid=1, kref_e=0, kref_l=0,
               frac=0, width=None, ref_ok=0):
    """One stored set. References, fraction and width are in 1/256 tap; the width defaults to
    the edge codes' distance."""
    if width is None:
        width = (late - early) * FX_ONE
    return (strobe << TS_STROBE | pack(deskew, 5) << TS_DESKEW | early << TS_EARLY
            | late << TS_LATE | align << TS_ALIGN | (drift & 0x1FF) << TS_DRIFT
            | valid << TS_VALID | (kref_e & 0xFFF) << TS_KREF_E | (kref_l & 0xFFF) << TS_KREF_L
            | (frac & 0x1FF) << TS_FRAC | (width & 0xFFFF) << TS_WIDTH | ref_ok << TS_REF_OK)


def set_fields(record):
    return dict(strobe=record & 0xFF, deskew=unpack(record >> TS_DESKEW, 5, 8),
                early=(record >> TS_EARLY) & 0xFF, late=(record >> TS_LATE) & 0xFF,
                align=(record >> TS_ALIGN) & 0x3FF, drift=(record >> TS_DRIFT) & 0x1FF,
                valid=(record >> TS_VALID) & 1,
                kref_e=signed((record >> TS_KREF_E) & 0xFFF, KREF_W),
                kref_l=signed((record >> TS_KREF_L) & 0xFFF, KREF_W),
                frac=signed((record >> TS_FRAC) & 0x1FF, FRAC_W),
                width=(record >> TS_WIDTH) & 0xFFFF, ref_ok=(record >> TS_REF_OK) & 1)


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


class End:
    """One end pulse of the training engine with the fields that came with it."""

    def __init__(self, dut, cycle):
        self.cycle = cycle
        self.ok = bool(int(dut.tr_done.value))
        self.fail = bool(int(dut.tr_fail.value))
        self.cs = int(dut.tr_cs.value)
        self.reason = int(dut.tr_reason.value)
        self.verified = int(dut.tr_verified.value)
        self.retrained = int(dut.tr_retrained.value)
        self.taps_ck = int(dut.tr_taps_ck.value)
        self.early = int(dut.tr_early.value)
        self.late = int(dut.tr_late.value)
        self.centre = int(dut.tr_centre.value)


class TrainEnv:
    """Channel with the PHY and device model, a template table, stored sets and a firmware view."""

    def __init__(self, dut, seed, eye="strict", tap_ps=None, rx_delay=None, cfg=None,
                 eye_kwargs=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = [CsConfig(**(cfg[k] if cfg else {})) for k in range(2)]
        self.phy = pm.PsramPhy(PhyView(dut), 0, seed=seed, rx_delay=rx_delay)
        if tap_ps is None:
            tap_ps = self.phy.devices[0].eye.tap_ps
        eye_kwargs = eye_kwargs or [{}, {}]
        kinds = eye if isinstance(eye, (list, tuple)) else [eye, eye]
        for device, kind, kwargs in zip(self.phy.devices, kinds, eye_kwargs):
            rng = random.Random(f"eye{device.cs}:{seed}")
            if kind == "strict":
                device.eye = pm.Eye.strict(rng, tap_ps=tap_ps, **kwargs)
            else:
                device.eye = pm.Eye(rng, tap_ps=tap_ps, **kwargs)
        self.sets = [0] * 4
        self.ts_ridx_prev = 0
        self.set_writes = []
        self.ends = []
        self.sw_done = 0
        self.vf_done = []
        self.rxdly_writes = []
        self.cycle = 0
        self.tt_prev = 0
        self.rb_words = []
        self.loads = []
        self.busy = []
        self.ref_answer = 0
        self.ref_requests = []

    # START
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLK_NS, unit="ns").start()
        idle = dict(ch_id=0, cfg_gate_hold=16, rg_tr_start=0, cm_sw_req=0, cm_sw_cs=0,
                    cm_sw_old_ratio=0, cm_sw_new_ratio=0, pm_vf_req=0, ts_rdata=0,
                    cfg_trk_period=0, cfg_trk_starve=0, cfg_trk_min_eye=0, cfg_trk_auto=0,
                    cfg_trk_en=0, cfg_trk_acq_shift=pack([1, 1], 4),
                    cfg_trk_acq_len=pack([14, 14], 5), cfg_trk_acq_pos_shift=pack([1, 1], 4),
                    cfg_trk_acq_thresh=pack([12, 12], 8), cfg_trk_acq_run=pack([2, 2], 4),
                    cfg_trk_acq_settle=pack([2, 2], 4), cfg_allow_share=77,
                    cfg_trk_acq_starve=pack([LIMIT['acq_starve']] * 2, rm.LIMIT_ACQ_STARVE_W),
                    cfg_trk_sleep_cap=pack([LIMIT['sleep_cap']] * 2, rm.LIMIT_SLEEP_CAP_W),
                    cfg_trk_pos_shift=pack([1, 1], 4), cfg_trk_rate_shift=pack([16, 16], 5),
                    cfg_trk_width_shift=pack([4, 4], 4), rg_code_we=0, rg_code_strobe=0, rg_code_deskew=0,
                    rg_code_valid=0, pd_en=0, pd_valid=0, pd_src=0, pd_ch=0, pd_tag=0, pd_code=0,
                    pd_value=0, pd_reload=0, pd_last_code=0, pd_req_ready=1, pm_block=0,
                    pm_op_valid=0, pm_op_kind=0, pm_op_cs=0, pm_op_tmpl=0, pm_apply=0, pm_hold=0, pm_close=0,
                    dft_cg_enable=0, enq_valid=0, enq_write=0, enq_src=0, enq_tag=0, enq_cs=0,
                    enq_addr=0, enq_len=0, enq_wrap_lg=0, wb_push=0, wb_data=0, wb_strb=0,
                    rb_pop=0, mt_valid=0, mt_kind=0, mt_cs=0, mt_tmpl=0, tt_entry=0,
                    cfg_wrap_mode=0, cfg_wrap_lg=pack([5, 5], 3), cfg_page_lg=pack([10, 10], 4),
                    cfg_wake_pulse=pack([80, 80], 16), cfg_rxdly=10, cfg_wr_age=4,
                    cfg_wr_wmark=0, cfg_pattern=int.from_bytes(pm.PATTERN, "little"))
        for name, value in idle.items():
            getattr(dut, name).value = value
        self.apply_cfg()
        dut.rst_n.value = 0
        self.phy.start()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())
        await self.wait_cycles(40)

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

    # EVERY CYCLE
    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG, "watchdog: training never ended"
            idx = int(dut.ch_tt_idx.value)
            dut.tt_entry.value = TEMPLATES.get(self.tt_prev, 0)
            self.tt_prev = idx
            if int(dut.tr_ts_we.value):
                index = int(dut.tr_ts_idx.value)
                record = int(dut.tr_ts_wdata.value)
                self.sets[index] = record
                self.set_writes.append((self.cycle, index, record))
            # the stored sets answer a read index one clock later
            dut.ts_rdata.value = self.sets[self.ts_ridx_prev]
            self.ts_ridx_prev = int(dut.tr_ts_ridx.value)
            if int(dut.tr_done.value) or int(dut.tr_fail.value):
                self.ends.append(End(dut, self.cycle))
            if int(dut.tr_sw_done.value):
                self.sw_done += 1
            vf_done = int(dut.tr_vf_done.value)
            if vf_done:
                self.vf_done.append((vf_done, int(dut.tr_vf_fail.value), int(dut.tr_vf_bad.value)))
            if int(dut.tr_rxdly_we.value):
                self.rxdly_writes.append(int(dut.tr_rxdly.value))
            if int(dut.tr_ld_valid.value):
                self.loads.append(dict(cs=int(dut.tr_ld_cs.value), strobe=int(dut.tr_ld_strobe.value),
                                       deskew=unpack(int(dut.tr_ld_deskew.value), 5, 8),
                                       align=int(dut.tr_ld_align.value),
                                       drift_add=signed(int(dut.tr_ld_drift_add.value), 9),
                                       shift=int(dut.tr_ld_shift.value),
                                       frac=signed(int(dut.tr_ld_frac.value), FRAC_W),
                                       width=int(dut.tr_ld_width.value),
                                       kref_e=signed(int(dut.tr_ld_kref_e.value), KREF_W),
                                       kref_l=signed(int(dut.tr_ld_kref_l.value), KREF_W),
                                       kref_ok=int(dut.tr_ld_kref_ok.value),
                                       move=signed(int(dut.tr_ld_move.value), MOVE_W)))
            self.busy.append(int(dut.tr_busy.value))
            rb_valid = int(dut.rb_valid.value)
            if rb_valid:
                self.rb_words.append(int(dut.rb_data.value))
            dut.rb_pop.value = rb_valid

    # PREDICTOR VIEW
    async def predictor(self):
        """Answer every reference request of the tracker with ``ref_answer`` a few cycles later."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.dt_pd_req.value) and int(dut.pd_req_ready.value):
                tag, code = int(dut.dt_pd_tag.value), int(dut.dt_pd_code.value)
                self.ref_requests.append((self.cycle, tag, code))
                cocotb.start_soon(self.answer(tag, code))

    async def answer(self, tag, code):
        dut = self.dut
        await self.wait_cycles(6)
        while int(dut.pd_valid.value):
            await FallingEdge(dut.clk)
        dut.pd_valid.value = 1
        dut.pd_src.value = 1
        dut.pd_ch.value = 0
        dut.pd_tag.value = tag
        dut.pd_code.value = code
        dut.pd_value.value = self.ref_answer & 0xFFFF
        await FallingEdge(dut.clk)
        dut.pd_valid.value = 0

    async def predict(self, code, taps):
        """One sensor prediction of ``taps`` (whole taps) for sensor code ``code``."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.pd_valid.value = 1
        dut.pd_src.value = 0
        dut.pd_code.value = code
        dut.pd_value.value = (taps * 256) & 0xFFFF
        await FallingEdge(dut.clk)
        dut.pd_valid.value = 0

    def pending(self, cs):
        return signed((int(self.dut.dt_pending.value) >> (16 * cs)) & 0xFFFF, 16)

    def drift(self, cs):
        return signed((int(self.dut.dt_drift.value) >> (9 * cs)) & 0x1FF, 9)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def request_verify(self, mask):
        """Hold the wake verify request of the CS in ``mask`` until a verify ends."""
        await FallingEdge(self.dut.clk)
        self.dut.pm_vf_req.value = mask
        while not self.vf_done:
            await FallingEdge(self.dut.clk)
        self.dut.pm_vf_req.value = 0
        await self.wait_cycles(4)

    async def pulse(self, name, value):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    # FIRMWARE VIEW
    async def load_codes(self, cs, strobe, deskew, valid=1):
        await FallingEdge(self.dut.clk)
        await self.drive_codes(cs, strobe, deskew, valid)
        await self.wait_cycles(4)

    async def drive_codes(self, cs, strobe, deskew, valid=1):
        """Drive a firmware write of the live codes for one cycle, from a falling edge."""
        dut = self.dut
        dut.rg_code_we.value = 1 << cs
        dut.rg_code_strobe.value = strobe
        dut.rg_code_deskew.value = pack(deskew, 5)
        dut.rg_code_valid.value = valid
        await FallingEdge(dut.clk)
        dut.rg_code_we.value = 0

    def live(self, cs):
        dut = self.dut
        return dict(strobe=(int(dut.dt_strobe.value) >> (8 * cs)) & 0xFF,
                    deskew=unpack(int(dut.dt_deskew.value) >> (40 * cs), 5, 8),
                    early=(int(dut.dt_early.value) >> (8 * cs)) & 0xFF,
                    late=(int(dut.dt_late.value) >> (8 * cs)) & 0xFF,
                    valid=(int(dut.dt_valid.value) >> cs) & 1)

    def pattern_bursts(self, since):
        """Pattern reads on the PHY that started at or after PHY cycle ``since``."""
        return [b for b in self.phy.bursts if b["cmd"] == pm.CMD_PAT_RD and b["start"] >= since]

    async def wait_end(self, count=1, limit=WATCHDOG):
        start = len(self.ends)
        for _ in range(limit):
            if len(self.ends) >= start + count:
                return self.ends[start:start + count]
            await FallingEdge(self.dut.clk)
        raise AssertionError("no end of training")

    async def train(self, cs):
        """Start a training through TRAIN.START and return its end and its length in cycles."""
        before = len(self.ends)
        await FallingEdge(self.dut.clk)
        self.dut.rg_tr_start.value = 1 << cs
        start = self.cycle
        phy_start = self.phy.cycle
        await FallingEdge(self.dut.clk)
        self.dut.rg_tr_start.value = 0
        await ReadOnly()
        assert (int(self.dut.tr_busy.value) >> cs) & 1, "TRAIN.START does not read 1 after the write"
        # A measurement queued for the other CS may end first
        while not any(end.cs == cs for end in self.ends[before:]):
            await FallingEdge(self.dut.clk)
        end = next(end for end in self.ends[before:] if end.cs == cs)
        # the tracker takes a load a few cycles after the engine hands it over
        await self.wait_cycles(8)
        return end, end.cycle - start, phy_start

    def check_phy(self):
        assert not self.phy.errors, "PHY model: " + "; ".join(self.phy.errors[:5])


# REFERENCE FROM THE MODEL
def sample_beat(eye, bit, strobe, deskew, ck_div):
    """Beat a 16-byte read samples, noise zone treated as a miss, from the model's own pick."""
    noise = eye.edge_noise
    eye.edge_noise = 0.0
    try:
        return eye.pick(eye.position(bit, strobe, deskew, ck_div, 0), ck_div, bit)
    finally:
        eye.edge_noise = noise


def dq_windows(eye, ck_div, shift=0):
    """Per DQ, the strobe codes at deskew 16 whose samples take the beat at ``shift``."""
    return [[code for code in range(256)
             if sample_beat(eye, bit, code, pm.DESKEW_HOME, ck_div) == shift] for bit in range(8)]


# Step 1 reads the next beat with every deskew code at 0 and the previous beat with every code at
# 31, which moves the sample 16 taps later or 15 taps earlier than at deskew 16.
STEP1_NEXT_DESKEW = 0
STEP1_PREV_DESKEW = 31
STEP1_COARSE = 8
STEP1_NEIGHBOUR = 4


def step1(passes):
    """Taps per beat and the reads of step 1 as the specification words it, or (None, reads) for
    NO_CK. ``passes(code, deskew, shift)`` tells whether a 16-byte read passed on DQ 0."""
    reads = []

    def read(code, deskew, shift):
        reads.append((code, deskew, shift))
        return passes(code, deskew, shift)

    def bisect(low, high, first, deskew, shift):
        # low and high hold opposite results; returns the last pass, or the first for ``first``
        while high - low > 1:
            middle = low + (high - low) // 2
            if read(middle, deskew, shift) != first:
                low = middle
            else:
                high = middle
        return high if first else low

    def coarse(code, before):
        seen, first = False, None
        while True:
            if read(code, pm.DESKEW_HOME, 0):
                if not seen:
                    first = code
                seen, last = True, code
            elif seen:
                return first, before, bisect(last, code, False, pm.DESKEW_HOME, 0)
            else:
                before = code
            if code == 255:
                return first, before, None
            code = min(255, code + STEP1_COARSE)

    first, before, late = coarse(0, 0)
    while late is not None:
        # next beat, 16 taps later per code at deskew 0, on codes that end at 255
        code = max(0, late + STEP1_NEIGHBOUR - 16) | (STEP1_NEIGHBOUR - 1)
        seen = miss = False
        while True:
            passed = read(code, STEP1_NEXT_DESKEW, 1)
            if not passed and not seen:
                break
            if passed:
                seen, last = True, code
            elif not miss:
                fail = code
            if not passed and miss:
                edge = bisect(last, fail, False, STEP1_NEXT_DESKEW, 1)
                return edge + 16 - late, reads
            miss = not passed
            if code + STEP1_NEIGHBOUR > 255:
                break
            code += STEP1_NEIGHBOUR
        if seen:
            break
        if late + STEP1_NEIGHBOUR > 255:
            return None, reads
        # a stray pass below the window: back to the intended beat at the same tap
        first, before, late = coarse(late + STEP1_NEIGHBOUR, before)

    # early edges of the intended and the previous beat, 15 taps earlier per code at deskew 31
    if first is None or first == 0:
        return None, reads
    early = bisect(before, first, True, pm.DESKEW_HOME, 0)
    code = min(255, early - STEP1_NEIGHBOUR + 15) & ~(STEP1_NEIGHBOUR - 1)
    seen = miss = False
    while True:
        passed = read(code, STEP1_PREV_DESKEW, -1)
        if passed:
            seen, last = True, code
        elif not miss:
            fail = code
        if not passed and seen and miss:
            edge = bisect(fail, last, True, STEP1_PREV_DESKEW, -1)
            return early + 15 - edge, reads
        if (not passed and miss) or code < STEP1_NEIGHBOUR:
            return None, reads
        miss = not passed
        code -= STEP1_NEIGHBOUR


def step1_quiet(eye):
    """Step 1 on the noise-free samples of DQ 0."""
    return step1(lambda code, deskew, shift: sample_beat(eye, 0, code, deskew, 0) == shift)


def expected_outcome(eye, ck_div):
    """Reason code a training must end with, by the rules of the specification."""
    if step1_quiet(eye)[0] is None:
        return NO_CK
    windows = dq_windows(eye, ck_div, 0)
    if not any(windows):
        return NO_WINDOW
    if any(w and w[0] == 0 for w in windows):
        return TRUNC_LOW
    if any(w and w[-1] == 255 for w in windows):
        return TRUNC_HIGH
    if not all(windows):
        return NO_WINDOW
    early = max(w[0] for w in windows)
    late = min(w[-1] for w in windows)
    if early > late:
        return NO_WINDOW
    centre = (early + late) // 2
    for w in windows:
        deskew = 16 + centre - (w[0] + w[-1]) // 2
        if not 0 <= deskew <= 31:
            return DESKEW_RANGE
    return TR_OK


def common_window(eye, ck_div):
    windows = dq_windows(eye, ck_div, 0)
    return max(w[0] for w in windows), min(w[-1] for w in windows)


def narrowest_window(eye, ck_div):
    """Width (last minus first passing code) of the narrowest per-DQ window at deskew 16."""
    return min(w[-1] - w[0] for w in dq_windows(eye, ck_div, 0))


def expected_deskew(eye, ck_div):
    """Deskew codes of step 4 before the confirming sweep, from noise-free windows."""
    windows = dq_windows(eye, ck_div, 0)
    early, late = common_window(eye, ck_div)
    centre = (early + late) // 2
    return [16 + centre - (w[0] + w[-1]) // 2 for w in windows], centre


def all_pass(eye, strobe, deskew, ck_div, cycle):
    """A short read at these codes passes on every DQ, by the model's noise-free pick."""
    noise = eye.edge_noise
    eye.edge_noise = 0.0
    try:
        return all(eye.pick(eye.position(bit, strobe, deskew[bit], ck_div, cycle), ck_div, bit) == 0
                   for bit in range(8))
    finally:
        eye.edge_noise = noise
