"""PHY and x8 DDR PSRAM device model for one channel of Elsinore-PSRAMC.

One :class:`PsramPhy` sits on the ``phyN_`` signals of the top level and holds
the two devices of that channel (:class:`PsramDevice`, one per CS#). The PHY
works in CK periods: each cycle with ``ck_en`` high is one period with two
beats, and the word returned for it comes back ``rx_delay`` cycles later,
sampled through the eye (:class:`Eye`) with the codes present at that moment.

Protocol and invariant violations raise :class:`ModelError` from the model's
task, which fails the running test. Every violation is also kept in
``PsramPhy.errors``. doc/models.rst is the specification of this model.
"""

import random
from collections import deque
from statistics import NormalDist

import cocotb
from cocotb.triggers import FallingEdge

from model.tlm import lead_bytes

# CA LAYOUT
CA_BEATS = 6
CA_PERIODS = 3

CMD_READ = 0x80
CMD_REG = 0x40
CMD_LINEAR = 0x20
CMD_PATTERN = 0x10

CMD_RD = 0xA0
CMD_WR = 0x20
CMD_WRAP_RD = 0x80
CMD_WRAP_WR = 0x00
CMD_PAT_RD = 0xB0
CMD_REG_WR = 0x60
COMMANDS = (CMD_RD, CMD_WR, CMD_WRAP_RD, CMD_WRAP_WR, CMD_PAT_RD, CMD_REG_WR)

# DEVICE REGISTERS
DEV_REG_CFG = 0
DEV_REG_PWR = 1
PWR_DPD = 1
PWR_HS = 2
WRAP_SIZES = (16, 32, 64, 128)
CFG_POWER_UP = 0x66  # latency 6, fixed, 32-byte wrap

PATTERN = bytes(
    [0xFF, 0x00, 0xFF, 0x00, 0xFF, 0x00, 0xFF, 0x00,
     0xCC, 0x33, 0xF0, 0x0F, 0x3C, 0xC3, 0x69, 0x96]
)

# PHY TIMING
CLK_PS = 3000
TAP_NOMINAL_PS = 40.0
TAP_SPREAD = 0.30
RX_DELAY_RANGE = (4, 10)
RESET_QUIET = 31  # cycles from the end of reset to the first CS# fall
READ_DRAIN = 5  # cycles from the last returned word until the next op can start
SYNC_EDGES = 2  # the logic leaves reset on the second rising edge after rst_n rises
DESKEW_HOME = 16
DESKEW_RESET = sum(DESKEW_HOME << (5 * bit) for bit in range(8))

# EDGE KINDS
EDGES = ("flat", "jitter")
JITTER_SPAN = 2 * NormalDist().inv_cdf(0.98)  # sigmas from 2% to 98% pass
JITTER_REACH = 8.0  # sigmas past which a draw cannot change the sampled beat


class ModelError(AssertionError):
    """Protocol or invariant violation seen by the device or PHY model."""


def device_cfg(lat=6, fixed=True, wrap_bytes=32):
    """Value of the device CFG register."""
    if not 3 <= lat <= 16:
        raise ValueError("latency must be 3 to 16")
    return (lat & 0x1F) | (0x20 if fixed else 0) | WRAP_SIZES.index(wrap_bytes) << 6


def decode_cfg(value):
    """(latency, fixed, wrap bytes) of a device CFG value."""
    return value & 0x1F, bool(value & 0x20), WRAP_SIZES[(value >> 6) & 3]


def ca_bytes(cmd, word_addr):
    """The six CA beats of a command, beat 0 first."""
    return bytes([cmd, (word_addr >> 24) & 0xFF, (word_addr >> 16) & 0xFF,
                  (word_addr >> 8) & 0xFF, word_addr & 0xFF, 0])


def fill_byte(cs, addr, epoch=0):
    """Contents of a device byte that was never written (``epoch`` counts deep power-downs)."""
    return (addr * 31 + (addr >> 8) * 7 + (addr >> 16) * 3 + 0x5A + 0x33 * cs + 0x47 * epoch) & 0xFF


class Eye:
    """Read eye of one channel, in delay-line taps.

    The sample of DQ bit ``i`` lands ``insertion + strobe - deskew[i]`` taps after
    the RWDS edge of its beat. The bit is valid in a window of ``eye_frac`` of the
    beat time centred ``beat / 2 + skew[i] + offset`` taps after that edge, where
    ``offset`` is drift plus the sensor-driven shift. ``dq_eye_frac`` gives a DQ its own
    window width in place of ``eye_frac`` (a list of eight, None for the common width).
    ``ratio_eye_frac`` maps a CK ratio to a width that replaces both of them at that ratio.

    ``edges`` sets the noisy zone of ``edge_noise`` taps outside every window:
    "flat" passes half the time anywhere in it, "jitter" adds Gaussian sampling
    jitter so that the pass rate falls from 98% to 2% across it.
    """

    def __init__(self, rng, tap_ps=None, eye_frac=0.8, insertion=None, skew=None,
                 edge_noise=0.0, drift_period=0, drift_sign=1, temp_taps_per_code=1.0 / 16, edges="flat",
                 dq_eye_frac=None):
        if edges not in EDGES:
            raise ValueError(f"edges must be one of {EDGES}, not {edges}")
        self.rng = rng
        self.edges = edges
        if tap_ps is None:
            tap_ps = TAP_NOMINAL_PS * (1.0 + rng.uniform(-TAP_SPREAD, TAP_SPREAD))
        self.tap_ps = tap_ps
        self.eye_frac = eye_frac
        self.dq_eye_frac = list(dq_eye_frac) if dq_eye_frac is not None else None
        self.ratio_eye_frac = {}  # ck_div -> width of every DQ at that ratio
        self.default_insertion = insertion is None  # follows the tap size
        if insertion is None:
            insertion = DESKEW_HOME + 0.75 * self.beat_taps(0)
        self.insertion = insertion
        self.skew = list(skew) if skew is not None else [0.0] * 8
        self.edge_noise = edge_noise
        self.drift_period = drift_period  # cycles per tap, 0 for none
        self.drift_sign = drift_sign
        self.drift_start = 0  # PHY cycle at which the drift starts counting
        self.drift_plan = None  # [(cycle, sign), ...] rate changes, instead of drift_start and drift_sign
        self.temp_taps_per_code = temp_taps_per_code
        self.temp_curve = None  # eye shift in taps as a function of the code, instead of the coefficient
        self.temp_code = None
        self.temp_ref = None
        self.sensor_taps = 0.0
        self.step_taps = 0.0

    @classmethod
    def default(cls, rng, **kwargs):
        """Wide eye with strobe code 0 and deskew 16 inside it at both CK ratios."""
        return cls(rng, **kwargs)

    @classmethod
    def strict(cls, rng, **kwargs):
        """Realistic eye: random insertion offset and per-DQ skew, narrow window, noisy edges."""
        params = dict(
            eye_frac=0.55,
            insertion=rng.uniform(-24.0, -4.0),
            skew=[rng.randint(-12, 12) for _ in range(8)],
            edge_noise=2.0,
        )
        params.update(kwargs)
        return cls(rng, **params)

    def beat_taps(self, ck_div):
        return CLK_PS * (1 + ck_div) / self.tap_ps

    def set_temperature(self, code):
        """Sensor code seen by the eye; the eye shifts by the code change times the coefficient."""
        if self.temp_ref is None:
            self.temp_ref = code
        self.temp_code = code
        if self.temp_curve is not None:
            self.sensor_taps = float(self.temp_curve(code) - self.temp_curve(self.temp_ref))
        else:
            self.sensor_taps = (code - self.temp_ref) * self.temp_taps_per_code

    @property
    def jitter(self):
        """RMS sampling jitter in taps (0 for flat edges)."""
        return self.edge_noise / JITTER_SPAN if self.edges == "jitter" else 0.0

    def drift_taps(self, cycle):
        """Whole taps the eye has drifted by ``cycle``."""
        if not self.drift_period:
            return 0
        if self.drift_plan:
            travelled = 0
            for (start, sign), (stop, _) in zip(self.drift_plan, self.drift_plan[1:] + [(cycle, 0)]):
                if start >= cycle:
                    break
                travelled += sign * (min(stop, cycle) - start)
        elif cycle >= self.drift_start:
            travelled = self.drift_sign * (cycle - self.drift_start)
        else:
            return 0
        # Whole taps toward zero, so a reversal steps back only when the drift recrosses a tap
        taps = abs(travelled) // self.drift_period
        return taps if travelled >= 0 else -taps

    def offset(self, cycle):
        return self.drift_taps(cycle) + self.sensor_taps + self.step_taps

    def position(self, bit, strobe, deskew, ck_div, cycle):
        """Sample position of a bit relative to the centre of its own beat's window, in taps."""
        beat = self.beat_taps(ck_div)
        return self.insertion + strobe - deskew - (beat / 2 + self.skew[bit] + self.offset(cycle))

    def centre_code(self, bit, ck_div, cycle, deskew=DESKEW_HOME):
        """Strobe code that places the bit at its eye centre."""
        beat = self.beat_taps(ck_div)
        return beat / 2 + self.skew[bit] + self.offset(cycle) + deskew - self.insertion

    def centre_strobe(self, deskew, ck_div, cycle):
        """Strobe code at the centre of the common window of all DQs with these deskew codes."""
        windows = [self.window(bit, ck_div, cycle, deskew[bit]) for bit in range(8)]
        return (max(low for low, _ in windows) + min(high for _, high in windows)) / 2

    def half_width(self, ck_div, bit=None):
        """Half the window of DQ ``bit``, or of the common width when no bit is given."""
        fraction = self.eye_frac
        if bit is not None and self.dq_eye_frac is not None:
            fraction = self.dq_eye_frac[bit]
        fraction = self.ratio_eye_frac.get(ck_div, fraction)
        return fraction * self.beat_taps(ck_div) / 2

    def in_eye(self, strobe, deskew, ck_div, cycle):
        return all(abs(self.position(i, strobe, deskew[i], ck_div, cycle)) <= self.half_width(ck_div, i)
                   for i in range(8))

    def set_tap(self, tap_ps):
        """Give the delay line a fixed tap size (28 to 52 ps), as a corner run needs."""
        if not TAP_NOMINAL_PS * (1 - TAP_SPREAD) - 1e-9 <= tap_ps <= TAP_NOMINAL_PS * (1 + TAP_SPREAD) + 1e-9:
            raise ValueError(f"tap size {tap_ps} ps outside 28 to 52 ps")
        self.tap_ps = float(tap_ps)
        if self.default_insertion:
            self.insertion = DESKEW_HOME + 0.75 * self.beat_taps(0)

    def window(self, bit, ck_div, cycle, deskew=DESKEW_HOME):
        """First and last strobe code (real-valued) of the bit's intended-beat window."""
        centre = self.centre_code(bit, ck_div, cycle, deskew)
        half = self.half_width(ck_div, bit)
        return centre - half, centre + half

    def truncate(self, edge, ck_div, cycle=0, overshoot=6.0):
        """Move the insertion offset so that at ``ck_div`` the window of the DQ nearest ``edge``
        ("low" for code 0, "high" for code 255) runs ``overshoot`` taps past that code at deskew 16.

        The overshoot is kept above the noisy zone, so the end code itself always passes.
        """
        if overshoot <= self.edge_noise:
            raise ValueError("overshoot must exceed the noisy edge zone")
        if edge == "low":
            lowest = min(self.window(bit, ck_div, cycle)[0] for bit in range(8))
            self.insertion += lowest + overshoot
        elif edge == "high":
            highest = max(self.window(bit, ck_div, cycle)[1] for bit in range(8))
            self.insertion += highest - 255 - overshoot
        else:
            raise ValueError(f"edge must be low or high, not {edge}")
        self.default_insertion = False

    def place_centre(self, centre, ck_div=0, cycle=0):
        """Move the insertion offset so that the common window at ``ck_div`` and deskew 16 is centred
        at strobe code ``centre``."""
        windows = [self.window(bit, ck_div, cycle) for bit in range(8)]
        now = (max(low for low, _ in windows) + min(high for _, high in windows)) / 2
        self.insertion += now - centre
        self.default_insertion = False

    def centre_errors(self, strobe, deskew, ck_div, cycle):
        """Sample position of every DQ against its own eye centre, in taps (positive is late)."""
        return [self.position(i, strobe, deskew[i], ck_div, cycle) for i in range(8)]

    def pick(self, position, ck_div, bit=None):
        """Beat offset whose value the sample of DQ ``bit`` takes, relative to the intended beat."""
        if self.edges == "jitter" and self.edge_noise:
            return self._pick_jitter(position, ck_div, bit)
        beat = self.beat_taps(ck_div)
        half = self.half_width(ck_div, bit)
        nearest = round(position / beat)
        rest = position - nearest * beat
        if abs(rest) <= half:
            return nearest
        side = 1 if rest > 0 else -1
        other = nearest + side
        outside = abs(rest) - half
        before_next = beat - abs(rest) - half
        if self.edge_noise and (outside <= self.edge_noise or before_next <= self.edge_noise):
            return nearest if self.rng.random() < 0.5 else other
        return other if abs(other) > abs(nearest) else nearest

    def _pick_jitter(self, position, ck_div, bit):
        # Sharp windows at the middle of the noisy zone, sampled at a jittered position
        beat = self.beat_taps(ck_div)
        half = self.half_width(ck_div, bit) + self.edge_noise / 2
        sigma = self.jitter
        nearest = round(position / beat)
        rest = abs(position - nearest * beat)
        if min(abs(rest - half), beat - rest - half) < JITTER_REACH * sigma:
            position += self.rng.gauss(0.0, sigma)
            nearest = round(position / beat)
        rest = position - nearest * beat
        if abs(rest) <= half:
            return nearest
        other = nearest + (1 if rest > 0 else -1)
        return other if abs(other) > abs(nearest) else nearest

    def pass_rate(self, position, ck_div, bit=None):
        """Chance that a sample of DQ ``bit`` at ``position`` takes its intended beat."""
        half = self.half_width(ck_div, bit)
        if self.edges == "jitter" and self.edge_noise:
            normal = NormalDist(position, self.jitter)
            half += self.edge_noise / 2
            return normal.cdf(half) - normal.cdf(-half)
        outside = abs(position) - half
        if outside <= 0:
            return 1.0
        return 0.5 if outside <= self.edge_noise else 0.0

    def set_edges(self, edges):
        if edges not in EDGES:
            raise ValueError(f"edges must be one of {EDGES}, not {edges}")
        self.edges = edges


class Burst:
    """State of one CS# assertion at a device."""

    def __init__(self, cs, cycle, long_latency):
        self.cs = cs
        self.start = cycle
        self.end = None
        self.low_cycles = 0
        self.periods = 0
        self.ca = bytearray()
        self.long_latency = long_latency
        self.cmd = None
        self.kind = None  # read, write, pattern, reg, wake, none
        self.word_addr = None
        self.reg = None
        self.wrap_bytes = 0
        self.data_start = None
        self.data_beats = 0
        self.data_periods = 0
        self.level = 0
        self.eye_shift = 0.0  # eye's sensor shift and step at CS# fall
        self.pause_left = 0
        self.plan_step = 0  # entries of the device's pause plan taken in this burst
        self.held = 0  # period slots with CS# low and CK stopped
        self.early_pause = False  # the device paused right after the first data beat
        self.bytes_read = 0
        self.bytes_written = 0
        self.ck_div = None
        self.codes = None  # (strobe, deskew bus) at the first period
        self.wake = False
        self.timing_flagged = False
        self.access_flagged = False
        self.last_return = None  # cycle the last word of the burst came back
        self.strobe_distance = None  # taps from the eye centre as the strobe check found it
        self.record = None  # summary kept by the PHY, once CS# has risen

    def summary(self):
        return dict(cs=self.cs, start=self.start, end=self.end, low_cycles=self.low_cycles,
                    periods=self.periods, cmd=self.cmd, kind=self.kind, word_addr=self.word_addr,
                    long_latency=self.long_latency, data_start=self.data_start,
                    data_periods=self.data_periods, bytes_read=self.bytes_read, held=self.held,
                    bytes_written=self.bytes_written, ck_div=self.ck_div, codes=self.codes,
                    last_return=self.last_return, strobe_distance=self.strobe_distance)


class PsramDevice:
    """One x8 DDR PSRAM device with the project's CA layout.

    Knobs (plain attributes, change them at any time):

    * ``refresh_prob``: chance that a burst in variable-latency mode meets a refresh
      collision (RWDS high during CA, latency doubled).
    * ``force_collision``: list of booleans used, first to last, before drawing.
    * ``pause_prob``, ``pause_len``: chance per read data beat (after the first) of an
      RWDS pause, and its length range in beats.
    * ``pause_plan``: fixed pauses of every read burst, ``[(beats delivered, pause beats), ...]``
      in beat order, or None.
    * ``no_rwds``: fault mode in which RWDS never toggles on reads.
    * ``pulse_min``, ``wake_time``: wake pulse width and wake time in cycles.
    * ``dpd_unknown``: after a deep power-down every byte not written since reads as a
      random value, so no read of it can be checked against older contents.
    * ``collide_after_wake``: the first burst with CK after each wake meets a refresh
      collision (counted in ``wake_collisions``).
    * ``eye``: the read eye of this device (:class:`Eye`).

    ``write_log`` holds every byte written to memory as ``(byte address, value)`` in
    arrival order; ``reg_log`` holds ``(cycle, register, value)``; ``power_log`` holds
    ``(cycle, state)`` at every power state change.
    """

    def __init__(self, phy, cs, rng, size_lg=23):
        self.phy = phy
        self.cs = cs
        self.rng = rng
        self.size = 1 << size_lg
        self.mem = {}
        self.epoch = 0
        self.cfg = CFG_POWER_UP
        self.state = "awake"  # awake, dpd, hs, waking
        self.wake_at = 0
        self.pending_pwr = 0
        self.refresh_prob = 0.25
        self.force_collision = []
        self.pause_prob = 0.0
        self.pause_len = (1, 6)
        self.pause_plan = None
        self.no_rwds = False
        self.pulse_min = 64
        self.wake_time = 1000
        self.dpd_unknown = False  # bytes lost in deep power-down read random until written
        self.collide_after_wake = False  # force a collision on the first access after a wake
        self.wake_collisions = 0
        self.lost = False
        self.power_log = []  # (cycle, state) at every power state change
        self._lost_rng = random.Random(f"lost{cs}")
        self._collide_next = False
        self.write_log = []
        self.reg_log = []
        self.burst = None
        self.eye = None

    # MEMORY
    def peek(self, addr):
        addr %= self.size
        value = self.mem.get(addr)
        if value is None and self.lost and self.dpd_unknown:
            return self._lost_rng.randrange(256)
        return fill_byte(self.cs, addr, self.epoch) if value is None else value

    def read_bytes(self, addr, length):
        return bytes(self.peek(addr + k) for k in range(length))

    def poke(self, addr, data):
        for k, value in enumerate(data):
            self.mem[(addr + k) % self.size] = value

    @property
    def latency(self):
        return decode_cfg(self.cfg)[0]

    @property
    def fixed(self):
        return decode_cfg(self.cfg)[1]

    @property
    def wrap_bytes(self):
        return decode_cfg(self.cfg)[2]

    @property
    def asleep(self):
        return self.state in ("dpd", "hs")

    def fail(self, message):
        self.phy.fail(f"CS{self.cs}: {message}")

    # BURST
    def begin(self, cycle):
        if self.force_collision:
            collision = bool(self.force_collision.pop(0))
        else:
            collision = self.rng.random() < self.refresh_prob
        self.burst = Burst(self.cs, cycle, self.fixed or collision)
        if self.eye is not None:
            self.burst.eye_shift = self.eye.sensor_taps + self.eye.step_taps

    def finish(self, cycle, cut=False):
        """End the burst at CS# rise. A burst ``cut`` by reset may stop anywhere, also inside its CA phase."""
        burst = self.burst
        self.burst = None
        burst.end = cycle
        if burst.periods == 0:
            burst.kind = "wake"
            if self.asleep and burst.low_cycles >= self.pulse_min:
                self.state = "waking"
                self.wake_at = cycle + self.wake_time
                self.power_log.append((cycle, "waking"))
                self._collide_next = self.collide_after_wake
        elif cut:
            pass
        elif burst.periods < CA_PERIODS:
            self.fail(f"CS# rose after {burst.periods} CA periods")
        elif burst.kind == "reg" and burst.periods == CA_PERIODS:
            self.fail("register write without its data period")
        if self.pending_pwr:
            self.state = "dpd" if self.pending_pwr == PWR_DPD else "hs"
            if self.pending_pwr == PWR_DPD:
                self.mem.clear()
                self.epoch += 1
                self.lost = True
            self.pending_pwr = 0
            self.power_log.append((cycle, self.state))
        return burst

    def tick(self, cycle):
        """Power state at the start of a cycle: the wake time ends exactly at ``wake_at``."""
        if self.state == "waking" and cycle >= self.wake_at:
            self.state = "awake"
            self.power_log.append((self.wake_at, "awake"))

    def check_access(self, cycle):
        self.tick(cycle)
        if self.burst.access_flagged or self.state == "awake":
            return
        self.burst.access_flagged = True
        if self.asleep:
            self.fail(f"CK at cycle {cycle} while in {'deep power-down' if self.state == 'dpd' else 'hybrid sleep'}")
        elif self.state == "waking":
            self.fail(f"CK at cycle {cycle}, {self.wake_at - cycle} cycles before the wake time ends")

    def period(self, cycle, dq_out, dq_oe, rwds_out, rwds_oe):
        """One CK period; returns (RWDS levels, the two bus bytes, device drove DQ)."""
        burst = self.burst
        index = burst.periods
        burst.periods += 1
        beats = (dq_out & 0xFF, dq_out >> 8)

        # CA
        if index == 0 and self._collide_next:
            self._collide_next = False
            self.wake_collisions += 1
            burst.long_latency = True
        if index < CA_PERIODS:
            if not dq_oe:
                self.fail(f"CA period {index} without dq_oe")
            if rwds_oe:
                self.fail(f"rwds_oe high in CA period {index}")
            burst.ca += bytes(beats)
            if index == CA_PERIODS - 1:
                self._decode(burst)
            return (3 if burst.long_latency else 0), beats, False

        # REGISTER DATA
        if burst.kind == "reg":
            if index > CA_PERIODS:
                self.fail("register write longer than one data period")
                return 0, beats, False
            if not dq_oe:
                self.fail("register data period without dq_oe")
            self._reg_write(burst.reg, beats[0] << 8 | beats[1], cycle)
            return 0, beats, False

        # LATENCY
        if index < burst.data_start:
            if rwds_oe:
                self.fail(f"rwds_oe high in latency period {index}")
            if burst.kind != "write" and dq_oe:
                self.fail(f"dq_oe high in read latency period {index}")
            return 0, (self.rng.randrange(256), self.rng.randrange(256)), False

        burst.data_periods += 1

        # WRITE DATA
        if burst.kind == "write":
            if not (dq_oe and rwds_oe):
                self.fail(f"write data period {index} without dq_oe and rwds_oe")
            for beat, value in enumerate(beats):
                addr = self._address(burst)
                burst.data_beats += 1
                if not (rwds_out >> beat) & 1:
                    self.mem[addr] = value
                    self.write_log.append((addr, value))
                    burst.bytes_written += 1
            return rwds_out, beats, False

        # READ DATA
        if dq_oe or rwds_oe:
            self.fail(f"controller drives the bus in read data period {index}")
        levels = 0
        out = []
        places = []
        for beat in range(2):
            place = self._address(burst)
            level, value = self._read_beat(burst)
            levels |= level << beat
            out.append(value)
            places.append(place if burst.data_beats and self._address(burst) != place else None)
        self._check_page(burst, places)
        return levels, tuple(out), True

    def _check_page(self, burst, places):
        """A linear read reads past its page only in the second beat of a period whose first beat
        read the last byte of the page."""
        page_lg = self.phy.page_lg[self.cs % 2]
        if page_lg is None or burst.wrap_bytes or burst.kind != "read" or not self.phy.strict_timing:
            return
        home = (2 * burst.word_addr % self.size) >> page_lg
        last = ((home + 1) << page_lg) - 1
        for beat, place in enumerate(places):
            if place is None or place >> page_lg == home:
                continue
            if beat == 1 and places[0] == last:
                continue
            self.fail(f"read burst from byte {2 * burst.word_addr:#x} reads byte {place:#x} past its page")

    def _decode(self, burst):
        ca = burst.ca
        cmd = ca[0]
        burst.cmd = cmd
        burst.word_addr = int.from_bytes(ca[1:5], "big")
        if ca[5] != 0:
            self.fail(f"CA beat 5 is {ca[5]:#04x}, not zero")
        if cmd not in COMMANDS:
            self.fail(f"unknown command {cmd:#04x}")
            burst.kind = "none"
            burst.data_start = 1 << 30
            return
        if cmd == CMD_REG_WR:
            burst.kind = "reg"
            burst.reg = burst.word_addr
            return
        if cmd & CMD_PATTERN:
            burst.kind = "pattern"
        elif cmd & CMD_READ:
            burst.kind = "read"
        else:
            burst.kind = "write"
        burst.wrap_bytes = 0 if cmd & CMD_LINEAR else self.wrap_bytes
        lat = self.latency
        burst.data_start = CA_PERIODS + (2 * lat if burst.long_latency else lat)

    def _address(self, burst):
        start = (2 * burst.word_addr) % self.size
        if burst.wrap_bytes:
            base = start & ~(burst.wrap_bytes - 1)
            return base + (start - base + burst.data_beats) % burst.wrap_bytes
        return (start + burst.data_beats) % self.size

    def _read_beat(self, burst):
        if self.no_rwds:
            return burst.level, self.rng.randrange(256)
        if burst.pause_left:
            burst.pause_left -= 1
            return burst.level, self.rng.randrange(256)
        plan = self.pause_plan if burst.kind == "read" else None
        if plan and burst.plan_step < len(plan) and burst.data_beats == plan[burst.plan_step][0]:
            burst.pause_left = plan[burst.plan_step][1] - 1
            burst.plan_step += 1
            burst.early_pause |= burst.data_beats == 1
            return burst.level, self.rng.randrange(256)
        if burst.data_beats and self.pause_prob and self.rng.random() < self.pause_prob:
            burst.pause_left = self.rng.randint(*self.pause_len) - 1
            burst.early_pause |= burst.data_beats == 1
            return burst.level, self.rng.randrange(256)
        burst.level ^= 1
        if burst.kind == "pattern":
            value = PATTERN[burst.data_beats % len(PATTERN)]
        else:
            value = self.peek(self._address(burst))
        burst.data_beats += 1
        burst.bytes_read += 1
        return burst.level, value

    def _reg_write(self, reg, value, cycle):
        self.reg_log.append((cycle, reg, value))
        if reg == DEV_REG_CFG:
            lat = value & 0x1F
            if not 3 <= lat <= 16:
                self.fail(f"CFG write {value:#06x} with latency {lat}")
                return
            self.cfg = value & 0xFF
        elif reg == DEV_REG_PWR:
            if value not in (0, PWR_DPD, PWR_HS):
                self.fail(f"PWR write {value:#06x}")
                return
            self.pending_pwr = value
        else:
            self.fail(f"write to unknown device register {reg}")


class Period:
    __slots__ = ("seq", "cycle", "due", "device", "levels", "beats", "driven", "ck_div", "burst")

    def __init__(self, seq, cycle, due, device, levels, beats, driven, ck_div, burst=None):
        self.seq = seq
        self.cycle = cycle
        self.due = due
        self.device = device
        self.levels = levels
        self.beats = beats
        self.driven = driven
        self.ck_div = ck_div
        self.burst = burst


def _value(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


class _Pin:
    """Fast reader of one signal: the raw simulator handle when there is one."""

    __slots__ = ("signal", "raw")

    def __init__(self, signal):
        self.signal = signal
        raw = getattr(signal, "_handle", None)
        self.raw = raw if hasattr(raw, "get_signal_val_binstr") else None

    def read(self):
        if self.raw is None:
            return _value(self.signal)
        try:
            return int(self.raw.get_signal_val_binstr(), 2)
        except ValueError:
            return None


class PsramPhy:
    """PHY and the two devices of one channel.

    ``PsramPhy(dut, channel, seed=1)`` binds to ``phy<channel>_*``; ``start()``
    launches its task. Knobs: ``rx_delay`` (cycles, drawn from 4 to 10 when not
    given), ``eye`` ("default", "strict", an :class:`Eye`, or a list of two of
    these, one per device; the tap size is drawn once for the channel's delay
    lines and shared),
    ``cs_max[local_cs]`` (CS# low limit in cycles, None for no check),
    ``cs_hmin[local_cs]`` (CS# high minimum after a burst of that CS),
    ``flush_on_reset`` (drop words in flight while ``rst_n`` is low; when off,
    they are still returned, also after reset ends, and the controller must drop them),
    ``reset_quiet`` (cycles after the end of reset before CS# may first fall),
    ``raise_on_error`` (raise at the first violation, default True),
    ``strict_timing`` (check the burst timing rules: first ``ck_en`` one cycle
    after CS# falls, periods back to back but for the held periods of a read at
    its page end, none of them while a read that starts a resume lead or more
    before its page end sits in a pause after its first data beat, CS# rising
    right after the last period, and read beats inside the page),
    ``page_lg[local_cs]`` (page of the CS, set by ``set_page_lg``).

    Outputs other than CS# and ``ck_en`` that are off their reset values while
    ``rst_n`` is low are kept in ``reset_value_errors`` rather than raised, so
    that a test asks for them explicitly.

    Measurements: ``bursts`` (one summary dict per CS# assertion), ``stats``
    (``cycles``, ``ck_periods``, ``data_periods``, ``cs_low_cycles``,
    ``ck_en_cycles``), ``returned`` (words handed back).
    """

    def __init__(self, dut, channel, seed=1, rx_delay=None, eye=None, device_size_lg=23):
        self.dut = dut
        self.channel = channel
        self.rng = random.Random(f"phy{channel}:{seed}")
        prefix = f"phy{channel}_"
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.sig = {name: getattr(dut, prefix + name) for name in (
            "ck_en", "ck_div", "cs_n", "dq_out", "dq_oe", "rwds_out", "rwds_oe",
            "rx_valid", "rwds_in", "dq_in", "strobe_code", "deskew_code")}
        self.pin = {name: _Pin(signal) for name, signal in self.sig.items()}
        self.pin["rst_n"] = _Pin(dut.rst_n)
        if rx_delay is None:
            rx_delay = self.rng.randint(*RX_DELAY_RANGE)
        self.rx_delay = rx_delay
        self.devices = [PsramDevice(self, 2 * channel + k, random.Random(f"dev{channel}{k}:{seed}"),
                                    device_size_lg) for k in range(2)]
        tap_ps = TAP_NOMINAL_PS * (1.0 + self.rng.uniform(-TAP_SPREAD, TAP_SPREAD))
        eyes = eye if isinstance(eye, (list, tuple)) else [eye, eye]
        for device, choice in zip(self.devices, eyes):
            rng = random.Random(f"eye{device.cs}:{seed}")
            if choice is None or choice == "default":
                choice = Eye.default(rng, tap_ps=tap_ps)
            elif choice == "strict":
                choice = Eye.strict(rng, tap_ps=tap_ps)
            device.eye = choice
        self.cs_max = [None, None]
        self.cs_hmin = [None, None]
        self.page_lg = [None, None]
        self.flush_on_reset = True
        self.reset_quiet = RESET_QUIET
        self._release = None
        self._was_in_reset = False
        self.raise_on_error = True
        self.strict_timing = True
        self.strobe_limit = None  # taps from the eye centre allowed at read and write bursts, None for no check
        self.strobe_worst = {}  # global CS -> largest strobe distance from the eye centre at a read or write burst
        self.strobe_checked = 0  # read and write bursts measured
        self.strobe_distances = {}  # global CS -> signed strobe distance of every measured burst
        self.strobe_misses = []  # bursts past strobe_limit
        self.strobe_defer = False  # keep misses for the test instead of failing at the first
        self.check_probe_return = False  # no CS# fall while a word of the last pattern read is pending
        self.check_probe_codes = False  # every word of a pattern read sampled with that read's own codes
        self.probe_words_checked = 0
        self._probe_seq = None
        self.errors = []
        self.reset_value_errors = []
        self.bursts = []
        self.returned = 0
        self.stats = dict(cycles=0, ck_periods=0, data_periods=0, cs_low_cycles=0, ck_en_cycles=0)
        self.cycle = 0
        self._pending = deque()
        self._recent = {}
        self._seq = 0
        self._cs_prev = 3
        self._codes_prev = None
        self._ck_div_prev = None
        self._period_end = 0
        self._high_since = 0
        self._reset_flagged = False
        self._reset_noted = False
        self._high_limit = None
        self._rx_driven = None
        self._task = None

    def start(self):
        self._rx_driven = None
        self.sig["rwds_in"].value = 0
        self.sig["dq_in"].value = 0
        self._drive(0, 0, 0)
        self._task = cocotb.start_soon(self._run())
        return self._task

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def fail(self, message):
        text = f"phy{self.channel} cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)
        if self.raise_on_error:
            raise ModelError(text)

    def device(self, cs):
        """Device by global CS index."""
        return self.devices[cs - 2 * self.channel]

    def set_cs_max(self, local_cs, cycles):
        self.cs_max[local_cs] = cycles

    def forget_limits(self):
        """Drop the CS# limits and pages, as after a controller reset."""
        self.cs_max = [None, None]
        self.cs_hmin = [None, None]
        self.page_lg = [None, None]
        self._high_limit = None

    def set_page_lg(self, local_cs, page_lg):
        """Page of the CS as the controller has it (``2^page_lg`` bytes), None for no page."""
        self.page_lg[local_cs] = page_lg

    def set_cs_hmin(self, local_cs, cycles):
        """CS# high minimum that applies after a burst of this CS ends."""
        self.cs_hmin[local_cs] = cycles

    def idle(self):
        return self._cs_prev == 3 and not self._pending

    # MAIN LOOP
    async def _run(self):
        falling = FallingEdge(self.clk)
        while True:
            await falling
            self.cycle += 1
            self._step()

    def _step(self):
        pin = self.pin
        cycle = self.cycle
        self.stats["cycles"] += 1
        in_reset = pin["rst_n"].read() != 1

        cs_n = pin["cs_n"].read()
        ck_en = pin["ck_en"].read()
        ck_div = pin["ck_div"].read()
        strobe = pin["strobe_code"].read()
        deskew = pin["deskew_code"].read()
        if None in (cs_n, ck_en, ck_div, strobe, deskew):
            if not in_reset:
                self.fail("unknown value on a PHY control output")
            cs_n, ck_en, ck_div = 3, 0, 0
            strobe, deskew = 0, 0
        codes = (strobe, deskew)

        # CODE AND RATIO CHANGES
        if in_reset:
            self._codes_prev = None
            self._ck_div_prev = None
            if self.flush_on_reset:
                self._pending.clear()
                self._probe_seq = None
        else:
            quiet = cs_n == 3 and self._cs_prev == 3 and not self._pending
            if self._codes_prev is not None and codes != self._codes_prev and not quiet:
                self.fail("strobe or deskew code changed while a CS# was low or a word was pending")
            if self._ck_div_prev is not None and ck_div != self._ck_div_prev and not quiet:
                self.fail("ck_div changed while a CS# was low or a word was pending")
            self._codes_prev = codes
            self._ck_div_prev = ck_div

        # RESET VALUES
        if in_reset:
            if (cs_n != 3 or ck_en) and not self._reset_flagged:
                self._reset_flagged = True
                self.fail("CS# low or ck_en high during reset")
            drive = (pin["dq_oe"].read(), pin["rwds_oe"].read())
            if (ck_div or drive != (0, 0) or codes != (0, DESKEW_RESET)) and not self._reset_noted:
                self._reset_noted = True
                self.reset_value_errors.append(
                    f"phy{self.channel} cycle {cycle}: during reset ck_div {ck_div}, dq_oe and rwds_oe {drive}, "
                    f"strobe {strobe}, deskew {deskew:#x}")
        else:
            self._reset_flagged = False
            self._reset_noted = False
            if self._was_in_reset:
                self._release = cycle
        self._was_in_reset = in_reset

        # CHIP SELECTS
        if cs_n == 0:
            self.fail("both CS# low")
        for local in range(2):
            device = self.devices[local]
            device.tick(cycle)
            low = not (cs_n >> local) & 1
            was_low = not (self._cs_prev >> local) & 1
            if low and not was_low:
                if self._high_limit is not None and not in_reset and cycle - self._high_since < self._high_limit:
                    self.fail(f"CS{device.cs} fell {cycle - self._high_since} cycles after the last CS# rise, "
                              f"CS# high minimum is {self._high_limit}")
                if self._release is not None and not in_reset:
                    # One cycle of slack against the synchronizer count, as seen from the falling edge
                    quiet = cycle - (self._release + SYNC_EDGES)
                    if quiet < self.reset_quiet - 1:
                        self.fail(f"CS{device.cs} fell {quiet} cycles after reset ended, "
                                  f"at least {self.reset_quiet} expected")
                    self._release = None
                if self.check_probe_return and self._probe_seq is not None and not in_reset:
                    self.fail(f"CS{device.cs} fell before the word of the last pattern read returned")
                device.begin(cycle)
                if ck_en and self.strict_timing and not in_reset:
                    self.fail(f"CS{device.cs} fell in the cycle of its first ck_en")
            if low:
                burst = device.burst
                burst.low_cycles += 1
                self.stats["cs_low_cycles"] += 1
                limit = self.cs_max[local]
                if limit is not None and burst.low_cycles == limit + 1:
                    self.fail(f"CS{device.cs} low for more than {limit} cycles")
                if self.strict_timing and not in_reset and was_low:
                    self._check_burst_timing(device, burst, cycle, ck_en)
            elif was_low:
                if cycle < self._period_end and not in_reset:
                    self.fail(f"CS{device.cs} rose inside a CK period")
                finished = device.finish(cycle, cut=in_reset)
                if finished.kind == "pattern":
                    self._probe_seq = self._seq - 1
                if finished.kind in ("read", "write") and not in_reset:
                    self._check_strobe(device, finished)
                record = finished.summary()
                record["hmin"] = self.cs_hmin[local] or 0
                finished.record = record
                self.bursts.append(record)
                self._high_since = cycle
                self._high_limit = self.cs_hmin[local]
        self._cs_prev = cs_n

        # CK PERIOD
        if ck_en:
            self.stats["ck_en_cycles"] += 1
            self._period(cycle, cs_n, ck_div)

        # RETURNED WORD
        if self._pending and self._pending[0].due <= cycle:
            word = self._pending.popleft()
            if word.burst is not None:
                word.burst.last_return = cycle
                if word.burst.record is not None:
                    word.burst.record["last_return"] = cycle
            if self._probe_seq is not None and word.seq >= self._probe_seq:
                self._probe_seq = None
            self.returned += 1
            if self.check_probe_codes and word.burst is not None and word.burst.kind == "pattern" and not in_reset:
                self.probe_words_checked += 1
                if word.burst.codes != codes:
                    self.fail(f"word {word.seq} of the CS{word.device} pattern read from cycle {word.burst.start} "
                              f"sampled with strobe {strobe} and deskew {deskew:#x}, the read's codes are "
                              f"{word.burst.codes[0]} and {word.burst.codes[1]:#x}")
            rwds, dq = self._sample(word, strobe, deskew, cycle)
            self._drive(1, rwds, dq)
        else:
            self._drive(0, 0, 0)

    def _check_strobe(self, device, burst):
        """Distance of the burst's strobe code from the eye centre, at the cycle the burst started."""
        if burst.ck_div is None or burst.codes is None or None in burst.codes:
            return
        strobe, deskew_bus = burst.codes
        deskew = [(deskew_bus >> (5 * i)) & 0x1F for i in range(8)]
        # The eye's sensor shift and steps are kept as of now, so take back what moved since the start
        eye = device.eye
        moved = eye.sensor_taps + eye.step_taps - burst.eye_shift
        distance = strobe - (eye.centre_strobe(deskew, burst.ck_div, burst.start) - moved)
        burst.strobe_distance = distance
        self.strobe_checked += 1
        self.strobe_distances.setdefault(device.cs, []).append(distance)
        if abs(distance) > abs(self.strobe_worst.get(device.cs, 0.0)):
            self.strobe_worst[device.cs] = distance
        if self.strobe_limit is not None and abs(distance) > self.strobe_limit:
            text = (f"CS{device.cs} {burst.kind} burst at cycle {burst.start}: strobe {strobe} is "
                    f"{distance:+.2f} taps from the eye centre, limit {self.strobe_limit}")
            self.strobe_misses.append(text)
            if not self.strobe_defer:
                self.fail(text)

    def _check_burst_timing(self, device, burst, cycle, ck_en):
        if burst.timing_flagged:
            return
        if burst.periods == 0:
            if cycle == burst.start + 1 and not ck_en:
                burst.wake = True
            elif burst.wake and ck_en:
                burst.timing_flagged = True
                self.fail(f"CS{device.cs}: ck_en during a CS# pulse that started without CK")
        elif cycle == self._period_end and not ck_en:
            if self._may_hold(device, burst, cycle):
                burst.held += 1
                self._period_end += 2 * (1 + burst.ck_div)
                self._check_lead_hold(device, burst)
                return
            burst.timing_flagged = True
            self.fail(f"CS{device.cs}: no ck_en and CS# still low when period {burst.periods} ended")

    def _check_lead_hold(self, device, burst):
        """A read that starts a resume lead or more before its page end clocks through a pause that follows its
        first data beat, so it holds no period before the device brings its second byte."""
        if not burst.early_pause or burst.data_beats >= 2:
            return
        start = 2 * burst.word_addr % device.size
        room = (((start >> self.page_lg[device.cs % 2]) + 1) << self.page_lg[device.cs % 2]) - start
        lead = lead_bytes(self.rx_delay, burst.ck_div)
        if room >= lead:
            burst.timing_flagged = True
            self.fail(f"CS{device.cs}: read burst from byte {start:#x}, {room} bytes before its page end, holds "
                      f"period {burst.periods} during the pause after its first data beat (lead {lead} bytes)")

    def _may_hold(self, device, burst, cycle):
        """A linear read whose clocked beats reach the last byte of its page may leave a period slot
        empty while one of its words is in flight, and in the two cycles after the last came back."""
        page_lg = self.page_lg[device.cs % 2]
        if page_lg is None or burst.kind != "read" or burst.wrap_bytes or not burst.data_periods:
            return False
        start = 2 * burst.word_addr % device.size
        page_end = ((start >> page_lg) + 1) << page_lg
        if start + 2 * burst.data_periods < page_end - 1:
            return False
        if any(word.burst is burst for word in self._pending):
            return True
        return burst.last_return is not None and cycle - burst.last_return <= 2

    def _period(self, cycle, cs_n, ck_div):
        if cs_n not in (1, 2):
            self.fail("ck_en high without exactly one CS# low")
            return
        if cycle < self._period_end:
            self.fail("ck_en high before the previous CK period ended")
        self._period_end = cycle + 2 * (1 + ck_div)
        device = self.devices[0 if cs_n == 2 else 1]
        device.check_access(cycle)
        burst = device.burst
        if burst.ck_div is None:
            burst.ck_div = ck_div
            burst.codes = (self.pin["strobe_code"].read(), self.pin["deskew_code"].read())
        pin = self.pin
        dq_out = pin["dq_out"].read() or 0
        dq_oe = pin["dq_oe"].read() or 0
        rwds_out = pin["rwds_out"].read() or 0
        rwds_oe = pin["rwds_oe"].read() or 0
        levels, beats, driven = device.period(cycle, dq_out, dq_oe, rwds_out, rwds_oe)
        self.stats["ck_periods"] += 1
        if burst.data_start is not None and burst.periods > burst.data_start:
            self.stats["data_periods"] += 1
        word = Period(self._seq, cycle, cycle + self.rx_delay, device.cs, levels, beats, driven, ck_div, burst)
        self._recent[self._seq] = beats
        self._recent.pop(self._seq - 16, None)
        self._seq += 1
        self._pending.append(word)

    # EYE
    def _beat_value(self, index):
        beats = self._recent.get(index >> 1)
        if beats is None:
            return self.rng.randrange(256)
        return beats[index & 1]

    def _sample(self, word, strobe, deskew_bus, cycle):
        if not word.driven:
            return word.levels, word.beats[0] | word.beats[1] << 8
        eye = self.device(word.device).eye
        deskew = [(deskew_bus >> (5 * i)) & 0x1F for i in range(8)]
        positions = [eye.position(i, strobe, deskew[i], word.ck_div, cycle) for i in range(8)]

        # Jitter is drawn for every beat, the flat zone once for both beats of the word
        offsets = [eye.pick(position, word.ck_div, bit) for bit, position in enumerate(positions)]
        if eye.jitter:
            offsets = [offsets, [eye.pick(position, word.ck_div, bit) for bit, position in enumerate(positions)]]
        else:
            offsets = [offsets, offsets]
        if not any(offsets[0]) and not any(offsets[1]):
            return word.levels, word.beats[0] | word.beats[1] << 8

        dq = 0
        for beat in range(2):
            index = 2 * word.seq + beat
            value = 0
            for bit, offset in enumerate(offsets[beat]):
                source = word.beats[beat] if offset == 0 else self._beat_value(index + offset)
                value |= source & (1 << bit)
            dq |= value << (8 * beat)
        return word.levels, dq

    def _drive(self, valid, rwds, dq):
        last = self._rx_driven
        if last is None or valid != last[0]:
            self.sig["rx_valid"].value = valid
        if valid and (last is None or (rwds, dq) != last[1:]):
            self.sig["rwds_in"].value = rwds
            self.sig["dq_in"].value = dq
            last = (valid, rwds, dq)
        self._rx_driven = (valid,) + (last[1:] if last else (0, 0))

    # CHECKS FOR TESTS
    def check_write_log(self, cs, expected):
        """Compare the device's write log with ``expected`` [(byte address, value), ...]."""
        log = self.device(cs).write_log
        for index, (seen, want) in enumerate(zip(log, expected)):
            if tuple(seen) != tuple(want):
                raise ModelError(f"CS{cs} write {index}: device saw {seen[1]:#04x} at {seen[0]:#x}, "
                                 f"expected {want[1]:#04x} at {want[0]:#x}")
        if len(log) != len(expected):
            raise ModelError(f"CS{cs}: device saw {len(log)} byte writes, expected {len(expected)}")

    def set_tap(self, tap_ps):
        """Fix the tap size of the channel's delay lines, shared by both devices."""
        for device in self.devices:
            device.eye.set_tap(tap_ps)

    @staticmethod
    def channel_time(record, next_start=None):
        """Channel time of a burst as the probe allowance counts it: from its CS# fall until CS# has been
        high for max(HMIN, 1) cycles and its last word returned 5 cycles before, or until the next
        CS# fall of the channel (``next_start``) when that comes first."""
        free = record["end"] + max(record["hmin"], 1)
        if record["last_return"] is not None:
            free = max(free, record["last_return"] + READ_DRAIN)
        if next_start is not None:
            free = min(free, next_start)
        return free - record["start"]

    def pattern_reads(self, cs, first=0):
        """Summaries of the pattern-read bursts of ``cs`` from burst index ``first`` on."""
        return [burst for burst in self.bursts[first:] if burst["cs"] == cs and burst["cmd"] == CMD_PAT_RD]

    def live_codes(self, cs):
        """Codes and ratio of the last read or write burst of ``cs``, which carry its live codes."""
        for burst in reversed(self.bursts):
            if burst["cs"] == cs and burst["kind"] in ("read", "write") and burst["codes"] is not None:
                strobe, bus = burst["codes"]
                return strobe, [(bus >> (5 * bit)) & 0x1F for bit in range(8)], burst["ck_div"]
        raise ModelError(f"CS{cs}: no read or write burst seen yet, so its live codes are unknown")

    def check_centred(self, cs, tolerance=None, codes=None):
        """Raise unless every DQ of ``cs`` samples within ``tolerance`` taps of its eye centre.

        The default tolerance is one tap plus half the noisy zone, because an edge found
        inside that zone moves the centre a trainer computes by up to half of it.
        ``codes`` is (strobe, deskew list, ck_div). By default the codes of the CS's last read
        or write burst are taken, so a test runs one access after training before the check.
        Returns the eight sample positions.
        """
        eye = self.device(cs).eye
        if tolerance is None:
            tolerance = 1.0 + eye.edge_noise / 2
        strobe, deskew, ck_div = codes if codes is not None else self.live_codes(cs)
        errors = eye.centre_errors(strobe, deskew, ck_div, self.cycle)
        worst = max(range(8), key=lambda bit: abs(errors[bit]))
        if abs(errors[worst]) > tolerance:
            raise ModelError(f"CS{cs}: DQ{worst} samples {errors[worst]:+.2f} taps from its eye centre "
                             f"with strobe {strobe}, deskew {deskew}, ck_div {ck_div} "
                             f"(every DQ: {' '.join(f'{error:+.1f}' for error in errors)}), "
                             f"tolerance {tolerance}")
        return errors
