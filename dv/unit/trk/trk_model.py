CODE_MAX = 255
DRIFT_MIN = -256
DRIFT_MAX = 255
DQ_BITS = 8
DESKEW_BITS = 5
DESKEW_MAX = 31
RUNG_HALF = 4
PROBE_BYTES = 8

EDGE_FRAC = 8  # Pend, K, e, W, E and L
ONE_TAP = 1 << EDGE_FRAC  # also one tap of a Q7.8 prediction
HALF_TAP = ONE_TAP >> 1
LEAD = 3 * ONE_TAP // 16  # of S over C while the rate window is open
LOOP_FRAC = 20  # F and V
LOOP_ONE = 1 << LOOP_FRAC
LOOP_TO_EDGE = LOOP_FRAC - EDGE_FRAC
LOOP_MIN = -(1 << 29)  # F is 30 bits
LOOP_MAX = (1 << 29) - 1
RATE_MAX = 1024
RATE_SHIFT_MIN = 12
WIDTH_MAX = (1 << 16) - 1
ERROR_MAX = 512 * ONE_TAP - 1
SUM_MIN = -(1 << 31)
SUM_MAX = (1 << 31) - 1
OFFSET_MIN = -(1 << 15)
OFFSET_MAX = (1 << 15) - 1
FRAC_MIN = -256
FRAC_MAX = 255
THRESH_FRAC = 4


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
    return clamp((fixed + HALF_TAP) >> EDGE_FRAC)


def whole_taps(fixed):
    """floor(x + 1/2) of a value with EDGE_FRAC fraction bits."""
    return (fixed + HALF_TAP) >> EDGE_FRAC


class LoopSettings:
    """Per-CS settings. The defaults are the reset values, except ACQ POS_SHIFT, which the older cases run at 1."""

    def __init__(self, pos_shift=1, rate_shift=15, width_shift=4, acq_shift=1, min_eye=8, acq_len=14,
                 acq_pos_shift=1, acq_thresh=12, acq_run=2, acq_settle=2, acq_starve=256, sleep_cap=3):
        self.pos_shift = pos_shift
        self.rate_shift = rate_shift
        self.width_shift = width_shift
        self.acq_shift = acq_shift
        self.min_eye = min_eye
        self.acq_len = acq_len
        self.acq_pos_shift = acq_pos_shift
        self.acq_thresh = acq_thresh
        self.acq_run = acq_run
        self.acq_settle = acq_settle
        self.acq_starve = acq_starve
        self.sleep_cap = sleep_cap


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
        self.latest = [None, None]  # error of the latest loop reading of each side since a load or write
        self.align = 0
        self.drift = 0  # R
        self.ref = None  # REF, None while no reference prediction is held
        self.awaiting = False
        self.apply_wanted = False
        self.side = 0  # next probe: 0 early, 1 late
        self.probes = 0
        self.fails = 0
        self.starved = 0
        self.err_state = False
        self.errors = 0
        self.run = 0
        self.run_sign = 0
        self.run_values = []  # (side, e, m) of every reading worked in outside an acquisition
        self.reversals = 0
        self.blocked = False
        self.sleep_sum = 0  # what V added to F since the block began
        self.acquiring = False
        self.acq_count = 0
        self.window_open = False
        self.window_cycles = 0
        self.window_sum = 0  # A
        self.lead = 0  # what S follows beyond C, in 1/256 tap
        self.acquisitions = 0
        self.rate_updates = []  # (V before, A, V after) of every window end
        self.readings = []  # (side, X, saturated, e or None) of every reading used
        self.loop_moves = 0
        self.offset_moves = 0
        self.transfers = 0


class ChannelModel:
    def __init__(self, cs_count=2, settings=None):
        self.cs = [CsModel() for _ in range(cs_count)]
        self.settings = settings or [LoopSettings() for _ in range(cs_count)]
        self.pd_en = False
        self.pred = None  # (value, code) of the latest sensor prediction

    # ESTIMATES
    def pending(self, index):
        """Pend at full precision, 8 fraction bits."""
        cs = self.cs[index]
        if not (self.pd_en and self.pred and cs.ref is not None and cs.valid) or cs.awaiting:
            return 0
        return self.pred[0] - cs.ref

    def loop_cut(self, index):
        return self.cs[index].offset >> LOOP_TO_EDGE

    def estimate(self, index):
        """C - S = Pend + F, F cut to 8 fraction bits."""
        return self.pending(index) + self.loop_cut(index)

    def offset_out(self, index):
        return clamp(self.estimate(index), OFFSET_MIN, OFFSET_MAX)

    def frac_out(self, index):
        return clamp(self.estimate(index), FRAC_MIN, FRAC_MAX)

    def centre_fx(self, index):
        return (self.cs[index].strobe << EDGE_FRAC) + self.estimate(index)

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
        for index, cs in enumerate(self.cs):
            if cs.valid and cs.tracked:
                if not cs.blocked:
                    cs.offset = clamp(cs.offset + cs.rate, LOOP_MIN, LOOP_MAX)
                elif abs(cs.sleep_sum) < self.settings[index].sleep_cap << LOOP_FRAC:
                    cs.offset = clamp(cs.offset + cs.rate, LOOP_MIN, LOOP_MAX)
                    cs.sleep_sum += cs.rate
                if cs.acquiring and cs.window_open:
                    cs.window_cycles += 1
                    if cs.window_cycles >= 1 << self.settings[index].acq_len:
                        self.window_end(index)

    def window_end(self, index):
        cs = self.cs[index]
        before = cs.rate
        cs.rate = clamp(cs.rate + (cs.window_sum >> self.settings[index].acq_len), -RATE_MAX, RATE_MAX)
        cs.rate_updates.append((before, cs.window_sum, cs.rate))
        cs.acquiring = False
        cs.window_open = False
        cs.lead = 0
        cs.run = 0

    def block(self, mask):
        """The power manager's hold of each CS. The sum of what V adds to F restarts at every rise."""
        for index, cs in enumerate(self.cs):
            held = bool(mask >> index & 1)
            if held and not cs.blocked:
                cs.sleep_sum = 0
            cs.blocked = held

    # ACQUISITION
    def acquire(self, index):
        cs = self.cs[index]
        cs.acquiring = True
        cs.acquisitions += 1
        cs.acq_count = 0
        cs.window_sum = 0
        cs.window_cycles = 0
        cs.lead = 0
        cs.window_open = self.settings[index].acq_settle == 0
        cs.run = 0

    # PREDICTED OFFSET
    def settle(self, index):
        """The prediction's code becomes the alignment code once floor(Pend + 1/2) is 0."""
        cs = self.cs[index]
        if (self.pd_en and self.pred and cs.ref is not None and cs.valid and not cs.awaiting
                and whole_taps(self.pending(index)) == 0):
            cs.align = self.pred[1]

    def count_drift(self, cs, taps):
        cs.drift = clamp(cs.drift + taps, DRIFT_MIN, DRIFT_MAX)

    # UPDATES
    def update(self, index):
        """At most one tap: S follows the rounding of C, a predicted tap first, else a loop tap, else a
        tap passes from Pend to F when the two point apart."""
        cs = self.cs[index]
        pend = self.pending(index)
        loop = self.loop_cut(index)
        total = pend + loop + cs.lead
        if total >= HALF_TAP and cs.strobe < CODE_MAX:
            cs.strobe += 1
            self.take(cs, index, pend >= HALF_TAP, 1)
        elif total < -HALF_TAP and cs.strobe > 0:
            cs.strobe -= 1
            self.take(cs, index, pend < -HALF_TAP, -1)
        elif pend >= HALF_TAP and loop < -HALF_TAP:
            cs.ref += ONE_TAP
            cs.offset += LOOP_ONE
            self.count_drift(cs, -1)
            cs.transfers += 1
        elif pend < -HALF_TAP and loop >= HALF_TAP:
            cs.ref -= ONE_TAP
            cs.offset -= LOOP_ONE
            self.count_drift(cs, 1)
            cs.transfers += 1
        self.settle(index)

    def take(self, cs, index, predicted, step):
        if predicted:
            cs.ref += step * ONE_TAP
            cs.offset_moves += 1
        else:
            cs.offset -= step * LOOP_ONE
            self.count_drift(cs, step)
            cs.loop_moves += 1

    def boundary(self):
        for index in range(len(self.cs)):
            self.update(index)

    def apply(self, index):
        """Wake or verify move: the rounding of C into S in one step."""
        cs = self.cs[index]
        if cs.awaiting:
            cs.apply_wanted = True
            return
        cs.apply_wanted = False
        pend = self.pending(index)
        predicted = whole_taps(pend)
        looped = whole_taps(pend + self.loop_cut(index)) - predicted if cs.valid and cs.tracked else 0
        if cs.ref is not None:
            cs.ref += predicted * ONE_TAP
        cs.strobe = clamp(cs.strobe + predicted)
        taken = clamp(cs.strobe + looped) - cs.strobe
        cs.strobe += taken
        cs.offset -= taken * LOOP_ONE
        self.count_drift(cs, taken)
        self.settle(index)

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

    def load(self, index, strobe, deskew, frac, width, align, kref=None, drift_add=0):
        """Training result or set load. ``kref`` is the pair of measured references, or None."""
        cs = self.cs[index]
        self.count_drift(cs, drift_add)
        cs.strobe, cs.deskew, cs.align = strobe, deskew, align
        cs.valid = cs.tracked = True
        cs.offset = frac << LOOP_TO_EDGE
        cs.width = width
        if kref is None:
            cs.kref_ok = [False, False]
        else:
            cs.kref = list(kref)
            cs.kref_ok = [True, True]
        cs.latest = [None, None]
        cs.ref = None
        cs.awaiting = self.pd_en
        cs.err_state = False
        self.acquire(index)

    def shift(self, index, move):
        """Verify move: F takes the move, then the estimate is applied at once."""
        cs = self.cs[index]
        cs.offset = clamp(cs.offset + (move << LOOP_TO_EDGE), LOOP_MIN, LOOP_MAX)
        self.apply(index)

    def firmware(self, index, strobe, deskew, valid, last_code):
        """Codes as written; the latest prediction becomes the reference, or the last code's is asked for."""
        cs = self.cs[index]
        cs.strobe, cs.deskew, cs.valid = strobe, deskew, valid
        cs.tracked = False
        cs.offset = 0
        cs.rate = 0
        cs.kref_ok = [False, False]
        cs.latest = [None, None]
        self.acquire(index)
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

    # PROBES
    def period(self, index, period):
        return max(1, period >> self.settings[index].acq_shift) if self.cs[index].acquiring else period

    def probed(self, index):
        """A CS is probed only once both references are taken."""
        return all(self.cs[index].kref_ok)

    def probe_code(self, index, side, edge=None):
        """Q of a side: the edge estimate plus the side's reference, or None while the reference is not
        taken. ``edge`` is the estimate to use, by default the present one."""
        cs = self.cs[index]
        if edge is None:
            edge = self.late_fx(index) if side else self.early_fx(index)
        if cs.kref_ok[side]:
            return to_code(edge + cs.kref[side])
        return None

    def take_probe(self, index):
        """Side, code, deskew bus and rungs of the probe picked now; nothing changes until it is issued."""
        cs = self.cs[index]
        bus, use = ladder(cs.deskew)
        return cs.side, self.probe_code(index, cs.side), bus, use

    def issue(self, index, starved):
        """The arbiter took the probe. Returns whether the CS acquires."""
        cs = self.cs[index]
        cs.side ^= 1
        cs.probes += 1
        cs.starved += int(starved)
        return cs.acquiring

    def result(self, index, side, code, use, passes, bad=False, stale=False, edge=None, moves=True, acquiring=None):
        """A probe result: the reading updates the probed CS, then every CS takes an update. ``edge`` is
        the edge estimate the reading is compared with and ``acquiring`` the state it is worked in by, both
        as they stood at the result and by default the present ones. With ``moves`` false the update is
        left to a separate call of boundary()."""
        cs = self.cs[index]
        if bad and not stale:
            cs.fails += 1
        elif not stale:
            value, saturated = reading(side, code, passes, use)
            cs.fails += int(saturated)
            if edge is None:
                edge = self.late_fx(index) if side else self.early_fx(index)
            seen = value << (EDGE_FRAC - 3)
            assert cs.kref_ok[side], f"CS{index}: reading of side {side}, whose reference is not taken"
            error = clamp(seen - cs.kref[side] - edge, -ERROR_MAX - 1, ERROR_MAX)
            cs.readings.append((side, value, saturated, error))
            self.loop(index, side, error, cs.acquiring if acquiring is None else acquiring)
        if moves:
            self.boundary()

    def loop(self, index, side, error, acquiring):
        cs = self.cs[index]
        settings = self.settings[index]
        fine = error << LOOP_TO_EDGE
        if acquiring:
            step = fine >> settings.acq_pos_shift
            cs.offset = clamp(cs.offset + step, LOOP_MIN, LOOP_MAX)
            if cs.window_open:
                cs.window_sum = clamp(cs.window_sum + step, SUM_MIN, SUM_MAX)
                # the lead keeps its sign while |A| is under a tap
                if cs.window_sum >= LOOP_ONE or cs.window_sum < -LOOP_ONE:
                    cs.lead = LEAD if cs.window_sum > 0 else -LEAD
            cs.acq_count += 1
            if cs.acquiring and not cs.window_open and cs.acq_count == settings.acq_settle:
                cs.window_open = True
        else:
            cs.offset = clamp(cs.offset + (fine >> settings.pos_shift), LOOP_MIN, LOOP_MAX)
            rate_shift = max(settings.rate_shift, RATE_SHIFT_MIN)
            cs.rate = clamp(cs.rate + (fine >> rate_shift), -RATE_MAX, RATE_MAX)
        width_step = error >> settings.width_shift
        cs.width = clamp(cs.width + (width_step if side else -width_step), 0, WIDTH_MAX)
        small = cs.width >> EDGE_FRAC < settings.min_eye
        if small and not cs.err_state:
            cs.errors += 1
        cs.err_state = small
        other = cs.latest[side ^ 1]
        cs.latest[side] = error
        if not acquiring:
            mean = error if other is None else (error + other) >> 1
            cs.run_values.append((side, error, mean))
            self.persistence(index, mean)

    def persistence(self, index, mean):
        """Run values over THRESH of one sign in a row start an acquisition once they number RUN. One that
        points against V clears V as it starts."""
        cs = self.cs[index]
        settings = self.settings[index]
        if abs(mean) <= settings.acq_thresh << (EDGE_FRAC - THRESH_FRAC):
            cs.run = 0
            return
        sign = 1 if mean > 0 else -1
        cs.run = cs.run + 1 if cs.run and sign == cs.run_sign else 1
        cs.run_sign = sign
        if settings.acq_run and cs.run >= settings.acq_run:
            if cs.rate and (cs.rate > 0) != (sign > 0):
                cs.rate = 0
                cs.reversals += 1
            self.acquire(index)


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
