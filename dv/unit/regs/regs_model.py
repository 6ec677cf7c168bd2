"""Reference model of the APB register map: offsets, reset values, access rules and commit checks."""

from env.regmap import TRK_LIMIT_RESET

ID_VALUE = 0x454C5301

# Global registers: offset -> (name, writable mask, reset value)
GLOBAL_RW = {
    0x004: ("CTRL", 0x00000003, 0x00000001),
    0x008: ("SCHED", 0x00000FFF, 0x00000610),
    0x018: ("IRQ_EN", 0x03FFFFFF, 0x00000000),
    0x028: ("CH0", 0x0000001F, 10),
    0x02C: ("CH1", 0x0000001F, 10),
    0x070: ("PWR_CTRL", 0x0000FF0F, 0x00000400),
    0x040: ("PATTERN0", 0xFFFFFFFF, 0),
    0x044: ("PATTERN1", 0xFFFFFFFF, 0),
    0x048: ("PATTERN2", 0xFFFFFFFF, 0),
    0x04C: ("PATTERN3", 0xFFFFFFFF, 0),
}
ID, COMMIT, STATUS, ERR, IRQ_EN, IRQ, MNT = 0x000, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020
TRAIN, PWR_CTRL, PWR_STATUS = 0x060, 0x070, 0x074
ERR_MASK = 0x03FFFFFF
ERR_TRAIN_FAIL, ERR_TRK, ERR_VERIFY, ERR_WAKE, ERR_TRAIN_DONE = 6, 10, 14, 18, 22
NOT_READY = 7

# Per-CS registers at 0x100 + 0x40 * cs: offset -> (name, writable mask, reset, shadowed)
CS_BASE_ADDR = 0x100
CS_STRIDE = 0x40
CS_REGS = {
    0x00: ("BASE", 0xFFFFF000, 0x00000000, True),
    0x04: ("CFG", 0x000FFFFF, 0x000A0A60, True),
    0x08: ("TIMING", 0x00FFFFFF, 0x00202535, True),
    0x0C: ("WAKE_PULSE", 0x0000FFFF, 100, True),
    0x10: ("WAKE_TIME", 0x00FFFFFF, 50000, True),
    0x14: ("STROBE", 0x800000FF, 0x00000000, False),
    0x18: ("DESKEW_LO", 0x3FFFFFFF, 0x21084210, False),
    0x1C: ("DESKEW_HI", 0x000003FF, 0x00000210, False),
}
SHADOWED = [ofs for ofs, reg in CS_REGS.items() if reg[3]]
LIVE = (0x14, 0x18, 0x1C)
TR_STATUS, TR_CK, TR_EYE = 0x20, 0x24, 0x28
CS_RO = (TR_STATUS, TR_CK, TR_EYE)
DESKEW_HOME = 0x8421084210  # every DQ at 16

TMPL_BASE, TMPL_WORDS = 0x400, 64

# Stored sets: 8 sets of eight words, writable bits per word, the last two reserved
TSET_BASE, TSET_NUM, TSET_STRIDE, TSET_WORDS = 0x800, 8, 0x20, 8
TSET_MASKS = (0x8003FFFF, 0x3FFFFFFF, 0x00FF03FF, 0x01FF00FF, 0x8FFF0FFF, 0xFFFF01FF, 0, 0)

# Tracker blocks at 0xC00 + 0x20 * cs
TRK_BASE, TRK_STRIDE = 0xC00, 0x20
TRK_CFG, TRK_STARVE, TRK_CODES, TRK_PROBES, TRK_FAILS, TRK_STARVED, TRK_OFFSET, TRK_LOOP = range(0, 0x20, 4)
# ACQ_SHIFT 1 and TRK_ACQ take the tracker's tuned reset values
TRK_RW = {TRK_CFG: (0x03FFFFFF, 0x02080BB8), TRK_STARVE: (0x0F00FFFF, 0x01000100),
          TRK_LOOP: (0x0000F1FF, 0x000040F1)}
TRK_RATE_LSB = 16  # TRK_LOOP [31:16], read-only

# Acquisition, references and estimate at 0xC80 + 0x10 * cs
ACQ_BASE, ACQ_STRIDE = 0xC80, 0x10
TRK_ACQ, TRK_REF, TRK_EST, TRK_LIMIT = 0x0, 0x4, 0x8, 0xC
TRK_ACQ_MASK, TRK_ACQ_RESET = 0x0FFFFF1F, 0x0210C00E
TRK_LIMIT_MASK = 0x000F0FFF  # ACQ_STARVE [11:0], SLEEP_CAP [19:16]

# Probe allowance at 0xCC0 + 0x4 * ch: SHARE read-write, LEVEL read-only
ALLOW_BASE = 0xCC0
ALLOW_SHARE_MASK, ALLOW_SHARE_RESET, ALLOW_LEVEL_LSB = 0xFF, 77, 16
NUM_CH = 2

# Predictor region
PRED_CTRL, PRED_OUT = 0x1000, 0x1004
PRED_TAB_LO, PRED_TAB_HI = 0x1200, 0x1C00

OP_REG, OP_WAKE = 3, 4
CA_PERIODS_MAX, TAIL_PERIODS = 4, 1
NUM_CS = 4


def lanes(strb):
    return sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)


def cfg_fields(cfg, timing):
    """Fields of a CS_CFG and CS_TIMING pair that the commit check looks at."""
    return {
        "en": cfg & 1,
        "var_lat": cfg >> 1 & 1,
        "wrap_mode": cfg >> 2 & 1,
        "ck_div": cfg >> 3 & 1,
        "lat": cfg >> 4 & 0x1F,
        "wrap_lg": cfg >> 9 & 0x7,
        "size_lg": cfg >> 12 & 0xF,
        "page_lg": cfg >> 16 & 0xF,
        "cs_max": timing & 0xFFF,
        "hmin": timing >> 12 & 0xF,
        "timeout": timing >> 16 & 0xFF,
    }


def commit_allowed(cfg, timing, wake_pulse):
    """Commit rules: value ranges, one data period under the CS# limit, timeout inside it,
    wake pulse shorter than the CS# limit."""
    f = cfg_fields(cfg, timing)
    if not 3 <= f["lat"] <= 16:
        return False
    if not 4 <= f["wrap_lg"] <= 7:
        return False
    if not 7 <= f["page_lg"] <= 15:
        return False
    if f["timeout"] == 0:
        return False
    if (wake_pulse & 0xFFFF) >= f["cs_max"]:
        return False
    periods = f["cs_max"] // (2 if f["ck_div"] == 0 else 4)
    overhead = CA_PERIODS_MAX + 2 * f["lat"] + TAIL_PERIODS
    if periods <= overhead:
        return False
    return f["timeout"] <= periods - overhead


class RegModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.glob = {ofs: reg[2] for ofs, reg in GLOBAL_RW.items()}
        self.shadow = [{ofs: reg[2] for ofs, reg in CS_REGS.items()} for _ in range(NUM_CS)]
        self.active = [{ofs: CS_REGS[ofs][2] for ofs in SHADOWED} for _ in range(NUM_CS)]
        self.tmpl = [0] * TMPL_WORDS
        self.err = 0
        self.pending = 0
        self.send = 0
        self.mnt = 0  # cs [1:0], kind [6:4], tmpl [11:8]
        self.mnt_busy = False
        self.ch_idle = 0
        self.live = [{"strobe": 0, "deskew": DESKEW_HOME, "valid": 0} for _ in range(NUM_CS)]
        self.trs = [{"done": 0, "fail": 0, "reason": 0, "verified": 0, "retrained": 0,
                     "taps": 0, "eye": 0} for _ in range(NUM_CS)]
        self.tr_busy = 0
        self.train = 0
        self.tset = [[0] * TSET_WORDS for _ in range(TSET_NUM)]
        self.trk_rw = [{ofs: reg[1] for ofs, reg in TRK_RW.items()} for _ in range(NUM_CS)]
        self.trk_ro = [{TRK_CODES: 0, TRK_PROBES: 0, TRK_FAILS: 0, TRK_STARVED: 0, TRK_OFFSET: 0,
                        TRK_LOOP: 0} for _ in range(NUM_CS)]
        self.acq = [TRK_ACQ_RESET] * NUM_CS
        self.limit = [TRK_LIMIT_RESET] * NUM_CS
        self.acq_ro = [{TRK_REF: 0, TRK_EST: 0} for _ in range(NUM_CS)]
        self.share = [ALLOW_SHARE_RESET] * NUM_CH
        self.level = [0] * NUM_CH
        self.pred_en = 0
        self.pred_out = 0
        self.pred_tab = {}
        self.pm_state = 0xAA
        self.pm_ack = 0
        self.pm_retrained = 0

    # ADDRESS CLASSES
    @staticmethod
    def decode(addr):
        addr &= 0x3FFC
        if addr in (ID, COMMIT, STATUS, ERR, IRQ, MNT, TRAIN, PWR_STATUS) or addr in GLOBAL_RW:
            return ("global", addr)
        if CS_BASE_ADDR <= addr < CS_BASE_ADDR + NUM_CS * CS_STRIDE:
            cs, ofs = divmod(addr - CS_BASE_ADDR, CS_STRIDE)
            if ofs in CS_REGS or ofs in CS_RO:
                return ("cs", (cs, ofs))
        if TMPL_BASE <= addr < TMPL_BASE + 4 * TMPL_WORDS:
            return ("tmpl", (addr - TMPL_BASE) // 4)
        if TSET_BASE <= addr < TSET_BASE + TSET_STRIDE * TSET_NUM:
            return ("tset", divmod((addr - TSET_BASE) // 4, TSET_WORDS))
        if TRK_BASE <= addr < TRK_BASE + NUM_CS * TRK_STRIDE:
            cs, ofs = divmod(addr - TRK_BASE, TRK_STRIDE)
            if ofs <= TRK_LOOP:
                return ("trk", (cs, ofs))
        if ACQ_BASE <= addr < ACQ_BASE + NUM_CS * ACQ_STRIDE:
            cs, ofs = divmod(addr - ACQ_BASE, ACQ_STRIDE)
            if ofs <= TRK_LIMIT:
                return ("acq", (cs, ofs))
        if ALLOW_BASE <= addr < ALLOW_BASE + 4 * NUM_CH:
            return ("allow", (addr - ALLOW_BASE) // 4)
        if addr in (PRED_CTRL, PRED_OUT):
            return ("pred", addr)
        if PRED_TAB_LO <= addr < PRED_TAB_HI:
            return ("ptab", addr)
        return ("unmapped", addr)

    # LIVE CODES AS THE REGISTERS SHOW THEM
    def live_word(self, cs, ofs):
        live = self.live[cs]
        if ofs == 0x14:
            return live["valid"] << 31 | live["strobe"]
        if ofs == 0x18:
            return live["deskew"] & 0x3FFFFFFF
        return live["deskew"] >> 30

    def tr_word(self, cs, ofs):
        s = self.trs[cs]
        if ofs == TR_STATUS:
            return (self.tr_busy >> cs & 1 | s["done"] << 1 | s["fail"] << 2 | s["reason"] << 4
                    | s["verified"] << 8 | s["retrained"] << 9)
        return s["taps"] if ofs == TR_CK else s["eye"]

    # TRAINING EVENTS
    def tr_outcome(self, cs, ok, reason=0, verified=0, retrained=0, taps=0, eye=0, checked=False):
        """One training or verify end of a CS, as the channel reports it. ``checked`` marks the
        outcome of a ratio switch that verified a VALID stored set."""
        s = self.trs[cs]
        s.update(done=int(ok), fail=int(not ok), reason=0 if ok else reason, verified=verified,
                 retrained=retrained)
        if ok and not verified:
            s["taps"], s["eye"] = taps, eye
            self.err |= 1 << (ERR_TRAIN_DONE + cs)
        if not ok:
            self.err |= 1 << (ERR_TRAIN_FAIL + cs)
        if retrained and checked:
            self.err |= 1 << (ERR_VERIFY + cs)
            if not ok:
                self.err |= 1 << (ERR_WAKE + cs)
        if not verified:
            self.train &= ~(1 << cs)

    def pd_out(self, value, code):
        self.pred_out = 1 << 31 | (code & 0x3FF) << 16 | (value & 0xFFFF)

    def irq_status(self):
        return self.err & self.glob[IRQ_EN]

    def read(self, addr):
        """Returns (data, pslverr)."""
        kind, where = self.decode(addr)
        if kind == "unmapped":
            return 0, True
        if kind == "tmpl":
            return self.tmpl[where], False
        if kind == "tset":
            return self.tset[where[0]][where[1]], False
        if kind == "trk":
            cs, ofs = where
            if ofs == TRK_LOOP:
                return self.trk_rw[cs][ofs] | self.trk_ro[cs][ofs], False
            if ofs in TRK_RW:
                return self.trk_rw[cs][ofs], False
            if ofs == TRK_CODES:
                return self.trk_ro[cs][ofs] & ~0xFF0000 | self.live[cs]["strobe"] << 16, False
            return self.trk_ro[cs][ofs], False
        if kind == "acq":
            cs, ofs = where
            if ofs == TRK_ACQ:
                return self.acq[cs], False
            if ofs == TRK_LIMIT:
                return self.limit[cs], False
            return self.acq_ro[cs].get(ofs, 0), False
        if kind == "allow":
            return self.share[where] | self.level[where] << ALLOW_LEVEL_LSB, False
        if kind == "pred":
            return (self.pred_en if where == PRED_CTRL else self.pred_out), False
        if kind == "ptab":
            if self.pred_en:
                return 0, True
            return self.pred_tab.get(where, 0), False
        if kind == "cs":
            cs, ofs = where
            if ofs in LIVE:
                return self.live_word(cs, ofs), False
            if ofs in CS_RO:
                return self.tr_word(cs, ofs), False
            return self.shadow[cs][ofs], False
        if where == TRAIN:
            return self.train, False
        if where == PWR_STATUS:
            return self.pm_state | self.pm_ack << 8 | self.pm_retrained << 12, False
        if where == ID:
            return ID_VALUE, False
        if where == COMMIT:
            return self.pending | self.send << 8, False
        if where == STATUS:
            return self.ch_idle | int(self.mnt_busy) << 2 | int(self.tr_busy != 0) << 3, False
        if where == ERR:
            return self.err, False
        if where == IRQ:
            return self.irq_status(), False
        if where == MNT:
            return self.mnt | int(self.mnt_busy) << 31, False
        return self.glob[where], False

    def write(self, addr, data, strb=0xF):
        """Returns pslverr; side effects that need the channel (commit, MNT) are returned too."""
        kind, where = self.decode(addr)
        lane = lanes(strb)
        if kind == "unmapped":
            return True, None
        if kind == "tmpl":
            self.tmpl[where] = (self.tmpl[where] & ~lane) | (data & lane)
            return False, None
        if kind == "tset":
            index, word = where
            mask = TSET_MASKS[word] & lane
            self.tset[index][word] = (self.tset[index][word] & ~mask) | (data & mask)
            return False, None
        if kind == "trk":
            cs, ofs = where
            if ofs in TRK_RW:
                mask = TRK_RW[ofs][0] & lane
                self.trk_rw[cs][ofs] = (self.trk_rw[cs][ofs] & ~mask) | (data & mask)
            return False, None
        if kind == "acq":
            cs, ofs = where
            if ofs == TRK_ACQ:
                mask = TRK_ACQ_MASK & lane
                self.acq[cs] = (self.acq[cs] & ~mask) | (data & mask)
            elif ofs == TRK_LIMIT:
                mask = TRK_LIMIT_MASK & lane
                self.limit[cs] = (self.limit[cs] & ~mask) | (data & mask)
            return False, None
        if kind == "allow":
            mask = ALLOW_SHARE_MASK & lane
            self.share[where] = (self.share[where] & ~mask) | (data & mask)
            return False, None
        if kind == "pred":
            if where == PRED_CTRL and strb & 1:
                self.pred_en = data & 1
            return False, None
        if kind == "ptab":
            if self.pred_en or strb != 0xF:
                return True, None
            self.pred_tab[where] = data
            return False, ("ptab", where)
        if kind == "cs":
            cs, ofs = where
            if ofs in CS_RO:
                return False, None
            mask = CS_REGS[ofs][1] & lane
            if ofs in LIVE:
                if strb == 0:
                    return False, None
                word = (self.live_word(cs, ofs) & ~mask) | (data & mask)
                live = self.live[cs]
                if ofs == 0x14:
                    live["strobe"], live["valid"] = word & 0xFF, word >> 31
                elif ofs == 0x18:
                    live["deskew"] = live["deskew"] & ~0x3FFFFFFF | word
                else:
                    live["deskew"] = live["deskew"] & 0x3FFFFFFF | word << 30
                return False, ("code", cs)
            self.shadow[cs][ofs] = (self.shadow[cs][ofs] & ~mask) | (data & mask)
            return False, None
        if where == TRAIN:
            if not strb & 1:
                return False, None
            en = sum((self.active[cs][0x04] & 1) << cs for cs in range(NUM_CS))
            req = data & 0xF | (0xF if data >> 4 & 1 else 0) & en
            start, refuse = req & en, req & ~en
            self.train |= start
            for cs in range(NUM_CS):
                if refuse >> cs & 1:
                    self.trs[cs].update(done=0, fail=1, reason=NOT_READY, verified=0, retrained=0)
                    self.err |= 1 << (ERR_TRAIN_FAIL + cs)
            return False, ("train", start)
        if where in GLOBAL_RW:
            mask = GLOBAL_RW[where][1] & lane
            self.glob[where] = (self.glob[where] & ~mask) | (data & mask)
            return False, None
        if where == ERR:
            self.err &= ~(data & lane & ERR_MASK)
            return False, None
        if where == COMMIT:
            if strb & 1:
                req = data & 0xF
                self.pending |= req
                if strb & 2:
                    self.send |= req & (data >> 8 & 0xF)
                return False, ("commit", req)
            return False, None
        if where == MNT:
            if self.mnt_busy:
                return True, None
            if strb == 0:
                return False, None
            value = (self.mnt & ~(lane & 0xF73)) | (data & lane & 0xF73)
            if (value >> 4 & 7) not in (OP_REG, OP_WAKE):
                return True, None
            # An enabled CS, or one whose commit is pending, takes no op through MNT
            cs = value & 3
            if self.active[cs][0x04] & 1 or self.pending >> cs & 1:
                return True, None
            self.mnt = value
            self.mnt_busy = True
            return False, ("mnt", value)
        return False, None  # read-only registers ignore writes

    # COMMIT OUTCOME
    def commit_cs(self, cs):
        """Apply or refuse one CS's pending commit; returns True when applied."""
        ok = commit_allowed(self.shadow[cs][0x04], self.shadow[cs][0x08], self.shadow[cs][0x0C])
        if ok:
            for ofs in SHADOWED:
                self.active[cs][ofs] = self.shadow[cs][ofs]
        else:
            self.err |= 1 << (2 + cs)
        self.pending &= ~(1 << cs)
        self.send &= ~(1 << cs)
        return ok

    def active_outputs(self, cs):
        """Expected active per-CS port values."""
        a = self.active[cs]
        f = cfg_fields(a[0x04], a[0x08])
        f["base"] = a[0x00] >> 12
        f["wake_pulse"] = a[0x0C] & 0xFFFF
        f["wake_time"] = a[0x10] & 0xFFFFFF
        return f

    def live_outputs(self, cs):
        return dict(self.live[cs])

    def mapped_addresses(self, tables=True):
        addrs = [ID, COMMIT, STATUS, ERR, IRQ, MNT, TRAIN, PWR_STATUS] + sorted(GLOBAL_RW)
        for cs in range(NUM_CS):
            addrs += [CS_BASE_ADDR + cs * CS_STRIDE + ofs for ofs in list(CS_REGS) + list(CS_RO)]
        addrs += [TMPL_BASE + 4 * i for i in range(TMPL_WORDS)]
        addrs += [TSET_BASE + 4 * i for i in range(TSET_WORDS * TSET_NUM)]
        for cs in range(NUM_CS):
            addrs += [TRK_BASE + cs * TRK_STRIDE + ofs for ofs in range(0, TRK_LOOP + 4, 4)]
        for cs in range(NUM_CS):
            addrs += [ACQ_BASE + cs * ACQ_STRIDE + ofs for ofs in (TRK_ACQ, TRK_REF, TRK_EST, TRK_LIMIT)]
        addrs += [ALLOW_BASE + 4 * ch for ch in range(NUM_CH)]
        addrs += [PRED_CTRL, PRED_OUT]
        if tables:
            addrs += list(range(PRED_TAB_LO, PRED_TAB_HI, 4))
        return addrs
