"""One chip select's estimate, loop and acquisition as the Drift tracker section of the interface
specification states them, in integers: S in codes, Pend, F, K and W in 1/256 tap, V in 2^-20 tap per cycle."""

ONE_TAP = 256
HALF = 128
LEAD = 48  # three sixteenths of a tap
LOOP_UNITS = 1 << 12  # F's units of 2^-20 tap per 1/256 tap
RATE_MAX = 1024
EDGE_MAX = (1 << 17) - 1


def held(value, low, high):
    return max(low, min(high, value))


class Settings:
    def __init__(self, pos_shift=1, rate_shift=16, width_shift=4, acq_len=14, acq_pos_shift=1, acq_thresh=12,
                 acq_run=2, acq_settle=2):
        self.pos_shift = pos_shift
        self.rate_shift = rate_shift
        self.width_shift = width_shift
        self.acq_len = acq_len
        self.acq_pos_shift = acq_pos_shift
        self.acq_thresh = acq_thresh
        self.acq_run = acq_run
        self.acq_settle = acq_settle


class CsModel:
    def __init__(self, settings):
        self.cfg = settings
        self.strobe = 0
        self.offset = 0  # F, 2^-20 tap
        self.rate = 0
        self.width = 0
        self.kref = [0, 0]
        self.kref_ok = [False, False]
        self.latest = [None, None]  # error of the latest loop reading of each side since a load or write
        self.tracked = False
        self.ref = 0  # REF, 1/256 tap
        self.pred = 0
        self.pend_on = False
        self.drift = 0
        self.acquiring = False
        self.window = False
        self.settled = 0
        self.acc = 0
        self.lead = 0  # what S follows beyond C while the window is open, 1/256 tap
        self.run = 0
        self.run_up = False
        self.run_values = []  # (late, e, m) of every reading outside an acquisition
        self.moves = dict(pend=0, loop=0, passed=0)

    # ESTIMATE
    def pend(self):
        return self.pred - self.ref if self.pend_on else 0

    def cut(self):
        return self.offset >> 12

    def mix(self):
        return self.pend() + self.cut()

    def edge(self, late):
        centre = self.strobe * ONE_TAP + self.pend() + self.cut()
        half = self.width >> 1
        return centre + half if late else centre - half

    # LOADS
    def set_load(self, strobe, frac, width, kref_e, kref_l, kref_ok):
        self.strobe = strobe
        self.offset = frac * LOOP_UNITS
        self.width = width
        self.kref = [kref_e, kref_l] if kref_ok else [0, 0]
        self.kref_ok = [bool(kref_ok)] * 2
        self.latest = [None, None]
        self.tracked = True
        self.start()

    def fw_write(self, strobe):
        """A firmware write of the live codes, with the predictor off."""
        self.strobe = strobe
        self.offset = 0
        self.rate = 0
        self.kref = [0, 0]
        self.kref_ok = [False, False]
        self.latest = [None, None]
        self.tracked = False
        self.start()

    def start(self):
        self.acquiring = True
        self.window = self.cfg.acq_settle == 0
        self.settled = 0
        self.acc = 0
        self.lead = 0
        self.run = 0

    def advance(self, cycles):
        """V carried into F over ``cycles`` awake cycles."""
        if self.tracked:
            self.offset += self.rate * cycles

    def window_end(self):
        self.rate = held(self.rate + (self.acc >> self.cfg.acq_len), -RATE_MAX, RATE_MAX)
        self.window = False
        self.acquiring = False
        self.lead = 0

    # READING
    def reading(self, late, x):
        """x in eighths of a tap. Returns the error."""
        side = 1 if late else 0
        assert self.kref_ok[side], "a reading of a side without a reference, which is never probed"
        error = held(x * 32 - self.kref[side] - self.edge(late), -EDGE_MAX - 1, EDGE_MAX)
        acquiring = self.acquiring
        step = (error * LOOP_UNITS) >> (self.cfg.acq_pos_shift if acquiring else self.cfg.pos_shift)
        self.offset += step
        width_step = error >> self.cfg.width_shift
        self.width = held(self.width + width_step if late else self.width - width_step, 0, 255 * ONE_TAP + 255)
        if acquiring:
            if self.window:
                self.acc += step
                # the lead keeps its sign while |A| is under a tap
                if self.acc >= 1 << 20 or self.acc < -(1 << 20):
                    self.lead = LEAD if self.acc > 0 else -LEAD
            else:
                self.settled += 1
                if self.settled >= self.cfg.acq_settle:
                    self.window = True
        other = self.latest[1 - side]
        self.latest[side] = error
        if not acquiring:
            rate_shift = max(self.cfg.rate_shift, 12) - 12
            self.rate = held(self.rate + (error >> min(rate_shift, 17)), -RATE_MAX, RATE_MAX)
            mean = error if other is None else (error + other) >> 1
            self.run_values.append((late, error, mean))
            thresh = self.cfg.acq_thresh * 16
            over = mean > thresh or mean < -thresh
            if not over:
                self.run = 0
            elif self.run and self.run_up == (mean > thresh):
                self.run += 1
            else:
                self.run = 1
            self.run_up = mean > thresh
            if self.cfg.acq_run and self.run >= self.cfg.acq_run:
                # a run against the sign of V clears it, so the window learns the new rate from 0
                if self.rate and (self.rate > 0) != (mean > 0):
                    self.rate = 0
                self.start()
        return error

    # MOVES
    def update(self):
        pend, mix = self.pend(), self.mix()
        f_half_up = self.offset >= (1 << 19)
        f_half_down = self.offset < -(1 << 19)
        if mix + self.lead >= HALF and self.strobe < 255:
            self.strobe += 1
            if pend >= HALF:
                self.ref += ONE_TAP
                self.moves["pend"] += 1
            else:
                self.offset -= 1 << 20
                self.drift += 1
                self.moves["loop"] += 1
        elif mix + self.lead < -HALF and self.strobe > 0:
            self.strobe -= 1
            if pend < -HALF:
                self.ref -= ONE_TAP
                self.moves["pend"] += 1
            else:
                self.offset += 1 << 20
                self.drift -= 1
                self.moves["loop"] += 1
        elif pend >= HALF and f_half_down:
            self.ref += ONE_TAP
            self.offset += 1 << 20
            self.drift -= 1
            self.moves["passed"] += 1
        elif pend < -HALF and f_half_up:
            self.ref -= ONE_TAP
            self.offset -= 1 << 20
            self.drift += 1
            self.moves["passed"] += 1

    def apply(self):
        whole_pend = (self.pend() + HALF) >> 8
        whole_loop = ((self.mix() + HALF) >> 8) - whole_pend
        base = held(self.strobe + whole_pend, 0, 255)
        moved = held(base + whole_loop, 0, 255) - base
        self.strobe = base + moved
        self.ref += whole_pend * ONE_TAP
        self.offset -= moved << 20
        self.drift += moved

    def verify_move(self, move):
        self.offset += move * LOOP_UNITS
        self.apply()
