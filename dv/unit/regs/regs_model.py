"""Reference model of the APB register map: offsets, reset values, access rules and commit checks."""

ID_VALUE = 0x454C5301

# Global registers: offset -> (name, writable mask, reset value)
GLOBAL_RW = {
    0x004: ("CTRL", 0x00000003, 0x00000001),
    0x008: ("SCHED", 0x00000FFF, 0x00000610),
    0x018: ("IRQ_EN", 0x0000003F, 0x00000000),
    0x028: ("CH0", 0x0000001F, 10),
    0x02C: ("CH1", 0x0000001F, 10),
    0x040: ("PATTERN0", 0xFFFFFFFF, 0),
    0x044: ("PATTERN1", 0xFFFFFFFF, 0),
    0x048: ("PATTERN2", 0xFFFFFFFF, 0),
    0x04C: ("PATTERN3", 0xFFFFFFFF, 0),
}
ID, COMMIT, STATUS, ERR, IRQ_EN, IRQ, MNT = 0x000, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020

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

TMPL_BASE, TMPL_WORDS = 0x400, 64
RSVD_LO, RSVD_HI = 0x800, 0x2000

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

    # ADDRESS CLASSES
    @staticmethod
    def decode(addr):
        addr &= 0x3FFC
        if addr in (ID, COMMIT, STATUS, ERR, IRQ, MNT) or addr in GLOBAL_RW:
            return ("global", addr)
        if CS_BASE_ADDR <= addr < CS_BASE_ADDR + NUM_CS * CS_STRIDE:
            cs, ofs = divmod(addr - CS_BASE_ADDR, CS_STRIDE)
            if ofs in CS_REGS:
                return ("cs", (cs, ofs))
        if TMPL_BASE <= addr < TMPL_BASE + 4 * TMPL_WORDS:
            return ("tmpl", (addr - TMPL_BASE) // 4)
        if RSVD_LO <= addr < RSVD_HI:
            return ("rsvd", addr)
        return ("unmapped", addr)

    def irq_status(self):
        return self.err & self.glob[IRQ_EN]

    def read(self, addr):
        """Returns (data, pslverr)."""
        kind, where = self.decode(addr)
        if kind == "unmapped":
            return 0, True
        if kind == "rsvd":
            return 0, False
        if kind == "tmpl":
            return self.tmpl[where], False
        if kind == "cs":
            cs, ofs = where
            return self.shadow[cs][ofs], False
        if where == ID:
            return ID_VALUE, False
        if where == COMMIT:
            return self.pending | self.send << 8, False
        if where == STATUS:
            return self.ch_idle | int(self.mnt_busy) << 2, False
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
        if kind == "rsvd":
            return False, None
        if kind == "tmpl":
            self.tmpl[where] = (self.tmpl[where] & ~lane) | (data & lane)
            return False, None
        if kind == "cs":
            cs, ofs = where
            mask = CS_REGS[ofs][1] & lane
            self.shadow[cs][ofs] = (self.shadow[cs][ofs] & ~mask) | (data & mask)
            return False, None
        if where in GLOBAL_RW:
            mask = GLOBAL_RW[where][1] & lane
            self.glob[where] = (self.glob[where] & ~mask) | (data & mask)
            return False, None
        if where == ERR:
            self.err &= ~(data & lane & 0x3F)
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
        s = self.shadow[cs]
        return {
            "strobe": s[0x14] & 0xFF,
            "valid": s[0x14] >> 31 & 1,
            "deskew": (s[0x1C] & 0x3FF) << 30 | (s[0x18] & 0x3FFFFFFF),
        }

    def mapped_addresses(self):
        addrs = [ID, COMMIT, STATUS, ERR, IRQ, MNT] + sorted(GLOBAL_RW)
        for cs in range(NUM_CS):
            addrs += [CS_BASE_ADDR + cs * CS_STRIDE + ofs for ofs in CS_REGS]
        addrs += [TMPL_BASE + 4 * i for i in range(TMPL_WORDS)]
        return addrs
