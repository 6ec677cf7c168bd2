import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from trk_model import (DQ_BITS, EDGE_FRAC, HALF_TAP, LOOP_FRAC, ONE_TAP, PROBE_BYTES, RUNG_HALF,
                       ChannelModel, LoopSettings, deskew_bus, deskew_codes, ladder, starved_takes,
                       to_code, whole_taps)

CLK_NS = 3
CS_COUNT = 2
PRED_LATENCY = 9
COOLDOWN = 6  # quiet cycles after every event, so the model sees events in the tracker's order
READY_WAIT = 4
BOUNDARY_AT = 4  # cycles after the probe is accepted
RESULT_AT = 13
DUE_LATENCY = 2  # cycles from a due point to a starved take, beyond the starvation time

# Cycles from the falling edge that drives an event to the one at which the tracker shows its effect.
# They are pipeline depths of the tracker, which the specification leaves open, and they matter only
# because the rate is added to F every cycle.
EFFECT_DELAY = dict(load=2, firmware=2, shift=6, issue=2, result=7, move=8, boundary=1, apply=6, pred=2,
                    answer_apply=7, block=1)
EDGE_LAG = 2  # cycles by which dt_early_fx and dt_late_fx follow the loop state
READ_EDGE_AT = 1  # cycle after the result whose edge estimate the reading is compared with
PICK_LAG = 1  # cycles between the edge estimate a probe takes as its code and dt_op_valid
SETTLE = 10  # cycles after an event before the edge outputs are compared

# The specification leaves the precision of F below the eighth-tap bit of the error open, so the tracker's
# F and the model's drift apart by less than one edge LSB and their moves can fall one update apart. The
# rate carries E and L by a fraction of an LSB in the cycles between a result and its edge estimate, so an
# error and the width step taken from it can differ by one LSB. Edge, width and rate outputs are held to
# these limits, and the strobe may differ by a tap for a short while only.
LOOP_SLACK = {"strobe": 1, "early": 1, "late": 1, "code_e": 1, "code_l": 1, "early_fx": 4, "late_fx": 4,
              "dt_kref_e": 4, "dt_kref_l": 4, "rate": 4, "drift": 1, "offset": 4, "frac": 4, "centre": 4, "pending": 1,
              "width": 4}
STROBE_APART_MAX = 400
KREF_MIN = -(1 << 11)  # the load's 12-bit reference field
KREF_MAX = (1 << 11) - 1

# Compared every 16 cycles, because the rate moves them between events
LOOP_STATE = ("strobe", "early", "late", "code_e", "code_l", "early_fx", "late_fx", "rate", "kref_ok", "dt_kref_e",
              "dt_kref_l", "offset", "frac", "centre", "width", "acq")

PULSES = ("tr_ld_valid", "rg_code_we", "pm_apply", "pd_valid", "pd_reload", "ch_boundary",
          "dt_res_valid", "dt_op_ready", "pd_req_ready")
LEVELS = ("pd_en", "pd_src", "pd_ch", "pd_tag", "pd_code", "pd_value", "pd_last_code", "rg_code_strobe",
          "rg_code_deskew", "rg_code_valid", "tr_ld_cs", "tr_ld_strobe", "tr_ld_deskew", "tr_ld_frac",
          "tr_ld_width", "tr_ld_kref_e", "tr_ld_kref_l", "tr_ld_kref_ok", "tr_ld_move", "tr_ld_align",
          "tr_ld_drift_add", "tr_ld_shift", "pm_block", "ch_idle_slot", "dt_res_pass", "dt_res_bad")


MEASURED = object()  # load the references a training would measure
BAD = object()  # a forced probe that gives no reading


def clamp_count(count):
    return max(0, min(PROBE_BYTES, count))


def tap_value(code):
    """Predictor stand-in, Q7.8 taps: about one tap per seven codes."""
    return (code - 400) * 37


def field(dut, name, index, width, signed=False):
    value = int(getattr(dut, name).value) >> (index * width) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def pack(values, width):
    return sum((value & ((1 << width) - 1)) << (width * index) for index, value in enumerate(values))


def set_loop(dut, settings):
    """Drive the per-CS tracker settings from a LoopSettings per CS."""
    dut.cfg_trk_pos_shift.value = pack([s.pos_shift for s in settings], 4)
    dut.cfg_trk_rate_shift.value = pack([s.rate_shift for s in settings], 5)
    dut.cfg_trk_width_shift.value = pack([s.width_shift for s in settings], 4)
    dut.cfg_trk_acq_shift.value = pack([s.acq_shift for s in settings], 4)
    dut.cfg_trk_min_eye.value = pack([s.min_eye for s in settings], 8)
    dut.cfg_trk_acq_len.value = pack([s.acq_len for s in settings], 5)
    dut.cfg_trk_acq_pos_shift.value = pack([s.acq_pos_shift for s in settings], 4)
    dut.cfg_trk_acq_thresh.value = pack([s.acq_thresh for s in settings], 8)
    dut.cfg_trk_acq_run.value = pack([s.acq_run for s in settings], 4)
    dut.cfg_trk_acq_settle.value = pack([s.acq_settle for s in settings], 4)
    dut.cfg_trk_acq_starve.value = pack([s.acq_starve for s in settings], 12)
    dut.cfg_trk_sleep_cap.value = pack([s.sleep_cap for s in settings], 4)


class EyeStandIn:
    """Pass window of one CS in strobe codes, with per-DQ residual skews and either a flat half-pass zone
    of ``noise`` taps past each edge or, with ``jitter``, a pass rate that falls as a Gaussian of that
    standard deviation across each edge (the edge where it is one half)."""

    def __init__(self, low=0.0, high=0.0, residual=None, noise=0.0, jitter=0.0):
        self.low = low
        self.high = high
        self.residual = list(residual or [0.0] * DQ_BITS)
        self.noise = noise
        self.jitter = jitter

    def shift(self, taps):
        self.low += taps
        self.high += taps

    @property
    def centre(self):
        return (self.low + self.high) / 2

    def pass_rate(self, dq, position):
        """Share of the bytes that pass, on average."""
        low, high = self.low + self.residual[dq], self.high + self.residual[dq]
        if self.jitter:
            return min(gauss_below(position - low, self.jitter), gauss_below(high - position, self.jitter))
        if low <= position <= high:
            return 1.0
        outside = low - position if position < low else position - high
        return 0.5 if outside <= self.noise else 0.0

    def count(self, dq, position, rng):
        low, high = self.low + self.residual[dq], self.high + self.residual[dq]
        if self.jitter:
            rate = min(gauss_below(position - low, self.jitter), gauss_below(high - position, self.jitter))
            return sum(rng.random() < rate for _ in range(PROBE_BYTES))
        if low <= position <= high:
            return PROBE_BYTES
        outside = low - position if position < low else position - high
        if outside <= self.noise:
            return sum(rng.random() < 0.5 for _ in range(PROBE_BYTES))
        return 0


def gauss_below(distance, sigma):
    return 0.5 * (1.0 + math.erf(distance / (sigma * math.sqrt(2.0))))


class Env:
    def __init__(self, dut, rng, settings):
        self.dut = dut
        self.rng = rng
        self.model = ChannelModel(settings=settings)
        self.eye = [EyeStandIn() for _ in range(CS_COUNT)]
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
        self.effects = []  # (cycle, function) of model updates waiting for the tracker's pipeline
        self.history = {}  # cycle -> edge estimates of every CS, (early_fx, late_fx)
        self.strobe_apart = [None] * CS_COUNT  # first compare at which the strobe differed from the model
        self.last_event = 0
        self.req_ready_rate = 0.7
        self.ready_wait = READY_WAIT
        self.idle_while_raised = False  # the slot stays idle until the arbiter takes the probe
        self.hold_ready = False  # the arbiter takes no probe
        self.bad_rate = 0.0  # share of probes that are cut or time out
        self.takes = []  # (cycle, cs, starved)
        self.withdrawn = []  # probes dropped by the tracker before the arbiter took them
        self.results = []  # (cycle, cs, side, code, passes)
        self.errors = [0] * CS_COUNT
        self.retrains = [0] * CS_COUNT
        self.compares = 0
        self.last_code = 0
        self.stale_results = 0
        self.worst = [0.0] * CS_COUNT  # strobe against the stand-in's centre, measured from settle_from on
        self.offset_sum = [0.0] * CS_COUNT
        self.offset_cycles = 0
        self.settle_from = None
        self.worst_loop = [0.0] * CS_COUNT  # |F| in taps, from settle_from on
        self.worst_rate = [0] * CS_COUNT  # |V|, from settle_from on
        self.acq_seen = 0  # dt_acq of the last cycle
        self.acq_rises = []  # (cycle, cs) of every rise of dt_acq
        self.acq_falls = []
        self.acq_model = [False] * CS_COUNT
        self.acq_changed = [-100] * CS_COUNT  # last cycle the model's acquisition state changed
        self.worst_estimate = [0.0] * CS_COUNT  # |C - eye centre| in taps, from settle_from on
        self.glitch = [0.0] * CS_COUNT  # taps the eye is off for the next probe of a CS only
        self.sensor_moves = {}
        self.hold_until = 0  # no event or burst before this cycle
        self.slot_open = False
        self.forced = [None] * CS_COUNT  # function of the side giving a reading's error, or BAD
        self.block_seen = 0
        self.loads = []  # (cycle, cs) of every load driven

    def later(self, kind, function):
        self.effects.append((self.cycle + EFFECT_DELAY[kind], function))

    # SCENARIO ACTIONS
    def load(self, cs, strobe, width=40.0, align=0, frac=0, kref=MEASURED, deskew=None, anytime=False,
             drift_add=0):
        """Training result or set load: ``width`` in taps, ``frac`` and ``kref`` in 1/256 tap. By default the
        references are those a training's measurement of the stand-in eye gives, and None loads none."""
        deskew = self.rng.getrandbits(40) if deskew is None else deskew
        width = round(width * ONE_TAP)

        def act():
            nonlocal kref
            if kref is MEASURED:
                kref = tuple(measured_references(self.eye[cs], strobe, frac, width, deskew))
            dut = self.dut
            dut.tr_ld_valid.value = 1
            dut.tr_ld_cs.value = cs
            dut.tr_ld_strobe.value = strobe
            dut.tr_ld_deskew.value = deskew
            dut.tr_ld_frac.value = frac & 0x1FF
            dut.tr_ld_width.value = width
            dut.tr_ld_kref_e.value = (kref[0] if kref else 0) & 0xFFF
            dut.tr_ld_kref_l.value = (kref[1] if kref else 0) & 0xFFF
            dut.tr_ld_kref_ok.value = int(kref is not None)
            dut.tr_ld_align.value = align
            dut.tr_ld_drift_add.value = drift_add & 0x1FF
            dut.tr_ld_shift.value = 0
            self.later("load", lambda: self.model.load(cs, strobe, deskew, frac, width, align, kref, drift_add))
            self.loads.append((self.cycle, cs))
            if self.probe and self.probe["cs"] == cs:
                self.probe["stale"] = True
        (self.anytime if anytime else self.actions).append(act)

    def shift(self, cs, move):
        """Verify move of ``move`` 1/256 taps, sent with codes and a drift term the tracker must ignore."""
        def act():
            dut = self.dut
            dut.tr_ld_valid.value = 1
            dut.tr_ld_cs.value = cs
            dut.tr_ld_shift.value = 1
            dut.tr_ld_move.value = move & 0x3FFFF
            dut.tr_ld_strobe.value = self.rng.randrange(256)
            dut.tr_ld_frac.value = self.rng.getrandbits(9)
            dut.tr_ld_width.value = self.rng.getrandbits(16)
            dut.tr_ld_kref_e.value = self.rng.getrandbits(12)
            dut.tr_ld_kref_l.value = self.rng.getrandbits(12)
            dut.tr_ld_kref_ok.value = 1
            dut.tr_ld_drift_add.value = self.rng.getrandbits(9)
            self.later("shift", lambda: self.model.shift(cs, move))
        self.actions.append(act)

    def firmware(self, cs, strobe, valid):
        deskew = self.rng.getrandbits(40)

        def act():
            dut = self.dut
            dut.rg_code_we.value = 1 << cs
            dut.rg_code_strobe.value = strobe
            dut.rg_code_deskew.value = deskew
            dut.rg_code_valid.value = int(valid)
            code = self.last_code
            self.later("firmware", lambda: self.model.firmware(cs, strobe, deskew, valid, code))
        self.actions.append(act)

    def apply(self, cs):
        def act():
            self.dut.pm_apply.value = 1 << cs
            self.later("apply", lambda: self.model.apply(cs))
        self.actions.append(act)

    def enable(self, on):
        def act():
            self.dut.pd_en.value = int(on)
            self.later("pred", lambda: self.model.enable(on))
            if not on:
                self.pred_out = []
        self.actions.append(act)
        if on:
            def reload():
                self.dut.pd_reload.value = 1
                self.later("pred", self.model.reload)
            self.actions.append(reload)

    def sensor(self, code, shift=0.0):
        """A sensor prediction, and the eye's move of ``shift`` taps that comes with it."""
        self.pred_out.append((self.cycle, 0, 0, 0, code, tap_value(code)))
        self.sensor_moves[code] = shift

    def other_channel(self):
        code = self.rng.randrange(1024)
        self.pred_out.append((self.cycle, 1, 1, self.rng.randrange(2), code, self.rng.randrange(-30000, 30000)))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def quiet(self):
        """Wait until every queued action and prediction has been taken and the channel is quiet."""
        while (self.actions or self.anytime or self.pred_out or self.probe or self.cooldown or self.burst_left
               or self.effects):
            await FallingEdge(self.dut.clk)
        await self.cycles(2)

    def tracking(self, cs):
        dut = self.dut
        return all((int(dut.cfg_en.value) >> cs & 1, int(dut.cfg_trk_en.value) >> cs & 1,
                    field(dut, "cfg_trk_period", cs, 16), field(dut, "dt_valid", cs, 1),
                    field(dut, "dt_tracked", cs, 1)))

    # CHECKS
    def compare(self, names=None):
        dut, model = self.dut, self.model
        self.compares += 1
        for cs in range(CS_COUNT):
            want = model.cs[cs]
            got = {
                "strobe": field(dut, "dt_strobe", cs, 8),
                "early": field(dut, "dt_early", cs, 8),
                "late": field(dut, "dt_late", cs, 8),
                "code_e": field(dut, "dt_probe_code_e", cs, 8),
                "code_l": field(dut, "dt_probe_code_l", cs, 8),
                "early_fx": field(dut, "dt_early_fx", cs, 18, signed=True),
                "late_fx": field(dut, "dt_late_fx", cs, 18, signed=True),
                "rate": field(dut, "dt_rate", cs, 16, signed=True),
                "kref_ok": field(dut, "dt_kref_ok", cs, 2),
                "valid": bool(field(dut, "dt_valid", cs, 1)),
                "tracked": bool(field(dut, "dt_tracked", cs, 1)),
                "deskew": field(dut, "dt_deskew", cs, 40),
                "align": field(dut, "dt_align", cs, 10),
                "pending": field(dut, "dt_pending", cs, 16, signed=True),
                "offset": field(dut, "dt_offset", cs, 16, signed=True),
                "frac": field(dut, "dt_frac", cs, 9, signed=True),
                "width": field(dut, "dt_width", cs, 16),
                "acq": field(dut, "dt_acq", cs, 1),
                "drift": field(dut, "dt_drift", cs, 9, signed=True),
                "probes": field(dut, "dt_probes", cs, 32),
                "fails": field(dut, "dt_fails", cs, 32),
                "starved": field(dut, "dt_starved", cs, 32),
            }
            early_fx, late_fx = self.history[self.cycle - EDGE_LAG][cs]
            expect = {
                "code_e": model.probe_code(cs, 0, early_fx), "code_l": model.probe_code(cs, 1, late_fx),
                "strobe": want.strobe, "early": to_code(early_fx), "late": to_code(late_fx),
                "early_fx": early_fx, "late_fx": late_fx, "rate": want.rate,
                "kref_ok": int(want.kref_ok[0]) | int(want.kref_ok[1]) << 1, "valid": want.valid,
                "tracked": want.tracked, "deskew": want.deskew, "align": want.align,
                "pending": whole_taps(model.pending(cs)), "drift": want.drift, "probes": want.probes,
                "fails": want.fails, "starved": want.starved, "offset": model.offset_out(cs),
                "frac": model.frac_out(cs), "width": want.width, "acq": int(want.acquiring),
            }
            for side, name in enumerate(("code_e", "code_l")):
                if expect[name] is None:
                    del got[name], expect[name]
            for side, name in enumerate(("dt_kref_e", "dt_kref_l")):
                if want.kref_ok[side]:
                    got[name] = field(dut, name, cs, 18, signed=True)
                    expect[name] = want.kref[side]
            got["centre"] = (got["strobe"] << EDGE_FRAC) + got["offset"]
            expect["centre"] = (want.strobe << EDGE_FRAC) + model.offset_out(cs)
            # C - S holds a tap more or less while the strobe's move falls an update apart
            if got["strobe"] != want.strobe:
                del got["offset"], got["frac"]
            if self.cycle - self.last_event < SETTLE:
                for name in ("early", "late", "early_fx", "late_fx", "code_e", "code_l", "offset", "frac", "centre"):
                    got.pop(name, None)
            # The window's end may fall a few cycles apart, as the tracker's pipeline places it
            if self.cycle - self.acq_changed[cs] < SETTLE:
                del got["acq"]
            # The acquisition a firmware write starts has its own case
            elif want.acquiring and not want.tracked:
                del got["acq"]
            diff = {k: (got[k], expect[k]) for k in got
                    if abs(got[k] - expect[k]) > LOOP_SLACK.get(k, 0) and (names is None or k in names)}
            assert not diff, f"cycle {self.cycle} CS{cs}: (got, model) {diff}"
            if got["strobe"] != expect["strobe"]:
                self.strobe_apart[cs] = self.strobe_apart[cs] or self.cycle
                assert self.cycle - self.strobe_apart[cs] <= STROBE_APART_MAX, \
                    f"CS{cs}: strobe {got['strobe']} apart from the model's {expect['strobe']} since cycle " \
                    f"{self.strobe_apart[cs]}"
            else:
                self.strobe_apart[cs] = None
            if names is None:
                assert self.errors[cs] == want.errors, f"CS{cs}: {self.errors[cs]} errors, model {want.errors}"

    def passes(self, cs, code, probe_bus):
        """Match counts of a probe, from the DQ positions its codes give against the eye stand-in."""
        live = deskew_codes(self.model.cs[cs].deskew)
        rungs = deskew_codes(probe_bus)
        glitch, self.glitch[cs] = self.glitch[cs], 0.0
        return [self.eye[cs].count(dq, code + live[dq] - rungs[dq] - glitch, self.rng) for dq in range(DQ_BITS)]

    def forced_passes(self, cs, probe, error):
        """Match counts that give a reading ``error`` (1/256 tap) from the present edge estimate, with every
        rung in use and none saturated."""
        side, code = probe["side"], probe["code"]
        assert all(probe["use"]), "a forced reading needs every rung in use"
        edge = self.model.late_fx(cs) if side else self.model.early_fx(cs)
        value = (edge + self.model.cs[cs].kref[side] + error + 16) >> 5
        total = value - 8 * code + 36 if side else 8 * code + 28 - value
        assert 0 < total < DQ_BITS * PROBE_BYTES, f"reading {value} out of reach of the probe at {code}"
        return [clamp_count(total - PROBE_BYTES * dq) for dq in range(DQ_BITS)]

    # CHANNEL AND PREDICTOR STAND-IN
    async def run(self):
        dut, rng, model = self.dut, self.rng, self.model
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            for name in PULSES:
                getattr(dut, name).value = 0
            event = False
            result = False

            # Model state of this cycle
            block = int(dut.pm_block.value)
            if block != self.block_seen:
                self.block_seen = block
                self.later("block", lambda block=block: model.block(block))
            model.tick()
            due = [effect for effect in self.effects if effect[0] <= self.cycle]
            for effect in due:
                self.effects.remove(effect)
                effect[1]()
            self.history[self.cycle] = [(model.early_fx(cs), model.late_fx(cs)) for cs in range(CS_COUNT)]
            self.history.pop(self.cycle - 64, None)

            # Acquisitions as the tracker shows them
            acq = int(dut.dt_acq.value)
            for cs in range(CS_COUNT):
                if acq >> cs & 1 and not self.acq_seen >> cs & 1:
                    self.acq_rises.append((self.cycle, cs))
                elif self.acq_seen >> cs & 1 and not acq >> cs & 1:
                    self.acq_falls.append((self.cycle, cs))
                if model.cs[cs].acquiring != self.acq_model[cs]:
                    self.acq_model[cs] = model.cs[cs].acquiring
                    self.acq_changed[cs] = self.cycle
            self.acq_seen = acq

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
                side, _, bus, use = model.take_probe(cs)
                assert model.probed(cs), \
                    f"cycle {self.cycle}: probe of CS{cs}, whose references are {model.cs[cs].kref_ok}"
                want = model.probe_code(cs, side, self.history[self.cycle - PICK_LAG][cs][side])
                got = int(dut.dt_op_strobe.value)
                assert abs(got - want) <= LOOP_SLACK["early"] or self.cycle - self.last_event < SETTLE, \
                    f"cycle {self.cycle}: probe of CS{cs} side {side} at {got}, model {want} (edge " \
                    f"{self.history[self.cycle - PICK_LAG][cs][side]}, reference {model.cs[cs].kref[side]}, " \
                    f"pending {model.pending(cs)}, strobe {model.cs[cs].strobe})"
                got_bus = int(dut.dt_op_deskew.value)
                assert got_bus == bus, \
                    f"cycle {self.cycle}: probe deskew {deskew_codes(got_bus)}, model {deskew_codes(bus)}"
                self.takes.append((self.cycle, cs, not self.last_idle))
                self.probe = {"cs": cs, "side": side, "code": got, "bus": bus, "use": use, "state": "ready",
                              "taken": self.cycle,
                              "starved": not self.last_idle, "t": rng.randrange(self.ready_wait), "stale": False}
            elif self.probe and self.probe["state"] == "ready":
                blocked = int(dut.pm_block.value) >> self.probe["cs"] & 1
                if not op_valid:
                    assert blocked or not self.tracking(self.probe["cs"]), \
                        "probe request dropped before it was accepted"
                    self.withdrawn.append(self.probe)
                    self.probe = None
                elif self.probe["t"] == 0 and not blocked and not self.hold_ready:
                    dut.dt_op_ready.value = 1

                    def issue(probe=self.probe):
                        probe["acquiring"] = model.issue(probe["cs"], probe["starved"])
                    self.later("issue", issue)
                    self.probe["state"] = "flight"
                    self.probe["t"] = -1
                elif self.probe["t"] > 0:
                    self.probe["t"] -= 1
            elif self.probe:
                probe = self.probe
                probe["t"] += 1
                assert not op_valid, "second probe while one is in flight"
                if probe["t"] == BOUNDARY_AT:
                    dut.ch_boundary.value = 1
                    self.later("boundary", model.boundary)
                elif probe["t"] == BOUNDARY_AT + COOLDOWN and self.anytime:
                    self.anytime.pop(0)()
                elif probe["t"] == RESULT_AT:
                    cs, code = probe["cs"], probe["code"]
                    bad = rng.random() < self.bad_rate
                    error = self.forced[cs](probe["side"]) if self.forced[cs] else None
                    if error is BAD:
                        bad = True
                        passes = [0] * DQ_BITS
                    elif error is not None:
                        passes = self.forced_passes(cs, probe, error)
                    else:
                        passes = self.passes(cs, code, probe["bus"])
                    dut.dt_res_valid.value = 1
                    dut.dt_res_pass.value = pack(passes, 4)
                    dut.dt_res_bad.value = int(bad)
                    self.results.append((self.cycle, cs, probe["side"], code, passes, bad, probe["stale"]))

                    def edge(cs=cs, probe=probe):
                        probe["edge"] = model.late_fx(cs) if probe["side"] else model.early_fx(cs)
                        probe["acquiring"] = model.cs[cs].acquiring
                    self.effects.append((self.cycle + READ_EDGE_AT, edge))
                    self.later("result", lambda cs=cs, code=code, probe=probe, passes=passes, bad=bad: model.result(
                        cs, probe["side"], code, probe["use"], passes, bad, probe["stale"], probe["edge"],
                        moves=False, acquiring=probe["acquiring"]))
                    # A result is an update of every other CS, and of its own CS only once the loop has
                    # worked the reading in, which needs an idle slot then, so the channel stays idle
                    if bad or probe["stale"]:
                        self.later("boundary", model.boundary)
                    else:
                        others = [index for index in range(CS_COUNT) if index != cs]
                        self.later("boundary", lambda others=others: [model.update(index) for index in others])
                        self.later("move", lambda cs=cs: self.last_idle and model.update(cs))
                        self.hold_until = self.cycle + EFFECT_DELAY["move"] + COOLDOWN
                    self.stale_results += int(probe["stale"])
                    self.probe = None
                    event = True
                    result = True

            # Other events, one at a time
            if self.probe is None and self.cooldown == 0 and self.burst_left == 0 and not event and \
                    self.cycle >= self.hold_until:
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
                        moved = self.sensor_moves.pop(code, 0.0)
                        for eye in self.eye:
                            eye.shift(moved)
                        self.later("pred", lambda code=code, value=value: model.pd_en and model.prediction(code, value))
                    elif ch == 0:
                        self.later("pred", lambda tag=tag, code=code, value=value:
                                   model.pd_en and model.answer(tag, code, value, apply_now=False))
                        self.later("answer_apply", lambda tag=tag: model.cs[tag].apply_wanted
                                   and not model.cs[tag].awaiting and model.apply(tag))
                    event = True
                elif rng.random() < self.burst_rate:
                    self.burst_left = rng.randrange(5, 40)
            if self.probe is None and self.burst_left:
                self.burst_left -= 1
                if self.burst_left == 0:
                    dut.ch_boundary.value = 1
                    self.later("boundary", model.boundary)
                    event = True

            if event or int(dut.ch_boundary.value):
                self.last_event = self.cycle
            if event:
                self.cooldown = COOLDOWN
                self.slot_open = result
            elif self.cooldown:
                self.cooldown -= 1
            # After a result the slot stays idle, as the channel is, so the loop's move can be made
            waiting = self.probe is None or (self.idle_while_raised and self.probe["state"] == "ready")
            idle = not self.never_idle and waiting and not self.burst_left and \
                (self.cooldown == 0 or self.slot_open) and (not event or result)
            dut.ch_idle_slot.value = int(idle)
            self.last_idle = idle
            if not self.effects and not event:
                if self.cooldown == 1:
                    self.compare()
                elif self.cycle % 16 == 0:
                    self.compare(LOOP_STATE)
            if self.settle_from is not None and self.cycle >= self.settle_from and not self.effects:
                self.offset_cycles += 1
                for cs in range(CS_COUNT):
                    if model.cs[cs].tracked:
                        distance = model.cs[cs].strobe - self.eye[cs].centre
                        self.worst[cs] = max(self.worst[cs], abs(distance))
                        self.offset_sum[cs] += distance
                        self.worst_loop[cs] = max(self.worst_loop[cs], abs(model.cs[cs].offset) / (1 << LOOP_FRAC))
                        self.worst_rate[cs] = max(self.worst_rate[cs], abs(model.cs[cs].rate))
                        estimate = model.centre_fx(cs) / ONE_TAP - self.eye[cs].centre
                        self.worst_estimate[cs] = max(self.worst_estimate[cs], abs(estimate))


async def start(dut, seed, period=(64, 80), starve=(256, 256), min_eye=(8, 8), auto=(0, 0), settings=None):
    rng = random.Random(seed)
    settings = settings or [quick(min_eye=eye) for eye in min_eye]
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.ch_id.value = 0
    dut.cfg_en.value = 3
    dut.cfg_trk_en.value = 3
    dut.cfg_trk_auto.value = auto[0] | auto[1] << 1
    dut.cfg_trk_period.value = period[0] | period[1] << 16
    dut.cfg_trk_starve.value = starve[0] | starve[1] << 16
    set_loop(dut, settings)
    for name in PULSES + LEVELS:
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env = Env(dut, rng, settings)
    cocotb.start_soon(env.run())
    return env, rng


def quick(**fields):
    """Settings of one CS whose acquisition closes 16 cycles after a load at the normal period, with no
    start on a persistent error, unless given."""
    for name, value in (("acq_len", 4), ("acq_settle", 0), ("acq_run", 0), ("acq_shift", 0)):
        fields.setdefault(name, value)
    return LoopSettings(**fields)


def flat(**fields):
    return [quick(**fields) for _ in range(CS_COUNT)]


def mean_reading(eye, late, code, bus, live):
    """The reading a probe gives on average, from the stand-in's pass rates, in 1/256 tap."""
    _, use = ladder(bus)
    rungs = deskew_codes(bus)
    rates = [eye.pass_rate(dq, code + live[dq] - rungs[dq]) for dq in range(DQ_BITS)]
    total = sum(PROBE_BYTES * rate for rate, used in zip(rates, use) if used)
    if late:
        value = 8 * code - 36 + total + 8 * sum(1 for dq in range(RUNG_HALF) if not use[dq])
    else:
        value = 8 * code + 28 - total - 8 * sum(1 for dq in range(RUNG_HALF, DQ_BITS) if not use[dq])
    return round(value * ONE_TAP / 8)


def measured_references(eye, strobe, frac, width, deskew):
    """The references a training's measurement would give for this stand-in: the mean reading of each side
    at its probe code, less the edge estimate, held to the range of the load's field."""
    live = deskew_codes(deskew)
    bus, _ = ladder(deskew)
    centre = (strobe << EDGE_FRAC) + frac
    edges = (centre - (width >> 1), centre + (width >> 1))
    kref = [0, 0]
    for _ in range(3):
        kref = [max(KREF_MIN, min(KREF_MAX, mean_reading(eye, side, to_code(edges[side] + kref[side]), bus, live)
                                  - edges[side])) for side in (0, 1)]
    return kref


# LOOP
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def loop_readings(dut):
    """With the references of the load, the first reading of each side already updates F, V and W by the
    loop's shifts, and a step of the eye gives errors of the step's size."""
    settings = flat(pos_shift=2, rate_shift=13, width_shift=3)
    env, rng = await start(dut, 40, period=(50, 0), settings=settings)
    env.eye = [EyeStandIn(101.3, 139.6, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40)
    await env.cycles(700)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.kref_ok == [True, True] and len(cs.readings) > 8, f"{len(cs.readings)} readings"
    assert all(reading[3] is not None for reading in cs.readings)
    kref = [field(dut, name, 0, 18, signed=True) for name in ("dt_kref_e", "dt_kref_l")]
    assert kref == cs.kref, f"references {kref}, model {cs.kref}"

    # A step of the eye gives errors of the step's size on both sides
    env.eye[0].shift(3.0)
    first = len(cs.readings)
    await env.cycles(1500)
    await env.quiet()
    errors = [error for _, _, _, error in cs.readings[first:] if error is not None]
    assert errors and max(errors) > 2 * ONE_TAP, f"errors after a step of three taps: {errors[:6]}"
    assert abs(field(dut, "dt_rate", 0, 16, signed=True) - cs.rate) <= LOOP_SLACK["rate"] and cs.rate != 0
    assert field(dut, "dt_strobe", 0, 8) == cs.strobe > 120, f"strobe {cs.strobe} after the eye moved up"
    assert env.compares > 50


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def measured_references_taken(dut):
    """References, fraction and width that come with a load are taken at once: the first reading of each
    side already updates the loop, and residual skews leave the strobe on the common-window centre."""
    settings = flat()
    env, rng = await start(dut, 47, period=(60, 70), settings=settings)
    residual = [1.0] + [-1.0] * 7
    env.eye = [EyeStandIn(100.3, 139.9, residual, jitter=0.5), EyeStandIn(80.7, 120.1, residual, jitter=0.5)]
    deskew = deskew_bus([16] * DQ_BITS)
    loads = []
    for cs, strobe in ((0, 120), (1, 100)):
        eye = env.eye[cs]
        frac = round((eye.centre - strobe) * ONE_TAP)
        width = round((eye.high - eye.low) * ONE_TAP)
        kref = measured_references(eye, strobe, frac, width, deskew)
        loads.append((frac, width, kref))
        env.load(cs, strobe, width / ONE_TAP, frac=frac, kref=tuple(kref), deskew=deskew)
    await env.quiet()
    for cs, (frac, width, kref) in enumerate(loads):
        assert field(dut, "dt_kref_ok", cs, 2) == 3, f"CS{cs}: references not taken with the load"
        seen = [field(dut, name, cs, 18, signed=True) for name in ("dt_kref_e", "dt_kref_l")]
        assert seen == kref, f"CS{cs}: references {seen}, loaded {kref}"
        assert field(dut, "dt_width", cs, 16) == width
    env.settle_from = env.cycle
    await env.cycles(5000)
    await env.quiet()
    for cs in range(CS_COUNT):
        readings = env.model.cs[cs].readings
        assert readings and all(reading[3] is not None for reading in readings), \
            f"CS{cs}: a reading formed a reference although the load gave both"
    mean = [total / env.offset_cycles for total in env.offset_sum]
    assert all(abs(value) < 0.5 for value in mean), f"mean strobe offsets {mean} from the common-window centre"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def no_probes_without_references(dut):
    """A load without references leaves its CS without due probes while the other CS is probed. The load
    still sets TRACKED and forms no reference. A load with references brings the probes back, and a later
    one without stops them again."""
    env, rng = await start(dut, 55, period=(60, 70), settings=flat())
    env.eye = [EyeStandIn(100.0, 140.0, noise=1.0), EyeStandIn(80.0, 120.0, noise=1.0)]
    env.load(0, 120, 40, kref=None)
    env.load(1, 100, 40)
    await env.quiet()
    assert field(dut, "dt_tracked", 0, 1) and field(dut, "dt_kref_ok", 0, 2) == 0
    await env.cycles(2000)
    await env.quiet()
    takes = [cs for _, cs, _ in env.takes]
    assert 0 not in takes and takes.count(1) >= 20, f"takes per CS {takes.count(0)}, {takes.count(1)}"
    assert field(dut, "dt_kref_ok", 0, 2) == 0 and field(dut, "dt_probes", 0, 32) == 0

    env.load(0, 120, 40)
    await env.quiet()
    mark = len(env.takes)
    await env.cycles(1000)
    await env.quiet()
    assert sum(1 for _, cs, _ in env.takes[mark:] if cs == 0) >= 10, "no probes after a load with references"

    env.load(0, 121, 40, kref=None)
    await env.quiet()
    mark = len(env.takes)
    await env.cycles(1500)
    await env.quiet()
    takes = [cs for _, cs, _ in env.takes[mark:]]
    assert 0 not in takes and takes.count(1) >= 15, f"takes per CS {takes.count(0)}, {takes.count(1)}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def ladder_limits(dut):
    """Rungs whose deskew would leave 0 to 31 are read at the live code and left out of the reading."""
    env, rng = await start(dut, 41, period=(90, 110), settings=flat())
    env.eye = [EyeStandIn(99.6, 140.4, noise=1.0), EyeStandIn(79.6, 120.4, noise=1.0)]
    low = deskew_bus([5, 5, 5, 5, 0, 0, 1, 2])  # DQ5 to DQ7 out below 0
    high = deskew_bus([31, 30, 28, 27, 31, 31, 30, 31])  # DQ0 and DQ1 out above 31
    env.load(0, 120, 40, deskew=low)
    env.load(1, 100, 40, deskew=high)
    await env.cycles(2000)
    await env.quiet()
    for cs, bus, out in ((0, low, [5, 6, 7]), (1, high, [0, 1])):
        _, use = ladder(bus)
        assert [dq for dq in range(DQ_BITS) if not use[dq]] == out, f"CS{cs}: rungs in use {use}"
        readings = env.model.cs[cs].readings
        assert sum(1 for side, _, saturated, _ in readings if not saturated) >= 10, \
            f"CS{cs}: {len(readings)} readings, too few of them on the edge"
    for cs in range(CS_COUNT):
        assert abs(field(dut, "dt_strobe", cs, 8) - env.eye[cs].centre) <= 1


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def saturated_and_bad(dut):
    """Saturated readings update the loop and count as failed, readings that were cut count and change nothing."""
    env, rng = await start(dut, 42, period=(40, 0), settings=flat())
    env.eye = [EyeStandIn(99.6, 140.4), EyeStandIn()]
    env.bad_rate = 0.3
    env.load(0, 120, 40)
    await env.cycles(1500)
    # Far from the edges every rung passes or fails, so the readings saturate
    env.eye[0] = EyeStandIn(60.0, 200.0)
    await env.cycles(1500)
    await env.quiet()
    bad = sum(1 for r in env.results if r[1] == 0 and r[5])
    saturated = sum(1 for side, _, sat, _ in env.model.cs[0].readings if sat)
    assert bad >= 5 and saturated >= 5, f"{bad} bad and {saturated} saturated results"
    assert field(dut, "dt_fails", 0, 32) == env.model.cs[0].fails == bad + saturated


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def follows_drift(dut):
    """Eyes drifting one tap per 2,500 cycles, up on CS0 and down on CS1: the acquisition after the load
    learns the rate, and the strobe then stays within two taps of the centre."""
    settings = [LoopSettings(acq_shift=1, acq_len=13, rate_shift=13, acq_run=0) for _ in range(CS_COUNT)]
    env, rng = await start(dut, 36, period=(200, 240), settings=settings)
    env.burst_rate = 0.03
    env.eye = [EyeStandIn(100.2, 140.7, jitter=0.5), EyeStandIn(90.6, 130.1, jitter=0.5)]
    env.load(0, 120, 40, align=300)
    env.load(1, 110, 39, align=310)
    await env.quiet()
    for step in range(60):
        await env.cycles(250)
        for cs, move in enumerate((1, -1)):
            env.eye[cs].shift(move / 10)
        if step == 40:
            env.settle_from = env.cycle
    await env.quiet()
    assert max(env.worst) <= 2, f"strobe up to {env.worst} taps from the centre"
    rates = [env.model.cs[cs].rate for cs in range(CS_COUNT)]
    assert rates[0] > 0 > rates[1], f"rates {rates} against a drift of +/-{(1 << LOOP_FRAC) // 2500}"
    assert all(cs.rate_updates for cs in env.model.cs), "no acquisition window closed"
    assert env.compares > 500


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def residual_bias(dut):
    """Residual skews after training, DQ0 +1 and DQ1 to DQ7 -1 around a centre of 0, do not move the
    strobe: the measured references take them in, so a still eye gives errors around zero (TR-3)."""
    env, rng = await start(dut, 43, period=(60, 70), settings=flat())
    residual = [1.0] + [-1.0] * 7
    env.eye = [EyeStandIn(100.0, 140.0, residual, noise=2.0), EyeStandIn(80.0, 120.0, residual, noise=2.0)]
    env.load(0, 120, 40, deskew=deskew_bus([16] * DQ_BITS))
    env.load(1, 100, 40, deskew=deskew_bus([16] * DQ_BITS))
    await env.quiet()
    env.settle_from = env.cycle
    await env.cycles(6000)
    await env.quiet()
    # A thermometer over the DQs would settle at -0.75, so the mean must stay nearer 0 than that
    mean = [total / env.offset_cycles for total in env.offset_sum]
    assert all(abs(value) < 0.375 for value in mean), f"mean strobe offsets {mean} from the common-window centre"
    assert max(env.worst) <= 2, f"strobe up to {env.worst} taps from the common-window centre"
    assert min(len(env.model.cs[cs].readings) for cs in range(CS_COUNT)) > 60


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def verify_shift(dut):
    """A verify move goes into F and the estimate is applied at once: S takes the rounding of C, the whole
    taps from F count into R, and V, W, the references, TRACKED and the acquisition state stay. The
    strobe, fraction, width, references and drift term sent with it are ignored."""
    settings = flat(rate_shift=12)
    env, rng = await start(dut, 45, period=(60, 0), settings=settings)
    env.eye = [EyeStandIn(100.3, 140.2, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40)
    await env.cycles(800)
    env.eye[0].shift(2.0)
    await env.cycles(800)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.kref_ok == [True, True] and cs.rate != 0
    dut.cfg_trk_en.value = 2
    await env.cycles(100)
    await env.quiet()
    for move in (2 * ONE_TAP + 77, -3 * ONE_TAP - 140, 90, -1000):
        before = (cs.width, cs.rate, list(cs.kref), cs.acquiring, cs.strobe, cs.drift)
        env.shift(0, move)
        await env.quiet()
        assert (cs.width, cs.rate, cs.kref, cs.acquiring) == tuple(before[:4])
        moved = cs.strobe - before[4]
        assert moved == cs.drift - before[5], f"move {move}: strobe {moved}, R {cs.drift - before[5]}"
        assert moved or abs(move) < 2 * ONE_TAP, f"move {move} left the strobe where it was"
        assert field(dut, "dt_strobe", 0, 8) == cs.strobe
        assert field(dut, "dt_drift", 0, 9, signed=True) == cs.drift
        assert -HALF_TAP <= model_offset(env, 0) < HALF_TAP, "the apply left a whole tap in C - S"
        assert field(dut, "dt_tracked", 0, 1)
    dut.cfg_trk_en.value = 3
    await env.cycles(400)
    await env.quiet()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def apply_held_at_code_limits(dut):
    """Applies whose taps pass either end of the tap range. A verify move of 6 taps at S = 252 or 3 leaves S at 255
    or 0, F keeps the 3 taps S could not take and R counts only the 3 it took. A pending offset of about -6 taps
    at S = 3 holds S at 0 and leaves R alone, since its taps go to REF."""
    env, rng = await start(dut, 48, period=(0, 0), settings=flat())
    env.load(0, 252, 40, kref=(0, 0))
    env.load(1, 3, 40, kref=(0, 0))
    await env.quiet()
    drift = [field(dut, "dt_drift", cs, 9, signed=True) for cs in range(CS_COUNT)]

    # VERIFY MOVES PAST 255 AND 0
    env.shift(0, 6 * ONE_TAP)
    env.shift(1, -6 * ONE_TAP)
    await env.quiet()
    for cs, (strobe, taken, kept) in enumerate(((255, 3, 3), (0, -3, -3))):
        assert field(dut, "dt_strobe", cs, 8) == env.model.cs[cs].strobe == strobe, \
            f"CS{cs}: strobe {field(dut, 'dt_strobe', cs, 8)} after the move, {strobe} expected"
        assert field(dut, "dt_drift", cs, 9, signed=True) == drift[cs] + taken, \
            f"CS{cs}: R {drift[cs]} -> {field(dut, 'dt_drift', cs, 9, signed=True)}, S took {taken} taps"
        assert field(dut, "dt_offset", cs, 16, signed=True) == kept * ONE_TAP, \
            f"CS{cs}: C - S {field(dut, 'dt_offset', cs, 16, signed=True)}, F keeps {kept} taps"

    # PENDING OFFSET PAST 0
    env.load(1, 3, 40, kref=(0, 0), align=400)
    env.enable(True)
    env.sensor(400)
    await env.quiet()
    assert env.model.pending(1) == 0
    drift = field(dut, "dt_drift", 1, 9, signed=True)
    env.sensor(358)
    await env.quiet()
    assert whole_taps(env.model.pending(1)) == -6, f"pending {env.model.pending(1)} of the model"
    env.apply(1)
    await env.quiet()
    assert field(dut, "dt_strobe", 1, 8) == env.model.cs[1].strobe == 0, \
        f"strobe {field(dut, 'dt_strobe', 1, 8)} after the apply, 0 expected"
    assert field(dut, "dt_drift", 1, 9, signed=True) == drift, "the pending taps counted into R"
    assert whole_taps(env.model.pending(1)) == 0
    await env.cycles(200)
    await env.quiet()


def model_offset(env, cs):
    return env.model.estimate(cs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def rate_through_sleep(dut):
    """The rate is added to F while the CS is blocked, and a wake takes the whole taps of F at once."""
    settings = flat(rate_shift=12)
    env, rng = await start(dut, 46, period=(80, 0), settings=settings)
    env.eye = [EyeStandIn(100.4, 140.1, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40)
    await env.cycles(800)
    for _ in range(12):
        await env.cycles(200)
        env.eye[0].shift(0.5)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.rate > 64, f"rate {cs.rate} learned from the drift"
    dut.pm_block.value = 1
    await env.quiet()
    strobe = cs.strobe
    await env.cycles(5000)
    assert field(dut, "dt_strobe", 0, 8) == strobe, "strobe moved with no update while blocked"
    assert cs.offset > 1 << LOOP_FRAC, "too little accrued in the sleep to show the wake step"
    env.apply(0)
    await env.quiet()
    assert field(dut, "dt_strobe", 0, 8) == cs.strobe > strobe + 1
    assert -HALF_TAP <= model_offset(env, 0) < HALF_TAP
    dut.pm_block.value = 0
    await env.cycles(400)
    await env.quiet()


def centres(dut):
    """C = S + OFFSET of each CS in 1/256 tap, which the strobe's moves leave as it is."""
    return [(field(dut, "dt_strobe", cs, 8) << EDGE_FRAC) + field(dut, "dt_offset", cs, 16, signed=True)
            for cs in range(CS_COUNT)]


async def blocked_growth(env, cycles, checks=()):
    """Hold both CS for ``cycles`` and return how far C moved. ``checks`` are (cycle, function) pairs, each
    called with the movement so far at that cycle of the block."""
    before = centres(env.dut)
    env.dut.pm_block.value = 3
    for elapsed in range(1, cycles + 1):
        await env.cycles(1)
        for at, check in checks:
            if elapsed == at:
                check([now - then for now, then in zip(centres(env.dut), before)])
    moved = [now - then for now, then in zip(centres(env.dut), before)]
    env.dut.pm_block.value = 0
    return moved


def near(value, want, low=2, high=2):
    return want - low <= value <= want + high


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def sleep_cap(dut):
    """V = +1024 on CS0 and -1024 on CS1 (a tap per 1,024 cycles). While the CS is held, what V adds to F is
    summed from the rise of the hold, and F stops at SLEEP_CAP whole taps, here 2 and 3, so C moves by the
    cap and no more than one cycle's V. A second block restarts the sum. SLEEP_CAP 0 stops the rate, and a
    block shorter than the cap (8 taps) takes the whole of it."""
    settings = [run_settings(rate_shift=12, acq_run=0, acq_len=4, sleep_cap=2),
                run_settings(rate_shift=12, acq_run=0, acq_len=4, sleep_cap=3)]
    env, rng = await start(dut, 60, period=(100, 100), settings=settings)
    env.forced = [steady(FORCED_ZERO, FORCED_ZERO) for _ in range(CS_COUNT)]
    sharp_load(env, 0, 120)
    sharp_load(env, 1, 100)
    await env.quiet()
    await learn_rates(env, (1024, -1024))
    caps = [cap << EDGE_FRAC for cap in (2, 3)]
    per_cycle = 1024 / (1 << (LOOP_FRAC - EDGE_FRAC))  # C's move per cycle, 1/256 tap
    early = []

    moved = await blocked_growth(env, 4000, [(1000, early.append)])
    await env.quiet()
    assert near(early[0][0], 1000 * per_cycle, 3, 3) and near(early[0][1], -1000 * per_cycle, 3, 3), \
        f"C moved {early[0]} in the first 1,000 cycles of the block"
    assert near(moved[0], caps[0], 1, 2) and near(moved[1], -caps[1], 2, 1), f"C moved {moved}, caps {caps}"

    # Awake the rate carries C on, and the next block has a cap of its own
    await env.cycles(600)
    await env.quiet()
    moved = await blocked_growth(env, 4000)
    await env.quiet()
    assert near(moved[0], caps[0], 1, 2) and near(moved[1], -caps[1], 2, 1), f"second block moved C {moved}"

    for index, cap in enumerate((0, 8)):
        settings[index].sleep_cap = cap
    set_loop(dut, settings)
    await env.cycles(300)
    await env.quiet()
    moved = await blocked_growth(env, 3000)
    await env.quiet()
    assert near(moved[0], 0, 1, 2), f"C of CS0 moved {moved[0]} with SLEEP_CAP 0"
    assert near(moved[1], -3000 * per_cycle, 3, 3), f"C of CS1 moved {moved[1]} in a block under its cap"
    assert [cs.rate for cs in env.model.cs] == [1024, -1024], "V moved during the case"


# ACQUISITION
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def acquisition_period(dut):
    """A load starts an acquisition with probes every PERIOD >> ACQ_SHIFT on a grid restarted at the load.
    The window opens at the SETTLE-th loop reading and closes 2^LEN cycles later, and then the probes
    return to PERIOD. The readings move F by the acquisition's own gain of 1/8. A second load starts the
    acquisition again."""
    settings = [quick(acq_shift=2, acq_len=10, acq_settle=3, acq_pos_shift=3), quick()]
    env, rng = await start(dut, 44, period=(400, 0), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40, kref=(0, 0))
    await env.quiet()
    loaded = env.cycle
    await env.cycles(5000)
    await env.quiet()
    falls = [cycle for cycle, cs in env.acq_falls if cs == 0]
    assert len(falls) == 1, f"acquisition ends {falls}"
    takes = [c for c, cs, _ in env.takes if cs == 0]
    during = [c for c in takes if c < falls[0]]
    after = [c for c in takes if c > falls[0]]
    gaps = [b - a for a, b in zip(during, during[1:])]
    assert len(during) >= 10 and set(gaps) == {100}, f"acquisition gaps {gaps}"
    gaps = [b - a for a, b in zip(after, after[1:])]
    assert len(after) >= 4 and set(gaps) == {400}, f"gaps after the acquisition {gaps}"
    # The window opens at the third reading and holds 1,024 cycles
    readings = [c for c, cs, *_ in env.results if cs == 0 and c > loaded]
    assert abs(falls[0] - readings[2] - 1024) <= 16, f"window closed {falls[0] - readings[2]} cycles after the third reading"

    # A new load restarts the acquisition grid
    env.load(0, 121, 40, kref=(0, 0))
    await env.quiet()
    mark = len(env.takes)
    await env.cycles(1200)
    await env.quiet()
    takes = [c for c, cs, _ in env.takes[mark:] if cs == 0]
    assert [b - a for a, b in zip(takes, takes[1:])][:4] == [100] * 4


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def acquisition_learns_rate(dut):
    """Eyes moving in whole-tap steps, one tap per 2,048 cycles from a random phase, up on CS0 and down on
    CS1. One acquisition window of 2^13 cycles must bring V within one tap per window (128 units) of the
    true rate of 512, and V does not move while the window is open."""
    settings = [LoopSettings(acq_len=13, acq_run=0) for _ in range(CS_COUNT)]
    env, rng = await start(dut, 48, period=(256, 256), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0, jitter=0.5), EyeStandIn(80.0, 120.0, jitter=0.5)]
    deskew = deskew_bus([16] * DQ_BITS)
    env.load(0, 120, 40, kref=tuple(measured_references(env.eye[0], 120, 0, 40 * ONE_TAP, deskew)),
             deskew=deskew)
    env.load(1, 100, 40, kref=tuple(measured_references(env.eye[1], 100, 0, 40 * ONE_TAP, deskew)),
             deskew=deskew)
    phase = rng.randrange(2048)
    rates = []
    for cycle in range(12000):
        await env.cycles(1)
        if (cycle + phase) % 2048 == 0:
            env.eye[0].shift(1.0)
            env.eye[1].shift(-1.0)
        rates.append([env.model.cs[cs].rate for cs in range(CS_COUNT)])
        if all(env.model.cs[cs].rate_updates for cs in range(CS_COUNT)) and not any(
                env.model.cs[cs].acquiring for cs in range(CS_COUNT)):
            break
    await env.quiet()
    true_rate = (1 << LOOP_FRAC) // 2048
    for cs, sign in ((0, 1), (1, -1)):
        updates = env.model.cs[cs].rate_updates
        assert len(updates) == 1, f"CS{cs}: {len(updates)} windows closed"
        before, window_sum, after = updates[0]
        assert before == 0, f"CS{cs}: V moved to {before} while acquiring"
        seen = field(dut, "dt_rate", cs, 16, signed=True)
        assert seen == after, f"CS{cs}: rate {seen}, model {after}"
        assert abs(after - sign * true_rate) <= (1 << LOOP_FRAC) >> 13, \
            f"CS{cs}: rate {after} after the window, true {sign * true_rate}, sum {window_sum}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def persistent_error_acquires(dut):
    """A step of three taps gives readings over THRESH of one sign: the second of them starts an
    acquisition on CS0 (RUN 2), the first does not, and none starts on CS1 (RUN 0)."""
    settings = [quick(acq_run=2, acq_thresh=12), quick(acq_run=0, acq_thresh=12)]
    env, rng = await start(dut, 49, period=(100, 100), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn(80.0, 120.0)]
    env.load(0, 120, 40, kref=(-HALF_TAP, HALF_TAP))
    env.load(1, 100, 40, kref=(-HALF_TAP, HALF_TAP))
    await env.cycles(1500)
    await env.quiet()
    assert not any(cs.acquiring for cs in env.model.cs)
    rises = len(env.acq_rises)
    stepped = env.cycle
    for cs in range(CS_COUNT):
        env.eye[cs].shift(3.0)
    await env.cycles(1500)
    await env.quiet()
    new = env.acq_rises[rises:]
    assert new and {cs for _, cs in new} == {0}, f"acquisitions started {new}"
    results = [c for c, cs, *_ in env.results if cs == 0 and c > stepped]
    assert results[1] < new[0][0] < results[2], \
        f"acquisition at {new[0][0]}, readings after the step at {results[:3]}"
    assert env.model.cs[0].acquisitions == 1 + len(new) and env.model.cs[1].acquisitions == 1


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def single_reading_no_acquisition(dut):
    """One reading a tap off, as just after a drift step, followed by readings that follow the eye back,
    starts no acquisition, at either sign and on either side."""
    settings = flat(acq_run=2, acq_thresh=12)
    env, rng = await start(dut, 50, period=(100, 120), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn(80.0, 120.0)]
    env.load(0, 120, 40, kref=(-HALF_TAP, HALF_TAP))
    env.load(1, 100, 40, kref=(-HALF_TAP, HALF_TAP))
    await env.cycles(1500)
    await env.quiet()
    rises = len(env.acq_rises)
    marks = [len(cs.readings) for cs in env.model.cs]
    for trial in range(8):
        cs = trial % CS_COUNT
        env.glitch[cs] = 1.0 if trial % 4 < 2 else -1.0
        await env.cycles(800)
        await env.quiet()
    large = sum(1 for cs, mark in zip(env.model.cs, marks) for reading in cs.readings[mark:]
                if reading[3] is not None and abs(reading[3]) > 12 << 4)
    assert large == 8, f"{large} readings over THRESH from 8 single readings a tap off"
    assert env.acq_rises[rises:] == [], f"acquisitions started at {env.acq_rises[rises:]}"
    assert all(cs.acquisitions == 1 for cs in env.model.cs)


def steady(early, late):
    """Forced errors in 1/256 tap, one for each side."""
    return lambda side: late if side else early


def sharp_load(env, cs, strobe):
    env.load(cs, strobe, 40, kref=(0, 0), deskew=deskew_bus([16] * DQ_BITS))


THRESH_12 = 12 << 4  # 0.75 tap in 1/256 tap
FORCED_ZERO = 16  # a forced error lands within 1/16 tap of its aim, so this gives 0 to 31


def run_settings(**fields):
    """Small position, rate and width gains, so that forced errors leave the estimate nearly still."""
    for name, value in (("pos_shift", 8), ("rate_shift", 31), ("width_shift", 15), ("acq_run", 2),
                        ("acq_thresh", 12), ("acq_len", 8)):
        fields.setdefault(name, value)
    return quick(**fields)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def mean_error_sides_apart(dut):
    """A steady lag with the two sides' errors half a tap apart: early errors of 1.125 taps, late errors of
    0.625 tap. A late error alone is under THRESH (0.75 tap), so the run of each reading's own error would
    end at every late reading. The run value is the mean with the other side's latest error, 0.875 tap, so
    every RUN (2) readings outside an acquisition start one."""
    settings = [run_settings(), run_settings()]
    env, rng = await start(dut, 56, period=(100, 0), settings=settings)
    env.forced[0] = steady(288, 160)
    sharp_load(env, 0, 120)
    await env.quiet()
    mark = len(env.acq_rises)
    await env.cycles(3000)
    await env.quiet()
    cs = env.model.cs[0]
    late = [error for side, error, _ in cs.run_values if side]
    assert late and all(0 < error <= THRESH_12 for error in late), f"late errors {late}"
    assert all(mean > THRESH_12 for _, _, mean in cs.run_values[1:]), f"run values {cs.run_values}"
    rises = [cycle for cycle, index in env.acq_rises[mark:] if index == 0]
    assert len(rises) >= 4 and len(rises) == cs.acquisitions - 1, \
        f"{len(rises)} acquisitions started, model {cs.acquisitions - 1}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def mean_error_one_side_over(dut):
    """Only the early errors pass THRESH, and the mean decides. Early errors of one tap against late errors
    of none give 0.5 tap, and no acquisition starts (CS0). Early errors of 1.5 taps against late errors of a
    quarter tap give 0.875 tap, and acquisitions start (CS1)."""
    settings = [run_settings(), run_settings()]
    env, rng = await start(dut, 57, period=(100, 110), settings=settings)
    env.forced = [steady(256, 0), steady(384, 64)]
    sharp_load(env, 0, 120)
    sharp_load(env, 1, 100)
    await env.quiet()
    mark = len(env.acq_rises)
    await env.cycles(3000)
    await env.quiet()
    for index in range(CS_COUNT):
        values = env.model.cs[index].run_values
        assert all(error > THRESH_12 for side, error, _ in values if not side), f"CS{index}: {values}"
        assert all(error <= THRESH_12 for side, error, _ in values if side), f"CS{index}: {values}"
    rises = [index for _, index in env.acq_rises[mark:]]
    assert rises.count(0) == 0 and env.model.cs[0].acquisitions == 1, f"CS0 acquisitions started {rises.count(0)}"
    assert rises.count(1) >= 4 and rises.count(1) == env.model.cs[1].acquisitions - 1, \
        f"CS1: {rises.count(1)} acquisitions started, model {env.model.cs[1].acquisitions - 1}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def mean_error_other_side_missing(dut):
    """While the other side has no error since the last load, the run value is the reading's own error.
    First late errors of -1.25 taps against early errors of none give run values of -0.625 tap and no
    acquisition. After a new load every late probe gives no reading, and two early errors of one tap then
    start an acquisition. The late error from before the load would have pulled their mean to -0.125 tap,
    and a missing error taken as 0 to 0.5 tap, neither of them over THRESH."""
    settings = [run_settings(acq_len=7), run_settings()]
    env, rng = await start(dut, 58, period=(150, 0), settings=settings)
    env.forced[0] = steady(0, -320)
    sharp_load(env, 0, 120)
    await env.quiet()
    await env.cycles(1500)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.acquisitions == 1 and any(side for side, _, _ in cs.run_values), "no late error before the load"
    assert field(dut, "dt_acq", 0, 1) == 0

    env.forced[0] = steady(256, BAD)
    sharp_load(env, 0, 120)
    await env.quiet()
    loaded = env.cycle
    await env.cycles(1200)
    await env.quiet()
    rises = [cycle for cycle, index in env.acq_rises if index == 0 and cycle > loaded]
    assert rises and cs.acquisitions >= 3, f"acquisitions after the load at {rises}, model {cs.acquisitions - 2}"
    early = [c for c, index, side, *_ in env.results if index == 0 and c > loaded and side == 0]
    assert len(early) >= 2 and rises[0] > early[1], f"acquisition at {rises[0]}, early readings at {early}"


async def learn_rates(env, targets):
    """Forced errors of one tap, with RATE_SHIFT 12, until V of every CS has reached its target, and no
    readings after that. Then RATE_SHIFT goes to 31 and the errors to between 0 and 1/8 tap, so V stays."""
    model = env.model

    def reached(index, target):
        rate = model.cs[index].rate
        return rate >= target if target > 0 else rate <= target

    def towards(index, target):
        def error(side):
            if reached(index, target):
                return BAD
            return ONE_TAP if target > 0 else -ONE_TAP
        return error

    env.forced = [towards(index, target) for index, target in enumerate(targets)]
    while not all(reached(index, target) for index, target in enumerate(targets)):
        await env.cycles(50)
    await env.quiet()
    for settings in model.settings:
        settings.rate_shift = 31
    set_loop(env.dut, model.settings)
    env.forced = [steady(FORCED_ZERO, FORCED_ZERO) for _ in targets]
    await env.quiet()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reversal_clears_rate(dut):
    """CS0 and CS1 hold V = +512. A persistent error of -1 tap on CS0 points against V, so its acquisition
    clears V as it starts, V reads 0 while it acquires, and the window's end gives V = A >> LEN. A persistent
    error of +1 tap on CS1 has the sign of V, and its acquisition keeps V and ends with V + A >> LEN."""
    settings = [run_settings(rate_shift=12, acq_run=0, acq_len=4, acq_settle=0) for _ in range(CS_COUNT)]
    env, rng = await start(dut, 59, period=(100, 100), settings=settings)
    env.forced = [steady(FORCED_ZERO, FORCED_ZERO) for _ in range(CS_COUNT)]
    sharp_load(env, 0, 120)
    sharp_load(env, 1, 100)
    await env.quiet()
    await learn_rates(env, (512, 512))
    for index in range(CS_COUNT):
        settings[index].acq_run = 2
        settings[index].acq_len = 10
    set_loop(dut, settings)
    await env.quiet()
    held = [cs.rate for cs in env.model.cs]
    marks = [len(cs.rate_updates) for cs in env.model.cs]

    # Errors while acquiring are an eighth of a tap, so A stays in range
    def persistent(index, error):
        def forced(side):
            cs = env.model.cs[index]
            if len(cs.rate_updates) > marks[index]:
                return FORCED_ZERO
            return error // 8 if cs.acquiring else error
        return forced

    env.forced = [persistent(0, -ONE_TAP), persistent(1, ONE_TAP)]
    zero_seen = []
    for _ in range(200):
        await env.cycles(16)
        cs = env.model.cs[0]
        if cs.acquiring and env.cycle - env.acq_changed[0] > SETTLE and not env.effects:
            zero_seen.append(field(dut, "dt_rate", 0, 16, signed=True))
        if all(len(cs.rate_updates) > mark for cs, mark in zip(env.model.cs, marks)):
            break
    await env.quiet()
    first, second = env.model.cs
    assert first.reversals == 1 and second.reversals == 0, f"reversals {first.reversals}, {second.reversals}"
    assert zero_seen and set(zero_seen) == {0}, f"V of CS0 while acquiring {sorted(set(zero_seen))}"
    (before, total, after), = first.rate_updates[marks[0]:]
    assert before == 0 and after == max(-1024, total >> 10) < 0, f"CS0 window {first.rate_updates}"
    (before, total, after), = second.rate_updates[marks[1]:]
    assert abs(before - held[1]) <= 1 and after == min(1024, before + (total >> 10)) > before, \
        f"CS1 window {second.rate_updates}, V {held[1]} before"
    for index in range(CS_COUNT):
        rate = field(dut, "dt_rate", index, 16, signed=True)
        assert abs(rate - env.model.cs[index].rate) <= LOOP_SLACK["rate"], \
            f"CS{index}: V {rate}, model {env.model.cs[index].rate}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def sensor_steps_no_drift(dut):
    """Sensor steps of 0.2 to 0.6 tap every 3,000 to 8,000 cycles that the predictor follows exactly, and no
    drift. Pend carries each step at full precision, so the estimate C stays within the reading noise's
    share of the error budget (0.68 tap, the model's worst) of the eye centre, and V within one tap per acquisition window
    (2^-14 tap per cycle, 64 units). F holds only the part of C under half a tap that the strobe's moves
    took from it, so |F| stays below 1.68 taps."""
    settings = [LoopSettings() for _ in range(CS_COUNT)]
    env, rng = await start(dut, 51, period=(1000, 1100), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0, jitter=0.5), EyeStandIn(80.3, 119.9, jitter=0.5)]
    deskew = deskew_bus([16] * DQ_BITS)
    for cs, strobe in ((0, 120), (1, 100)):
        eye = env.eye[cs]
        frac = round((eye.centre - strobe) * ONE_TAP)
        width = round((eye.high - eye.low) * ONE_TAP)
        env.load(cs, strobe, width / ONE_TAP, align=500, frac=frac,
                 kref=tuple(measured_references(eye, strobe, frac, width, deskew)), deskew=deskew)
    env.enable(True)
    env.sensor(500)
    await env.quiet()
    code = 500
    steps = 0
    while env.cycle < 130000:
        await env.cycles(rng.randrange(3000, 8000))
        delta = rng.choice((-4, -3, -2, 2, 3, 4))
        if not 420 <= code + delta <= 580:
            delta = -delta
        moved = (tap_value(code + delta) - tap_value(code)) / ONE_TAP
        code += delta
        env.sensor(code, moved)
        steps += 1
        if env.settle_from is None and not any(cs.acquiring for cs in env.model.cs):
            env.settle_from = env.cycle
    await env.quiet()
    assert env.settle_from is not None and steps >= 15
    assert max(env.worst_estimate) <= 0.68, f"C up to {env.worst_estimate} taps from the eye centre"
    assert max(env.worst_rate) <= 64, f"|V| up to {env.worst_rate} with no drift"
    assert max(env.worst_loop) < 1.68, f"|F| up to {env.worst_loop} taps with no drift"
    assert all(cs.offset_moves >= 3 for cs in env.model.cs), "the sensor steps moved the strobe too little"


# ESTIMATE
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def estimate_parts(dut):
    """TRK_EST.OFFSET is Pend + F at full precision and the edges lie W/2 either side of S + OFFSET, over
    loads, loop readings, drift and sensor steps. Then OFFSET and FRAC saturate on a pending offset of
    about 148 taps both ways, and the apply holds S at 255 while REF takes every whole tap of Pend."""
    settings = [LoopSettings(acq_len=10, rate_shift=13) for _ in range(CS_COUNT)]
    env, rng = await start(dut, 52, period=(300, 330), settings=settings)
    env.burst_rate = 0.02
    env.eye = [EyeStandIn(100.2, 139.6, jitter=0.5), EyeStandIn(90.0, 131.0, jitter=0.5)]
    env.load(0, 120, 39.5, align=400, frac=-77)
    env.load(1, 110, 41, align=400, frac=100)
    env.enable(True)
    env.sensor(400)
    await env.quiet()
    mismatches = []
    code = 400
    for round_ in range(40):
        for _ in range(rng.randrange(300, 900)):
            await env.cycles(1)
            if env.cycle - env.last_event > SETTLE and not env.effects:
                for cs in range(CS_COUNT):
                    early = field(dut, "dt_early_fx", cs, 18, signed=True)
                    late = field(dut, "dt_late_fx", cs, 18, signed=True)
                    centre = (field(dut, "dt_strobe", cs, 8) << EDGE_FRAC) + field(dut, "dt_offset", cs, 16, signed=True)
                    half = field(dut, "dt_width", cs, 16) >> 1
                    if abs(early - (centre - half)) > 4 or abs(late - (centre + half)) > 4:
                        mismatches.append((env.cycle, cs, early, late, centre, half))
        env.eye[0].shift(rng.choice((0.25, -0.25, 0.5)))
        if round_ % 5 == 0:
            delta = rng.choice((-3, 3, 5))
            moved = (tap_value(code + delta) - tap_value(code)) / ONE_TAP
            code += delta
            env.sensor(code, moved)
    assert not mismatches, f"edges apart from S + OFFSET -/+ W/2: {mismatches[:4]}"

    # Saturation, with no updates while the pending offset builds up
    dut.cfg_trk_en.value = 0
    env.burst_rate = 0.0
    await env.quiet()
    env.load(0, 120, 40, align=0)
    env.enable(False)
    await env.quiet()
    env.enable(True)
    env.sensor(0)
    await env.quiet()
    env.sensor(1023)
    await env.quiet()
    want = tap_value(1023) - tap_value(0)
    assert env.model.pending(0) == want > 32767
    assert field(dut, "dt_offset", 0, 16, signed=True) == 32767 == env.model.offset_out(0)
    assert field(dut, "dt_frac", 0, 9, signed=True) == 255
    env.apply(0)
    await env.quiet()
    assert field(dut, "dt_strobe", 0, 8) == 255 == env.model.cs[0].strobe
    assert env.model.pending(0) == want - whole_taps(want) * ONE_TAP
    assert field(dut, "dt_offset", 0, 16, signed=True) == env.model.offset_out(0)
    env.sensor(0)
    await env.quiet()
    assert field(dut, "dt_offset", 0, 16, signed=True) == -32768 == env.model.offset_out(0)
    assert field(dut, "dt_frac", 0, 9, signed=True) == -256


# PROBES
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_period(dut):
    """With idle slots only, the probes of one CS come exactly one period apart, alternating sides."""
    env, rng = await start(dut, 22, period=(97, 0), settings=flat())
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn()]
    env.load(0, 120, 40)
    env.load(1, 120, 40)
    await env.cycles(2000)
    await env.quiet()
    takes = [c for c, cs, _ in env.takes if cs == 0]
    assert len(takes) >= 15
    gaps = {b - a for a, b in zip(takes, takes[1:])}
    assert gaps == {97}, f"take intervals {gaps}"
    sides = [r[2] for r in env.results if r[1] == 0]
    assert all(a != b for a, b in zip(sides, sides[1:])), f"sides {sides}"
    assert not [t for t in env.takes if t[1] == 1], "probe with a period of zero"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probes_take_turns(dut):
    """Both CS due together with a slow arbiter: one probe at a time, each on its own codes."""
    env, rng = await start(dut, 28, period=(64, 64))
    env.ready_wait = 30
    env.idle_while_raised = True
    env.eye = [EyeStandIn(100.0, 140.0, noise=1.0), EyeStandIn(60.0, 90.0, noise=1.0)]
    env.load(0, 120, 40)
    env.load(1, 75, 30)
    await env.cycles(4000)
    await env.quiet()
    counts = [sum(1 for t in env.takes if t[1] == cs) for cs in range(CS_COUNT)]
    assert min(counts) >= 20, f"takes per CS {counts}"


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def min_eye_errors(dut):
    """A width estimate below MIN_EYE raises one error per event; automatic retraining only where enabled."""
    settings = flat(width_shift=1, min_eye=8)
    env, rng = await start(dut, 23, period=(40, 50), auto=(1, 0), settings=settings)
    env.eye = [EyeStandIn(110.0, 135.0), EyeStandIn(105.0, 130.0)]
    env.load(0, 122, 25)
    env.load(1, 117, 25)
    await env.cycles(600)
    env.eye = [EyeStandIn(120.0, 123.0), EyeStandIn(116.0, 119.0)]
    await env.cycles(3000)
    env.eye = [EyeStandIn(100.0, 145.0), EyeStandIn(95.0, 140.0)]
    await env.cycles(3000)
    env.eye = [EyeStandIn(120.0, 123.0), EyeStandIn(116.0, 119.0)]
    await env.cycles(3000)
    await env.quiet()
    assert env.errors[0] >= 2 and env.errors[1] >= 2, f"errors {env.errors}"
    assert env.retrains == [env.errors[0], 0], f"retrain requests {env.retrains}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_stops(dut):
    """No probe for a CS that is blocked, disabled, untracked, or with tracking off."""
    env, rng = await start(dut, 24, period=(60, 70))
    env.burst_rate = 0.02
    env.eye = [EyeStandIn(100.0, 140.0, noise=1.0), EyeStandIn(90.0, 130.0, noise=1.0)]
    env.load(0, 120, 40)
    env.load(1, 110, 40)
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
    env.load(1, 110, 40)
    got = await window(1500)
    assert 1 in got, "no probe after a load"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def starved_probes(dut):
    """Without idle slots a due probe goes out once it has waited the starvation time, and is counted."""
    env, rng = await start(dut, 25, period=(200, 260), starve=(300, 500), settings=flat())
    env.never_idle = True
    env.burst_rate = 1.0
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn(90.0, 130.0)]
    env.load(0, 120, 40)
    env.load(1, 110, 40)
    await env.cycles(6000)
    await env.quiet()
    assert len(env.takes) >= 8
    assert all(starved for _, _, starved in env.takes)
    for cs, starve in ((0, 300), (1, 500)):
        takes = [c for c, c_cs, _ in env.takes if c_cs == cs]
        assert takes and all(b - a >= starve for a, b in zip(takes, takes[1:]))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def starved_while_acquiring(dut):
    """Without idle slots, a due probe of a CS that acquires goes out after ACQ_STARVE cycles (CS0, 40), and
    one of a CS outside an acquisition after STARVE (CS1, 250). Both are counted as starved, and neither
    moves the PERIOD grid."""
    period = 300
    settings = [quick(acq_len=16, acq_starve=40), quick(acq_len=4, acq_starve=40)]
    env, rng = await start(dut, 61, period=(period, period), starve=(250, 250), settings=settings)
    env.never_idle = True
    env.burst_rate = 1.0
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn(80.0, 120.0)]
    env.load(1, 100, 40)
    env.load(0, 120, 40)
    await env.cycles(3200)
    await env.quiet()
    assert env.model.cs[0].acquiring and not env.model.cs[1].acquiring
    loaded = {cs: cycle for cycle, cs in env.loads}
    takes = [[c for c, cs, _ in env.takes if cs == index] for index in range(CS_COUNT)]
    assert all(starved for _, _, starved in env.takes) and min(len(t) for t in takes) >= 8, \
        f"takes {env.takes}"
    for index, starve in ((0, 40), (1, 250)):
        want = starved_takes(takes[index][0], period, starve, len(takes[index]), DUE_LATENCY)
        assert takes[index] == want, f"CS{index}: takes {takes[index]}, model {want}"
    # Both loads reach the due logic by the same path, so the first due points lie equally far from them
    waits = [takes[0][0] - loaded[0] - 40, takes[1][0] - loaded[1] - 250]
    assert waits[0] == waits[1], f"first takes {waits[0]} and {waits[1]} cycles past the starvation times"
    assert [field(dut, "dt_starved", cs, 32) for cs in range(CS_COUNT)] == [len(t) for t in takes]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def probe_grid(dut):
    """Starved probes keep the PERIOD grid, also when a take lands on a due point and across a block."""
    period = 100
    env, rng = await start(dut, 29, period=(period, 0), starve=(period - 2, 256), settings=flat())
    env.never_idle = True
    env.burst_rate = 1.0
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn()]
    env.load(0, 120, 40)

    async def phase(length):
        first = len(env.takes)
        await env.cycles(length)
        return [c for c, cs, starved in env.takes[first:] if cs == 0 and starved]

    # Each take falls on the next due point, which must stay due
    takes = await phase(1500)
    assert len(takes) >= 12
    assert takes == starved_takes(takes[0], period, period - 2, len(takes), DUE_LATENCY), f"takes {takes}"
    grid_point = takes[0] - (period - 2) - DUE_LATENCY

    # Shorter starvation time, same grid
    dut.cfg_trk_starve.value = 30 | 256 << 16
    await env.cycles(period)
    takes = await phase(1500)
    assert takes == starved_takes(takes[0], period, 30, len(takes), DUE_LATENCY), f"takes {takes}"
    assert (takes[0] - 30 - DUE_LATENCY - grid_point) % period == 0, "grid moved with the starvation time"

    # A block drops due probes but not the grid; only a probe taken as the block began is withdrawn
    await env.quiet()
    blocked = env.cycle
    dut.pm_block.value = 1
    await env.cycles(3 * period + 37)
    dut.pm_block.value = 0
    after = await phase(800)
    assert after and all((c - takes[0]) % period == 0 for c in after), f"grid shifted by the block: {after}"
    await env.quiet()
    assert all(abs(probe["taken"] - blocked) <= 2 for probe in env.withdrawn), \
        f"probes withdrawn at {[probe['taken'] for probe in env.withdrawn]}, the block began at {blocked}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def withdrawn_probe(dut):
    """A probe waiting for the arbiter is withdrawn when its CS is blocked; it is neither run nor counted."""
    env, rng = await start(dut, 30, period=(60, 0), settings=flat())
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn()]
    env.load(0, 120, 40)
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
async def stale_probe_result(dut):
    """A load while a probe is in flight keeps the loaded codes; the result only counts."""
    env, rng = await start(dut, 27, period=(50, 0), settings=flat())
    env.eye = [EyeStandIn(100.0, 140.0), EyeStandIn()]
    env.load(0, 120, 40)
    await env.cycles(200)
    for strobe in (90, 150, 110):
        env.eye[0] = EyeStandIn(strobe - 20.0, strobe + 20.0)
        env.load(0, strobe, 40, anytime=True)
        await env.quiet()
    assert env.stale_results == 3
    await env.cycles(1000)
    await env.quiet()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reload_at_take(dut):
    """A load in the cycle the probe is taken leaves the probe on the old codes, so its result is dropped."""
    rng = random.Random(34)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + LEVELS + ("rst_n", "ch_id", "cfg_trk_auto"):
        getattr(dut, name).value = 0
    settings = flat()
    set_loop(dut, settings)
    dut.cfg_en.value = 1
    dut.cfg_trk_en.value = 1
    dut.cfg_trk_period.value = 20
    dut.cfg_trk_starve.value = 0xFFFF
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    model = ChannelModel(settings=settings)
    codes = [(120, 100, 140), (150, 130, 170)]
    deskew = [rng.getrandbits(40) for _ in codes]

    async def load(index):
        strobe, early, late = codes[index]
        dut.tr_ld_valid.value = 1
        dut.tr_ld_strobe.value = strobe
        dut.tr_ld_width.value = (late - early) << EDGE_FRAC
        dut.tr_ld_deskew.value = deskew[index]
        dut.tr_ld_kref_ok.value = 1
        model.load(0, strobe, deskew[index], 0, (late - early) << EDGE_FRAC, 0, kref=(0, 0))
        await FallingEdge(dut.clk)
        dut.tr_ld_valid.value = 0

    await load(0)
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert int(dut.dt_op_valid.value) == 0
    side, old_code, old_bus, use = model.take_probe(0)
    await load(1)
    dut.ch_idle_slot.value = 1
    await FallingEdge(dut.clk)
    dut.ch_idle_slot.value = 0
    assert int(dut.dt_op_valid.value) == 1, "probe not taken with the load"
    assert int(dut.dt_op_strobe.value) == old_code and int(dut.dt_op_deskew.value) == old_bus
    dut.dt_op_ready.value = 1
    model.issue(0, False)
    await FallingEdge(dut.clk)
    dut.dt_op_ready.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    passes = [0, 0, 3, 8, 8, 8, 8, 8]
    dut.dt_res_valid.value = 1
    dut.dt_res_pass.value = pack(passes, 4)
    dut.dt_res_bad.value = 0
    model.result(0, side, old_code, use, passes, stale=True)
    await FallingEdge(dut.clk)
    dut.dt_res_valid.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    want = model.cs[0]
    got = (field(dut, "dt_strobe", 0, 8), field(dut, "dt_early", 0, 8), field(dut, "dt_late", 0, 8),
           field(dut, "dt_probes", 0, 32), field(dut, "dt_fails", 0, 32), field(dut, "dt_kref_ok", 0, 2))
    assert got == (want.strobe, model.early(0), model.late(0), want.probes, want.fails, 3) \
        == (150, 130, 170, 1, 0, 3), got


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


async def bare_start(dut, period):
    """Reset with CS0 enabled and tracked at (120, 100, 140) with both references, no acquisition, and the
    channel left to the test."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + LEVELS + ("rst_n", "ch_id", "cfg_trk_auto"):
        getattr(dut, name).value = 0
    set_loop(dut, flat())
    dut.cfg_en.value = 1
    dut.cfg_trk_en.value = 1
    dut.cfg_trk_period.value = period
    dut.cfg_trk_starve.value = 0xFFFF
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.tr_ld_valid.value = 1
    dut.tr_ld_strobe.value = 120
    dut.tr_ld_width.value = 40 << EDGE_FRAC
    dut.tr_ld_kref_ok.value = 1
    await FallingEdge(dut.clk)
    dut.tr_ld_valid.value = 0


# PREDICTED OFFSETS
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def predicted_offsets(dut):
    """Reference on enable and after loads, pending offsets one tap per update, whole offset on apply."""
    env, rng = await start(dut, 26, period=(300, 350))
    env.burst_rate = 0.05
    env.eye = [EyeStandIn(60.0, 200.0), EyeStandIn(60.0, 200.0)]
    env.load(0, 120, 40, align=300)
    env.load(1, 110, 40, align=310)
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
    assert settled(env, 0) and settled(env, 1), "a whole tap of C left after many boundaries"
    assert [field(dut, "dt_strobe", cs, 8) for cs in range(CS_COUNT)] != strobes

    # No boundaries: the whole offset goes at once on apply
    env.burst_rate = 0.0
    dut.cfg_trk_en.value = 0
    env.sensor(250)
    await env.quiet()
    before = [env.model.pending(cs) for cs in range(CS_COUNT)]
    assert abs(before[1]) > 3 * ONE_TAP
    env.apply(1)
    await env.quiet()
    assert whole_taps(env.model.pending(1)) == 0 and env.model.pending(0) == before[0]

    # An apply right after a load waits for the new reference; a second load drops the first answer
    env.load(0, 130, 40, align=600)
    env.apply(0)
    env.load(1, 100, 40, align=700)
    env.load(1, 101, 40, align=650)
    await env.quiet()
    for cs in range(CS_COUNT):
        assert env.model.cs[cs].ref is not None
    assert whole_taps(env.model.pending(0)) == 0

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


def settled(env, cs):
    """S holds the rounding of C: -1/2 <= C - S < 1/2, or S at a code limit."""
    strobe = env.model.cs[cs].strobe
    return -HALF_TAP <= env.model.estimate(cs) < HALF_TAP or strobe in (0, 255)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def moves_follow_rounding(dut):
    """The strobe follows the rounding of C by one tap per update, a tap of Pend going before a tap of F, with
    the eye and the prediction moving apart."""
    env, rng = await start(dut, 31, period=(40, 0), settings=flat(pos_shift=0))
    env.eye = [EyeStandIn(100.0, 140.0, noise=1.0), EyeStandIn()]
    env.load(0, 120, 40, align=300)
    await env.quiet()
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    await env.cycles(400)
    env.eye[0].shift(-6.0)
    env.sensor(700)
    await env.cycles(4000)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.loop_moves >= 5 and cs.offset_moves >= 5, f"loop moves {cs.loop_moves}, offset moves {cs.offset_moves}"
    assert settled(env, 0)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pending_against_loop(dut):
    """A prediction three taps up while the rate carried F three taps down, with no update in between: each
    update then passes a tap from Pend to F and takes one from R, and S stays where it is."""
    settings = flat(rate_shift=12)
    env, rng = await start(dut, 53, period=(80, 0), settings=settings)
    env.eye = [EyeStandIn(100.4, 140.1, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40, align=400)
    env.enable(True)
    env.sensor(400)
    await env.cycles(800)
    for _ in range(12):
        await env.cycles(200)
        env.eye[0].shift(-0.5)
    await env.quiet()
    cs = env.model.cs[0]
    assert cs.rate < -64, f"rate {cs.rate} learned from the drift"

    # Blocked, with no bursts, F runs down while the prediction moves up
    dut.pm_block.value = 1
    await env.quiet()
    loop_taps = -cs.offset / (1 << LOOP_FRAC)
    await env.cycles(int((3.2 - loop_taps) * (1 << LOOP_FRAC) / -cs.rate))
    env.sensor(421)
    await env.quiet()
    assert env.model.pending(0) >= 2 * ONE_TAP and cs.offset < -2 * (1 << LOOP_FRAC), \
        f"Pend {env.model.pending(0)}, F {cs.offset / (1 << LOOP_FRAC):.2f} taps"
    strobe, drift, transfers = cs.strobe, cs.drift, cs.transfers
    for _ in range(4):
        env.burst_rate = 1.0
        await env.cycles(1)
        env.burst_rate = 0.0
        await env.quiet()
    assert cs.transfers - transfers >= 2, "no tap passed from Pend to F"
    assert cs.strobe == strobe == field(dut, "dt_strobe", 0, 8)
    assert cs.drift == drift - (cs.transfers - transfers) == field(dut, "dt_drift", 0, 9, signed=True)
    assert whole_taps(env.model.pending(0)) == 0
    dut.pm_block.value = 0
    await env.cycles(400)
    await env.quiet()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reference_wait(dut):
    """After a load the pending offset stays zero until the reference arrives, then uses the latest prediction."""
    env, rng = await start(dut, 32, period=(300, 300))
    dut.cfg_trk_en.value = 0
    env.eye = [EyeStandIn(60.0, 200.0), EyeStandIn(60.0, 200.0)]
    env.load(0, 120, 40, align=300)
    env.load(1, 110, 40, align=300)
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    env.sensor(420)
    await env.quiet()
    pending = whole_taps(env.model.pending(0))
    assert pending > 10 and field(dut, "dt_pending", 0, 16, signed=True) == pending

    env.req_ready_rate = 0.0
    env.load(0, 125, 40, align=360)
    env.sensor(520)
    while env.actions:
        await env.cycles(1)
    await env.cycles(3)
    for _ in range(300):
        await env.cycles(1)
        assert field(dut, "dt_pending", 0, 16, signed=True) == 0, f"cycle {env.cycle}: offset before the reference"
    assert env.model.cs[0].awaiting
    assert field(dut, "dt_pending", 1, 16, signed=True) == whole_taps(env.model.pending(1)) != 0
    env.req_ready_rate = 1.0
    for _ in range(100):
        await env.cycles(1)
        assert field(dut, "dt_pending", 0, 16, signed=True) == whole_taps(env.model.pending(0)) or env.cooldown \
            or env.effects
    assert not env.model.cs[0].awaiting
    await env.quiet()
    want = tap_value(520) - tap_value(360)
    assert env.model.pending(0) == want and field(dut, "dt_pending", 0, 16, signed=True) == whole_taps(want)
    assert field(dut, "dt_offset", 0, 16, signed=True) == env.model.offset_out(0)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def firmware_reference(dut):
    """A firmware write clears TRACKED, F and V, and starts with no offset against the latest prediction."""
    env, rng = await start(dut, 33, period=(200, 200), settings=flat(rate_shift=12))
    env.burst_rate = 0.05
    env.eye = [EyeStandIn(100.3, 140.2, noise=1.0), EyeStandIn(100.6, 139.9, noise=1.0)]
    env.load(0, 120, 40, align=300)
    env.load(1, 120, 40, align=300)
    for _ in range(8):
        await env.cycles(300)
        env.eye[1].shift(0.5)
    env.enable(True)
    env.sensor(300)
    await env.quiet()
    assert env.model.cs[1].rate != 0, "no rate to clear"
    env.sensor(440)
    await env.quiet()
    assert env.model.pending(0) != 0 or env.model.cs[0].strobe != 120
    env.firmware(1, 77, True)
    await env.quiet()
    assert env.model.cs[1].ref == tap_value(440) and field(dut, "dt_pending", 1, 16, signed=True) == 0
    assert field(dut, "dt_align", 1, 10) == 440
    assert field(dut, "dt_rate", 1, 16, signed=True) == 0 and not field(dut, "dt_tracked", 1, 1)
    env.sensor(380)
    await env.cycles(3000)
    await env.quiet()
    assert field(dut, "dt_strobe", 1, 8) == 77 + ((tap_value(380) - tap_value(440) + 128) >> 8)

    # A write cancels a reference request that still waits for the predictor, whose answer is then dropped
    env.req_ready_rate = 0.0
    env.load(1, 100, 40, align=410)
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
async def firmware_write_acquires(dut):
    """A firmware write of the live codes starts an acquisition, shown on TRK_EST.ACQ, which waits while the
    CS is untracked, also with SETTLE 0 (CS1), where its window would open at the start. A later load starts
    it again with the grid at the short period."""
    settings = [quick(acq_shift=2, acq_len=10, acq_settle=2), quick(acq_len=4, acq_settle=0)]
    env, rng = await start(dut, 54, period=(400, 0), settings=settings)
    env.eye = [EyeStandIn(100.0, 140.0, jitter=0.5), EyeStandIn()]
    env.firmware(0, 120, True)
    env.firmware(1, 100, True)
    await env.quiet()
    await env.cycles(2000)
    for cs in range(CS_COUNT):
        assert env.model.cs[cs].acquiring and not env.model.cs[cs].tracked
        assert field(dut, "dt_acq", cs, 1) == 1, f"CS{cs}: no acquisition shown after a firmware write of the codes"
    assert not env.takes, "probe of an untracked CS"
    env.load(0, 120, 40, kref=(0, 0))
    await env.quiet()
    mark = len(env.takes)
    await env.cycles(1000)
    await env.quiet()
    takes = [c for c, cs, _ in env.takes[mark:] if cs == 0]
    assert [b - a for a, b in zip(takes, takes[1:])][:4] == [100] * 4


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def load_drift_term(dut):
    """A load adds its signed drift term to R, saturating, on top of the loop's moves."""
    env, rng = await start(dut, 35, period=(50, 60), settings=flat(pos_shift=0))
    env.burst_rate = 0.03
    env.eye = [EyeStandIn(100.0, 140.0, noise=1.0), EyeStandIn(90.0, 130.0, noise=1.0)]
    env.load(0, 120, 40, drift_add=7)
    env.load(1, 110, 40, drift_add=-20)
    await env.cycles(400)
    env.eye[0].shift(4.0)
    await env.cycles(1500)
    await env.quiet()
    assert env.model.cs[0].drift != 7, "no loop move counted"
    for add in (200, 200, -3, -255, -255, -255, 1):
        env.load(rng.randrange(2), 110, 40, drift_add=add)
        await env.quiet()
        await env.cycles(rng.randrange(200))
    await env.quiet()
    drifts = [field(dut, "dt_drift", cs, 9, signed=True) for cs in range(CS_COUNT)]
    assert drifts == [env.model.cs[cs].drift for cs in range(CS_COUNT)]
    assert env.compares > 10


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def apply_reported_after_move(dut):
    """An apply that meets a reference request still out waits for the answer. dt_applied is
    low from the apply until the codes have moved by the whole offset, so the power manager
    cannot let a verify read them earlier (DR-58)."""
    env, rng = await start(dut, 41, period=(300, 350))
    env.eye = [EyeStandIn(60.0, 200.0), EyeStandIn(60.0, 200.0)]
    env.load(0, 120, 40, align=300)
    env.load(1, 110, 40, align=310)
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
    env.load(0, 130, 40, align=300)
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
    want = [env.model.cs[0].strobe, env.model.early(0), env.model.late(0)]
    assert not watch["bad"], "; ".join(watch["bad"][:3])
    assert watch["report"] is not None and watch["report"] > released + PRED_LATENCY, f"report {watch}"
    assert want != [130, 110, 150], "the offset is zero, so the case shows nothing"
    assert watch["codes"] == want, f"codes {watch['codes']} at the report, model {want}"
    assert whole_taps(env.model.pending(0)) == 0


# RESET
# Register fields of the tracker whose reset value is 0, and the requests that need a load first
RESET_ZERO = ("dt_strobe", "dt_valid", "dt_tracked", "dt_early", "dt_late", "dt_kref_e", "dt_kref_l",
              "dt_kref_ok", "dt_offset", "dt_acq", "dt_frac", "dt_rate", "dt_pending", "dt_drift",
              "dt_probes", "dt_fails", "dt_starved", "dt_op_valid", "dt_pd_req", "dt_err", "dt_retrain_req")


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def outputs_after_reset(dut):
    """In reset and until the first load or write, every tracker field with a reset value of 0 reads 0 in
    every cycle, with both CS enabled for tracking, the slot idle and the predictor sending sensor codes
    while disabled. C - S = Pend + F is 0 then, because both parts are."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + LEVELS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    dut.ch_id.value = 0
    dut.cfg_en.value = 3
    dut.cfg_trk_en.value = 3
    dut.cfg_trk_auto.value = 3
    dut.cfg_trk_period.value = 64 | 80 << 16
    dut.cfg_trk_starve.value = 16 | 16 << 16
    set_loop(dut, [LoopSettings(), LoopSettings(acq_run=1, acq_settle=0, acq_len=3)])
    dut.ch_idle_slot.value = 1
    rng = random.Random(70)
    bad = []

    def check(when):
        for name in RESET_ZERO:
            value = int(getattr(dut, name).value)
            if value:
                bad.append(f"{when}: {name} = {value:#x}")

    for cycle in range(4):
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}")
    dut.rst_n.value = 1
    for cycle in range(400):
        await FallingEdge(dut.clk)
        check(f"cycle {cycle} after reset")
        dut.pd_valid.value = 0
        if cycle % 37 == 5:
            code = rng.randrange(1024)
            dut.pd_valid.value = 1
            dut.pd_src.value = 0
            dut.pd_ch.value = 0
            dut.pd_code.value = code
            dut.pd_value.value = tap_value(code) & 0xFFFF
            dut.pd_last_code.value = code
    assert not bad, "; ".join(bad[:6])


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def load_exact_estimate(dut):
    """With the predictor disabled, no probes and V at 0 from reset, a load sets F to its fraction
    exactly, so C - S, the fraction, W and both edge estimates read the load's values to the LSB for as
    long as nothing else happens. The first load comes in the first cycle after reset."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in PULSES + LEVELS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    dut.ch_id.value = 0
    dut.cfg_en.value = 3
    dut.cfg_trk_en.value = 3
    dut.cfg_trk_auto.value = 0
    dut.cfg_trk_period.value = 0
    dut.cfg_trk_starve.value = 256 | 256 << 16
    set_loop(dut, flat())
    dut.ch_idle_slot.value = 1
    rng = random.Random(71)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # (cycle after reset, cs, strobe, fraction, width), width even so that W/2 is exact
    loads = [(0, 0, 120, -77, 10368), (30, 1, 64, 255, 6144), (400, 0, 200, 93, 12802), (430, 1, 17, -256, 9000)]
    want = [None] * CS_COUNT
    bad = []
    for cycle in range(800):
        await FallingEdge(dut.clk)
        dut.tr_ld_valid.value = 0
        for at, cs, strobe, frac, width in loads:
            if cycle == at:
                dut.tr_ld_valid.value = 1
                dut.tr_ld_cs.value = cs
                dut.tr_ld_shift.value = 0
                dut.tr_ld_strobe.value = strobe
                dut.tr_ld_deskew.value = rng.getrandbits(40)
                dut.tr_ld_frac.value = frac & 0x1FF
                dut.tr_ld_width.value = width
                dut.tr_ld_kref_e.value = rng.getrandbits(12)
                dut.tr_ld_kref_l.value = rng.getrandbits(12)
                dut.tr_ld_kref_ok.value = 1
                dut.tr_ld_align.value = rng.randrange(1024)
                dut.tr_ld_drift_add.value = 0
                centre = (strobe << EDGE_FRAC) + frac
                want[cs] = (cycle + SETTLE, {"dt_strobe": strobe, "dt_offset": frac, "dt_frac": frac,
                                             "dt_width": width, "dt_early_fx": centre - width // 2,
                                             "dt_late_fx": centre + width // 2, "dt_rate": 0})
        widths = {"dt_strobe": (8, False), "dt_offset": (16, True), "dt_frac": (9, True), "dt_width": (16, False),
                  "dt_early_fx": (18, True), "dt_late_fx": (18, True), "dt_rate": (16, True)}
        for cs in range(CS_COUNT):
            if want[cs] is None or cycle < want[cs][0]:
                continue
            for name, value in want[cs][1].items():
                got = field(dut, name, cs, *widths[name])
                if got != value:
                    bad.append(f"cycle {cycle} CS{cs}: {name} {got}, load gives {value}")
    assert not bad, "; ".join(bad[:6])


@cocotb.test()
async def firmware_write_meets_load(dut):
    """A firmware write of the live codes in the cycle of a training result, a set load or a verify move
    of the same CS is lost, so the tracker follows the load alone."""
    settings = flat(rate_shift=12)
    env, rng = await start(dut, 47, period=(60, 0), settings=settings)
    env.eye = [EyeStandIn(100.3, 140.2, jitter=0.5), EyeStandIn()]
    env.load(0, 120, 40)
    await env.cycles(800)
    await env.quiet()
    cs = env.model.cs[0]
    for kind in ("training", "verify move", "set without references"):
        if kind == "training":
            env.load(0, 119, 40)
        elif kind == "verify move":
            env.shift(0, 2 * ONE_TAP + 50)
        else:
            env.load(0, 121, 38, kref=None)
        load = env.actions.pop()

        def both(load=load):
            load()
            dut.rg_code_we.value = 1
            dut.rg_code_strobe.value = 7
            dut.rg_code_deskew.value = rng.getrandbits(40)
            dut.rg_code_valid.value = 0
        env.actions.append(both)
        await env.quiet()
        await env.cycles(200)
        assert field(dut, "dt_strobe", 0, 8) == cs.strobe, f"{kind}: strobe {field(dut, 'dt_strobe', 0, 8)}"
        assert field(dut, "dt_valid", 0, 1) == 1 and field(dut, "dt_tracked", 0, 1) == 1, \
            f"{kind}: the lost write changed VALID or TRACKED"
        assert field(dut, "dt_deskew", 0, 40) == cs.deskew, f"{kind}: deskew codes of the lost write"
