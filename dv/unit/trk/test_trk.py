"""Drift tracker unit tests: edge loops against an eye stand-in, probe rules, errors and predicted offsets."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from trk_model import DUE_LATENCY, ChannelModel, starved_takes

CLK_NS = 3
CS_COUNT = 2
PRED_LATENCY = 9
COOLDOWN = 6  # quiet cycles after every event, so the model sees events in the tracker's order
READY_WAIT = 4
BOUNDARY_AT = 4  # cycles after the probe is accepted
RESULT_AT = 13
PULSES = ("tr_ld_valid", "rg_code_we", "pm_apply", "pd_valid", "pd_reload", "ch_boundary",
          "dt_res_valid", "dt_op_ready", "pd_req_ready")


def tap_value(code):
    """Predictor stand-in, Q7.8 taps: about one tap per seven codes."""
    return (code - 400) * 37


def field(dut, name, index, width, signed=False):
    value = int(getattr(dut, name).value) >> (index * width) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


class Env:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = ChannelModel()
        self.eye = [(0, 0)] * CS_COUNT
        self.cycle = 0
        self.cooldown = 0
        self.burst_left = 0
        self.burst_rate = 0.0
        self.never_idle = False
        self.last_idle = False
        self.probe = None
        self.actions = []
        self.anytime = []
        self.pred_out = []
        self.req_ready_rate = 0.7
        self.ready_wait = READY_WAIT
        self.idle_while_raised = False  # the slot stays idle until the arbiter takes the probe
        self.hold_ready = False  # the arbiter takes no probe
        self.takes = []  # (cycle, cs, starved)
        self.withdrawn = []  # probes dropped by the tracker before the arbiter took them
        self.errors = [0] * CS_COUNT
        self.retrains = [0] * CS_COUNT
        self.compares = 0
        self.last_code = 0
        self.stale_results = 0

    # SCENARIO ACTIONS
    def load(self, cs, strobe, early, late, align, deskew=None, anytime=False, drift_add=0):
        deskew = self.rng.getrandbits(40) if deskew is None else deskew

        def act():
            dut = self.dut
            dut.tr_ld_valid.value = 1
            dut.tr_ld_cs.value = cs
            dut.tr_ld_strobe.value = strobe
            dut.tr_ld_deskew.value = deskew
            dut.tr_ld_early.value = early
            dut.tr_ld_late.value = late
            dut.tr_ld_align.value = align
            dut.tr_ld_drift_add.value = drift_add & 0x1FF
            self.model.load(cs, strobe, deskew, early, late, align, drift_add)
            if self.probe and self.probe["cs"] == cs:
                self.probe["stale"] = True
        (self.anytime if anytime else self.actions).append(act)

    def firmware(self, cs, strobe, valid):
        deskew = self.rng.getrandbits(40)

        def act():
            dut = self.dut
            dut.rg_code_we.value = 1 << cs
            dut.rg_code_strobe.value = strobe
            dut.rg_code_deskew.value = deskew
            dut.rg_code_valid.value = int(valid)
            self.model.firmware(cs, strobe, deskew, valid, self.last_code)
        self.actions.append(act)

    def apply(self, cs):
        def act():
            self.dut.pm_apply.value = 1 << cs
            self.model.apply(cs)
        self.actions.append(act)

    def enable(self, on):
        def act():
            self.dut.pd_en.value = int(on)
            self.model.enable(on)
            if not on:
                self.pred_out = []
        self.actions.append(act)
        if on:
            def reload():
                self.dut.pd_reload.value = 1
                self.model.reload()
            self.actions.append(reload)

    def sensor(self, code):
        self.pred_out.append((self.cycle, 0, 0, 0, code, tap_value(code)))

    def other_channel(self):
        code = self.rng.randrange(1024)
        self.pred_out.append((self.cycle, 1, 1, self.rng.randrange(2), code, self.rng.randrange(-30000, 30000)))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def quiet(self):
        """Wait until every queued action and prediction has been taken and the channel is quiet."""
        while self.actions or self.anytime or self.pred_out or self.probe or self.cooldown or self.burst_left:
            await FallingEdge(self.dut.clk)
        await self.cycles(2)

    def tracking(self, cs):
        dut = self.dut
        return all((int(dut.cfg_en.value) >> cs & 1, int(dut.cfg_trk_en.value) >> cs & 1,
                    field(dut, "cfg_trk_period", cs, 16), field(dut, "dt_valid", cs, 1),
                    field(dut, "dt_tracked", cs, 1)))

    # CHECKS
    def compare(self):
        dut, model = self.dut, self.model
        self.compares += 1
        for cs in range(CS_COUNT):
            want = model.cs[cs]
            got = {
                "strobe": field(dut, "dt_strobe", cs, 8),
                "early": field(dut, "dt_early", cs, 8),
                "late": field(dut, "dt_late", cs, 8),
                "valid": bool(field(dut, "dt_valid", cs, 1)),
                "tracked": bool(field(dut, "dt_tracked", cs, 1)),
                "deskew": field(dut, "dt_deskew", cs, 40),
                "align": field(dut, "dt_align", cs, 10),
                "pending": field(dut, "dt_pending", cs, 16, signed=True),
                "drift": field(dut, "dt_drift", cs, 9, signed=True),
                "probes": field(dut, "dt_probes", cs, 32),
                "fails": field(dut, "dt_fails", cs, 32),
                "starved": field(dut, "dt_starved", cs, 32),
            }
            expect = {
                "strobe": want.strobe, "early": want.early, "late": want.late, "valid": want.valid,
                "tracked": want.tracked, "deskew": want.deskew, "align": want.align,
                "pending": model.pending(cs), "drift": want.drift, "probes": want.probes,
                "fails": want.fails, "starved": want.starved,
            }
            diff = {k: (got[k], expect[k]) for k in got if got[k] != expect[k]}
            assert not diff, f"cycle {self.cycle} CS{cs}: (got, model) {diff}"
            assert self.errors[cs] == want.errors, f"CS{cs}: {self.errors[cs]} errors, model {want.errors}"

    # CHANNEL AND PREDICTOR STAND-IN
    async def run(self):
        dut, rng, model = self.dut, self.rng, self.model
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            for name in PULSES:
                getattr(dut, name).value = 0
            event = False

            # Error events
            err = int(dut.dt_err.value)
            retrain = int(dut.dt_retrain_req.value)
            for cs in range(CS_COUNT):
                self.errors[cs] += err >> cs & 1
                self.retrains[cs] += retrain >> cs & 1

            # Reference requests, taken only while the predictor is enabled, as the predictor does
            if int(dut.dt_pd_req.value) and int(dut.pd_en.value) and rng.random() < self.req_ready_rate:
                dut.pd_req_ready.value = 1
                code = int(dut.dt_pd_code.value)
                self.pred_out.append((self.cycle + PRED_LATENCY, 1, 0, int(dut.dt_pd_tag.value), code,
                                      tap_value(code)))
                requests = sum(1 for answer in self.pred_out if answer[1] == 1 and answer[2] == 0)
                assert requests <= CS_COUNT, f"cycle {self.cycle}: {requests} reference requests in flight"

            # Probe
            op_valid = int(dut.dt_op_valid.value)
            if self.probe is None and op_valid:
                cs = int(dut.dt_op_cs.value)
                side, want = model.take(cs)
                got = int(dut.dt_op_strobe.value)
                assert got == want, f"cycle {self.cycle}: probe of CS{cs} side {side} at {got}, model {want}"
                assert int(dut.dt_op_deskew.value) == model.cs[cs].deskew
                self.takes.append((self.cycle, cs, not self.last_idle))
                self.probe = {"cs": cs, "side": side, "code": got, "state": "ready", "starved": not self.last_idle,
                              "t": rng.randrange(self.ready_wait), "stale": False}
            elif self.probe and self.probe["state"] == "ready":
                blocked = int(dut.pm_block.value) >> self.probe["cs"] & 1
                if not op_valid:
                    assert blocked or not self.tracking(self.probe["cs"]), \
                        "probe request dropped before it was accepted"
                    self.withdrawn.append(self.probe)
                    self.probe = None
                elif self.probe["t"] == 0 and not blocked and not self.hold_ready:
                    dut.dt_op_ready.value = 1
                    model.issue(self.probe["cs"], self.probe["starved"])
                    self.probe["state"] = "flight"
                    self.probe["t"] = -1
                elif self.probe["t"] > 0:
                    self.probe["t"] -= 1
            elif self.probe:
                self.probe["t"] += 1
                assert not op_valid, "second probe while one is in flight"
                if self.probe["t"] == BOUNDARY_AT:
                    dut.ch_boundary.value = 1
                    model.boundary()
                elif self.probe["t"] == BOUNDARY_AT + COOLDOWN and self.anytime:
                    self.anytime.pop(0)()
                elif self.probe["t"] == RESULT_AT:
                    cs, code = self.probe["cs"], self.probe["code"]
                    low, high = self.eye[cs]
                    fail = not low <= code <= high
                    dut.dt_res_valid.value = 1
                    dut.dt_res_fail.value = int(fail)
                    model.result(cs, self.probe["side"], fail, self.probe["stale"])
                    self.stale_results += int(self.probe["stale"])
                    self.probe = None
                    event = True

            # Other events, one at a time
            if self.probe is None and self.cooldown == 0 and self.burst_left == 0 and not event:
                due = [p for p in self.pred_out if p[0] <= self.cycle]
                if self.actions:
                    self.actions.pop(0)()
                    event = True
                elif due:
                    self.pred_out.remove(due[0])
                    _, src, ch, tag, code, value = due[0]
                    dut.pd_valid.value = 1
                    dut.pd_src.value = src
                    dut.pd_ch.value = ch
                    dut.pd_tag.value = tag
                    dut.pd_code.value = code
                    dut.pd_value.value = value & 0xFFFF
                    if src == 0:
                        dut.pd_last_code.value = code
                        self.last_code = code
                        if model.pd_en:
                            model.prediction(code, value)
                    elif ch == 0 and model.pd_en:
                        model.answer(tag, code, value)
                    event = True
                elif rng.random() < self.burst_rate:
                    self.burst_left = rng.randrange(5, 40)
            if self.probe is None and self.burst_left:
                self.burst_left -= 1
                if self.burst_left == 0:
                    dut.ch_boundary.value = 1
                    model.boundary()
                    event = True

            if event:
                self.cooldown = COOLDOWN
            elif self.cooldown:
                self.cooldown -= 1
            waiting = self.probe is None or (self.idle_while_raised and self.probe["state"] == "ready")
            idle = not self.never_idle and waiting and not self.burst_left and self.cooldown == 0 and \
                not event
            dut.ch_idle_slot.value = int(idle)
            self.last_idle = idle
            if self.cooldown == 1 and self.probe is None:
                self.compare()


async def start(dut, seed, period=(64, 80), starve=(256, 256), min_eye=(8, 8), auto=(0, 0)):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.ch_id.value = 0
    dut.cfg_en.value = 3
    dut.cfg_trk_en.value = 3
    dut.cfg_trk_auto.value = auto[0] | auto[1] << 1
    dut.cfg_trk_period.value = period[0] | period[1] << 16
    dut.cfg_trk_starve.value = starve[0] | starve[1] << 16
    dut.cfg_trk_min_eye.value = min_eye[0] | min_eye[1] << 8
    for name in PULSES + ("pd_en", "pd_src", "pd_ch", "pd_tag", "pd_code", "pd_value", "pd_last_code",
                          "rg_code_strobe", "rg_code_deskew", "rg_code_valid", "tr_ld_cs", "tr_ld_strobe",
                          "tr_ld_deskew", "tr_ld_early", "tr_ld_late", "tr_ld_align", "tr_ld_drift_add", "pm_block",
                          "ch_idle_slot", "dt_res_fail"):
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env = Env(dut, rng)
    env.model.min_eye = list(min_eye)
    cocotb.start_soon(env.run())
    return env, rng


async def drift_eyes(env, steps, interval, moves):
    """Shift each eye by its move every interval cycles."""
    for _ in range(steps):
        await env.cycles(interval)
        env.eye = [(lo + move, hi + move) for (lo, hi), move in zip(env.eye, moves)]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def edge_loops(dut):
    """Both edges of both CS follow drifting eyes through idle-slot probes; the strobe stays centred."""
    env, rng = await start(dut, 21)
    env.burst_rate = 0.03
    env.eye = [(100, 140), (50, 110)]
    env.load(0, 120, 90, 150, 300)
    env.load(1, 80, 60, 100, 310)
    await drift_eyes(env, 30, 400, (1, -1))
    await env.quiet()
    for cs, (low, high) in enumerate(env.eye):
        strobe = field(dut, "dt_strobe", cs, 8)
        assert abs(strobe - (low + high) // 2) <= 2, f"CS{cs} strobe {strobe}, eye {low}..{high}"
        assert env.model.cs[cs].probes > 60
        assert env.model.cs[cs].drift != 0
    assert env.compares > 100


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def steady_drift(dut):
    """Eyes drifting 4 taps per 3 probes of each edge, faster than a one-tap loop can follow: the edge rates
    take up the drift, and once they have settled the strobe stays within two taps of the centre."""
    env, rng = await start(dut, 36, period=(64, 64))
    env.burst_rate = 0.03
    env.eye = [(100, 140), (90, 130)]
    env.load(0, 120, 100, 140, 300)
    env.load(1, 110, 90, 130, 310)
    await env.quiet()
    worst = [0.0, 0.0]
    for step in range(80):
        await env.cycles(96)
        env.eye = [(low + move, high + move) for (low, high), move in zip(env.eye, (1, -1))]
        if step < 30:
            continue
        for cs, (low, high) in enumerate(env.eye):
            distance = abs(field(dut, "dt_strobe", cs, 8) - (low + high) / 2)
            worst[cs] = max(worst[cs], distance)
    await env.quiet()
    assert max(worst) <= 2, f"strobe up to {worst} taps from the centre"
    rates = [env.model.cs[0].rate, env.model.cs[1].rate]
    assert min(rates[0]) > 2 and max(rates[1]) < -2, f"edge rates {rates}"
    assert env.compares > 100


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_period(dut):
    """With idle slots only, the probes of one CS come exactly one period apart, alternating sides."""
    env, rng = await start(dut, 22, period=(97, 0))
    env.eye = [(100, 140), (0, 0)]
    env.load(0, 120, 100, 140, 0)
    env.load(1, 120, 100, 140, 0)
    await env.cycles(2000)
    await env.quiet()
    takes = [c for c, cs, _ in env.takes if cs == 0]
    assert len(takes) >= 15
    assert all(b - a == 97 for a, b in zip(takes, takes[1:])), f"take intervals {set(b - a for a, b in zip(takes, takes[1:]))}"
    assert not [t for t in env.takes if t[1] == 1], "probe with a period of zero"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probes_take_turns(dut):
    """Both CS due together with a slow arbiter: one probe at a time, each on its own codes."""
    env, rng = await start(dut, 28, period=(64, 64))
    env.ready_wait = 30
    env.idle_while_raised = True
    env.eye = [(100, 140), (60, 90)]
    env.load(0, 120, 100, 140, 0)
    env.load(1, 75, 60, 90, 0)
    await env.cycles(4000)
    await env.quiet()
    counts = [sum(1 for t in env.takes if t[1] == cs) for cs in range(CS_COUNT)]
    assert min(counts) >= 20, f"takes per CS {counts}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def min_eye_errors(dut):
    """A narrow eye raises one error per event; automatic retraining follows only where enabled."""
    env, rng = await start(dut, 23, period=(40, 50), min_eye=(8, 8), auto=(1, 0))
    env.eye = [(120, 123), (118, 121)]
    env.load(0, 121, 110, 135, 0)
    env.load(1, 119, 105, 130, 0)
    await env.cycles(3000)
    env.eye = [(100, 160), (90, 150)]
    await env.cycles(5000)
    env.eye = [(130, 133), (118, 121)]
    await env.cycles(4000)
    await env.quiet()
    assert env.errors[0] >= 2 and env.errors[1] >= 2, f"errors {env.errors}"
    assert env.retrains == [env.errors[0], 0], f"retrain requests {env.retrains}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_stops(dut):
    """No probe for a CS that is blocked, disabled, untracked, or with tracking off."""
    env, rng = await start(dut, 24, period=(60, 70))
    env.burst_rate = 0.02
    env.eye = [(100, 140), (90, 130)]
    env.load(0, 120, 100, 140, 0)
    env.load(1, 110, 90, 130, 0)
    await env.cycles(1000)

    async def window(length):
        await env.quiet()
        first = len(env.takes)
        await env.cycles(length)
        await env.quiet()
        return [t[1] for t in env.takes[first:]]

    dut.pm_block.value = 1
    got = await window(1500)
    assert 0 not in got and 1 in got, "probe while pm_block"
    dut.pm_block.value = 0
    dut.cfg_trk_en.value = 2
    got = await window(1500)
    assert 0 not in got and 1 in got, "probe with tracking off"
    dut.cfg_trk_en.value = 3
    dut.cfg_en.value = 1
    got = await window(1500)
    assert 1 not in got and 0 in got, "probe of a disabled CS"
    dut.cfg_en.value = 3
    env.firmware(1, 77, True)
    got = await window(1500)
    assert 1 not in got and 0 in got, "probe of an untracked CS"
    env.firmware(0, 66, False)
    got = await window(1500)
    assert not got, "probe of an invalid CS"
    env.load(1, 110, 90, 130, 0)
    got = await window(1500)
    assert 1 in got, "no probe after a load"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def starved_probes(dut):
    """Without idle slots a due probe goes out once it has waited the starvation time, and is counted."""
    env, rng = await start(dut, 25, period=(200, 260), starve=(300, 500))
    env.never_idle = True
    env.burst_rate = 1.0
    env.eye = [(100, 140), (90, 130)]
    env.load(0, 120, 100, 140, 0)
    env.load(1, 110, 90, 130, 0)
    await env.cycles(6000)
    await env.quiet()
    assert len(env.takes) >= 8
    assert all(starved for _, _, starved in env.takes)
    # Each probe waited at least its starvation time after the previous one was due
    for cs, starve in ((0, 300), (1, 500)):
        takes = [c for c, c_cs, _ in env.takes if c_cs == cs]
        assert takes and all(b - a >= starve for a, b in zip(takes, takes[1:]))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def predicted_offsets(dut):
    """Reference on enable and after loads, pending offsets one tap per update, whole offset on apply."""
    env, rng = await start(dut, 26, period=(300, 350))
    env.burst_rate = 0.05
    env.eye = [(60, 200), (60, 200)]
    env.load(0, 120, 100, 140, 300)
    env.load(1, 110, 90, 130, 310)
    await env.quiet()

    # Enabling never moves a trained strobe by itself
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    assert env.model.pending(0) == 0
    strobes = [field(dut, "dt_strobe", cs, 8) for cs in range(CS_COUNT)]
    await env.cycles(500)
    await env.quiet()

    # A new sensor code gives a pending offset that the boundaries work off
    env.sensor(420)
    env.other_channel()
    await env.cycles(30)
    assert env.model.pending(0) != 0 or env.model.pending(1) != 0
    await env.cycles(3000)
    await env.quiet()
    assert env.model.pending(0) == 0 and env.model.pending(1) == 0, "offset left after many boundaries"
    assert [field(dut, "dt_strobe", cs, 8) for cs in range(CS_COUNT)] != strobes

    # No boundaries: the whole offset goes at once on apply
    env.burst_rate = 0.0
    dut.cfg_trk_en.value = 0
    env.sensor(250)
    await env.quiet()
    before = [env.model.pending(cs) for cs in range(CS_COUNT)]
    assert abs(before[1]) > 3
    env.apply(1)
    await env.quiet()
    assert env.model.pending(1) == 0 and env.model.pending(0) == before[0]

    # An apply right after a load waits for the new reference; a second load drops the first answer
    env.load(0, 130, 110, 150, 600)
    env.apply(0)
    env.load(1, 100, 80, 120, 700)
    env.load(1, 101, 81, 121, 650)
    await env.quiet()
    for cs in range(CS_COUNT):
        assert env.model.cs[cs].ref is not None
    assert env.model.pending(0) == 0

    # Disable clears every offset, a new enable recomputes the references
    env.sensor(700)
    await env.quiet()
    env.enable(False)
    await env.quiet()
    env.enable(True)
    env.sensor(700)
    for _ in range(4):
        env.other_channel()
    await env.quiet()
    dut.cfg_trk_en.value = 3
    env.burst_rate = 0.05
    await env.cycles(2000)
    await env.quiet()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def stale_probe_result(dut):
    """A load while a probe is in flight keeps the loaded codes; the result only counts."""
    env, rng = await start(dut, 27, period=(50, 0))
    env.eye = [(100, 140), (0, 0)]
    env.load(0, 120, 100, 140, 0)
    await env.cycles(200)
    for strobe in (90, 150, 110):
        env.load(0, strobe, strobe - 20, strobe + 20, 0, anytime=True)
        await env.quiet()
    assert env.stale_results == 3
    await env.cycles(1000)
    await env.quiet()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_grid(dut):
    """Starved probes keep the PERIOD grid, also when a take lands on a due point and across a block."""
    period = 100
    env, rng = await start(dut, 29, period=(period, 0), starve=(period - 2, 256))
    env.never_idle = True
    env.burst_rate = 1.0
    env.eye = [(100, 140), (0, 0)]
    env.load(0, 120, 100, 140, 0)

    async def phase(length):
        first = len(env.takes)
        await env.cycles(length)
        return [c for c, cs, starved in env.takes[first:] if cs == 0 and starved]

    # Each take falls on the next due point, which must stay due
    takes = await phase(1500)
    assert len(takes) >= 12
    assert takes == starved_takes(takes[0], period, period - 2, len(takes)), f"takes {takes}"
    grid_point = takes[0] - (period - 2) - DUE_LATENCY

    # Shorter starvation time, same grid
    dut.cfg_trk_starve.value = 30 | 256 << 16
    await env.cycles(period)
    takes = await phase(1500)
    assert takes == starved_takes(takes[0], period, 30, len(takes)), f"takes {takes}"
    assert (takes[0] - 30 - DUE_LATENCY - grid_point) % period == 0, "grid moved with the starvation time"

    # A block drops due probes but not the grid
    await env.quiet()
    dut.pm_block.value = 1
    await env.cycles(3 * period + 37)
    dut.pm_block.value = 0
    after = await phase(800)
    assert after and all((c - takes[0]) % period == 0 for c in after), f"grid shifted by the block: {after}"
    await env.quiet()
    assert not env.withdrawn


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def withdrawn_probe(dut):
    """A probe waiting for the arbiter is withdrawn when its CS is blocked; it is neither run nor counted."""
    env, rng = await start(dut, 30, period=(60, 0))
    env.eye = [(100, 140), (0, 0)]
    env.load(0, 120, 100, 140, 0)
    await env.cycles(400)
    await env.quiet()
    for attempt in range(3):
        env.hold_ready = True
        while env.probe is None or env.probe["state"] != "ready":
            await env.cycles(1)
        side = env.probe["side"]
        probes = field(dut, "dt_probes", 0, 32)
        await env.cycles(rng.randrange(1, 10))
        dut.pm_block.value = 1
        await env.cycles(3)
        assert env.probe is None and len(env.withdrawn) == attempt + 1, "blocked probe still requested"
        assert int(dut.dt_op_valid.value) == 0
        await env.cycles(200)
        assert field(dut, "dt_probes", 0, 32) == probes
        assert not [t for t in env.takes if t[0] > env.cycle - 190], "probe taken while blocked"
        dut.pm_block.value = 0
        env.hold_ready = False
        # The next probe takes the side of the withdrawn one
        while env.probe is None:
            await env.cycles(1)
        assert env.probe["side"] == side
        await env.quiet()
    assert env.model.cs[0].probes == field(dut, "dt_probes", 0, 32)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def result_moves_once(dut):
    """With the strobe off centre and a pending offset, each probe result moves the strobe by one tap only."""
    env, rng = await start(dut, 31, period=(40, 0))
    env.eye = [(60, 200), (0, 0)]
    env.load(0, 112, 100, 150, 300)
    await env.quiet()
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    env.sensor(700)
    await env.cycles(4000)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.follows >= 5 and cs.result_steps >= 5, f"follows {cs.follows}, result steps {cs.result_steps}"
    assert env.model.pending(0) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reference_wait(dut):
    """After a load the pending offset stays zero until the reference arrives, then uses the latest prediction."""
    env, rng = await start(dut, 32, period=(300, 300))
    dut.cfg_trk_en.value = 0
    env.eye = [(60, 200), (60, 200)]
    env.load(0, 120, 100, 140, 300)
    env.load(1, 110, 90, 130, 300)
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    env.sensor(420)
    await env.quiet()
    assert env.model.pending(0) > 10 and field(dut, "dt_pending", 0, 16, signed=True) == env.model.pending(0)

    env.req_ready_rate = 0.0
    env.load(0, 125, 105, 145, 360)
    env.sensor(520)
    while env.actions:
        await env.cycles(1)
    await env.cycles(3)
    for _ in range(300):
        await env.cycles(1)
        assert field(dut, "dt_pending", 0, 16, signed=True) == 0, f"cycle {env.cycle}: offset before the reference"
    assert env.model.cs[0].awaiting
    assert field(dut, "dt_pending", 1, 16, signed=True) == env.model.pending(1) != 0
    env.req_ready_rate = 1.0
    for _ in range(100):
        await env.cycles(1)
        assert field(dut, "dt_pending", 0, 16, signed=True) == env.model.pending(0) or env.cooldown
    assert not env.model.cs[0].awaiting
    await env.quiet()
    want = (tap_value(520) - tap_value(360) + 128) >> 8
    assert env.model.pending(0) == want == field(dut, "dt_pending", 0, 16, signed=True)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def firmware_reference(dut):
    """A firmware write starts with no offset against the latest prediction; later predictions move it."""
    env, rng = await start(dut, 33, period=(200, 0))
    env.burst_rate = 0.05
    env.eye = [(60, 200), (0, 0)]
    env.load(0, 120, 100, 140, 300)
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    env.sensor(440)
    await env.quiet()
    assert env.model.pending(0) != 0 or env.model.cs[0].strobe != 120
    env.firmware(1, 77, True)
    await env.quiet()
    assert env.model.cs[1].ref == tap_value(440) and field(dut, "dt_pending", 1, 16, signed=True) == 0
    assert field(dut, "dt_align", 1, 10) == 440
    env.sensor(380)
    await env.cycles(3000)
    await env.quiet()
    assert field(dut, "dt_strobe", 1, 8) == 77 + ((tap_value(380) - tap_value(440) + 128) >> 8)
    assert not field(dut, "dt_tracked", 1, 1)

    # A write cancels a reference request that still waits for the predictor, whose answer is then dropped
    env.req_ready_rate = 0.0
    env.load(1, 100, 80, 120, 410)
    env.firmware(1, 95, True)
    while env.actions:
        await env.cycles(1)
    await env.cycles(20)
    env.req_ready_rate = 1.0
    await env.cycles(40)
    await env.quiet()
    assert env.model.cs[1].ref == tap_value(380) and not env.model.cs[1].awaiting

    # Before any prediction the write asks for the reference of the last sensor code
    env.enable(False)
    env.enable(True)
    env.firmware(1, 90, True)
    await env.quiet()
    assert env.model.cs[1].align == 380 and env.model.cs[1].ref == tap_value(380)
    env.sensor(300)
    await env.cycles(3000)
    await env.quiet()
    assert field(dut, "dt_strobe", 1, 8) == 90 + ((tap_value(300) - tap_value(380) + 128) >> 8)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reload_at_take(dut):
    """A load in the cycle the probe is taken leaves the probe on the old codes, so its result is dropped."""
    rng = random.Random(34)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + ("rst_n", "ch_id", "cfg_trk_auto", "pd_en", "pd_src", "pd_ch", "pd_tag", "pd_code",
                          "pd_value", "pd_last_code", "rg_code_strobe", "rg_code_deskew", "rg_code_valid",
                          "tr_ld_cs", "tr_ld_align", "tr_ld_drift_add", "pm_block", "ch_idle_slot",
                          "dt_res_fail"):
        getattr(dut, name).value = 0
    dut.cfg_en.value = 1
    dut.cfg_trk_en.value = 1
    dut.cfg_trk_period.value = 20
    dut.cfg_trk_starve.value = 0xFFFF
    dut.cfg_trk_min_eye.value = 8
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    model = ChannelModel()
    codes = [(120, 100, 140), (150, 130, 170)]
    deskew = [rng.getrandbits(40) for _ in codes]

    async def load(index):
        strobe, early, late = codes[index]
        dut.tr_ld_valid.value = 1
        dut.tr_ld_strobe.value = strobe
        dut.tr_ld_early.value = early
        dut.tr_ld_late.value = late
        dut.tr_ld_deskew.value = deskew[index]
        model.load(0, strobe, deskew[index], early, late, 0)
        await FallingEdge(dut.clk)
        dut.tr_ld_valid.value = 0

    await load(0)
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert int(dut.dt_op_valid.value) == 0
    side, old_code = model.take(0)
    await load(1)
    dut.ch_idle_slot.value = 1
    await FallingEdge(dut.clk)
    dut.ch_idle_slot.value = 0
    assert int(dut.dt_op_valid.value) == 1, "probe not taken with the load"
    assert int(dut.dt_op_strobe.value) == old_code and int(dut.dt_op_deskew.value) == deskew[0]
    dut.dt_op_ready.value = 1
    model.issue(0, False)
    await FallingEdge(dut.clk)
    dut.dt_op_ready.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    dut.dt_res_valid.value = 1
    dut.dt_res_fail.value = 0
    model.result(0, side, False, stale=True)
    await FallingEdge(dut.clk)
    dut.dt_res_valid.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    want = model.cs[0]
    got = (field(dut, "dt_strobe", 0, 8), field(dut, "dt_early", 0, 8), field(dut, "dt_late", 0, 8),
           field(dut, "dt_probes", 0, 32), field(dut, "dt_fails", 0, 32))
    assert got == (want.strobe, want.early, want.late, want.probes, want.fails) == (150, 130, 170, 1, 0), got


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def load_drift_term(dut):
    """A load adds its signed drift term to R, saturating, on top of the moves of the edge loops."""
    env, rng = await start(dut, 35, period=(50, 60))
    env.burst_rate = 0.03
    env.eye = [(100, 140), (90, 130)]
    env.load(0, 110, 100, 140, 0, drift_add=7)
    env.load(1, 110, 90, 130, 0, drift_add=-20)
    await env.cycles(1500)
    await env.quiet()
    assert env.model.cs[0].drift != 7, "no follow move counted"
    for add in (200, 200, -3, -255, -255, -255, 1):
        env.load(rng.randrange(2), 110, 90, 130, 0, drift_add=add)
        await env.quiet()
        await env.cycles(rng.randrange(200))
    await env.quiet()
    drifts = [field(dut, "dt_drift", cs, 9, signed=True) for cs in range(CS_COUNT)]
    assert drifts == [env.model.cs[cs].drift for cs in range(CS_COUNT)]
    assert env.compares > 10


async def bare_start(dut, period):
    """Reset with CS0 enabled and tracked at (120, 100, 140), and the channel left to the test."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + ("rst_n", "ch_id", "cfg_trk_auto", "pd_en", "pd_src", "pd_ch", "pd_tag", "pd_code",
                          "pd_value", "pd_last_code", "rg_code_strobe", "rg_code_deskew", "rg_code_valid",
                          "tr_ld_cs", "tr_ld_deskew", "tr_ld_align", "tr_ld_drift_add", "pm_block",
                          "ch_idle_slot", "dt_res_fail"):
        getattr(dut, name).value = 0
    dut.cfg_en.value = 1
    dut.cfg_trk_en.value = 1
    dut.cfg_trk_period.value = period
    dut.cfg_trk_starve.value = 0xFFFF
    dut.cfg_trk_min_eye.value = 8
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.tr_ld_valid.value = 1
    dut.tr_ld_strobe.value = 120
    dut.tr_ld_early.value = 100
    dut.tr_ld_late.value = 140
    await FallingEdge(dut.clk)
    dut.tr_ld_valid.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def untracked_probe_withdrawn(dut):
    """A probe waiting for the arbiter is withdrawn when its CS stops tracking, and never runs."""
    await bare_start(dut, 20)
    stops = (("cfg_trk_en", 0), ("cfg_trk_period", 0), ("cfg_en", 0))
    for name, value in stops:
        dut.ch_idle_slot.value = 1
        for _ in range(100):
            await FallingEdge(dut.clk)
            if int(dut.dt_op_valid.value):
                break
        dut.ch_idle_slot.value = 0
        assert int(dut.dt_op_valid.value), "no probe taken"
        await FallingEdge(dut.clk)
        restore = int(getattr(dut, name).value)
        getattr(dut, name).value = value
        for _ in range(3):
            await FallingEdge(dut.clk)
        assert not int(dut.dt_op_valid.value), f"probe still requested with {name} = {value}"
        dut.dt_op_ready.value = 1
        for _ in range(40):
            await FallingEdge(dut.clk)
        dut.dt_op_ready.value = 0
        assert field(dut, "dt_probes", 0, 32) == 0, f"probe ran with {name} = {value}"
        getattr(dut, name).value = restore
        await FallingEdge(dut.clk)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def shortened_period(dut):
    """A shorter PERIOD takes effect at once, rather than after the remaining count of the old one."""
    await bare_start(dut, 4000)
    dut.ch_idle_slot.value = 1
    for _ in range(300):
        await FallingEdge(dut.clk)
        assert not int(dut.dt_op_valid.value), "probe before the first due point"
    dut.cfg_trk_period.value = 40
    wait = 0
    while not int(dut.dt_op_valid.value):
        await FallingEdge(dut.clk)
        wait += 1
        assert wait <= 40 + DUE_LATENCY + 2, "no probe within the new PERIOD"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def apply_reported_after_move(dut):
    """An apply that meets a reference request still out waits for the answer. dt_applied is
    low from the apply until the codes have moved by the whole offset, so the power manager
    cannot let a verify read them earlier (DR-58)."""
    env, rng = await start(dut, 41, period=(300, 350))
    env.eye = [(60, 200), (60, 200)]
    env.load(0, 120, 100, 140, 300)
    env.load(1, 110, 90, 130, 310)
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    dut.cfg_trk_en.value = 0
    watch = {"pulse": None, "report": None, "codes": None, "bad": []}

    # The pulse is seen here in its own cycle or the next, depending on the order of the
    # coroutines, so the flag is only required high before it and low after it
    async def monitor():
        while True:
            await FallingEdge(dut.clk)
            applied = field(dut, "dt_applied", 0, 1)
            if watch["pulse"] is None:
                if int(dut.pm_apply.value) & 1:
                    watch["pulse"] = env.cycle
                elif not applied:
                    watch["bad"].append(f"cycle {env.cycle}: low with no apply")
            elif watch["report"] is None and applied:
                watch["report"] = env.cycle
                watch["codes"] = [field(dut, name, 0, 8) for name in ("dt_strobe", "dt_early", "dt_late")]

    cocotb.start_soon(monitor())
    env.sensor(460)
    await env.quiet()

    # The predictor takes no request until released, so the load's reference stays out
    env.req_ready_rate = 0.0
    env.load(0, 130, 110, 150, 300)
    env.apply(0)
    while env.actions:
        await env.cycles(1)
    await env.cycles(40)
    assert watch["pulse"] is not None and watch["report"] is None, f"reported early {watch}"
    assert [field(dut, name, 0, 8) for name in ("dt_strobe", "dt_early", "dt_late")] == [130, 110, 150]
    released = env.cycle
    env.req_ready_rate = 1.0
    await env.quiet()
    await env.cycles(20)
    want = [env.model.cs[0].strobe, env.model.cs[0].early, env.model.cs[0].late]
    assert not watch["bad"], "; ".join(watch["bad"][:3])
    assert watch["report"] is not None and watch["report"] > released + PRED_LATENCY, f"report {watch}"
    assert want != [130, 110, 150], "the offset is zero, so the case shows nothing"
    assert watch["codes"] == want, f"codes {watch['codes']} at the report, model {want}"
    assert env.model.pending(0) == 0
