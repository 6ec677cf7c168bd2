import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from chan_model import expected_read_words
from phy_loop import PhyLoop

CLK_NS = 4


class CsConfig:
    def __init__(self, **kw):
        self.var_lat = 0
        self.lat = 6
        self.ck_div = 0
        self.wrap_lg = 5
        self.cs_max = 4000
        self.hmin = 2
        self.timeout = 32
        self.wake_pulse = 20
        self.strobe = 0x40
        self.deskew = 0
        for key, value in kw.items():
            setattr(self, key, value)


# Inputs of the channel that the traffic tests leave at rest: tracking off, no training,
# no predictor or power-manager activity, both CS enabled
IDLE_INPUTS = {
    "ch_id": 0, "cfg_en": 3, "cfg_gate_hold": 16, "rg_tr_start": 0, "cm_sw_req": 0,
    "cm_sw_cs": 0, "cm_sw_old_ratio": 0, "cm_sw_new_ratio": 0, "pm_vf_req": 0, "ts_rdata": 0,
    "cfg_trk_period": 0, "cfg_trk_starve": 0, "cfg_trk_min_eye": 0, "cfg_trk_auto": 0,
    "cfg_trk_en": 0, "rg_code_we": 0, "rg_code_strobe": 0, "rg_code_deskew": 0,
    "rg_code_valid": 0, "pd_en": 0, "pd_valid": 0, "pd_src": 0, "pd_ch": 0, "pd_tag": 0,
    "pd_code": 0, "pd_value": 0, "pd_reload": 0, "pd_last_code": 0, "pd_req_ready": 1,
    "pm_block": 0, "pm_op_valid": 0, "pm_op_kind": 0, "pm_op_cs": 0, "pm_op_tmpl": 0,
    "pm_apply": 0, "pm_hold": 0, "pm_close": 0,
    # loop and acquisition settings at their reset values, per CS of the channel
    "cfg_trk_acq_shift": 0x11, "cfg_trk_pos_shift": 0x11, "cfg_trk_rate_shift": 15 | 15 << 5,
    "cfg_trk_width_shift": 0x44, "cfg_trk_acq_len": 14 | 14 << 5, "cfg_trk_acq_pos_shift": 0x11,
    "cfg_trk_acq_thresh": 0x0C0C, "cfg_trk_acq_run": 0x22, "cfg_trk_acq_settle": 0x22, "cfg_allow_share": 77,
    "cfg_trk_acq_starve": 256 | 256 << 12, "cfg_trk_sleep_cap": 3 | 3 << 4,
}


def drive_idle_inputs(dut):
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value


async def load_codes(dut, cs, strobe, deskew, valid=1):
    """Firmware load of one CS's live codes into the tracker, one cycle wide."""
    await FallingEdge(dut.clk)
    dut.rg_code_we.value = 1 << cs
    dut.rg_code_strobe.value = strobe
    dut.rg_code_deskew.value = deskew
    dut.rg_code_valid.value = valid
    await FallingEdge(dut.clk)
    dut.rg_code_we.value = 0


def pack(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= (v & ((1 << width) - 1)) << (i * width)
    return out


class BaseEnv:
    """Drives the PHY loopback from the controller's PHY outputs once per cycle."""

    def __init__(self, dut, seed, rx_delay=7, watchdog=60000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.phy = PhyLoop(self.rng, rx_delay=rx_delay)
        self.cfg = [CsConfig(), CsConfig()]
        self.cycle = 0
        self.watchdog = watchdog
        self.pushes = []
        self.rels = []
        self.xw = []
        self.timeouts = 0
        self.reset_active = False
        self.pattern = bytes(range(0x10, 0x20))

    def start_clock(self):
        Clock(self.dut.clk, CLK_NS, unit="ns").start()

    def apply_cfg(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_var_lat.value = pack([c.var_lat for c in cfg], 1)
        dut.cfg_lat.value = pack([c.lat for c in cfg], 5)
        dut.cfg_ck_div.value = pack([c.ck_div for c in cfg], 1)
        dut.cfg_wrap_lg.value = pack([c.wrap_lg for c in cfg], 3)
        dut.cfg_cs_max.value = pack([c.cs_max for c in cfg], 12)
        dut.cfg_hmin.value = pack([c.hmin for c in cfg], 4)
        dut.cfg_timeout.value = pack([c.timeout for c in cfg], 8)
        dut.cfg_wake_pulse.value = pack([c.wake_pulse for c in cfg], 16)
        dut.cfg_pattern.value = int.from_bytes(self.pattern, "little")
        self.phy.cs_max = [c.cs_max for c in cfg]
        self.phy.hmin = [c.hmin for c in cfg]
        for dev, c in zip(self.phy.devices, cfg):
            dev.lat = c.lat
            dev.fixed = not c.var_lat
            dev.wrap_code = {4: 0, 5: 1, 6: 2, 7: 3}.get(c.wrap_lg, 1)
            dev.pattern = self.pattern

    def phy_step(self):
        dut = self.dut
        codes = (int(dut.phy_strobe_code.value), int(dut.phy_deskew_code.value))
        rx = self.phy.step(
            int(dut.phy_ck_en.value), int(dut.phy_ck_div.value), int(dut.phy_cs_n.value),
            int(dut.phy_dq_out.value), int(dut.phy_dq_oe.value), int(dut.phy_rwds_out.value),
            int(dut.phy_rwds_oe.value), codes)
        dut.phy_rx_valid.value = rx[0]
        dut.phy_rwds_in.value = rx[1]
        dut.phy_dq_in.value = rx[2]

    def tick(self):
        self.cycle += 1
        assert self.cycle < self.watchdog, "watchdog: the channel stopped making progress"

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def check_phy(self):
        errors = self.phy.all_errors()
        assert not errors, "PHY checks failed: " + "; ".join(errors[:8])


def check_entry_words(entry, pushes, mem, expect_err=False):
    """Compare buffer words of one read entry with the reference packing."""
    expected = expected_read_words(entry.order, mem)
    assert len(pushes) == len(expected), \
        f"entry at {entry.addr:#x} len {entry.count}: {len(pushes)} words, expected {len(expected)}"
    for index, ((data, err), lanes) in enumerate(zip(pushes, expected)):
        if expect_err:
            continue
        assert not err, f"entry at {entry.addr:#x}: word {index} flagged error"
        for lane, value in lanes:
            got = (data >> (8 * lane)) & 0xFF
            assert got == value, \
                f"entry at {entry.addr:#x} word {index} lane {lane}: {got:#04x}, expected {value:#04x}"

