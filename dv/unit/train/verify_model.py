"""Reference of the short verify, fed with the words the PHY model returned for each read."""

import cocotb
from cocotb.triggers import FallingEdge

from model import psram_phy as pm

PROBE_BYTES = 8
RUNG_HALF = 4
ROUNDS = 4
EYE_MIN = 8
DESKEW_MAX = 31


def ladder(deskew):
    """Deskew codes of a ladder probe and the rungs in use."""
    codes, use = [], []
    for bit, code in enumerate(deskew):
        rung = code + RUNG_HALF - bit
        if 0 <= rung <= DESKEW_MAX:
            codes.append(rung)
            use.append(True)
        else:
            codes.append(code)
            use.append(False)
    return codes, use


def pack_deskew(deskew):
    return sum(code << (5 * bit) for bit, code in enumerate(deskew))


def match_counts(data):
    """Per DQ, the bytes of a read whose bit matches the pattern."""
    return [sum(1 for k in range(PROBE_BYTES) if not ((data[k] ^ pm.PATTERN[k]) >> bit) & 1)
            for bit in range(8)]


def reading(late, code, counts, use):
    """Reading X in eighths of a tap and the saturation of one probe."""
    used = [n for n, u in zip(counts, use) if u]
    total = sum(used)
    m_lo = sum(1 for bit, u in enumerate(use) if not u and bit < RUNG_HALF)
    m_hi = sum(1 for bit, u in enumerate(use) if not u and bit >= RUNG_HALF)
    if late:
        x = 8 * code - 36 + total + 8 * m_lo
    else:
        x = 8 * code + 28 - total - 8 * m_hi
    saturated = all(n == PROBE_BYTES for n in used) or all(n == 0 for n in used)
    return x, saturated


def code_of(edge):
    """TRK_CODES value of an edge estimate in 1/256 tap: nearest code, a half up, held to 0 to 255."""
    return min(255, max(0, (edge + 128) >> 8))


# RETURNED WORDS
class WordLog:
    """Every word one PHY model returns, as (PHY cycle, DQ word), split by burst afterwards."""

    def __init__(self, dut, phy, valid, dq):
        self.dut = dut
        self.phy = phy
        self.valid = getattr(dut, valid)
        self.dq = getattr(dut, dq)
        self.words = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.valid.value):
                self.words.append((self.phy.cycle, int(self.dq.value)))

    def data(self, burst):
        """Data bytes of a read, from the words returned before the next burst of the PHY began.

        The sequencer starts no burst before every word of the last one is back.
        """
        later = [b["start"] for b in self.phy.bursts if b["start"] > burst["start"]]
        stop = min(later) if later else None
        words = [dq for cycle, dq in self.words
                 if cycle > burst["start"] and (stop is None or cycle <= stop)]
        data = []
        for dq in words[len(words) - burst["data_periods"]:]:
            data += [dq & 0xFF, dq >> 8]
        return data


def watch_words(env):
    """Start the word log of a channel testbench once."""
    if getattr(env, "word_log", None) is None:
        env.word_log = WordLog(env.dut, env.phy, "phy_rx_valid", "phy_dq_in")
    return env.word_log


# TRACKER ESTIMATE
class Estimate:
    """The tracker's view of one CS in 1/256 tap, with no pending offset and no drift rate.

    ``kref_e`` and ``kref_l`` are None for codes without references, which are measured and
    never probed.
    """

    def __init__(self, strobe, frac, width, kref_e=None, kref_l=None):
        self.strobe = strobe
        self.frac = frac
        self.width = width
        self.kref_e = kref_e
        self.kref_l = kref_l

    @property
    def early(self):
        return 256 * self.strobe + self.frac - (self.width >> 1)

    @property
    def late(self):
        return 256 * self.strobe + self.frac + (self.width >> 1)

    def codes(self):
        return dict(strobe=self.strobe, early=code_of(self.early), late=code_of(self.late))

    def probe_code(self, late):
        kref = self.kref_l if late else self.kref_e
        edge = self.late if late else self.early
        return code_of(edge + kref)

    def apply(self, pend):
        """A wake's apply of the pending offset ``pend``: its rounding and then the rest of the
        centre's rounding into S at once. Returns the taps F gave, which count into R."""
        taps = (pend + 128) >> 8
        whole = ((pend + self.frac + 128) >> 8) - taps
        self.strobe = min(255, max(0, self.strobe + taps))
        moved = min(255, max(0, self.strobe + whole))
        self.frac -= 256 * (moved - self.strobe)
        taken = moved - self.strobe
        self.strobe = moved
        return taken

    def shift(self, move):
        """A verify move: into F at full precision, then the whole taps of F into S at once."""
        self.frac += move
        return self.apply(0)


# VERIFY
class Expect:
    """What the specification gives for one verify: reads, moves and the outcome."""

    def __init__(self):
        self.codes = []  # (strobe, deskew bus) of every read
        self.moves = []  # d of every round that sent one, in 1/256 tap
        self.taps = 0  # whole taps the moves took into S, counted into R
        self.rounds = 0
        self.settled = False
        self.eye = None  # measured eye of the last round, 1/256 tap
        self.centre_pass = None
        self.passed = False
        self.complete = True  # every read the rules ask for was seen
        self.final = None


def expected_verify(log, reads, estimate, deskew):
    """Run the verify rules over ``reads`` (pattern bursts in order) from ``estimate``, which the
    moves update in place."""
    out = Expect()
    index = 0
    probe, use = ladder(deskew)
    for _ in range(ROUNDS):
        out.rounds += 1
        errors = {}
        saturated = {}
        for late_side in (False, True):
            code = estimate.probe_code(late_side)
            out.codes.append((code, pack_deskew(probe)))
            if index >= len(reads):
                out.complete = False
                return out
            counts = match_counts(log.data(reads[index]))
            index += 1
            x, saturated[late_side] = reading(late_side, code, counts, use)
            kref = estimate.kref_l if late_side else estimate.kref_e
            edge = estimate.late if late_side else estimate.early
            errors[late_side] = 32 * x - kref - edge
        d = (errors[False] + errors[True] + 1) >> 1
        out.eye = estimate.width + errors[True] - errors[False]
        if d:
            out.moves.append(d)
            out.taps += estimate.shift(d)
        if not saturated[False] and not saturated[True] and abs(d) < 256:
            out.settled = True
            break
    out.final = estimate.codes()
    if not out.settled or out.eye < 256 * EYE_MIN:
        return out
    out.codes.append((estimate.strobe, pack_deskew(deskew)))
    if index >= len(reads):
        out.complete = False
        return out
    counts = match_counts(log.data(reads[index]))
    out.centre_pass = all(n == PROBE_BYTES for n in counts)
    out.passed = out.centre_pass
    return out
