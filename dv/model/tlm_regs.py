import copy

from env.regmap import LIMIT_FIELDS, TRK_LIMIT_RESET

# MAP
ID_VALUE = 0x454C_5301
NUM_CS = 4
FULL = 0xFFFF_FFFF
ADDRESS_MASK = 0x3FFC

COMMIT = 0x00C
STATUS = 0x010
ERR = 0x014
IRQ_EN = 0x018
IRQ = 0x01C
MNT = 0x020
TRAIN = 0x060
PWR_CTRL = 0x070
PWR_STATUS = 0x074

CS_BLOCK = 0x100
CS_STRIDE = 0x40
TMPL_BASE = 0x400
TMPL_END = 0x500
TSET_BASE = 0x800
TSET_STRIDE = 0x20
TSET_END = 0x900
TRK_BASE = 0xC00
TRK_STRIDE = 0x20
TRK_END = 0xC80
ACQ_BASE = 0xC80
ACQ_STRIDE = 0x10
ACQ_END = 0xCC0
ALLOW_BASE = 0xCC0
NUM_CH = 2
PRED_CTRL = 0x1000
PRED_OUT = 0x1004
CELL1_BASE = 0x1200
CELL2_BASE = 0x1400
SEG_BASE = 0x1800
TABLE_END = 0x1C00

# global registers: offset -> (name, field bits, reset, access)
GLOBALS = {
    0x000: ("ID", FULL, ID_VALUE, "ro"),
    0x004: ("CTRL", 0x3, 0x1, "rw"),
    0x008: ("SCHED", 0xFFF, 0x610, "rw"),
    COMMIT: ("COMMIT", 0xF0F, 0, "w1s"),
    STATUS: ("STATUS", 0xF, 0x3, "ro"),
    ERR: ("ERR", 0x03FF_FFFF, 0, "w1c"),
    IRQ_EN: ("IRQ_EN", 0x03FF_FFFF, 0, "rw"),
    IRQ: ("IRQ", 0x03FF_FFFF, 0, "ro"),
    MNT: ("MNT", 0x8000_0F73, 0, "mnt"),
    0x028: ("CH0", 0x1F, 10, "rw"),
    0x02C: ("CH1", 0x1F, 10, "rw"),
    0x040: ("PATTERN0", FULL, 0, "rw"),
    0x044: ("PATTERN1", FULL, 0, "rw"),
    0x048: ("PATTERN2", FULL, 0, "rw"),
    0x04C: ("PATTERN3", FULL, 0, "rw"),
    TRAIN: ("TRAIN", 0x1F, 0, "w1s"),
    PWR_CTRL: ("PWR_CTRL", 0xFF0F, 0x0400, "rw"),
    PWR_STATUS: ("PWR_STATUS", 0xF1FF, 0xAA, "ro"),
}

# per-CS registers: offset inside the block -> (name, field bits, reset, access)
PER_CS = {
    0x00: ("BASE", 0xFFFF_F000, 0, "rw"),
    0x04: ("CFG", 0xF_FFFF, 0x000A_0A60, "rw"),
    0x08: ("TIMING", 0xFF_FFFF, 0x0020_2535, "rw"),
    0x0C: ("WAKE_PULSE", 0xFFFF, 100, "rw"),
    0x10: ("WAKE_TIME", 0xFF_FFFF, 50000, "rw"),
    0x14: ("STROBE", 0x8000_00FF, 0, "live"),
    0x18: ("DESKEW_LO", 0x3FFF_FFFF, 0x2108_4210, "live"),
    0x1C: ("DESKEW_HI", 0x3FF, 0x0000_0210, "live"),
    0x20: ("TR_STATUS", 0x3F7, 0, "trained"),
    0x24: ("TR_CK", 0x1FF, 0, "trained"),
    0x28: ("TR_EYE", 0xFF_FFFF, 0, "trained"),
}
STROBE, TR_STATUS = 0x14, 0x20

# stored set words, every field RW and reset to zero, the last two words reserved
TSET_FIELDS = (0x8003_FFFF, 0x3FFF_FFFF, 0x00FF_03FF, 0x01FF_00FF, 0x8FFF_0FFF, 0xFFFF_01FF, 0, 0)

# tracker registers: offset inside the block -> (name, field bits, reset, access)
TRK = {
    0x00: ("TRK_CFG", 0x03FF_FFFF, 0x0208_0BB8, "rw"),
    0x04: ("TRK_STARVE", 0x0F00_FFFF, 0x0100_0100, "rw"),
    0x08: ("TRK_CODES", 0x01FF_FFFF, 0, "codes"),
    0x0C: ("TRK_PROBES", FULL, 0, "trained"),
    0x10: ("TRK_FAILS", FULL, 0, "trained"),
    0x14: ("TRK_STARVED", FULL, 0, "trained"),
    0x18: ("TRK_OFFSET", 0x01FF_FFFF, 0, "offset"),
    0x1C: ("TRK_LOOP", 0xFFFF_F1FF, 0x0000_40F1, "loop"),
}
# acquisition, references and estimate at 0xC80 + 0x10 * cs
TRK_ACQ_RESET = 0x0210_C00E
TRK_EST_OFFSET = 0xFFFF
TRK_EST_ACQ = 1 << 16
ACQ = {
    0x0: ("TRK_ACQ", 0x0FFF_FF1F, TRK_ACQ_RESET, "rw"),
    0x4: ("TRK_REF", 0xCFFF_0FFF, 0, "tracked"),
    0x8: ("TRK_EST", 0x0001_FFFF, 0, "estimate"),
    0xC: ("TRK_LIMIT", LIMIT_FIELDS, TRK_LIMIT_RESET, "rw"),
}
TRK_ALLOW_FIELDS = 0xFFFF_00FF
TRK_ALLOW_SHARE = 0xFF
TRK_ALLOW_RESET = 77
TRK_CODES_EDGES = 0xFFFF
TRK_CODES_LIVE_LSB = 16
TRK_CODES_TRACKED = 1 << 24
TRK_OFFSET_PENDING = 0xFFFF
TRK_LOOP_SETTINGS = 0xF1FF  # POS_SHIFT, RATE_SHIFT and WIDTH_SHIFT, below the read-only RATE

PRED_FIELDS = {PRED_CTRL: (0x1, 0, "rw"), PRED_OUT: (0x83FF_FFFF, 0, "pred_out")}
PRED_OUT_VALID = 1 << 31

# ERR bits
ERR_TIMEOUT = 0x3
ERR_REFUSED_LSB = 2
ERR_TRAIN_FAIL_LSB = 6
ERR_PER_CS_LSBS = (6, 10, 14, 18, 22)  # TRAIN_FAIL, TRK_ERR, VERIFY_FAIL, WAKE_ERR, TRAIN_DONE

TR_NOT_READY = 0x74  # FAIL with reason 7, every other bit clear

MNT_KIND_REG = 3
MNT_KIND_WAKE = 4
MNT_WRITABLE = 0xF73
MNT_BUSY = 1 << 31


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def table_fields(address):
    if address < CELL2_BASE:
        return 0x3F1F
    if address < SEG_BASE:
        return 0x7
    return 0xF if address & 0xC == 0xC else 0x3_FFFF


def training_bits(cs):
    return sum(1 << (lsb + cs) for lsb in ERR_PER_CS_LSBS)


class RegisterModel:
    """Expected APB behaviour of the register block, without its timing.

    Every field has a value and a mask of the bits that are known. Bits that
    hardware may have changed on its own since the model last knew them read
    as any value, and reserved bits must always read zero.
    """

    def __init__(self):
        # The predictor tables are RAM, so a reset keeps them and power-up leaves them unknown.
        self.table = {}
        self.table_known = {}
        self.reset()

    def reset(self):
        self.values = {}
        self.known = {}
        for offset, (_name, _fields, reset, _kind) in GLOBALS.items():
            self.values[offset] = reset
        for cs in range(NUM_CS):
            for offset, (_name, fields, reset, _kind) in PER_CS.items():
                self.values[CS_BLOCK + CS_STRIDE * cs + offset] = reset
                self.known[CS_BLOCK + CS_STRIDE * cs + offset] = fields
            for offset, (_name, _fields, reset, _kind) in TRK.items():
                self.values[TRK_BASE + TRK_STRIDE * cs + offset] = reset
            for offset, (_name, _fields, reset, _kind) in ACQ.items():
                self.values[ACQ_BASE + ACQ_STRIDE * cs + offset] = reset
        for ch in range(NUM_CH):
            self.values[ALLOW_BASE + 4 * ch] = TRK_ALLOW_RESET
        for address in range(TMPL_BASE, TMPL_END, 4):
            self.values[address] = 0
        for address in range(TSET_BASE, TSET_END, 4):
            self.values[address] = 0
        for address, (_fields, reset, _kind) in PRED_FIELDS.items():
            self.values[address] = reset

        # HARDWARE ACTIVITY SEEN SO FAR
        self.err = 0
        self.err_loose = 0
        self.mnt_may_be_busy = False
        self.channel_used = False
        self.trained = [False] * NUM_CS
        self.codes_written = [False] * NUM_CS
        self.committed = [False] * NUM_CS
        self.power_touched = [False] * NUM_CS
        self.pred_used = False

    # ADDRESS DECODE
    def addresses(self):
        """Every mapped word address, in address order."""
        tables = list(range(CELL1_BASE, TABLE_END, 4))
        return sorted(self.values) + tables

    @staticmethod
    def decode(address):
        """(access, field bits, cs) of a word address, or None when unmapped."""
        address &= ADDRESS_MASK
        if address in GLOBALS:
            _name, fields, _reset, kind = GLOBALS[address]
            return kind, fields, None
        if CS_BLOCK <= address < CS_BLOCK + NUM_CS * CS_STRIDE:
            cs, offset = divmod(address - CS_BLOCK, CS_STRIDE)
            if offset in PER_CS:
                _name, fields, _reset, kind = PER_CS[offset]
                return kind, fields, cs
            return None
        if TMPL_BASE <= address < TMPL_END:
            return "rw", FULL, None
        if TSET_BASE <= address < TSET_END:
            return "tset", TSET_FIELDS[(address >> 2) & 7], (address - TSET_BASE) // TSET_STRIDE // 2
        if TRK_BASE <= address < TRK_END:
            cs, offset = divmod(address - TRK_BASE, TRK_STRIDE)
            if offset in TRK:
                _name, fields, _reset, kind = TRK[offset]
                return kind, fields, cs
            return None
        if ACQ_BASE <= address < ACQ_END:
            cs, offset = divmod(address - ACQ_BASE, ACQ_STRIDE)
            if offset in ACQ:
                _name, fields, _reset, kind = ACQ[offset]
                return kind, fields, cs
            return None
        if ALLOW_BASE <= address < ALLOW_BASE + 4 * NUM_CH:
            return "allow", TRK_ALLOW_FIELDS, None
        if address in PRED_FIELDS:
            fields, _reset, kind = PRED_FIELDS[address]
            return kind, fields, None
        if CELL1_BASE <= address < TABLE_END:
            return "table", table_fields(address), None
        return None

    def pred_enabled(self):
        return bool(self.values[PRED_CTRL] & 1)

    def codes_moving(self, cs):
        """Hardware may move the live codes of ``cs`` (training, tracker, predicted offsets)."""
        return self.trained[cs] or self.pred_enabled()

    def _pending_commit(self, cs):
        return bool((self.values[COMMIT] >> cs) & 1)

    # WRITES
    def expect_write(self, address, data, strb, enabled=()):
        """Allowed PSLVERR values of a write, without applying it."""
        return copy.deepcopy(self).write(address, data, strb, 0, enabled)

    def write(self, address, data, strb, slverr, enabled=()):
        """Apply one APB write answered with slverr; returns the allowed PSLVERR values.

        enabled lists the CSs whose active configuration has EN set.
        """
        address &= ADDRESS_MASK
        decoded = self.decode(address)
        if decoded is None:
            return {1}
        kind, fields, cs = decoded
        lanes = strobe_mask(strb)
        written = data & lanes & fields

        if kind == "table":
            if self.pred_enabled() or strb != 0xF:
                return {1}
            self.table[address] = data & fields
            self.table_known[address] = fields
            return {0}
        if kind == "mnt":
            return self._write_mnt(address, data, strb, lanes, slverr, enabled)
        if kind in ("ro", "trained", "codes", "offset", "pred_out", "tracked", "estimate"):
            return {0}
        if kind == "allow":
            settable = lanes & TRK_ALLOW_SHARE
            self.values[address] = (self.values[address] & ~settable) | (data & settable)
            return {0}
        if kind == "loop":
            settable = lanes & TRK_LOOP_SETTINGS
            self.values[address] = (self.values[address] & ~settable) | (data & settable)
            return {0}

        if kind == "w1c":
            self.err &= ~written
            return {0}
        if address == COMMIT:
            requested = written & 0xF
            send = (written >> 8) & requested
            self.values[COMMIT] |= requested | (send << 8)
            for index in range(NUM_CS):
                if (requested >> index) & 1:
                    self._commit_seen(index)
            return {0}
        if address == TRAIN:
            self._train(written, enabled)
            return {0}

        self.values[address] = (self.values[address] & ~(lanes & fields)) | written
        if kind == "live":
            self.known[address] |= lanes & fields
            if strb:
                self.codes_written[cs] = True
                if cs in enabled or self._pending_commit(cs):
                    self._may_measure(cs)
        if address == PRED_CTRL and self.pred_enabled():
            # Predicted offsets can move every CS's live codes from now on.
            self.pred_used = True
            for index in range(NUM_CS):
                for offset in (0x14, 0x18, 0x1C):
                    self.known[CS_BLOCK + CS_STRIDE * index + offset] = 0
        return {0}

    def _write_mnt(self, address, data, strb, lanes, slverr, enabled):
        if not strb:
            return {0, 1} if self.mnt_may_be_busy else {0}
        value = (self.values[address] & ~lanes) | (data & lanes)
        kind_field = (value >> 4) & 7
        cs = value & 3
        if kind_field not in (MNT_KIND_REG, MNT_KIND_WAKE) or cs in enabled:
            return {1}
        allowed = {0, 1} if self.mnt_may_be_busy or self._pending_commit(cs) else {0}
        if not slverr:
            self.values[address] = value & MNT_WRITABLE
            self.mnt_may_be_busy = True
            self.channel_used = True
            self.power_touched[cs] = True
        return allowed

    def _commit_seen(self, cs):
        # Sleep cycles and tracker events of an enabled CS are not seen here, so its
        # training and verify bits may be set by hardware from its first commit on.
        self.committed[cs] = True
        self.power_touched[cs] = True
        self.channel_used = True
        self.err_loose |= ERR_TIMEOUT | (1 << (ERR_REFUSED_LSB + cs)) | training_bits(cs)
        if self.values[CS_BLOCK + CS_STRIDE * cs + 0x04] & 1:
            self._may_measure(cs)

    def _may_measure(self, cs):
        # Live codes without references that are VALID on an enabled CS get a window measurement,
        # and a training when it fails, so the codes and tracker state are the hardware's from here
        strobe = CS_BLOCK + CS_STRIDE * cs + STROBE
        known = 0 if self.codes_moving(cs) else self.known[strobe]
        if not known >> 31 & 1 or self.values[strobe] >> 31 & 1:
            self.trained[cs] = True
            self.err_loose |= training_bits(cs)

    def _train(self, written, enabled):
        start = written & 0xF
        every = (written >> 4) & 1
        for cs in range(NUM_CS):
            surely_disabled = cs not in enabled and not self._pending_commit(cs)
            if (start >> cs) & 1 and surely_disabled:
                self.values[CS_BLOCK + CS_STRIDE * cs + TR_STATUS] = TR_NOT_READY
                self.err |= 1 << (ERR_TRAIN_FAIL_LSB + cs)
            elif (start >> cs) & 1 or (every and not surely_disabled):
                self.trained[cs] = True
                self.err_loose |= training_bits(cs)

    # READS
    def read(self, address):
        """Expected (allowed PSLVERR values, value, mask of bits that must match)."""
        address &= ADDRESS_MASK
        decoded = self.decode(address)
        if decoded is None:
            return {1}, 0, FULL
        kind, fields, cs = decoded
        if kind == "table" and self.pred_enabled():
            return {1}, 0, FULL
        value, known = self._expected(address, kind, fields, cs)
        return {0}, value & fields, (known & fields) | (~fields & FULL)

    def _expected(self, address, kind, fields, cs):
        """(value, mask of known field bits) of a mapped address."""
        if kind == "table":
            return self.table.get(address, 0), self.table_known.get(address, 0)
        if kind == "live":
            return self.values[address], 0 if self.codes_moving(cs) else self.known[address]
        if kind in ("trained", "tset", "tracked"):
            return self.values.get(address, 0), 0 if self.trained[cs] else fields
        if kind == "estimate":
            # A write of the live codes starts an acquisition that waits for a training
            known = fields
            if self.codes_moving(cs):
                known &= ~TRK_EST_OFFSET
            if self.trained[cs] or self.codes_written[cs]:
                known &= ~TRK_EST_ACQ
            return 0, known
        if kind == "allow":
            # LEVEL accrues from reset on, so only SHARE is known
            return self.values[address], TRK_ALLOW_SHARE
        if kind == "codes":
            return self._trk_codes(cs)
        if kind == "offset":
            known = 0 if self.trained[cs] else fields
            if self.pred_enabled():
                known &= ~TRK_OFFSET_PENDING
            return 0, known
        if kind == "loop":
            # RATE moves only with probe results, which need trained codes
            return self.values[address], TRK_LOOP_SETTINGS | (0 if self.trained[cs] else fields)
        if kind == "pred_out":
            return 0, 0 if self.pred_used else PRED_OUT_VALID
        if kind == "w1c":
            return self.err, ~self.err_loose
        if kind == "mnt":
            return self.values[address], ~MNT_BUSY if self.mnt_may_be_busy else FULL
        if address == COMMIT:
            return 0, ~self.values[address]
        if address == STATUS:
            return self._status()
        if address == IRQ:
            enables = self.values[IRQ_EN]
            return self.err & enables, ~enables | ~self.err_loose
        if address == TRAIN:
            loose = sum(1 << cs for cs in range(NUM_CS) if self.trained[cs])
            return 0, ~loose
        if address == PWR_STATUS:
            return self._power_status()
        return self.values[address], FULL

    def _status(self):
        known = FULL
        if self.channel_used:
            known &= ~0x3
        if self.mnt_may_be_busy:
            known &= ~0x4
        if any(self.trained) or any(self.committed):
            known &= ~0x8
        return GLOBALS[STATUS][2], known

    def _power_status(self):
        known = FULL
        for cs in range(NUM_CS):
            if self.power_touched[cs]:
                known &= ~(0x3 << (2 * cs))
            if self.committed[cs]:
                known &= ~(1 << (12 + cs))
        if any(self.committed):
            known &= ~(1 << 8)
        return GLOBALS[PWR_STATUS][2], known

    def _trk_codes(self, cs):
        strobe = CS_BLOCK + CS_STRIDE * cs + STROBE
        live = self.values[strobe] & 0xFF
        value = live << TRK_CODES_LIVE_LSB
        known = 0 if self.codes_moving(cs) else (self.known[strobe] & 0xFF) << TRK_CODES_LIVE_LSB
        if not self.trained[cs]:
            known |= TRK_CODES_TRACKED
            # The edges lie W/2 either side of S + P + F. Without a training W stays under one
            # tap (both edges read 0 from reset), and P and F stay 0, so both edges read S.
            if not self.pred_used and known >> TRK_CODES_LIVE_LSB & 0xFF == 0xFF:
                value |= live | live << 8
                known |= TRK_CODES_EDGES
        return value, known

    def observed(self, address, value):
        """Learn from a read what the hardware changed on its own."""
        address &= ADDRESS_MASK
        if address == COMMIT:
            self.values[address] &= value
        elif address == MNT and not value & MNT_BUSY:
            self.mnt_may_be_busy = False
        elif address == STATUS and not (value >> 2) & 1:
            self.mnt_may_be_busy = False
        decoded = self.decode(address)
        if decoded and decoded[0] == "live" and not self.codes_moving(decoded[2]):
            fields = decoded[1]
            self.values[address] = value & fields
            self.known[address] = fields

    def cs_fields(self, cs):
        """The shadow configuration of one CS, as CsConfig fields."""
        block = CS_BLOCK + CS_STRIDE * cs
        base, cfg, timing, pulse, wake, strobe = (self.values[block + offset] for offset in (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14))
        return dict(
            base=base & 0xFFFF_F000,
            size_lg=(cfg >> 12) & 0xF,
            enabled=bool(cfg & 1),
            valid=bool((strobe >> 31) & 1),
            var_lat=bool((cfg >> 1) & 1),
            wrap_mode=bool((cfg >> 2) & 1),
            ck_div=(cfg >> 3) & 1,
            lat=(cfg >> 4) & 0x1F,
            wrap_lg=(cfg >> 9) & 0x7,
            page_lg=(cfg >> 16) & 0xF,
            cs_max=timing & 0xFFF,
            hmin=(timing >> 12) & 0xF,
            timeout=(timing >> 16) & 0xFF,
            wake_pulse=pulse,
            wake_time=wake,
        )
