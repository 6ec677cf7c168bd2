"""Model of the channels, devices, training engine and MNT port around the power manager."""
import collections

NUM_CH = 2
CS_PER_CH = 2
NUM_CS = 4

OP_REG = 3
OP_WAKE = 4
TMPL_DPD = 5
TMPL_HS = 6

PS_AWAKE = 0
PS_ENTER = 1
PS_ASLEEP = 2
PS_WAKING = 3

WAKE_TIME_BITS = 24

# Re-lock target, counted from the end of a device's wake time to the end of its verify
RELOCK_MAX = 4000

# A tracker with its reference at hand reports the codes moved TRACKER_APPLY cycles after
# pm_apply. The manager waits for that report at most APPLY_WAIT_MAX cycles, and requests the
# verify VERIFY_AFTER_OFFSET cycles after the end of the wait on a free channel. A verify
# request follows the previous verify's tr_vf_done of the channel after VERIFY_AFTER_DONE.
TRACKER_APPLY = 3
APPLY_WAIT_MAX = 64
VERIFY_AFTER_OFFSET = 2
VERIFY_AFTER_APPLY = TRACKER_APPLY + VERIFY_AFTER_OFFSET
VERIFY_AFTER_DONE = 1


def offset_cycle(apply, delay):
    """End of the manager's wait for a tracker that reports delay cycles late, or never."""
    if delay is None:
        return apply + APPLY_WAIT_MAX
    return apply + min(TRACKER_APPLY + delay, APPLY_WAIT_MAX)


class BenchError(AssertionError):
    pass


def check(cond, msg):
    if not cond:
        raise BenchError(msg)


class Device:
    """One PSRAM as seen from its CS#: awake, asleep (deep power-down or hybrid) or waking."""

    def __init__(self, cs):
        self.cs = cs
        self.mode = "unknown"  # powered up in a state the controller cannot know
        self.ready_at = 0
        self.errors = []

    def usable(self, cycle):
        return self.mode == "awake" or (self.mode == "waking" and cycle >= self.ready_at)

    def access(self, cycle, what):
        if not self.usable(cycle):
            self.errors.append(f"cycle {cycle}: {what} on CS{self.cs} while {self.mode}")

    def sleep(self, cycle, tmpl):
        self.access(cycle, f"sleep template {tmpl}")
        self.mode = "hs" if tmpl == TMPL_HS else "dpd"

    def wake_pulse_end(self, cycle, wake_time):
        self.mode = "waking"
        self.ready_at = cycle + wake_time

    def tick(self, cycle):
        if self.mode == "waking" and cycle >= self.ready_at:
            self.mode = "awake"


class OpPort:
    """The maintenance slot of one channel as the power manager sees it."""

    def __init__(self, bench, ch):
        self.bench = bench
        self.ch = ch
        self.log = []  # (cycle at ready, global cs, kind, tmpl, cycle pm_op_valid rose)
        self.state = "idle"
        self.count = 0
        self.current = None
        self.valid_at = None
        self.ready = 0
        self.done = 0

    def step(self, cycle, outs):
        bench = self.bench
        self.ready = 0
        self.done = 0
        if self.state == "idle":
            if outs["op_valid"][self.ch]:
                self.state = "delay"
                self.valid_at = cycle
                self.count = bench.rng.randint(*bench.op_ready_delay)
        if self.state == "delay":
            check(outs["op_valid"][self.ch], f"ch{self.ch}: pm_op_valid fell before ready")
            if self.count == 0:
                cs = self.ch * CS_PER_CH + outs["op_cs"][self.ch]
                kind = outs["op_kind"][self.ch]
                tmpl = outs["op_tmpl"][self.ch]
                check(outs["block"][cs], f"cycle {cycle}: op to CS{cs} without pm_block")
                self.current = (cycle, cs, kind, tmpl, self.valid_at)
                self.log.append(self.current)
                bench.events.append((cycle, "op", cs, kind, tmpl))
                self.ready = 1
                self.state = "run"
                self.count = bench.wake_pulse if kind == OP_WAKE else bench.reg_op_cycles
                if kind == OP_REG:
                    bench.devices[cs].access(cycle, "register write")
            else:
                self.count -= 1
        elif self.state == "run":
            check(not outs["op_valid"][self.ch], f"ch{self.ch}: second op before done")
            self.count -= 1
            if self.count <= 0:
                _, cs, kind, tmpl, _ = self.current
                self.done = 1
                self.state = "idle"
                if kind == OP_REG:
                    bench.devices[cs].sleep(cycle, tmpl)
                else:
                    bench.devices[cs].wake_pulse_end(cycle, bench.wake_time[cs])
                bench.events.append((cycle, "op_done", cs, kind, tmpl))


class Verifier:
    """Training engine answering the wake verify of one CS."""

    def __init__(self, bench, cs):
        self.bench = bench
        self.cs = cs
        self.outcomes = collections.deque()  # (fail, bad), default pass
        self.count = None
        self.done = 0
        self.fail = 0
        self.bad = 0
        self.requests = 0

    def step(self, cycle, outs):
        bench = self.bench
        self.done = 0
        self.fail = 0
        self.bad = 0
        req = outs["vf_req"][self.cs]
        if self.count is None:
            if req:
                self.requests += 1
                bench.devices[self.cs].access(cycle, "verify read")
                check(bench.applied[self.cs],
                      f"cycle {cycle}: CS{self.cs} verify before the offset was applied")
                check(not outs["block"][self.cs], f"cycle {cycle}: CS{self.cs} verify while blocked")
                bench.applied[self.cs] = False
                bench.events.append((cycle, "verify", self.cs))
                self.count = bench.rng.randint(*bench.verify_cycles)
        else:
            check(req, f"cycle {cycle}: CS{self.cs} pm_vf_req fell before tr_vf_done")
            self.count -= 1
            if self.count <= 0:
                fail, bad = self.outcomes.popleft() if self.outcomes else (0, 0)
                self.done = 1
                self.fail = fail
                self.bad = bad
                self.count = None
                bench.events.append((cycle, "verify_done", self.cs, fail, bad))


class Tracker:
    """Tracker of one CS. After an apply pulse it reports the whole offset applied once the
    codes have moved, later when its reference request is still out, or never."""

    def __init__(self, bench, cs):
        self.bench = bench
        self.cs = cs
        self.delays = collections.deque()  # extra cycles per apply, None for never, default 0
        self.applied = 1
        self.apply_at = None
        self.delay = 0

    def step(self, cycle, outs):
        if outs["apply"][self.cs]:
            self.apply_at = cycle
            self.delay = self.delays.popleft() if self.delays else 0
            self.bench.events.append((cycle, "apply_owed", self.cs, self.delay))
        if self.apply_at is None:
            self.applied = 1
            return
        # Low from the cycle after the pulse until the codes have moved
        low_end = None if self.delay is None else self.apply_at + TRACKER_APPLY - 1 + self.delay
        self.applied = int(cycle == self.apply_at or
                           (low_end is not None and cycle > low_end))
        if self.applied and cycle > self.apply_at:
            self.bench.applied[self.cs] = True
            self.bench.events.append((cycle, "offset_moved", self.cs))
            self.apply_at = None
        elif cycle == self.apply_at + APPLY_WAIT_MAX:
            # The manager gives up waiting and the verify may start
            self.bench.applied[self.cs] = True

    def wait_end(self, apply):
        return offset_cycle(apply, self.delay)


class Training:
    """Trainings started by firmware. tr_busy is high from the request, while the training
    waits in the queue and while it runs. A running training is held while its CS is blocked."""

    def __init__(self, bench, cs):
        self.bench = bench
        self.cs = cs
        self.queued = 0
        self.left = 0

    def queue(self, wait, reads):
        """A training that waits in the channel queue for some cycles before it starts."""
        self.queued = wait
        self.left = reads

    def step(self, cycle, outs):
        bench = self.bench
        if self.queued:
            self.queued -= 1
        elif self.left:
            if not outs["block"][self.cs]:
                bench.devices[self.cs].access(cycle, "training read")
                self.left -= 1
                if not self.left:
                    bench.events.append((cycle, "train_end", self.cs))
        elif (bench.training_rate and bench.en[self.cs] and not outs["block"][self.cs]
              and not outs["close"] and bench.rng.random() < bench.training_rate):
            self.left = bench.rng.randint(5, 60)

    @property
    def busy(self):
        return 1 if self.left or self.queued else 0


class Traffic:
    """Port and channel activity. A transfer accepted while the ports are open shows up
    on the idle inputs one cycle later, and finishes a random time after."""

    def __init__(self, bench):
        self.bench = bench
        self.jobs = {"sp": [], "xp": [], "ch0": [], "ch1": []}
        self.started = []

    def step(self, cycle, outs):
        bench = self.bench
        for name, jobs in self.jobs.items():
            self.jobs[name] = [left - 1 for left in jobs if left > 1]
        for name in list(self.started):
            self.jobs[name].append(bench.rng.randint(1, bench.traffic_len))
        self.started = []
        if not outs["close"] and bench.traffic_rate:
            for name in self.jobs:
                if bench.rng.random() < bench.traffic_rate:
                    self.started.append(name)
                    if name.startswith("ch"):
                        # Traffic reaches a device only when it is usable
                        ch = int(name[2])
                        for cs in (2 * ch, 2 * ch + 1):
                            if bench.en[cs]:
                                bench.devices[cs].access(cycle, "traffic")

    def idle(self, name):
        return 0 if self.jobs[name] else 1


class Mnt:
    """MNT ops from the register block on one channel, a wake pulse unless a template is given.
    The channel holds them while the CS is blocked, like every other op."""

    def __init__(self, bench, ch):
        self.bench = bench
        self.ch = ch
        self.pending = collections.deque()
        self.state = "idle"
        self.count = 0
        self.cs = 0
        self.kind = OP_WAKE
        self.valid = 0
        self.ready = 0
        self.done = 0

    def step(self, cycle, outs):
        bench = self.bench
        self.ready = 0
        self.done = 0
        if self.state == "idle" and self.pending:
            item = self.pending.popleft()
            self.cs, self.kind = item if isinstance(item, tuple) else (item, OP_WAKE)
            self.valid = 1
            self.state = "issue"
        elif self.state == "issue":
            # The power manager's own ops go first, and a blocked CS waits
            if not outs["block"][self.cs] and not outs["op_valid"][self.ch] and \
                    bench.ports[self.ch].state == "idle":
                self.ready = 1
                self.state = "run"
                self.count = bench.wake_pulse if self.kind == OP_WAKE else bench.reg_op_cycles
                if self.kind == OP_WAKE:
                    bench.events.append((cycle, "mnt_wake", self.cs))
                else:
                    bench.devices[self.cs].access(cycle, "MNT register write")
        elif self.state == "run":
            self.valid = 0
            self.count -= 1
            if self.count <= 0:
                self.done = 1
                self.state = "idle"
                if self.kind == OP_WAKE:
                    bench.devices[self.cs].wake_pulse_end(cycle, bench.wake_time[self.cs])
                bench.events.append((cycle, "mnt_done", self.cs))


def apply_cycle(pulse_done, wake_time):
    """Cycle of the pm_apply pulse of a CS whose wake pulse ended at pulse_done. The wake
    timer counts from the cycle after the op's done, and a zero wake time counts as one."""
    return pulse_done + max(wake_time, 1) + 1


def verify_starts(earliest, length):
    """Expected start of each verify of one channel, one at a time. earliest maps a CS to the
    first cycle its verify could start, length to the cycles its verify took. A verify that
    could start earlier goes first, the lower CS on a tie, and the next one starts in the
    cycle after the previous one's done."""
    starts = {}
    free = None
    for cs in sorted(earliest, key=lambda c: (earliest[c], c)):
        start = earliest[cs] if free is None else max(earliest[cs], free)
        starts[cs] = start
        free = start + length[cs] + VERIFY_AFTER_DONE
    return starts


class PwrModel:
    """Expected power states and ops, from the specification of the unit."""

    def __init__(self):
        self.state = [PS_ASLEEP] * NUM_CS
        self.retrained = [0] * NUM_CS
        self.slept = []

    def reset(self):
        self.state = [PS_ASLEEP] * NUM_CS
        self.retrained = [0] * NUM_CS
        self.slept = []

    def entry_ops(self, en, mode):
        """Sleep ops per channel, in CS order, for every enabled CS that is awake."""
        self.slept = [cs for cs in range(NUM_CS) if en[cs] and self.state[cs] == PS_AWAKE]
        ops = {ch: [] for ch in range(NUM_CH)}
        for cs in self.slept:
            ops[cs // CS_PER_CH].append((cs, OP_REG, TMPL_HS if mode[cs] else TMPL_DPD))
            self.state[cs] = PS_ASLEEP
        return ops

    def exit_ops(self):
        ops = {ch: [] for ch in range(NUM_CH)}
        for cs in self.slept:
            ops[cs // CS_PER_CH].append((cs, OP_WAKE))
        return ops

    def exit_results(self, en, outcomes):
        """Verified CS and the RETRAINED bits after the exit, given the verify outcomes."""
        verified = [cs for cs in self.slept if en[cs]]
        for cs in verified:
            fail, _ = outcomes.get(cs, (0, 0))
            self.retrained[cs] = fail
        for cs in self.slept:
            self.state[cs] = PS_AWAKE
        self.slept = []
        return verified

    def enable_steps(self, cs, verify):
        """What a commit enabling a CS asks for: the wake pulse when the CS may be asleep, and
        apply and verify before the answer when its live codes are valid."""
        return {"pulse": self.state[cs] == PS_ASLEEP, "verify": bool(verify)}

    def enable_results(self, cs, verify, outcome):
        if verify:
            self.retrained[cs] = outcome[0]
        self.state[cs] = PS_AWAKE
