# Op kinds, destinations, completions and template slots, as the specification numbers them
OP_RD, OP_WR, OP_PAT, OP_REG, OP_WAKE, OP_SKIP = range(6)
DEST_RBUF, DEST_XIP, DEST_CMP, DEST_NONE = range(4)
CPL_OK, CPL_CUT, CPL_TIMEOUT = range(3)
TMPL_RD, TMPL_WR, TMPL_WRAP_RD, TMPL_WRAP_WR, TMPL_PAT_RD = range(5)
TMPL_REG = 8

# Template entry fields
TF_BEATS = 64
TF_LO_POS = 68
TF_LO_W = 74
TF_HI_POS = 79
TF_HI_W = 85
TF_REG_DATA = 96
TF_USE_LAT = 112
TF_DATA_WR = 113
TF_DATA_RD = 114
TF_REG_WR = 115

CMD_RD = 0xA0
CMD_WR = 0x20
CMD_WRAP_RD = 0x80
CMD_WRAP_WR = 0x00
CMD_PAT_RD = 0xB0
CMD_REG_WR = 0x60


def template(cmd, reg=None, use_lat=True, rd=False, wr=False, beats=6, lo_pos=24, lo_w=27,
             hi_pos=0, hi_w=0):
    """A template entry with the command byte in beat 0 and the word address in beats 1 to 4.

    A register write carries the register number as its address, so it is placed in the
    constant bits and the address fields are left empty.
    """
    ca = cmd << 56
    entry = ca | (beats << TF_BEATS)
    if reg is not None:
        number, value = reg
        entry |= (number << 24) | (value << TF_REG_DATA) | (1 << TF_REG_WR)
        return entry
    entry |= (lo_pos << TF_LO_POS) | (lo_w << TF_LO_W) | (hi_pos << TF_HI_POS) | (hi_w << TF_HI_W)
    entry |= (int(use_lat) << TF_USE_LAT) | (int(wr) << TF_DATA_WR) | (int(rd) << TF_DATA_RD)
    return entry


def split_template(cmd, low_w, **kw):
    """The same CA layout with the word address split over the low and the high field."""
    return template(cmd, lo_pos=24, lo_w=low_w, hi_pos=24 + low_w, hi_w=27 - low_w, **kw)


def default_templates():
    return {
        TMPL_RD: template(CMD_RD, rd=True),
        TMPL_WR: template(CMD_WR, wr=True),
        TMPL_WRAP_RD: template(CMD_WRAP_RD, rd=True),
        TMPL_WRAP_WR: template(CMD_WRAP_WR, wr=True),
        TMPL_PAT_RD: template(CMD_PAT_RD, rd=True),
    }


def byte_order(addr, count, wrap_lg=0):
    """Addresses of an access in transfer order (wrap order inside a 2^wrap_lg container)."""
    if not wrap_lg:
        return [addr + i for i in range(count)]
    size = 1 << wrap_lg
    base = addr & ~(size - 1)
    return [base + ((addr - base + i) % size) for i in range(count)]


def pack_words(addrs):
    """Group addresses into buffer words: a new word starts whenever the 8-byte word changes."""
    words = []
    for a in addrs:
        if not words or (a >> 3) != (words[-1][-1] >> 3):
            words.append([a])
        else:
            words[-1].append(a)
    return words


def reservation(addrs):
    """Buffer words touched by one piece, a word left partial by the previous piece counted again."""
    return len(pack_words(addrs))


def write_words(addrs, data, strobe=None):
    """Write-buffer words (data, strobe) for bytes data[i] at addrs[i]."""
    words = []
    index = 0
    for group in pack_words(addrs):
        value = 0
        strb = 0
        for a in group:
            lane = a & 7
            value |= data[index] << (8 * lane)
            if strobe is None or strobe[index]:
                strb |= 1 << lane
            index += 1
        words.append((value, strb))
    return words


def expected_read_words(addrs, mem):
    """Expected read words as lists of (lane, byte) for the bytes at addrs."""
    out = []
    for group in pack_words(addrs):
        out.append([(a & 7, mem[a]) for a in group])
    return out



# CS# LIMIT AND CUT POINTS
def cut_periods(cs_max, k):
    """Most periods one burst may hold: CS# is low for periods * k + 1 cycles."""
    return (cs_max - 1) // k


def bytes_at_cut(addr, count, data_periods, pauses):
    """Bytes of a piece's own range that arrive in the first data periods of a burst that starts
    at the piece's word.

    The device sends one byte per beat that is not a pause, starting at the even byte below the
    piece, so the dropped byte of an odd start is not counted.
    """
    beats = 2 * data_periods
    sent = beats - len([b for b in pauses if b < beats])
    return max(0, min(count, sent - (addr & 1)))


def words_closed(addrs, start, end):
    """Buffer words of an entry that a piece covering bytes start to end - 1 pushes.

    A word goes out once the entry owes no further byte in it, so exactly the words whose last
    byte lies in the piece.
    """
    closed = 0
    index = 0
    for group in pack_words(addrs):
        index += len(group)
        if start < index <= end:
            closed += 1
    return closed


# RESUME LEAD AND TIMEOUT COUNT
def resume_start(first_missing, page_lg, lead):
    """Byte at which a resume burst starts: lead bytes before its page end when its first
    missing byte lies within them, else that byte's word."""
    start = (first_missing | ((1 << page_lg) - 1)) + 1 - lead
    return start if first_missing >= start else first_missing & ~1


def lead_fit_periods(pause, lead):
    """Data periods, held ones included, that a resume with the whole lead needs when the device
    pauses for pause beats right after its first data beat.

    An even pause leaves the page's last byte in a second beat, so the lead's and the pause's beats
    are all. After an odd pause the last byte comes in a first beat, and the period that brings it
    reads one beat into the next page. It does not wait for the words in flight, so it costs one
    beat more.
    """
    return (lead + pause + pause % 2) // 2


def word_kinds(start, first, last, pauses, periods):
    """What each returned data word of a read burst from byte start brings for the piece of
    bytes first to last: "pause" (no byte), "range" (a byte of the piece) or "other"."""
    kinds = []
    byte = start
    for period in range(periods):
        kind = "pause"
        for beat in (2 * period, 2 * period + 1):
            if beat in pauses:
                continue
            if first <= byte <= last:
                kind = "range"
            elif kind == "pause":
                kind = "other"
            byte += 1
        kinds.append(kind)
    return kinds


def timeout_counts(kinds, count=0):
    """RWDS timeout count after each word: a pause counts, a byte of the range restarts the count
    and any other byte leaves it."""
    counts = []
    for kind in kinds:
        if kind == "pause":
            count += 1
        elif kind == "range":
            count = 0
        counts.append(count)
    return counts


def timeout_peak(kinds, count=0):
    return max(timeout_counts(kinds, count), default=count)
