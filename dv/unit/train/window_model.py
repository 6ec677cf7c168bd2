"""Window measurement at the end of training, from the words the PHY model returned."""

from verify_model import PROBE_BYTES, match_counts, pack_deskew

ZONE = 8
REPEATS = 2
ONE = 256  # 1/256 tap
KREF_MIN, KREF_MAX = -2048, 2047
FRAC_MIN, FRAC_MAX = -128, 127
TR_OK, NO_WINDOW, TRUNC_LOW, TRUNC_HIGH, DESKEW_RANGE = 0, 1, 2, 3, 5


def hold(value, low, high):
    return min(high, max(low, value))


class Window:
    """Every value step 5 gives, in 1/256 tap where it is not a code."""

    def __init__(self):
        self.reason = TR_OK
        self.codes = []  # (strobe, deskew bus) of every read the rules ask for
        self.complete = True
        self.early = self.late = None
        self.edges = None  # per DQ (E_i, L_i)
        self.centre = None
        self.strobe = self.frac = self.width = None
        self.early_code = self.late_code = None
        self.kref_e = self.kref_l = None


def zones(strobe, narrowest):
    half = narrowest // 2
    return strobe - half - 4, strobe + half - 3


def expected_window(log, reads, strobe, deskew, narrowest, zone_starts=None):
    """Step 5 over ``reads`` (its 8-byte reads in order) after a step 4 that left ``strobe`` and
    ``deskew``, with ``narrowest`` the narrowest per-DQ window of step 3. A measurement of loaded
    codes places its zones from the edge estimates instead, given as ``zone_starts`` (Q_E, Q_L)."""
    out = Window()
    q_e, q_l = zone_starts if zone_starts is not None else zones(strobe, narrowest)
    if q_e < 0:
        out.reason = TRUNC_LOW
        return out
    if q_l + ZONE - 1 > 255:
        out.reason = TRUNC_HIGH
        return out
    bus = pack_deskew(deskew)
    out.codes = [(q + k, bus) for q in (q_e, q_l) for k in range(ZONE) for _ in range(REPEATS)]
    if len(reads) < len(out.codes):
        out.complete = False
        return out

    # PASS COUNTS
    counts = [{}, {}]  # early zone, late zone: code -> N_i
    for index, (code, _) in enumerate(out.codes):
        read = match_counts(log.data(reads[index]))
        total = counts[index >= ZONE * REPEATS].setdefault(code, [0] * 8)
        for bit in range(8):
            total[bit] += read[bit]
    full = REPEATS * PROBE_BYTES
    early_n, late_n = counts

    # RANGE
    for bit in range(8):
        if early_n[q_e][bit] == full or early_n[q_e + ZONE - 1][bit] == 0 or \
                late_n[q_l + ZONE - 1][bit] == full or late_n[q_l][bit] == 0:
            out.reason = DESKEW_RANGE
            return out

    # EDGES AND COMMON WINDOW
    edges = []
    for bit in range(8):
        t_e = sum(early_n[q_e + k][bit] for k in range(ZONE))
        t_l = sum(late_n[q_l + k][bit] for k in range(ZONE))
        edges.append((ONE * q_e + 1920 - 16 * t_e, ONE * q_l - 128 + 16 * t_l))
    out.edges = edges
    early = max(e for e, _ in edges)
    late = min(l for _, l in edges)
    out.early, out.late = early, late
    if late <= early:
        out.reason = NO_WINDOW
        return out
    centre = (early + late) // 2  # every edge is a multiple of 16, so this is exact
    out.centre = centre
    out.strobe = (centre + 128) // ONE
    out.frac = centre - ONE * out.strobe
    out.width = late - early
    out.early_code = (early + 128) // ONE
    out.late_code = (late + 128) // ONE

    # REFERENCES
    def flat(zone, code, bit):
        """N_i of a side at ``code``, and outside its zone 16 towards the eye and 0 away from it."""
        if code in zone:
            return zone[code][bit]
        inward = code > q_e + ZONE - 1 if zone is early_n else code < q_l
        return full if inward else 0

    def ladder_sum(zone, code):
        return sum(flat(zone, code + bit - 4, bit) for bit in range(8))

    anchor = hold(early // ONE, q_e, q_e + ZONE - 1)
    mean = 128 * (2 * anchor + 1) + 896 - 8 * (ladder_sum(early_n, anchor) + ladder_sum(early_n, anchor + 1))
    out.kref_e = hold(mean - early, KREF_MIN, KREF_MAX)
    anchor = hold(late // ONE, q_l, q_l + ZONE - 1)
    mean = 128 * (2 * anchor + 1) - 1152 + 8 * (ladder_sum(late_n, anchor) + ladder_sum(late_n, anchor + 1))
    out.kref_l = hold(mean - late, KREF_MIN, KREF_MAX)
    return out
