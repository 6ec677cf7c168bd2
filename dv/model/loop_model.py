#!/usr/bin/env python3
import argparse
import heapq
import itertools
import math
import random
import sys
from dataclasses import dataclass
from multiprocessing import Pool

ONE = 1 << 20  # F and C in 2^-20 tap
Q8 = 1 << 8  # errors, W and references in 1/256 tap
V_MAX = 1024
ERROR_MAX = 512 * Q8 - 1
ACC_MAX = (1 << 31) - 1
W_MAX = 255 * Q8

DRIFT_PERIOD = 5_000  # cycles per tap
WINDOW = 100_000
STROBE_LIMIT = 2.0
SHARE_LIMIT = 0.02
STARVE = 8_192
READ_NOISE = 0.3  # taps, Gaussian
TRAIN_CENTRE = 0.25
REF_COMMON = 0.1
SCENARIO = dict(ref_difference=0.5)  # largest difference between the two sides' reference errors
PRED_ERROR = 0.05
SENSOR_EVERY = (3_000, 8_000)
SENSOR_STEP = (0.2, 0.6)
SENSOR_DELAY = (16, 516)  # the next sensor reading plus the predictor
IDLE_WAIT_MEAN = 1_500
QUICK_SLOT = (0, 200)  # wait for an idle slot without the waits case
BOUNDARY = (100, 300)  # a burst boundary under traffic
TAKE_DELAY = (0, 60)  # from the allowance to the probe's CS# fall
STROBE_STEP = 100  # cycles between strobe moves while S catches up
RATE_PLAN = ((0, 1), (30_000, 0), (50_000, 1), (70_000, -1))
LADDER = (-4.5, 3.5)  # reach of a reading from its probe code, in taps
VERIFY_ROUNDS = 4


# CONFIGURATIONS
@dataclass(frozen=True)
class Config:
    name: str
    devices: int
    period: int
    rate_shift: int
    cost: int  # channel time of a probe
    bound: int  # B, and the allowance cap without a bank


CONFIGS = {
    "one-clk2": Config("one-clk2", 1, 3_000, 15, 50, 79),
    "two-clk2": Config("two-clk2", 2, 6_000, 16, 50, 79),
    "one-clk4": Config("one-clk4", 1, 6_000, 16, 100, 121),
    "two-clk4": Config("two-clk4", 2, 12_000, 17, 100, 121),
}


@dataclass(frozen=True)
class Settings:
    pos_shift: int = 1
    rate_shift: int = 0  # 0 takes the configuration's
    width_shift: int = 4
    acq_shift: int = 1
    acq_len: int = 14
    acq_pos_shift: int = 0
    thresh: int = 12  # taps with 4 fraction bits
    run: int = 1
    settle: int = 2
    acq_starve: int = 256  # 0 for none, acquisition probes then starve at STARVE
    run_kind: int = 1  # 0 run over both sides' own errors, 1 on the mean of both sides, 2 a run per side
    reversal: int = 1  # V to 0 when a persistent error starts an acquisition against V
    provisional: int = 0  # provisional rate from this many readings into the window, 0 for none
    prov_bits: int = 5  # index bits of the reciprocal table
    prov_frac: int = 16  # fraction bits of its entries
    prov_min: int = 0  # shortest span in cycles that sets a provisional rate
    share: int = 77  # allowance gain in 2^-12 cycle per cycle
    bank: int = 0  # allowance cap in cycles, 0 for the largest bound
    sleep_cap: int = 3  # whole taps
    wake_capped: int = 0  # a wake after the cap was reached: 1 starts an acquisition, 2 also sets V to 0
    lead: int = 48  # S leads C by this (1/256 tap) in the sign of A once |A| reaches a tap, 0 for none
    lead_hold: int = 1  # 0 drops the lead while |A| is under a tap again
    restart: int = 0  # a mean over THRESH in an open window: 1 against A restarts it, 2 against V sets V
    # to 0 and restarts it, 3 against V sets V to 0 only
    reopen: int = 0  # readings after a window's end that test the run against reopen_thresh
    reopen_thresh: int = 6
    acq_mean: int = 0  # F step while acquiring from the mean of both sides instead of the reading's error
    acq_rate: int = 0  # V steps while acquiring, at RATE_SHIFT plus this less 1, 0 for none
    acc_mean: int = 0  # A sums the mean of both sides instead of the F steps
    acq_windows: int = 1  # rate windows per acquisition, each one's sum going into V
    first_len: int = 0  # LEN of the first of several windows, 0 for LEN
    start_gain: int = 0  # 1: the reading that starts an acquisition takes the acquisition's position gain


SETTING_TYPES = {name: int for name in Settings.__dataclass_fields__}


def parse_settings(items):
    values = {}
    for item in items or ():
        name, _, value = item.partition("=")
        if name not in SETTING_TYPES:
            raise SystemExit(f"unknown setting {name}")
        values[name] = int(value)
    return values


# EYE
@dataclass
class Truth:
    """What the eyes of a channel do: whole-tap drift, sensor steps and the predictor's view of them."""
    plan: list  # (cycle, sign) of the drift
    phase: int
    sensor_times: list
    sensor_levels: list
    pred_times: list
    pred_values: list  # predicted sensor shift in 1/256 tap

    def travelled(self, cycle):
        if not self.plan:
            return 0
        total = self.phase * self.plan[0][1]
        for (start, sign), (stop, _) in zip(self.plan, list(self.plan[1:]) + [(cycle, 0)]):
            if start >= cycle:
                break
            total += sign * (min(stop, cycle) - start)
        return total

    def drift(self, cycle):
        travelled = self.travelled(cycle)
        taps = abs(travelled) // DRIFT_PERIOD
        return taps if travelled >= 0 else -taps

    def sensor(self, cycle):
        index = _last_before(self.sensor_times, cycle)
        return self.sensor_levels[index] if index >= 0 else 0.0

    def predicted(self, cycle):
        index = _last_before(self.pred_times, cycle)
        return self.pred_values[index] if index >= 0 else 0

    def offset(self, cycle):
        return self.drift(cycle) + self.sensor(cycle)

    def drift_steps(self, end):
        """Cycles at which the whole-tap drift changes."""
        times = []
        edges = [start for start, _ in self.plan] + [end]
        for (start, sign), stop in zip(self.plan, edges[1:]):
            if sign == 0 or start >= end:
                continue
            first = self.travelled(start)
            last = self.travelled(stop)
            low, high = sorted((first, last))
            for k in range(math.ceil(low / DRIFT_PERIOD), math.floor(high / DRIFT_PERIOD) + 1):
                cycle = start + (k * DRIFT_PERIOD - first) * sign
                for moment in (cycle, cycle + 1):
                    if start <= moment < stop:
                        times.append(moment)
        return sorted(set(times))


def _last_before(times, cycle):
    low, high = 0, len(times)
    while low < high:
        middle = (low + high) // 2
        if times[middle] <= cycle:
            low = middle + 1
        else:
            high = middle
    return low - 1


def make_truth(rng, plan, end):
    sensor_times, sensor_levels, pred_times, pred_values = [], [], [], []
    level = 0.0
    cycle = rng.randint(*SENSOR_EVERY)
    while cycle < end:
        step = rng.uniform(*SENSOR_STEP) * rng.choice((-1, 1))
        if abs(level + step) > 2.0:
            step = -step
        level += step
        sensor_times.append(cycle)
        sensor_levels.append(level)
        pred_times.append(cycle + rng.randint(*SENSOR_DELAY))
        pred_values.append(round((level + rng.uniform(-PRED_ERROR, PRED_ERROR)) * Q8))
        cycle += rng.randint(*SENSOR_EVERY)
    return Truth(plan=list(plan), phase=rng.randrange(DRIFT_PERIOD), sensor_times=sensor_times,
                 sensor_levels=sensor_levels, pred_times=pred_times, pred_values=pred_values)


# TRACKER OF ONE CS
def sat(value, limit):
    return limit if value > limit else -limit if value < -limit else value


def round_half_up(value_q8):
    """Nearest whole tap of a value in 1/256 tap, a half rounding up."""
    return (value_q8 + Q8 // 2) >> 8


class Tracker:
    def __init__(self, rng, settings, config, truth, start):
        self.rng = rng
        self.set = settings
        self.config = config
        self.truth = truth
        self.rate_shift = max(settings.rate_shift or config.rate_shift, 12)
        self.acq_period = max(config.period >> settings.acq_shift, 1)

        # the eye and training's view of it
        self.centre0 = 100.0 + rng.random()
        self.width = 20.0 + rng.random()
        centre_error = rng.uniform(-TRAIN_CENTRE, TRAIN_CENTRE)
        common = rng.uniform(-REF_COMMON, REF_COMMON)
        difference = rng.uniform(-1.0, 1.0) * SCENARIO["ref_difference"]
        self.seen = [rng.uniform(-1.5, 1.5), rng.uniform(-1.5, 1.5)]  # where a probe sees each edge
        self.ref = [round((self.seen[side] - centre_error + common + (0.5 - side) * difference) * Q8)
                    for side in (0, 1)]
        c0 = self.centre0 + self.truth.offset(start) + centre_error
        # Pend and F are kept as one sum, because the loop only sees C and F never nears its range here
        self.c = round(c0 * ONE)  # S + Pend + F
        self.strobe = (self.c + ONE // 2) >> 20
        self.w = round(self.width * Q8)
        self.v = 0
        self.last = start
        self.pred = self.truth.predicted(start)

        # loop state
        self.side = 0
        self.latest = [None, None]
        self.runs = [0, 0]
        self.runs_up = [False, False]
        self.acq = False
        self.acq_count = 0
        self.window_open = None
        self.window_end = None
        self.acc = 0
        self.carried = 0  # what a provisional rate carried in the window
        self.v_base = 0
        self.window_readings = 0
        self.grid = start
        self.grid_period = config.period
        self.asleep = False
        self.sleep_sum = 0
        self.measure = True
        self.pending = False  # a due probe waits for its slot or the allowance
        self.stamp = 0  # generation of the posted due point
        self.opened = False
        self.lead = 0  # what S follows beyond C, in 2^-20 tap
        self.since_window = None  # readings since the last window's end
        self.windows = 0

        # figures
        self.worst = 0.0
        self.worst_at = None
        self.worst_state = None
        self.probes = 0
        self.acquisitions = 0
        self.saturated = 0
        self.begin_acquisition(start, by_error=False, error=0)

    # estimate
    def true_centre(self, cycle):
        return self.centre0 + self.truth.offset(cycle)

    def target(self, c):
        return (c + self.lead + ONE // 2) >> 20

    def advance(self, cycle):
        """Run V into the estimate up to ``cycle`` and follow the strobe, keeping its worst distance."""
        span = cycle - self.last
        if span <= 0:
            return
        first = self.last
        centre = self.true_centre(first)
        c_start = self.c
        rate = self.v
        self.last = cycle
        if self.asleep:
            room = max(self.set.sleep_cap * ONE - abs(self.sleep_sum), 0)
            carry = min(abs(rate) * span, room)
            carry = carry if rate >= 0 else -carry
            self.sleep_sum += carry
            self.c += carry
            self.strobe = self.target(self.c)
            return
        self.c += rate * span
        if self.window_open is not None and self.set.provisional:
            self.carried += (rate - self.v_base) * span
        if not self.measure:
            return

        # S catches up one tap per burst boundary, then follows the rounding of C
        self._note(self.strobe - centre, first)
        moment = first
        caught = False
        while True:
            goal = self.target(c_start + rate * (moment - first))
            if goal == self.strobe:
                caught = True
                break
            if moment + STROBE_STEP >= cycle:
                break
            moment += STROBE_STEP
            self.strobe += 1 if goal > self.strobe else -1
            self._note(self.strobe - centre, moment)
        if caught:
            self.strobe = self.target(c_start + rate * (span - 1))
            self._note(self.strobe - centre, cycle - 1)

    def _note(self, distance, cycle):
        if abs(distance) > abs(self.worst):
            self.worst = distance
            self.worst_at = cycle
            self.worst_state = (self.acq, self.acquisitions, self.window_open is not None)

    def shift(self, amount):
        """A change of C that the strobe follows later, as a predicted offset or a loop step."""
        self.c += amount

    def edge_q8(self, side):
        half = self.w >> 1
        centre = self.c >> 12
        return centre - half if side == 0 else centre + half

    # readings
    def reading(self, side, sample_cycle):
        """Reading X of a probe in eighths of a tap, and whether it is saturated."""
        centre = self.true_centre(sample_cycle)
        edge = centre - self.width / 2 if side == 0 else centre + self.width / 2
        code = round_half_up(self.edge_q8(side) + self.ref[side])
        seen = edge + self.seen[side] + self.rng.gauss(0.0, READ_NOISE) - code
        saturated = not LADDER[0] < seen < LADDER[1]
        seen = min(max(seen, LADDER[0]), LADDER[1])
        return math.floor(8 * (code + seen) + 0.5), saturated

    def error(self, side, eighths):
        return sat(eighths * 32 - self.ref[side] - self.edge_q8(side), ERROR_MAX)

    # loop
    def begin_acquisition(self, cycle, by_error, error):
        self.lead = 0
        if by_error and self.set.reversal and self.v and (error > 0) != (self.v > 0):
            self.v = 0
        self.acq = True
        self.acquisitions += 1
        self.acq_count = 0
        self.acc = 0
        self.carried = 0
        self.window_readings = 0
        self.v_base = self.v
        self.windows = 0
        self.window_open = cycle if self.set.settle == 0 else None
        self.window_end = cycle + (1 << self.window_len()) if self.set.settle == 0 else None
        self.opened = self.set.settle == 0
        self.grid = cycle
        self.grid_period = self.acq_period

    def window_len(self):
        first = self.windows == 0 and self.set.acq_windows > 1 and self.set.first_len
        return self.set.first_len if first else self.set.acq_len

    def end_window(self, cycle):
        """V takes the window's sum. Returns whether the acquisition ends."""
        self.lead = 0
        total = self.acc + (self.carried if self.set.provisional else 0)
        total = sat(total, ACC_MAX)
        base = self.v_base if self.set.provisional else self.v
        self.v = sat(base + (total >> self.window_len()), V_MAX)
        self.windows += 1
        if self.windows < self.set.acq_windows:
            self.acc = 0
            self.window_open = cycle
            self.window_end = cycle + (1 << self.window_len())
            return False
        self.acq = False
        self.window_open = None
        self.window_end = None
        self.since_window = 0
        # the count left from the short period runs out, then PERIOD holds
        passed = (cycle - self.grid) // self.grid_period + 1
        self.grid = self.grid + passed * self.grid_period - self.config.period
        self.grid_period = self.config.period
        return True

    def next_due(self, after):
        """First grid point after ``after``."""
        steps = (after - self.grid) // self.grid_period + 1
        return self.grid + steps * self.grid_period

    def work(self, side, eighths, cycle):
        set_ = self.set
        e = self.error(side, eighths)
        if self.acq:
            other = self.latest[1 - side]
            m = ((e + other) >> 1) if other is not None else e
            step = ((m if set_.acq_mean else e) << 12) >> set_.acq_pos_shift
            self.shift(step)
            self._width(side, e)
            self.latest[side] = e
            if set_.acq_rate:
                self.v = sat(self.v + ((e << 12) >> (self.rate_shift + set_.acq_rate - 1)), V_MAX)
            if self.window_open is not None and set_.restart and abs(m) > (set_.thresh << 4):
                if set_.restart == 1:
                    against = self.acc != 0 and (m > 0) != (self.acc > 0)
                else:
                    against = self.v != 0 and (m > 0) != (self.v > 0)
                if against and set_.restart > 1:
                    self.v = 0
                    self.v_base = 0
                if against and set_.restart < 3:
                    self.acc = 0
                    self.lead = 0
                    self.window_open = cycle
                    self.window_end = cycle + (1 << self.window_len())
                    self.opened = True
                    return False
            if self.window_open is not None:
                if set_.acc_mean:
                    step = (m << 12) >> set_.acq_pos_shift
                self.acc = sat(self.acc + step, ACC_MAX)
                # with lead_hold the lead keeps its sign while |A| is under a tap
                if set_.lead and (self.acc >= ONE or self.acc < -ONE):
                    self.lead = (set_.lead << 12) * (1 if self.acc > 0 else -1)
                elif not set_.lead_hold:
                    self.lead = 0
                self.window_readings += 1
                if set_.provisional and self.window_readings >= set_.provisional:
                    self._provisional(cycle)
            else:
                self.acq_count += 1
                if self.acq_count >= set_.settle:
                    self.window_open = cycle
                    self.window_end = cycle + (1 << self.window_len())
                    self.opened = True
            return False

        other = self.latest[1 - side]
        self.latest[side] = e
        m = ((e + other) >> 1) if (set_.run_kind == 1 and other is not None) else e
        self.shift((e << 12) >> set_.pos_shift)
        self.v = sat(self.v + ((e << 12) >> self.rate_shift), V_MAX)
        self._width(side, e)
        thresh = set_.thresh << 4
        if set_.reopen and self.since_window is not None and self.since_window < set_.reopen:
            self.since_window += 1
            thresh = set_.reopen_thresh << 4
        over = abs(m) > thresh
        up = m > 0
        kept = side if set_.run_kind == 2 else 0
        if not over:
            self.runs[kept] = 0
        elif self.runs[kept] and self.runs_up[kept] == up:
            self.runs[kept] += 1
        else:
            self.runs[kept] = 1
        self.runs_up[kept] = up
        if set_.run and self.runs[kept] >= set_.run:
            self.runs = [0, 0]
            if set_.start_gain:
                self.shift(((e << 12) >> set_.acq_pos_shift) - ((e << 12) >> set_.pos_shift))
            self.begin_acquisition(cycle, by_error=True, error=m)
            return True
        return False

    def verify(self, cycle):
        """The wake's short verify: rounds of an early and a late ladder probe, each round's mean error
        applied at once. Returns the rounds used, or None when the verify fails."""
        for number in range(1, VERIFY_ROUNDS + 1):
            errors = []
            clear = True
            for side in (0, 1):
                eighths, saturated = self.reading(side, cycle)
                errors.append(self.error(side, eighths))
                clear = clear and not saturated
            move = (errors[0] + errors[1] + 1) >> 1
            self.c += move << 12
            self.strobe = self.target(self.c)
            cycle += 400
            if clear and abs(move) < Q8:
                return number
        return None

    def _width(self, side, e):
        step = e >> self.set.width_shift
        self.w = min(max(self.w - step if side == 0 else self.w + step, 0), W_MAX)

    def _provisional(self, cycle):
        span = cycle - self.window_open
        if span < max(self.set.prov_min, 1):
            return
        bits = self.set.prov_bits
        top = span.bit_length() - bits
        mantissa = span >> top if top > 0 else span << -top
        entry = round((1 << (bits - 1 + self.set.prov_frac)) / mantissa)
        moved = sat(self.acc + self.carried, ACC_MAX)
        self.v = sat(self.v_base + ((moved * entry) >> (bits - 1 + self.set.prov_frac + top)), V_MAX)


# ONE RUN
@dataclass
class Case:
    name: str
    plan_start: int  # drift start after training
    plan: tuple = ((0, 1),)
    waits: bool = False
    measured: int = WINDOW


CASES = {
    "start3k": Case("start3k", 3_000),
    "start25k": Case("start25k", 25_000),
    "start40k": Case("start40k", 40_000),
    "waits3k": Case("waits3k", 3_000, waits=True),
    "waits25k": Case("waits25k", 25_000, waits=True),
    "waits40k": Case("waits40k", 40_000, waits=True),
    "rate": Case("rate", 15_000, plan=RATE_PLAN),
    "still": Case("still", 0, plan=((0, 0),)),
}
CASE_GROUPS = {
    "starts": ("start3k", "start25k", "start40k"),
    "waits": ("waits3k", "waits25k", "waits40k"),
    "all": ("start3k", "start25k", "start40k", "waits3k", "waits25k", "waits40k", "rate"),
}


class Channel:
    """Probes of the CS of one channel: due points, idle slots, the allowance and the results."""

    def __init__(self, rng, config, settings, waits):
        self.rng = rng
        self.config = config
        self.set = settings
        self.waits = waits
        self.cap = max(settings.bank, config.bound) << 12
        self.level = self.cap
        self.level_at = 0
        self.free_at = 0
        self.spent = []  # (cycle, cost) of every probe

    def allowance(self, cycle):
        gained = self.level + self.set.share * (cycle - self.level_at)
        return min(gained, max(self.cap, self.level))

    def slot_wait(self, tracker):
        if not self.waits:
            return self.rng.randint(*QUICK_SLOT)
        wait = int(self.rng.expovariate(1.0 / IDLE_WAIT_MEAN))
        limit = self.set.acq_starve if (tracker.acq and self.set.acq_starve) else STARVE
        if wait > limit:
            wait = limit + self.rng.randint(*BOUNDARY)
        return wait

    def take(self, cycle):
        """Cycle at which the channel takes a probe picked at ``cycle``, paying for it."""
        start = max(cycle, self.free_at)
        need = self.config.bound << 12
        level = self.allowance(start)
        if level < need:
            if self.set.share == 0:
                return None
            start += -(-(need - level) // self.set.share)
            level = self.allowance(start)
        start += self.rng.randint(*TAKE_DELAY)
        level = self.allowance(start)
        self.level = level - (self.config.cost << 12)
        self.level_at = start
        self.free_at = start + self.config.cost
        self.spent.append((start, self.config.cost))
        return start


class Run:
    """Event loop of one channel: eye changes, predictions, due points, picks, results and window ends."""

    def __init__(self, config, settings, case, truth, label, end):
        self.truth = truth
        self.trackers = [Tracker(random.Random(f"{label}:cs{index}"), settings, config, truth, 0)
                         for index in range(config.devices)]
        self.channel = Channel(random.Random(f"{label}:channel"), config, settings, case.waits)
        self.config = config
        self.events = []
        self.order = itertools.count()
        self.probing = True
        for cycle in truth.drift_steps(end):
            self.post(cycle, "eye")
        for cycle in truth.sensor_times:
            self.post(cycle, "eye")
        for cycle in truth.pred_times:
            self.post(cycle, "pred")
        for tracker in self.trackers:
            self.schedule(tracker, 0)
            if tracker.window_end is not None:
                self.post(tracker.window_end, "window", (tracker, tracker.acquisitions))

    def post(self, cycle, kind, data=None):
        heapq.heappush(self.events, (cycle, next(self.order), kind, data))

    def schedule(self, tracker, after):
        """Post the next due point of a CS whose grid changed, unless a probe of it is already due."""
        tracker.stamp += 1
        if not tracker.pending:
            self.post(tracker.next_due(after), "due", (tracker, tracker.stamp))

    def run_until(self, end):
        while self.events and self.events[0][0] < end:
            cycle, _, kind, data = heapq.heappop(self.events)
            for tracker in self.trackers:
                tracker.advance(cycle)
            self.handle(cycle, kind, data)
        for tracker in self.trackers:
            tracker.advance(end)

    def handle(self, cycle, kind, data):
        channel = self.channel
        if kind == "pred":
            value = self.truth.predicted(cycle)
            for tracker in self.trackers:
                tracker.shift((value - tracker.pred) << 12)
                tracker.pred = value
        elif kind == "due":
            tracker, stamp = data
            if stamp != tracker.stamp or tracker.pending or not self.probing:
                return
            tracker.pending = True
            self.post(cycle + channel.slot_wait(tracker), "pick", tracker)
        elif kind == "pick":
            tracker = data
            tracker.pending = False
            taken = channel.take(cycle) if self.probing else None
            if taken is not None:
                tracker.probes += 1
                side = tracker.side
                tracker.side ^= 1
                self.post(taken + self.config.cost, "result", (tracker, side, taken))
                cycle = taken
            tracker.stamp += 1
            self.post(tracker.next_due(cycle), "due", (tracker, tracker.stamp))
        elif kind == "result":
            tracker, side, taken = data
            if tracker.asleep:
                return
            eighths, saturated = tracker.reading(side, taken + self.config.cost // 2)
            tracker.saturated += saturated
            tracker.opened = False
            started = tracker.work(side, eighths, cycle)
            if tracker.opened:
                self.post(tracker.window_end, "window", (tracker, tracker.acquisitions))
            if started:
                self.schedule(tracker, cycle)
        elif kind == "window":
            tracker, number = data
            if tracker.acq and number == tracker.acquisitions and tracker.window_end == cycle:
                if tracker.end_window(cycle):
                    self.schedule(tracker, cycle)
                else:
                    self.post(tracker.window_end, "window", (tracker, tracker.acquisitions))

    def share(self, first):
        spent = sum(cost for cycle, cost in self.channel.spent if first <= cycle < first + WINDOW)
        return spent / WINDOW


def run_one(job):
    config, settings, case, seed, sign = job
    label = f"{config.name}:{case.name}:{seed}:{sign}"
    end = case.plan_start + case.measured
    plan = [(case.plan_start + offset, direction * sign) for offset, direction in case.plan]
    truth = make_truth(random.Random(f"{label}:eye"), [(0, 0)] + plan, end)
    run = Run(config, settings, case, truth, label, end)
    run.run_until(end)
    trackers = run.trackers
    worst = max(trackers, key=lambda t: abs(t.worst))
    return dict(worst=worst.worst, worst_at=worst.worst_at - case.plan_start, worst_state=worst.worst_state,
                share=max(run.share(0), run.share(case.plan_start)),
                probes=sum(t.probes for t in trackers) / len(trackers),
                acquisitions=sum(t.acquisitions for t in trackers) / len(trackers),
                saturated=sum(t.saturated for t in trackers) / len(trackers))


# SLEEP
SLEEP_CASES = {
    # name: sleep cycles, unseen drift (None for drift that runs on), sensor step in taps
    "sleep15k": (15_000, None, 0.0),
    "sleep16k-step": (16_000, None, 2.5),
    "sleep1m": (1_000_000, (0.0, 6.0), 2.5),
}
SLEEP_LEARN = 40_000
SLEEP_AFTER = 20_000
RATE_ERROR = 0.2


def run_sleep(job):
    config, settings, name, seed, sign = job
    length, unseen, step = SLEEP_CASES[name]
    label = f"{config.name}:{name}:{seed}:{sign}"
    rng = random.Random(f"{label}:sleep")
    start = SLEEP_LEARN
    wake = start + length
    end = wake + SLEEP_AFTER
    plan = [(0, 0), (3_000, sign)]
    if unseen is not None:
        plan.append((start + round(rng.uniform(*unseen) * DRIFT_PERIOD), 0))
    truth = make_truth(random.Random(f"{label}:eye"), plan, start)
    if step:
        middle = start + length // 2
        level = truth.sensor_levels[-1] + step * rng.choice((-1, 1))
        truth.sensor_times.append(middle)
        truth.sensor_levels.append(level)
        truth.pred_times.append(middle + rng.randint(*SENSOR_DELAY))
        truth.pred_values.append(round((level + rng.uniform(-PRED_ERROR, PRED_ERROR)) * Q8))
    case = Case(name, 3_000)
    run = Run(config, settings, case, truth, label, end)
    if step:
        run.post(truth.sensor_times[-1], "eye")
        run.post(truth.pred_times[-1], "pred")
    run.run_until(start)

    # asleep: no probes, V runs into F up to the cap
    run.probing = False
    for tracker in run.trackers:
        tracker.v = round(sign * ONE / DRIFT_PERIOD * (1 + rng.uniform(-RATE_ERROR, RATE_ERROR)))
        tracker.asleep = True
        tracker.sleep_sum = 0
        tracker.measure = False
    run.run_until(wake)

    # wake: the estimate applied at once, then the verify
    outcome = []
    for tracker in run.trackers:
        tracker.asleep = False
        residual = tracker.true_centre(wake) - (tracker.c / ONE)
        tracker.strobe = tracker.target(tracker.c)
        rounds = tracker.verify(wake)
        outcome.append((residual, rounds))
        if settings.wake_capped and abs(tracker.sleep_sum) >= settings.sleep_cap * ONE:
            if settings.wake_capped == 2:
                tracker.v = 0
            tracker.begin_acquisition(wake, by_error=False, error=0)
        tracker.worst = 0.0
        tracker.measure = True
        tracker.pending = False
    run.probing = True
    for tracker in run.trackers:
        run.schedule(tracker, wake + 2_000)
    run.run_until(end)
    residual, rounds = max(outcome, key=lambda item: abs(item[0]))
    return dict(residual=residual, rounds=[r for _, r in outcome],
                worst=max((t.worst for t in run.trackers), key=abs))


def report_sleep(pool, config, settings, values, seeds):
    line = []
    for name in SLEEP_CASES:
        jobs = [(config, settings, name, seed, sign) for seed in range(seeds) for sign in (1, -1)]
        results = pool.map(run_sleep, jobs)
        rounds = [r for result in results for r in result["rounds"]]
        failed = sum(1 for r in rounds if r is None)
        passed = [r for r in rounds if r is not None]
        residual = max(abs(result["residual"]) for result in results)
        misses = sum(1 for result in results if abs(result["worst"]) > STROBE_LIMIT)
        worst = max(abs(result["worst"]) for result in results)
        mean_rounds = sum(passed) / len(passed) if passed else 0.0
        line.append(f"{name}: residual {residual:.2f}, verify failed {failed}/{len(rounds)}, rounds "
                    f"{mean_rounds:.2f} mean {max(passed, default=0)} most, after the wake {misses}/{len(results)} "
                    f"missed, worst {worst:.2f}")
    print(f"{config.name:9s} {describe(values):24s} " + " | ".join(line), flush=True)


# OUTPUT
def summarize(results):
    misses = sum(1 for r in results if abs(r["worst"]) > STROBE_LIMIT or r["share"] > SHARE_LIMIT)
    worst = max(abs(r["worst"]) for r in results)
    share = max(r["share"] for r in results)
    probes = sum(r["probes"] for r in results) / len(results)
    acquisitions = sum(r["acquisitions"] for r in results) / len(results)
    return misses, len(results), worst, share, probes, acquisitions


def describe(values):
    return " ".join(f"{name}={value}" for name, value in values.items()) or "defaults"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Numerical model of the drift tracker's loop.")
    parser.add_argument("--config", default="one-clk2", help=f"one of {', '.join(CONFIGS)}, or all")
    parser.add_argument("--case", default="all",
                        help=f"one of {', '.join(CASES)}, starts, waits, all (every case but still) or sleep")
    parser.add_argument("--seeds", type=int, default=20, help="seeds per drift direction")
    parser.add_argument("--set", action="append", help="a setting for every run, NAME=VALUE")
    parser.add_argument("--sweep", action="append",
                        help="settings to compare, NAME=V1,V2,... or several NAME=VALUE joined by +")
    parser.add_argument("--procs", type=int, default=3)
    parser.add_argument("--ref-difference", type=float, default=SCENARIO["ref_difference"],
                        help="largest difference between the two sides' reference errors, in taps")
    args = parser.parse_args(argv)
    SCENARIO["ref_difference"] = args.ref_difference

    configs = list(CONFIGS.values()) if args.config == "all" else [CONFIGS[args.config]]
    base = parse_settings(args.set)
    variants = [dict(base)]
    for sweep in args.sweep or ():
        if "+" in sweep or "," not in sweep:
            variants.append({**base, **parse_settings(sweep.split("+"))})
        else:
            name, _, values = sweep.partition("=")
            variants += [{**base, **parse_settings([f"{name}={value}"])} for value in values.split(",")]
    seen = []
    variants = [v for v in variants if not (v in seen or seen.append(v))]

    with Pool(min(args.procs, 3)) as pool:
        for config in configs:
            for values in variants:
                settings = Settings(**values)
                if args.case == "sleep":
                    report_sleep(pool, config, settings, values, args.seeds)
                    continue
                names = CASE_GROUPS.get(args.case, (args.case,))
                total = []
                line = []
                for name in names:
                    case = CASES[name]
                    jobs = [(config, settings, case, seed, sign) for seed in range(args.seeds) for sign in (1, -1)]
                    results = pool.map(run_one, jobs)
                    total += results
                    misses, runs, worst, share, probes, acquisitions = summarize(results)
                    line.append(f"{name} {misses}/{runs} {worst:.2f}")
                misses, runs, worst, share, probes, acquisitions = summarize(total)
                print(f"{config.name:9s} {describe(values):40s} missed {misses:3d}/{runs}  worst {worst:.2f}  "
                      f"share {100 * share:.2f}%  probes {probes:.1f}  acquisitions {acquisitions:.1f}  | "
                      + ", ".join(line), flush=True)


if __name__ == "__main__":
    sys.exit(main())
