CODE_MAX = 255
DRIFT_MIN = -256
DRIFT_MAX = 255
DQ_BITS = 8
DESKEW_BITS = 5
DESKEW_MAX = 31
RUNG_HALF = 4
PROBE_BYTES = 8
PROBE_OUTSIDE = 2  # taps outside the edge code of the first probe of a side

EDGE_FRAC = 8  # K, e, W, E and L
ONE_TAP = 1 << EDGE_FRAC  # also one tap of a Q7.8 prediction
LOOP_FRAC = 20  # F and V
LOOP_ONE = 1 << LOOP_FRAC
LOOP_HALF = LOOP_ONE >> 1
LOOP_TO_EDGE = LOOP_FRAC - EDGE_FRAC
RATE_MAX = 1024
RATE_SHIFT_MIN = 12
WIDTH_MAX = (1 << 16) - 1


def clamp(value, low=0, high=CODE_MAX):
    return max(low, min(high, value))


def deskew_codes(bus):
    return [bus >> (DESKEW_BITS * dq) & DESKEW_MAX for dq in range(DQ_BITS)]


def deskew_bus(codes):
    return sum((code & DESKEW_MAX) << (DESKEW_BITS * dq) for dq, code in enumerate(codes))


def ladder(bus):
    """Probe deskew bus and rungs in use: DQ i reads at D_i + 4 - i, or at D_i when that leaves 0 to 31."""
    codes = deskew_codes(bus)
    probe, use = [], []
    for dq, code in enumerate(codes):
        rung = code + RUNG_HALF - dq
        inside = 0 <= rung <= DESKEW_MAX
        probe.append(rung if inside else code)
        use.append(inside)
    return deskew_bus(probe), use


def reading(late, code, passes, use):
    """Probe reading X in eighths of a tap, and whether it is saturated."""
    total = sum(count for count, used in zip(passes, use) if used)
    out_low = sum(1 for dq, used in enumerate(use) if not used and dq < RUNG_HALF)
    out_high = sum(1 for dq, used in enumerate(use) if not used and dq >= RUNG_HALF)
    if late:
        value = 8 * code - 36 + total + 8 * out_low
    else:
        value = 8 * code + 28 - total - 8 * out_high
    counts = [count for count, used in zip(passes, use) if used]
    saturated = all(count == PROBE_BYTES for count in counts) or all(count == 0 for count in counts)
    return value, saturated


def to_code(fixed):
    """An edge with EDGE_FRAC fraction bits as TRK_CODES shows it: nearest code, a half up, held to 0 to 255."""
    return clamp((fixed + ONE_TAP // 2) >> EDGE_FRAC)


class LoopSettings:
    def __init__(self, pos_shift=1, rate_shift=15, width_shift=4, acq_probes=8, acq_shift=2, min_eye=8):
        self.pos_shift = pos_shift
        self.rate_shift = rate_shift
        self.width_shift = width_shift
        self.acq_probes = acq_probes
        self.acq_shift = acq_shift
        self.min_eye = min_eye


class CsModel:
    def __init__(self):
        self.valid = False
        self.tracked = False
        self.strobe = 0
        self.deskew = deskew_bus([16] * DQ_BITS)
        self.offset = 0  # F
        self.rate = 0  # V
        self.width = 0  # W
        self.kref = [0, 0]
        self.kref_ok = [False, False]
        self.align = 0
        self.drift = 0
        self.ref = None
        self.awaiting = False
        self.apply_wanted = False
        self.side = 0  # next probe: 0 early, 1 late
        self.acquire = 0  # acquisition probes still to come
        self.probes = 0
        self.fails = 0
        self.starved = 0
        self.err_state = False
        self.errors = 0
        self.readings = []  # (side, X, saturated, e or None) of every reading used
        self.loop_moves = 0
        self.offset_moves = 0


class ChannelModel:
    def __init__(self, cs_count=2, settings=None):
        self.cs = [CsModel() for _ in range(cs_count)]
        self.settings = settings or [LoopSettings() for _ in range(cs_count)]
        self.pd_en = False
        self.pred = None  # (value, code) of the latest sensor prediction

    # ESTIMATES
    def pending(self, index):
        cs = self.cs[index]
        if not (self.pd_en and self.pred and cs.ref is not None and cs.valid):
            return 0
        return (self.pred[0] - cs.ref + ONE_TAP // 2) >> EDGE_FRAC

    def centre_fx(self, index):
        cs = self.cs[index]
        return ((cs.strobe + self.pending(index)) << EDGE_FRAC) + (cs.offset >> LOOP_TO_EDGE)

    def early_fx(self, index):
        return self.centre_fx(index) - (self.cs[index].width >> 1)

    def late_fx(self, index):
        return self.centre_fx(index) + (self.cs[index].width >> 1)

    def early(self, index):
        return to_code(self.early_fx(index))

    def late(self, index):
        return to_code(self.late_fx(index))

    # EVERY CYCLE
    def tick(self):
        for cs in self.cs:
            if cs.valid and cs.tracked:
                cs.offset += cs.rate

    # PREDICTED OFFSET
    def settle(self, index):
        """An offset fully applied makes the prediction's code the alignment code."""
        cs = self.cs[index]
        if self.pd_en and self.pred and cs.ref is not None and cs.valid and self.pending(index) == 0:
            cs.align = self.pred[1]

    def offset_tap(self, index, taps):
        cs = self.cs[index]
        cs.strobe = clamp(cs.strobe + taps)
        cs.ref += taps * ONE_TAP

    # UPDATES
    def update(self, index):
        """One strobe move at most: a pending predicted tap first, else a loop move when |F| reaches half a tap."""
        cs = self.cs[index]
        pend = self.pending(index)
        if pend:
            self.offset_tap(index, 1 if pend > 0 else -1)
            cs.offset_moves += 1
        elif cs.valid and cs.tracked:
            step = 0
            if cs.offset >= LOOP_HALF and cs.strobe < CODE_MAX:
                step = 1
            elif cs.offset < -LOOP_HALF and cs.strobe > 0:
                step = -1
            if step:
                cs.strobe += step
                cs.offset -= step * LOOP_ONE
                cs.drift = clamp(cs.drift + step, DRIFT_MIN, DRIFT_MAX)
                cs.loop_moves += 1
        self.settle(index)

    def boundary(self):
        for index in range(len(self.cs)):
            self.update(index)

    # EVENTS
    def enable(self, on):
        self.pd_en = on
        if not on:
            self.pred = None
            for cs in self.cs:
                cs.ref = None
                cs.awaiting = False
                cs.apply_wanted = False

    def reload(self):
        for cs in self.cs:
            if cs.valid:
                cs.ref = None
                cs.awaiting = True

    def load(self, index, strobe, deskew, early, late, align, drift_add=0, shift=False):
        cs = self.cs[index]
        cs.drift = clamp(cs.drift + drift_add, DRIFT_MIN, DRIFT_MAX)
        if shift:
            cs.strobe = strobe
            return
        cs.strobe, cs.deskew, cs.align = strobe, deskew, align
        cs.valid = cs.tracked = True
        cs.offset = 0
        cs.width = clamp((late - early) << EDGE_FRAC, 0, WIDTH_MAX)
        cs.kref_ok = [False, False]
        cs.acquire = self.settings[index].acq_probes
        cs.ref = None
        cs.awaiting = self.pd_en
        cs.err_state = False

    def firmware(self, index, strobe, deskew, valid, last_code):
        """Codes as written; the latest prediction becomes the reference, or the last code's is asked for."""
        cs = self.cs[index]
        cs.strobe, cs.deskew, cs.valid = strobe, deskew, valid
        cs.tracked = False
        cs.offset = 0
        cs.rate = 0
        cs.kref_ok = [False, False]
        cs.acquire = 0
        if self.pd_en and self.pred:
            cs.ref, cs.align = self.pred
            cs.awaiting = False
            if cs.apply_wanted:
                self.apply(index)
        else:
            cs.align = last_code
            cs.ref = None
            cs.awaiting = self.pd_en

    def answer(self, index, code, value, apply_now=True):
        """The reference prediction; an apply that waited for it follows, at once or by a later apply()."""
        cs = self.cs[index]
        if cs.awaiting and code == cs.align:
            cs.awaiting = False
            cs.ref = value
            if cs.apply_wanted and apply_now:
                self.apply(index)
            self.settle(index)

    def prediction(self, code, value):
        self.pred = (value, code)
        for index in range(len(self.cs)):
            self.settle(index)

    def apply(self, index):
        """Wake: the whole pending offset and the whole taps of F at once."""
        cs = self.cs[index]
        if cs.awaiting:
            cs.apply_wanted = True
            return
        cs.apply_wanted = False
        pend = self.pending(index)
        if pend:
            self.offset_tap(index, pend)
        if cs.valid and cs.tracked:
            taps = (cs.offset + LOOP_HALF) >> LOOP_FRAC
            moved = clamp(cs.strobe + taps) - cs.strobe
            cs.strobe += moved
            cs.offset -= moved * LOOP_ONE
            cs.drift = clamp(cs.drift + moved, DRIFT_MIN, DRIFT_MAX)
        self.settle(index)

    # PROBES
    def probe_code(self, index, side, edge=None):
        """Q of a side: the edge estimate plus the side's reference once that is taken, else the edge code
        moved two taps outwards. ``edge`` is the estimate to use, by default the present one."""
        cs = self.cs[index]
        if edge is None:
            edge = self.late_fx(index) if side else self.early_fx(index)
        if cs.kref_ok[side]:
            return to_code(edge + cs.kref[side])
        return clamp(to_code(edge) + (PROBE_OUTSIDE if side else -PROBE_OUTSIDE))

    def take(self, index):
        """Side, code, deskew bus and rungs of the probe picked now; nothing changes until it is issued."""
        cs = self.cs[index]
        bus, use = ladder(cs.deskew)
        return cs.side, self.probe_code(index, cs.side), bus, use

    def issue(self, index, starved):
        """The arbiter took the probe. Returns whether it is an acquisition probe."""
        cs = self.cs[index]
        cs.side ^= 1
        cs.probes += 1
        cs.starved += int(starved)
        acquiring = cs.acquire > 0
        cs.acquire = max(0, cs.acquire - 1)
        return acquiring

    def result(self, index, side, code, use, passes, bad=False, stale=False, acquiring=False, edge=None, moves=True):
        """A probe result: the reading updates the loop of the probed CS, then every CS takes an update.
        ``edge`` is the edge estimate the reading is compared with, by default the present one, and with
        ``moves`` false the update is left to a separate call of boundary()."""
        cs = self.cs[index]
        settings = self.settings[index]
        if bad and not stale:
            cs.fails += 1
        elif not stale:
            value, saturated = reading(side, code, passes, use)
            cs.fails += int(saturated)
            if edge is None:
                edge = self.late_fx(index) if side else self.early_fx(index)
            seen = value << (EDGE_FRAC - 3)
            if not cs.kref_ok[side]:
                cs.kref[side] = seen - edge
                cs.kref_ok[side] = True
                cs.readings.append((side, value, saturated, None))
            else:
                error = seen - cs.kref[side] - edge
                cs.readings.append((side, value, saturated, error))
                cs.offset += (error << LOOP_TO_EDGE) >> settings.pos_shift
                rate_shift = max(settings.rate_shift, RATE_SHIFT_MIN) + (settings.acq_shift if acquiring else 0)
                cs.rate = clamp(cs.rate + ((error << LOOP_TO_EDGE) >> rate_shift), -RATE_MAX, RATE_MAX)
                step = error >> settings.width_shift
                cs.width = clamp(cs.width + (step if side else -step), 0, WIDTH_MAX)
                small = cs.width >> EDGE_FRAC < settings.min_eye
                if small and not cs.err_state:
                    cs.errors += 1
                cs.err_state = small
        if moves:
            self.boundary()


def starved_takes(first, period, starve, count, latency):
    """Take cycles of a CS whose probes all starve: each waits STARVE cycles (plus the latency of the due
    and starved flags) after its due point, and the next due point is the first grid point at or after
    the take, so a late probe never shifts the grid."""
    grid = first - starve - latency
    takes = [first]
    for _ in range(count - 1):
        due = grid + -(-(takes[-1] - grid) // period) * period
        takes.append(due + starve + latency)
    return takes
