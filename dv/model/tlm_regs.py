# MAP
ID_VALUE = 0x454C_5301
CS_BLOCK = 0x100
CS_STRIDE = 0x40
TMPL_BASE = 0x400
TMPL_END = 0x500
RESERVED_RANGES = ((0x800, 0x2000),)  # training sets, tracker and predictor, read zero until their units land

# global registers: offset -> (name, writable mask, reset, kind)
GLOBALS = {
    0x000: ("ID", 0, ID_VALUE, "ro"),
    0x004: ("CTRL", 0x3, 0x1, "rw"),
    0x008: ("SCHED", 0xFFF, 0x610, "rw"),
    0x00C: ("COMMIT", 0xF0F, 0, "pending"),
    0x010: ("STATUS", 0, 0x3, "volatile"),
    0x014: ("ERR", 0x3F, 0, "volatile"),
    0x018: ("IRQ_EN", 0x3F, 0, "rw"),
    0x01C: ("IRQ", 0, 0, "volatile"),
    0x020: ("MNT", 0xF73, 0, "mnt"),
    0x028: ("CH0", 0x1F, 10, "rw"),
    0x02C: ("CH1", 0x1F, 10, "rw"),
    0x040: ("PATTERN0", 0xFFFF_FFFF, 0, "rw"),
    0x044: ("PATTERN1", 0xFFFF_FFFF, 0, "rw"),
    0x048: ("PATTERN2", 0xFFFF_FFFF, 0, "rw"),
    0x04C: ("PATTERN3", 0xFFFF_FFFF, 0, "rw"),
}

# per-CS registers: offset inside the block -> (name, writable mask, reset)
PER_CS = {
    0x00: ("BASE", 0xFFFF_F000, 0),
    0x04: ("CFG", 0xF_FFFF, 0x000A_0A60),
    0x08: ("TIMING", 0xFF_FFFF, 0x0020_2535),
    0x0C: ("WAKE_PULSE", 0xFFFF, 100),
    0x10: ("WAKE_TIME", 0xFF_FFFF, 50000),
    0x14: ("STROBE", 0x8000_00FF, 0),
    0x18: ("DESKEW_LO", 0x3FFF_FFFF, 0x2108_4210),
    0x1C: ("DESKEW_HI", 0x3FF, 0x0000_0210),
}

# template words: bits [95:90] and [127:116] of an entry are reserved
TMPL_WORD_MASK = (0xFFFF_FFFF, 0xFFFF_FFFF, 0x03FF_FFFF, 0x000F_FFFF)

MNT_KIND_REG = 3
MNT_KIND_WAKE = 4


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class RegisterModel:
    """Expected APB behaviour of the register block, without its timing.

    Fields that hardware changes on its own (pending commits, status, errors,
    MNT busy) are accepted with any value; every other field is exact.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {}
        for offset, (_name, _mask, reset, _kind) in GLOBALS.items():
            self.values[offset] = reset
        for cs in range(4):
            for offset, (_name, _mask, reset) in PER_CS.items():
                self.values[CS_BLOCK + CS_STRIDE * cs + offset] = reset
        for address in range(TMPL_BASE, TMPL_END, 4):
            self.values[address] = 0
        self.mnt_may_be_busy = False

    @staticmethod
    def _reserved(address):
        return any(low <= address < high for low, high in RESERVED_RANGES)

    def _field(self, address):
        """(writable mask, kind) of a mapped address, or None when unmapped."""
        if address in GLOBALS:
            _name, mask, _reset, kind = GLOBALS[address]
            return mask, kind
        if CS_BLOCK <= address < CS_BLOCK + 4 * CS_STRIDE:
            offset = (address - CS_BLOCK) % CS_STRIDE
            if offset in PER_CS:
                return PER_CS[offset][1], "rw"
            return None
        if TMPL_BASE <= address < TMPL_END:
            return TMPL_WORD_MASK[(address >> 2) & 3], "rw"
        return None

    def write(self, address, data, strb, slverr, enabled=()):
        """Apply one APB write answered with slverr; returns the allowed PSLVERR values.

        enabled lists the CSs whose active configuration has EN set.
        """
        address &= 0x3FFC
        if self._reserved(address):
            return {0}
        field = self._field(address)
        if field is None:
            return {1}
        mask, kind = field
        lanes = strobe_mask(strb)
        if kind == "mnt":
            if not strb:
                return {0}
            value = (self.values[address] & ~lanes) | (data & lanes)
            kind_field = (value >> 4) & 7
            cs = value & 3
            if kind_field not in (MNT_KIND_REG, MNT_KIND_WAKE) or cs in enabled:
                return {1}
            commit_pending = (self.values[0x00C] >> cs) & 1
            allowed = {0, 1} if self.mnt_may_be_busy or commit_pending else {0}
            if not slverr:
                self.values[address] = value & mask
                self.mnt_may_be_busy = True
            return allowed
        if kind in ("ro", "volatile"):
            return {0}
        if kind == "pending":
            self.values[address] |= data & lanes & mask
            return {0}
        self.values[address] = (self.values[address] & ~(lanes & mask)) | (data & lanes & mask)
        return {0}

    def read(self, address):
        """Expected (allowed PSLVERR values, value, mask of bits that must match)."""
        address &= 0x3FFC
        if self._reserved(address):
            return {0}, 0, 0xFFFF_FFFF
        field = self._field(address)
        if field is None:
            return {1}, 0, 0xFFFF_FFFF
        mask, kind = field
        if kind == "volatile":
            return {0}, 0, 0
        if kind == "pending":
            return {0}, 0, ~self.values[address] & 0xFFFF_FFFF
        if kind == "mnt":
            return {0}, self.values[address], 0x7FFF_FFFF
        if TMPL_BASE <= address < TMPL_END:
            # the specification leaves the read value of reserved template bits open
            return {0}, self.values[address], mask
        return {0}, self.values[address], 0xFFFF_FFFF

    def observed(self, address, value):
        """Learn from a read what the hardware cleared on its own."""
        address &= 0x3FFC
        if address == 0x00C:
            self.values[address] &= value
        elif address == 0x020 and not (value >> 31) & 1:
            self.mnt_may_be_busy = False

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
