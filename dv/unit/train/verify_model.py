"""Reference of the short verify, fed with the words the PHY model returned for each read."""

import math
from fractions import Fraction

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
    """TRK_CODES value of an edge estimate: nearest code, a half up, held to 0 to 255."""
    return min(255, max(0, math.floor(edge + Fraction(1, 2))))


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


# REFERENCES
def first_readings(log, bursts, strobe, deskew, early, late):
    """References of both sides from the first tracker probe of each, in taps.

    ``bursts`` are the pattern reads after the load in order, ``early`` and ``late`` the edge
    estimates at those probes. A probe is told from other reads by its ladder deskew codes.
    """
    probe, use = ladder(deskew)
    kref = {}
    for burst in bursts:
        code, bus = burst["codes"]
        if bus != pack_deskew(probe) or burst["data_periods"] != PROBE_BYTES // 2:
            continue
        late_side = code > strobe
        if late_side in kref:
            continue
        x, _ = reading(late_side, code, match_counts(log.data(burst)), use)
        kref[late_side] = Fraction(x, 8) - Fraction(late if late_side else early)
        if len(kref) == 2:
            break
    return kref.get(False), kref.get(True)


# VERIFY
class Expect:
    """What the specification gives for one verify: reads, moves and the outcome."""

    def __init__(self):
        self.codes = []  # (strobe, deskew bus) of every read
        self.moves = []  # round(d) of every round that moved
        self.rounds = 0
        self.settled = False
        self.eye = None
        self.centre_pass = None
        self.passed = False
        self.complete = True  # every read the rules ask for was seen


def expected_verify(log, reads, strobe, deskew, early, late, kref_e=None, kref_l=None):
    """Run the verify rules over ``reads`` (pattern bursts in order) from the tracker state.

    ``log`` is the word log of the PHY, ``early`` and ``late`` are the edge estimates E and L in
    taps, ``kref_e`` and ``kref_l`` the references when taken.
    """
    out = Expect()
    index = 0
    s, e_est, l_est = strobe, Fraction(early), Fraction(late)
    for _ in range(ROUNDS):
        out.rounds += 1
        errors = {}
        saturated = {}
        for late_side in (False, True):
            edge = l_est if late_side else e_est
            kref = kref_l if late_side else kref_e
            if kref is None:
                # Without its reference a side probes two taps outside its edge code
                code = min(255, max(0, code_of(edge) + (2 if late_side else -2)))
            else:
                code = code_of(edge + kref)
            probe, use = ladder(deskew)
            out.codes.append((code, pack_deskew(probe)))
            if index >= len(reads):
                out.complete = False
                return out
            counts = match_counts(log.data(reads[index]))
            index += 1
            x, saturated[late_side] = reading(late_side, code, counts, use)
            if kref is None and not saturated[late_side]:
                errors[late_side] = Fraction(0)
            else:
                errors[late_side] = Fraction(x, 8) - (kref or 0) - edge
        d = (errors[False] + errors[True]) / 2
        move = math.floor(d + Fraction(1, 2))
        if move:
            out.moves.append(move)
            moved = min(255, max(0, s + move))
            e_est += moved - s
            l_est += moved - s
            s = moved
        out.eye = (l_est - e_est) + errors[True] - errors[False]
        if not saturated[False] and not saturated[True] and abs(d) < 1:
            out.settled = True
            break
    out.final = dict(strobe=s, early=code_of(e_est), late=code_of(l_est))
    if not out.settled or out.eye < EYE_MIN:
        return out
    out.codes.append((s, pack_deskew(deskew)))
    if index >= len(reads):
        out.complete = False
        return out
    counts = match_counts(log.data(reads[index]))
    out.centre_pass = all(n == PROBE_BYTES for n in counts)
    out.passed = out.centre_pass
    return out
