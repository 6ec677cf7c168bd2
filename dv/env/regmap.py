"""Register map of the APB block, kept by hand next to rtl/include/els_regmap.vh.

Per-CS registers are addressed as ``REG_CS_BASE + cs * REG_CS_STRIDE + offset``, and
``reg_addr`` finds any register by name (with the channel for TRK_ALLOW).
Template entries take four words each, bits [32k+31:32k] of the 128-bit entry at
``REG_TMPL_BASE + 16 * entry + 4 * k``.
"""

# GLOBAL REGISTERS
GLOBAL = {
    "ID": 0x000,
    "CTRL": 0x004,
    "SCHED": 0x008,
    "COMMIT": 0x00C,
    "STATUS": 0x010,
    "ERR": 0x014,
    "IRQ_EN": 0x018,
    "IRQ": 0x01C,
    "MNT": 0x020,
    "CH0": 0x028,
    "CH1": 0x02C,
    "PATTERN0": 0x040,
    "PATTERN1": 0x044,
    "PATTERN2": 0x048,
    "PATTERN3": 0x04C,
    "TRAIN": 0x060,
    "PWR_CTRL": 0x070,
    "PWR_STATUS": 0x074,
    "PRED_CTRL": 0x1000,
    "PRED_OUT": 0x1004,
}
ID_VALUE = 0x454C_5301

# PER-CS REGISTERS
REG_CS_BASE = 0x100
REG_CS_STRIDE = 0x040
PER_CS = {
    "CS_BASE": 0x00,
    "CS_CFG": 0x04,
    "CS_TIMING": 0x08,
    "CS_WAKE_PULSE": 0x0C,
    "CS_WAKE_TIME": 0x10,
    "CS_STROBE": 0x14,
    "CS_DESKEW_LO": 0x18,
    "CS_DESKEW_HI": 0x1C,
    "CS_TR_STATUS": 0x20,
    "CS_TR_CK": 0x24,
    "CS_TR_EYE": 0x28,
}

# TRACKER REGISTERS, at REG_TRK_BASE + cs * REG_TRK_STRIDE + offset
REG_TRK_STRIDE = 0x020
TRK = {
    "TRK_CFG": 0x00,
    "TRK_STARVE": 0x04,
    "TRK_CODES": 0x08,
    "TRK_PROBES": 0x0C,
    "TRK_FAILS": 0x10,
    "TRK_STARVED": 0x14,
    "TRK_OFFSET": 0x18,
    "TRK_LOOP": 0x1C,
}

# ACQUISITION BLOCKS, at REG_TRK_ACQ_BASE + cs * REG_TRK_ACQ_STRIDE + offset
REG_TRK_ACQ_BASE = 0xC80
REG_TRK_ACQ_STRIDE = 0x010
TRK_ACQ_REGS = {
    "TRK_ACQ": 0x0,
    "TRK_REF": 0x4,
    "TRK_EST": 0x8,
    "TRK_LIMIT": 0xC,
}

# PROBE ALLOWANCE, at REG_TRK_ALLOW_BASE + 4 * ch
REG_TRK_ALLOW_BASE = 0xCC0
REG_TRK_END = 0xCC8  # end of the tracker region, exclusive

# TABLES
REG_TMPL_BASE = 0x400
REG_TSET_BASE = 0x800
REG_TRK_BASE = 0xC00
REG_PRED_BASE = 0x1000

# FIELDS
CTRL_PF_DEPTH_LSB = 0
SCHED_WR_AGE_LSB = 0
SCHED_WMARK_LSB = 8
COMMIT_CS_LSB = 0
COMMIT_SEND_LSB = 8
ERR_TIMEOUT_LSB = 0
ERR_REFUSED_LSB = 2
ERR_TRAIN_FAIL_LSB = 6
ERR_TRK_ERR_LSB = 10
ERR_VERIFY_FAIL_LSB = 14
ERR_WAKE_ERR_LSB = 18
ERR_TRAIN_DONE_LSB = 22
ERR_W = 6
ERR_ALL_W = 26
STATUS_IDLE_LSB = 0
STATUS_MNT_BUSY = 2
STATUS_TRAIN_BUSY = 3
TRAIN_START_LSB = 0
TRAIN_ALL = 4
MNT_CS_LSB = 0
MNT_KIND_LSB = 4
MNT_TMPL_LSB = 8
MNT_BUSY = 31
CH_RXDLY_LSB = 0
CH_RXDLY_MASK = 0x1F

CFG_EN = 0
CFG_VAR_LAT = 1
CFG_WRAP_MODE = 2
CFG_CK_DIV = 3
CFG_LAT_LSB = 4
CFG_WRAP_LG_LSB = 9
CFG_SIZE_LG_LSB = 12
CFG_PAGE_LG_LSB = 16

TIM_CS_MAX_LSB = 0
TIM_HMIN_LSB = 12
TIM_TIMEOUT_LSB = 16

STROBE_VALID = 31

TR_BUSY = 0
TR_DONE = 1
TR_FAIL = 2
TR_REASON_LSB = 4
TR_VERIFIED = 8
TR_RETRAINED = 9
TR_CK_MASK = 0x1FF
TR_EYE_EARLY_LSB = 0
TR_EYE_LATE_LSB = 8
TR_EYE_CENTRE_LSB = 16

# TRAINING FAILURE REASONS
REASON_NONE = 0
REASON_NO_WINDOW = 1
REASON_TRUNC_LOW = 2
REASON_TRUNC_HIGH = 3
REASON_NO_CK = 4
REASON_DESKEW_RANGE = 5
REASON_TIMEOUT = 6
REASON_NOT_READY = 7
REASON_NAMES = ("NONE", "NO_WINDOW", "TRUNC_LOW", "TRUNC_HIGH", "NO_CK", "DESKEW_RANGE", "TIMEOUT", "NOT_READY")

# STORED TRAINING SETS, six words and two reserved ones per (CS, ratio)
TSET_SETS = 8
TSET_STRIDE = 0x20
TSET_WORDS = 6
TS_STROBE_LSB = 0  # word 0
TS_ALIGN_LSB = 8
TS_VALID = 31
TS_EARLY_LSB = 16  # word 2, above DQ6 and DQ7
TS_LATE_LSB = 0  # word 3
TS_DRIFT_LSB = 16
TS_DRIFT_W = 9
TS_KREF_E_LSB = 0  # word 4
TS_KREF_L_LSB = 16
TS_REF_OK = 31
TS_FRAC_LSB = 0  # word 5
TS_WIDTH_LSB = 16
KREF_W = 12
FRAC_W = 9
WIDTH_W = 16

TRK_PERIOD_LSB = 0
TRK_MIN_EYE_LSB = 16
TRK_AUTO_RETRAIN = 24
TRK_EN = 25
TRK_STARVE_LSB = 0
TRK_ACQ_SHIFT_LSB = 24
TRK_PENDING_LSB = 0
TRK_DRIFT_LSB = 16
TRK_POS_SHIFT_LSB = 0
TRK_RATE_SHIFT_LSB = 4
TRK_WIDTH_SHIFT_LSB = 12
TRK_RATE_LSB = 16
TRK_RATE_W = 16
TRK_PERIOD_RESET = 3000
TRK_RATE_SHIFT_RESET = 15

ACQ_LEN_LSB = 0
ACQ_POS_SHIFT_LSB = 8
ACQ_THRESH_LSB = 12
ACQ_RUN_LSB = 20
ACQ_SETTLE_LSB = 24
REF_KREF_E_LSB = 0
REF_KREF_L_LSB = 16
REF_OK_E = 30
REF_OK_L = 31
EST_OFFSET_LSB = 0
EST_OFFSET_W = 16
EST_ACQ = 16
LIMIT_ACQ_STARVE_LSB = 0
LIMIT_ACQ_STARVE_W = 12
LIMIT_SLEEP_CAP_LSB = 16
LIMIT_SLEEP_CAP_W = 4
LIMIT_FIELDS = 0x000F_0FFF
# ACQ_STARVE 256 and SLEEP_CAP 3 follow the loop model and may move again, so every user takes them from here
TRK_LIMIT_RESET = 0x0003_0100
ALLOW_SHARE_LSB = 0
ALLOW_LEVEL_LSB = 16
ALLOW_SHARE_RESET = 77

PWR_MODE_LSB = 0
PWR_HOLD_LSB = 8
PRED_EN = 0

# RESET VALUES
RESET = {
    "ID": ID_VALUE,
    "CTRL": 0x0000_0001,
    "SCHED": 0x0000_0610,
    "CH0": 10,
    "CH1": 10,
    "CS_CFG": 0x000A_0A60,
    "CS_TIMING": 0x0020_2535,
    "CS_WAKE_PULSE": 100,
    "CS_WAKE_TIME": 50000,
    "CS_DESKEW_LO": 0x2108_4210,
    "CS_DESKEW_HI": 0x0000_0210,
    "TRAIN": 0,
    "PWR_CTRL": 0x0000_0400,
    "PWR_STATUS": 0x0000_00AA,
    "CS_TR_STATUS": 0,
    "CS_TR_CK": 0,
    "CS_TR_EYE": 0,
    "TRK_CFG": 0x0208_0BB8,
    "TRK_STARVE": 0x0100_0100,
    "TRK_LOOP": 0x0000_40F1,
    "TRK_ACQ": 0x0210_C00E,
    "TRK_LIMIT": TRK_LIMIT_RESET,
    "TRK_ALLOW": 0x0000_004D,
}

# OP KINDS
OP_RD = 0
OP_WR = 1
OP_PAT = 2
OP_REG = 3
OP_WAKE = 4
OP_SKIP = 5

# TEMPLATE ENTRIES
TMPL_RD = 0
TMPL_WR = 1
TMPL_WRAP_RD = 2
TMPL_WRAP_WR = 3
TMPL_PAT_RD = 4
TMPL_DPD = 5
TMPL_HS = 6
TMPL_CFG_BASE = 8
TMPL_ENTRIES = 16

# TEMPLATE FIELDS, bit positions in the 128-bit entry
TF_CA_LSB = 0
TF_BEATS_LSB = 64
TF_LO_POS_LSB = 68
TF_LO_W_LSB = 74
TF_HI_POS_LSB = 79
TF_HI_W_LSB = 85
TF_REG_DATA_LSB = 96
TF_USE_LAT = 112
TF_DATA_WR = 113
TF_DATA_RD = 114
TF_REG_WR = 115

# SPLITTER CONSTANTS
CA_PERIODS_MAX = 4
TAIL_PERIODS = 1

# VERIFY, WINDOW MEASUREMENT AND WAKE TIMES, with T_pat of one pattern read
VERIFY_READS = 9  # four rounds of two probes and the centre read
VERIFY_EXTRA = 160  # 40 cycles per round for its error, displacement, shift load and tracker wait
MEASURE_READS = 32  # two zones of 8 codes, each read twice
MEASURE_EXTRA = 64
WAKE_APPLY_MAX = 72  # apply of the pending offset before a wake's verify
RELOCK_BUDGET = 4000  # end of the wake time to the last verify of a channel, codes with references
EXIT_VERIFY_EXTRA = 232  # per verified CS in the exit bound, the apply and the verify's own cycles
TRAIN_PATTERN_TIMES = 291  # a whole training in T_pat
EXIT_EXTRA = 8
EXIT_PULSE_EXTRA = 8  # per woken CS beside its wake pulse and CS# high minimum

NUM_CH = 2
CS_PER_CH = 2
NUM_CS = 4


def reg_addr(name, cs=None):
    """APB address of a register given by name, ``cs`` for the per-CS ones."""
    if name in GLOBAL:
        return GLOBAL[name]
    if name in PER_CS:
        if cs is None or not 0 <= cs < NUM_CS:
            raise ValueError(f"{name} needs a CS index 0 to {NUM_CS - 1}")
        return REG_CS_BASE + cs * REG_CS_STRIDE + PER_CS[name]
    if name in TRK:
        if cs is None or not 0 <= cs < NUM_CS:
            raise ValueError(f"{name} needs a CS index 0 to {NUM_CS - 1}")
        return REG_TRK_BASE + cs * REG_TRK_STRIDE + TRK[name]
    if name in TRK_ACQ_REGS:
        if cs is None or not 0 <= cs < NUM_CS:
            raise ValueError(f"{name} needs a CS index 0 to {NUM_CS - 1}")
        return REG_TRK_ACQ_BASE + cs * REG_TRK_ACQ_STRIDE + TRK_ACQ_REGS[name]
    if name == "TRK_ALLOW":
        if cs is None or not 0 <= cs < NUM_CH:
            raise ValueError(f"{name} needs a channel index 0 to {NUM_CH - 1}")
        return REG_TRK_ALLOW_BASE + 4 * cs
    raise KeyError(f"unknown register {name}")


def tmpl_addr(entry, word):
    return REG_TMPL_BASE + 16 * entry + 4 * word


def cs_cfg(en=1, var_lat=0, wrap_mode=0, ck_div=0, lat=6, wrap_lg=5, size_lg=0, page_lg=10):
    return (
        (en & 1) << CFG_EN
        | (var_lat & 1) << CFG_VAR_LAT
        | (wrap_mode & 1) << CFG_WRAP_MODE
        | (ck_div & 1) << CFG_CK_DIV
        | (lat & 0x1F) << CFG_LAT_LSB
        | (wrap_lg & 0x7) << CFG_WRAP_LG_LSB
        | (size_lg & 0xF) << CFG_SIZE_LG_LSB
        | (page_lg & 0xF) << CFG_PAGE_LG_LSB
    )


def cs_timing(cs_max=1333, hmin=2, timeout=32):
    return (
        (cs_max & 0xFFF) << TIM_CS_MAX_LSB
        | (hmin & 0xF) << TIM_HMIN_LSB
        | (timeout & 0xFF) << TIM_TIMEOUT_LSB
    )


def cs_base(address):
    """CS_BASE value for a region starting at byte address ``address`` (bits [31:12] in place)."""
    return address & 0xFFFF_F000


def deskew_words(codes):
    """CS_DESKEW_LO and CS_DESKEW_HI for eight 5-bit codes, DQ0 first."""
    packed = 0
    for index, code in enumerate(codes):
        packed |= (code & 0x1F) << (5 * index)
    return packed & 0x3FFF_FFFF, packed >> 30


def mnt(cs, kind, tmpl=0):
    return (cs & 3) << MNT_CS_LSB | (kind & 7) << MNT_KIND_LSB | (tmpl & 0xF) << MNT_TMPL_LSB


def template(ca=0, beats=6, lo_pos=0, lo_w=0, hi_pos=0, hi_w=0, reg_data=0,
             use_lat=0, data_wr=0, data_rd=0, reg_wr=0):
    """128-bit template entry."""
    return (
        (ca & (2**64 - 1)) << TF_CA_LSB
        | (beats & 0xF) << TF_BEATS_LSB
        | (lo_pos & 0x3F) << TF_LO_POS_LSB
        | (lo_w & 0x1F) << TF_LO_W_LSB
        | (hi_pos & 0x3F) << TF_HI_POS_LSB
        | (hi_w & 0x1F) << TF_HI_W_LSB
        | (reg_data & 0xFFFF) << TF_REG_DATA_LSB
        | (use_lat & 1) << TF_USE_LAT
        | (data_wr & 1) << TF_DATA_WR
        | (data_rd & 1) << TF_DATA_RD
        | (reg_wr & 1) << TF_REG_WR
    )


def template_words(entry):
    return [(entry >> (32 * k)) & 0xFFFF_FFFF for k in range(4)]


def tset_index(cs, ratio):
    return 2 * cs + ratio


def tset_addr(cs, ratio, word):
    """APB address of word ``word`` (0 to 7, 6 and 7 reserved) of the stored set of (``cs``, ``ratio``)."""
    return REG_TSET_BASE + TSET_STRIDE * tset_index(cs, ratio) + 4 * word


def tset_words(strobe=0, deskew=(0,) * 8, early=0, late=0, align=0, drift=0, valid=1,
               kref_e=0, kref_l=0, ref_ok=0, frac=0, width=0):
    """The six stored words of a set. ``drift`` is signed, in taps. ``kref_e``, ``kref_l`` and
    ``frac`` are signed and ``width`` unsigned, all in 1/256 tap."""
    packed = 0
    for index, code in enumerate(deskew):
        packed |= (code & 0x1F) << (5 * index)
    return [
        (strobe & 0xFF) << TS_STROBE_LSB | (align & 0x3FF) << TS_ALIGN_LSB | (valid & 1) << TS_VALID,
        packed & 0x3FFF_FFFF,
        packed >> 30 | (early & 0xFF) << TS_EARLY_LSB,
        (late & 0xFF) << TS_LATE_LSB | (drift & 0x1FF) << TS_DRIFT_LSB,
        (kref_e & 0xFFF) << TS_KREF_E_LSB | (kref_l & 0xFFF) << TS_KREF_L_LSB | (ref_ok & 1) << TS_REF_OK,
        (frac & 0x1FF) << TS_FRAC_LSB | (width & 0xFFFF) << TS_WIDTH_LSB,
    ]


def tset_fields(words):
    """Fields of a stored set from its first four words, or from six with the references."""
    packed = (words[1] & 0x3FFF_FFFF) | (words[2] & 0x3FF) << 30
    drift = (words[3] >> TS_DRIFT_LSB) & 0x1FF
    fields = dict(
        strobe=(words[0] >> TS_STROBE_LSB) & 0xFF,
        align=(words[0] >> TS_ALIGN_LSB) & 0x3FF,
        valid=(words[0] >> TS_VALID) & 1,
        deskew=[(packed >> (5 * index)) & 0x1F for index in range(8)],
        early=(words[2] >> TS_EARLY_LSB) & 0xFF,
        late=(words[3] >> TS_LATE_LSB) & 0xFF,
        drift=drift - (1 << TS_DRIFT_W) if drift >> (TS_DRIFT_W - 1) else drift,
    )
    if len(words) >= TSET_WORDS:
        fields.update(
            kref_e=signed(words[4] >> TS_KREF_E_LSB & 0xFFF, KREF_W),
            kref_l=signed(words[4] >> TS_KREF_L_LSB & 0xFFF, KREF_W),
            ref_ok=words[4] >> TS_REF_OK & 1,
            frac=signed(words[5] >> TS_FRAC_LSB & 0x1FF, FRAC_W),
            width=words[5] >> TS_WIDTH_LSB & 0xFFFF,
        )
    return fields


# Bits a stored set keeps; the others read zero, as do words 6 and 7
TSET_WORD_MASK = (0x8003_FFFF, 0x3FFF_FFFF, 0x00FF_03FF, 0x01FF_00FF, 0x8FFF_0FFF, 0xFFFF_01FF, 0, 0)


def tr_status_fields(value):
    return dict(
        busy=(value >> TR_BUSY) & 1,
        done=(value >> TR_DONE) & 1,
        fail=(value >> TR_FAIL) & 1,
        reason=(value >> TR_REASON_LSB) & 0xF,
        verified=(value >> TR_VERIFIED) & 1,
        retrained=(value >> TR_RETRAINED) & 1,
    )


def tr_eye_fields(value):
    return dict(early=(value >> TR_EYE_EARLY_LSB) & 0xFF, late=(value >> TR_EYE_LATE_LSB) & 0xFF,
                centre=(value >> TR_EYE_CENTRE_LSB) & 0xFF)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def trk_drift(offset):
    """Drift term R in taps from a TRK_OFFSET value."""
    return signed((offset >> TRK_DRIFT_LSB) & 0x1FF, TS_DRIFT_W)


def trk_cfg(period=TRK_PERIOD_RESET, min_eye=8, auto_retrain=0, en=1):
    return ((period & 0xFFFF) << TRK_PERIOD_LSB | (min_eye & 0xFF) << TRK_MIN_EYE_LSB
            | (auto_retrain & 1) << TRK_AUTO_RETRAIN | (en & 1) << TRK_EN)


def trk_starve(starve=256, acq_shift=1):
    return (starve & 0xFFFF) << TRK_STARVE_LSB | (acq_shift & 0xF) << TRK_ACQ_SHIFT_LSB


def trk_loop(pos_shift=1, rate_shift=TRK_RATE_SHIFT_RESET, width_shift=4):
    return ((pos_shift & 0xF) << TRK_POS_SHIFT_LSB | (rate_shift & 0x1F) << TRK_RATE_SHIFT_LSB
            | (width_shift & 0xF) << TRK_WIDTH_SHIFT_LSB)


def trk_acq(length=14, pos_shift=0, thresh=0x0C, run=1, settle=2):
    """TRK_ACQ value. ``thresh`` is in taps with 4 fraction bits (0x0C is 0.75 tap)."""
    return ((length & 0x1F) << ACQ_LEN_LSB | (pos_shift & 0xF) << ACQ_POS_SHIFT_LSB
            | (thresh & 0xFF) << ACQ_THRESH_LSB | (run & 0xF) << ACQ_RUN_LSB
            | (settle & 0xF) << ACQ_SETTLE_LSB)


def trk_limit(acq_starve, sleep_cap):
    """TRK_LIMIT value. ``acq_starve`` is in cycles, ``sleep_cap`` in whole taps."""
    return ((acq_starve & 0xFFF) << LIMIT_ACQ_STARVE_LSB
            | (sleep_cap & 0xF) << LIMIT_SLEEP_CAP_LSB)


def trk_limit_fields(value):
    return dict(acq_starve=value >> LIMIT_ACQ_STARVE_LSB & 0xFFF,
                sleep_cap=value >> LIMIT_SLEEP_CAP_LSB & 0xF)


def trk_ref_fields(value):
    """Edge references of a TRK_REF value, signed, in 1/256 tap."""
    return dict(kref_e=signed(value >> REF_KREF_E_LSB & 0xFFF, KREF_W),
                kref_l=signed(value >> REF_KREF_L_LSB & 0xFFF, KREF_W),
                ok_e=value >> REF_OK_E & 1, ok_l=value >> REF_OK_L & 1)


def trk_est_fields(value):
    """Offset C - S in 1/256 tap, signed, and the acquiring flag of a TRK_EST value."""
    return dict(offset=signed(value >> EST_OFFSET_LSB & 0xFFFF, EST_OFFSET_W), acq=value >> EST_ACQ & 1)


def trk_allow(share=ALLOW_SHARE_RESET):
    """TRK_ALLOW value to write. ``share`` is the allowance per cycle in 2^-12 cycle."""
    return (share & 0xFF) << ALLOW_SHARE_LSB


def trk_allow_level(value):
    """Allowance in whole cycles from a TRK_ALLOW value."""
    return value >> ALLOW_LEVEL_LSB & 0xFFFF


def trk_rate(loop):
    """Drift rate V in units of 2^-20 tap per cycle from a TRK_LOOP value."""
    return signed(loop >> TRK_RATE_LSB & 0xFFFF, TRK_RATE_W)
