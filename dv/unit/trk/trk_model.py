"""Event-level model of the drift tracker of one channel, written from the tracker rules of the specification."""

CODE_MAX = 255
DRIFT_MAX = 255
DRIFT_MIN = -256
ONE_TAP = 256
DUE_LATENCY = 2  # cycles from a due point to a starved take, beyond the starvation time
EDGE_UNITS = 8  # edge positions are kept in eighth taps
RATE_MAX = 10  # edge rate limit, in eighth taps per result of that edge


def clamp(value, low=0, high=CODE_MAX):
    return max(low, min(high, value))


class CsModel:
    def __init__(self):
        self.valid = False
        self.tracked = False
        self.strobe = 0
        self.deskew = sum(16 << (5 * dq) for dq in range(8))
        self.early = 0
        self.late = 0
        self.fraction = [EDGE_UNITS // 2, EDGE_UNITS // 2]  # early, late; the middle value sits on the code
        self.rate = [0, 0]
        self.align = 0
        self.drift = 0
        self.ref = None
        self.awaiting = False
        self.apply_wanted = False
        self.side = 0  # next probe: 0 early, 1 late
        self.probes = 0
        self.fails = 0
        self.starved = 0
        self.err_state = False
        self.errors = 0
        self.follows = 0  # result updates that moved the strobe to the midpoint
        self.result_steps = 0  # result updates that took a pending tap instead

    def restart_edges(self):
        self.fraction = [EDGE_UNITS // 2, EDGE_UNITS // 2]
        self.rate = [0, 0]

    def edge_loop(self, side, upward):
        """One result of an edge: its rate moves one unit towards the reported side, then the edge moves one
        tap that way plus the rate."""
        rate = self.rate[side] + (1 if upward else -1)
        rate = clamp(rate, -RATE_MAX, RATE_MAX)
        code = self.late if side else self.early
        position = code * EDGE_UNITS + self.fraction[side] + (EDGE_UNITS if upward else -EDGE_UNITS) + rate
        if position < 0:
            code, fraction = 0, EDGE_UNITS // 2
        elif position >= (CODE_MAX + 1) * EDGE_UNITS:
            code, fraction = CODE_MAX, EDGE_UNITS // 2
        else:
            code, fraction = divmod(position, EDGE_UNITS)
        self.rate[side] = rate
        self.fraction[side] = fraction
        if side:
            self.late = code
        else:
            self.early = code

    def follow(self):
        """Direction of the strobe move towards the edge midpoint, fractions included: 0 within half a tap."""
        total = self.early * EDGE_UNITS + self.fraction[0] + self.late * EDGE_UNITS + self.fraction[1]
        if total > (self.strobe + 1) * 2 * EDGE_UNITS:
            return 1
        if total < self.strobe * 2 * EDGE_UNITS:
            return -1
        return 0


class ChannelModel:
    def __init__(self, ch_id=0, cs_count=2):
        self.ch_id = ch_id
        self.cs = [CsModel() for _ in range(cs_count)]
        self.pd_en = False
        self.pred = None  # (value, code) of the latest sensor prediction
        self.min_eye = [8] * cs_count

    # PREDICTED OFFSET
    def pending(self, index):
        cs = self.cs[index]
        if not (self.pd_en and self.pred and cs.ref is not None and cs.valid):
            return 0
        return (self.pred[0] - cs.ref + ONE_TAP // 2) >> 8

    def settle(self, index):
        """An offset fully applied makes the prediction's code the alignment code."""
        cs = self.cs[index]
        if self.pd_en and self.pred and cs.ref is not None and cs.valid and self.pending(index) == 0:
            cs.align = self.pred[1]

    def move(self, index, taps):
        cs = self.cs[index]
        cs.strobe = clamp(cs.strobe + taps)
        cs.early = clamp(cs.early + taps)
        cs.late = clamp(cs.late + taps)
        cs.ref += taps * ONE_TAP

    def step(self, index):
        pend = self.pending(index)
        if pend:
            self.move(index, 1 if pend > 0 else -1)
        self.settle(index)
        return bool(pend)

    def step_all(self, skip=None):
        for index in range(len(self.cs)):
            if index != skip:
                self.step(index)

    # EVENTS
    def enable(self, on):
        self.pd_en = on
        if not on:
            self.pred = None
            for cs in self.cs:
                cs.ref = None
                cs.awaiting = False
                if cs.apply_wanted:
                    cs.apply_wanted = False

    def reload(self):
        for cs in self.cs:
            if cs.valid:
                cs.ref = None
                cs.awaiting = True

    def load(self, index, strobe, deskew, early, late, align, drift_add=0):
        cs = self.cs[index]
        cs.strobe, cs.deskew, cs.early, cs.late, cs.align = strobe, deskew, early, late, align
        cs.valid = cs.tracked = True
        cs.restart_edges()
        cs.drift = clamp(cs.drift + drift_add, DRIFT_MIN, DRIFT_MAX)
        cs.ref = None
        cs.awaiting = self.pd_en
        cs.err_state = False

    def firmware(self, index, strobe, deskew, valid, last_code):
        """Codes as written; the latest prediction becomes the reference, or the last code's is asked for."""
        cs = self.cs[index]
        cs.strobe, cs.deskew, cs.valid = strobe, deskew, valid
        cs.tracked = False
        cs.restart_edges()
        if self.pd_en and self.pred:
            cs.ref, cs.align = self.pred
            cs.awaiting = False
            if cs.apply_wanted:
                self.apply(index)
        else:
            cs.align = last_code
            cs.ref = None
            cs.awaiting = self.pd_en

    def answer(self, index, code, value):
        cs = self.cs[index]
        if cs.awaiting and code == cs.align:
            cs.awaiting = False
            cs.ref = value
            if cs.apply_wanted:
                self.apply(index)
            self.settle(index)

    def prediction(self, code, value):
        self.pred = (value, code)
        for index in range(len(self.cs)):
            self.settle(index)

    def apply(self, index):
        cs = self.cs[index]
        if cs.awaiting:
            cs.apply_wanted = True
            return
        cs.apply_wanted = False
        pend = self.pending(index)
        if pend:
            self.move(index, pend)
        self.settle(index)

    def boundary(self):
        self.step_all()

    def take(self, index):
        """Side and strobe of the probe taken now; nothing changes until it is issued."""
        cs = self.cs[index]
        return cs.side, cs.late if cs.side else cs.early

    def issue(self, index, starved):
        cs = self.cs[index]
        cs.side ^= 1
        cs.probes += 1
        cs.starved += int(starved)

    def result(self, index, side, fail, stale=False):
        """Edge loop, then one strobe move of the probed CS (midpoint follow, else a pending tap), and a
        predicted tap for the others. A stale result only counts, and is an update for every CS."""
        cs = self.cs[index]
        cs.fails += int(fail)
        if stale:
            self.step_all()
            return
        cs.edge_loop(side, fail if side == 0 else not fail)
        towards = cs.follow()
        if towards:
            cs.strobe += towards
            cs.drift = clamp(cs.drift + towards, DRIFT_MIN, DRIFT_MAX)
            cs.follows += 1
        elif self.step(index):
            cs.result_steps += 1
        self.settle(index)
        small = cs.late - cs.early < self.min_eye[index]
        if small and not cs.err_state:
            cs.errors += 1
        cs.err_state = small
        self.step_all(skip=index)


def starved_takes(first, period, starve, count, latency=DUE_LATENCY):
    """Take cycles of a CS whose probes all starve: each waits STARVE cycles (plus the latency of the due
    and starved flags) after its due point, and the next due point is the first grid point at or after
    the take, so a late probe never shifts the grid."""
    grid = first - starve - latency
    takes = [first]
    for _ in range(count - 1):
        due = grid + -(-(takes[-1] - grid) // period) * period
        takes.append(due + starve + latency)
    return takes
