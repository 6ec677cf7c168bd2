"""Unit tests of the power manager against a model of its channels, devices and commit."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import pwr_model as pm
from pwr_model import (NUM_CH, NUM_CS, OP_REG, OP_WAKE, PS_ASLEEP, PS_AWAKE, PS_ENTER,
                       PS_WAKING, RELOCK_MAX, VERIFY_AFTER_APPLY, Device, Mnt, OpPort,
                       PwrModel, Tracker, Training, Traffic, Verifier, apply_cycle, check,
                       verify_starts)

CLK_NS = 3
WATCHDOG = 200000
SYNC_CYCLES = 3  # pwr_req to pm_close: two synchronizer flops and the phase flop


def test_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def bits(value, count):
    return [(value >> i) & 1 for i in range(count)]


def fields(value, count, width):
    return [(value >> (i * width)) & ((1 << width) - 1) for i in range(count)]


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(test_seed() * 1000 + salt)
        self.cycle = 0
        # knobs
        self.op_ready_delay = (0, 3)
        self.reg_op_cycles = 8
        self.wake_pulse = 12
        self.verify_cycles = (5, 40)
        self.training_rate = 0.0
        self.traffic_rate = 0.0
        self.traffic_len = 20
        self.wake_time = [150, 220, 90, 300]
        # firmware-side inputs
        self.req = 0
        self.commit_hold = [0] * NUM_CH
        self.en = [0] * NUM_CS
        self.mode = [0] * NUM_CS
        self.cm_wake = [0] * NUM_CS
        self.cm_verify = [0] * NUM_CS
        self.cm_drop = [False] * NUM_CS
        self.in_reset = True
        # channel side
        self.devices = [Device(cs) for cs in range(NUM_CS)]
        self.model = PwrModel()
        self.events = []
        self.block_errors = []
        self._fresh_channel()
        self.outs = None

    def _fresh_channel(self):
        self.ports = [OpPort(self, ch) for ch in range(NUM_CH)]
        self.verifiers = [Verifier(self, cs) for cs in range(NUM_CS)]
        self.trackers = [Tracker(self, cs) for cs in range(NUM_CS)]
        self.trainings = [Training(self, cs) for cs in range(NUM_CS)]
        self.traffic = Traffic(self)
        self.mnts = [Mnt(self, ch) for ch in range(NUM_CH)]
        self.applied = [False] * NUM_CS
        self.counts = {name: [0] * NUM_CS
                       for name in ("apply", "wake_done", "vf_fail_evt", "wake_err_evt")}

    # SIGNALS

    def read(self):
        dut = self.dut
        return {
            "ack": int(dut.pwr_ack.value),
            "close": int(dut.pm_close.value),
            "hold": bits(int(dut.pm_hold.value), NUM_CH),
            "block": bits(int(dut.pm_block.value), NUM_CS),
            "op_valid": bits(int(dut.pm_op_valid.value), NUM_CH),
            "op_kind": fields(int(dut.pm_op_kind.value), NUM_CH, 3),
            "op_cs": bits(int(dut.pm_op_cs.value), NUM_CH),
            "op_tmpl": fields(int(dut.pm_op_tmpl.value), NUM_CH, 4),
            "apply": bits(int(dut.pm_apply.value), NUM_CS),
            "vf_req": bits(int(dut.pm_vf_req.value), NUM_CS),
            "wake_done": bits(int(dut.pm_wake_done.value), NUM_CS),
            "state": fields(int(dut.pm_state.value), NUM_CS, 2),
            "retrained": bits(int(dut.pm_retrained.value), NUM_CS),
            "vf_fail_evt": bits(int(dut.pm_vf_fail_evt.value), NUM_CS),
            "wake_err_evt": bits(int(dut.pm_wake_err_evt.value), NUM_CS),
        }

    def drive(self):
        dut = self.dut
        pack = lambda values, width=1: sum(v << (i * width) for i, v in enumerate(values))
        dut.pwr_req.value = self.req
        dut.rg_pwr_mode.value = pack(self.mode)
        dut.rg_cs_en.value = pack(self.en)
        dut.rg_cs_wake_time.value = pack(self.wake_time, pm.WAKE_TIME_BITS)
        dut.sp_idle.value = self.traffic.idle("sp")
        dut.xp_idle.value = self.traffic.idle("xp")
        dut.ch_idle.value = pack([self.traffic.idle("ch0"), self.traffic.idle("ch1")])
        dut.tr_busy.value = pack([t.busy for t in self.trainings])
        dut.rg_hold.value = pack(self.commit_hold)
        dut.pm_op_ready.value = pack([p.ready for p in self.ports])
        dut.pm_op_done.value = pack([p.done for p in self.ports])
        dut.dt_applied.value = pack([t.applied for t in self.trackers])
        dut.tr_vf_done.value = pack([v.done for v in self.verifiers])
        dut.tr_vf_fail.value = pack([v.fail for v in self.verifiers])
        dut.tr_vf_bad.value = pack([v.bad for v in self.verifiers])
        dut.cm_wake_req.value = pack(self.cm_wake)
        dut.cm_wake_verify.value = pack(self.cm_verify)
        dut.rg_mt_valid.value = pack([m.valid for m in self.mnts])
        dut.ch_mt_ready.value = pack([m.ready for m in self.mnts])
        dut.rg_mt_kind.value = pack([m.kind for m in self.mnts], 3)
        dut.rg_mt_cs.value = pack([m.cs % 2 for m in self.mnts])
        dut.ch_mt_done.value = pack([m.done for m in self.mnts])

    # CYCLE LOOP

    async def run(self):
        # Every output of the unit comes from a flop, so it is read in the middle of the cycle,
        # and inputs driven there are taken at the next rising edge
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            check(self.cycle < WATCHDOG, "watchdog")
            if self.in_reset:
                self.drive()
                continue
            outs = self.read()
            self.outs = outs
            for cs in range(NUM_CS):
                self.devices[cs].tick(self.cycle)
                if outs["apply"][cs]:
                    self.applied[cs] = False
                    self.events.append((self.cycle, "apply", cs))
                for name in ("apply", "wake_done", "vf_fail_evt", "wake_err_evt"):
                    self.counts[name][cs] += outs[name][cs]
                if outs["wake_done"][cs]:
                    self.events.append((self.cycle, "wake_done", cs))
                    self.cm_drop[cs] = True
                elif self.cm_drop[cs]:
                    # The commit sees the pulse at the edge and drops its request one cycle later
                    self.cm_wake[cs] = 0
                    self.cm_verify[cs] = 0
                    self.cm_drop[cs] = False
                self._check_block(cs, outs)
            for port in self.ports:
                port.step(self.cycle, outs)
            for tracker in self.trackers:
                tracker.step(self.cycle, outs)
            for verifier in self.verifiers:
                verifier.step(self.cycle, outs)
            for training in self.trainings:
                training.step(self.cycle, outs)
            for mnt in self.mnts:
                mnt.step(self.cycle, outs)
            self.traffic.step(self.cycle, outs)
            self.drive()

    def _check_block(self, cs, outs):
        device = self.devices[cs]
        pulse_end = device.ready_at - self.wake_time[cs]
        unusable = device.mode in ("dpd", "hs") or (
            device.mode == "waking" and pulse_end < self.cycle < device.ready_at)
        if unusable and not outs["block"][cs]:
            self.block_errors.append(f"cycle {self.cycle}: CS{cs} {device.mode} but not blocked")

    # HELPERS

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def until(self, cond, limit, what):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.outs is not None and cond():
                return self.cycle
        raise AssertionError(f"cycle {self.cycle}: no {what} within {limit} cycles")

    async def reset(self, cycles=4, cm_wake=None):
        """Reset the unit, its registers and its channels; the devices keep their state, and
        one that is not plainly awake must be woken before use."""
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        for device in self.devices:
            if device.mode != "awake" or self._running_op(device.cs):
                device.mode = "unknown"
        self.en = [0] * NUM_CS
        self.mode = [0] * NUM_CS
        self.cm_wake = list(cm_wake or [0] * NUM_CS)
        self.cm_verify = [0] * NUM_CS
        self.cm_drop = [False] * NUM_CS
        self._fresh_channel()
        self.model.reset()
        self.outs = None
        await self.cycles(cycles)
        dut.rst_n.value = 1
        self.in_reset = False

    def _running_op(self, cs):
        return any(p.state == "run" and p.current[1] == cs for p in self.ports)

    def last_event(self, kind, cs, after=0):
        """Cycle of the last event of a kind for a CS, or None."""
        cycles = [e[0] for e in self.events if e[1] == kind and e[2] == cs and e[0] > after]
        return cycles[-1] if cycles else None

    def start_exit(self):
        self.exit_counts = {name: list(values) for name, values in self.counts.items()}
        self.exit_start = self.cycle

    def op_marks(self):
        return [len(port.log) for port in self.ports]

    def ops_since(self, marks):
        return {ch: self.ports[ch].log[marks[ch]:] for ch in range(NUM_CH)}

    def assert_clean(self):
        errors = [e for d in self.devices for e in d.errors] + self.block_errors
        check(not errors, "device model: " + "; ".join(errors[:5]))

    def assert_states(self, expected, what):
        got = self.outs["state"]
        check(got == expected, f"{what}: pm_state {got}, expected {expected}")
        check(self.outs["retrained"] == self.model.retrained,
              f"{what}: pm_retrained {self.outs['retrained']}, expected {self.model.retrained}")


async def start(dut, salt):
    bench = Bench(dut, salt)
    dut.rst_n.value = 0
    bench.drive()
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    cocotb.start_soon(bench.run())
    await bench.cycles(4)
    dut.rst_n.value = 1
    bench.in_reset = False
    await bench.cycles(1)
    return bench


# FIRMWARE SEQUENCES

async def enable(bench, cs, verify=False, outcome=None):
    """Commit that enables a CS. A CS that may be asleep gets its wake pulse and wake time
    first (DR-14), and a CS whose live codes are valid is then applied and verified."""
    check(bench.outs["state"][cs] == bench.model.state[cs], f"CS{cs} state differs from the model")
    steps = bench.model.enable_steps(cs, verify)
    outcome = outcome or (0, 0)
    if steps["pulse"] or steps["verify"]:
        marks = bench.op_marks()
        asked = bench.cycle
        before = {name: list(values) for name, values in bench.counts.items()}
        if steps["verify"]:
            bench.verifiers[cs].outcomes.append(outcome)
        bench.cm_wake[cs] = 1
        bench.cm_verify[cs] = int(verify)
        limit = 4 * bench.wake_time[cs] + 500 + 2 * bench.verify_cycles[1]
        done = await bench.until(lambda: bench.outs["wake_done"][cs], limit,
                                 f"pm_wake_done of CS{cs}")
        ops = bench.ops_since(marks)[cs // 2]
        expected = [(cs, OP_WAKE)] if steps["pulse"] else []
        check([(o[1], o[2]) for o in ops] == expected, f"enable ops of CS{cs}: {ops}")
        delta = {name: bench.counts[name][cs] - before[name][cs] for name in before}
        wake_end = None
        if steps["pulse"]:
            pulse_done = bench.last_event("op_done", cs, asked)
            wake_end = pulse_done + bench.wake_time[cs]
            check(done > wake_end, f"CS{cs} enabled {done - pulse_done} cycles after its pulse")
        started = bench.last_event("verify", cs, asked)
        if steps["verify"]:
            applied = bench.last_event("apply", cs, asked)
            finished = bench.last_event("verify_done", cs, asked)
            check(delta["apply"] == 1, f"CS{cs}: {delta['apply']} apply pulses in the enable")
            if steps["pulse"]:
                check(applied == apply_cycle(pulse_done, bench.wake_time[cs]),
                      f"CS{cs}: applied {applied - pulse_done} cycles after the pulse")
                check(finished - wake_end <= RELOCK_MAX,
                      f"CS{cs}: re-lock took {finished - wake_end} cycles")
            else:
                check(applied <= asked + 2, f"CS{cs}: awake CS applied {applied - asked} cycles late")
            check(started == applied + VERIFY_AFTER_APPLY,
                  f"CS{cs}: verify {started - applied} cycles after apply")
            check(done == finished + 1, f"CS{cs}: pm_wake_done {done - finished} cycles late")
            check(delta["vf_fail_evt"] == outcome[0] and delta["wake_err_evt"] == outcome[1],
                  f"CS{cs}: events {delta} for outcome {outcome}")
        else:
            check(delta["apply"] == 0 and started is None, f"CS{cs}: plain enable verified")
        check(bench.outs["state"][cs] == PS_AWAKE, f"CS{cs} not awake at pm_wake_done")
        bench.model.enable_results(cs, verify, outcome)
        await bench.cycles(2)
        bench.assert_states(bench.model.state, f"after enabling CS{cs}")
    bench.en[cs] = 1
    bench.model.state[cs] = PS_AWAKE


async def enable_all(bench):
    for cs in range(NUM_CS):
        await enable(bench, cs)


async def enter(bench, limit=20000):
    """Raise pwr_req and wait for pwr_ack; returns the sleep ops seen."""
    marks = bench.op_marks()
    bench.req = 1
    await bench.until(lambda: bench.outs["close"], SYNC_CYCLES + 2, "pm_close")
    await bench.until(lambda: bench.outs["ack"], limit, "pwr_ack rising")
    return bench.ops_since(marks)


async def leave(bench, limit=20000):
    marks = bench.op_marks()
    bench.req = 0
    await bench.until(lambda: not bench.outs["ack"], limit, "pwr_ack falling")
    await bench.until(lambda: not bench.outs["close"], 2, "pm_close falling")
    return bench.ops_since(marks)


def check_entry(bench, ops):
    expected = bench.model.entry_ops(bench.en, bench.mode)
    got = {ch: [(o[1], o[2], o[3]) for o in ops[ch]] for ch in range(NUM_CH)}
    check(got == expected, f"sleep ops {got}, expected {expected}")
    states = [PS_ASLEEP if cs in bench.model.slept else bench.outs["state"][cs]
              for cs in range(NUM_CS)]
    check(bench.outs["state"] == states, f"states after entry {bench.outs['state']}")
    for cs in bench.model.slept:
        check(bench.outs["block"][cs], f"CS{cs} asleep but not blocked")
    check(all(bench.outs["hold"]), "pm_hold low while asleep")


def check_exit(bench, ops, outcomes=None):
    outcomes = outcomes or {}
    slept = list(bench.model.slept)
    expected = bench.model.exit_ops()
    got = {ch: [(o[1], o[2]) for o in ops[ch]] for ch in range(NUM_CH)}
    check(got == expected, f"wake ops {got}, expected {expected}")
    before = {name: list(values) for name, values in bench.exit_counts.items()}
    verified = bench.model.exit_results(bench.en, outcomes)
    for cs in slept:
        delta = {name: bench.counts[name][cs] - before[name][cs] for name in before}
        check(delta["apply"] == 1, f"CS{cs}: {delta['apply']} apply pulses in the exit")
        fail, bad = outcomes.get(cs, (0, 0)) if cs in verified else (0, 0)
        check(delta["vf_fail_evt"] == fail, f"CS{cs}: VERIFY_FAIL events {delta['vf_fail_evt']}")
        check(delta["wake_err_evt"] == bad, f"CS{cs}: WAKE_ERR events {delta['wake_err_evt']}")
        requests = [e for e in bench.events if e[1] == "verify" and e[2] == cs
                    and e[0] > bench.exit_start]
        check(len(requests) == (1 if cs in verified else 0), f"CS{cs}: verify requests {requests}")
        pulse = [e[0] for e in bench.events if e[1] == "op_done" and e[2] == cs][-1]
        applied = [e[0] for e in bench.events if e[1] == "apply" and e[2] == cs][-1]
        check(applied - pulse > bench.wake_time[cs],
              f"CS{cs}: codes applied {applied - pulse} cycles after the wake pulse")
    check_exit_timing(bench, ops, [cs for cs in slept if cs in verified])
    bench.assert_states(bench.model.state, "after exit")
    check(not any(bench.outs["block"]), "a CS still blocked after the exit")


def check_exit_timing(bench, ops, verified):
    """Wake pulses of a channel back to back, each wake timer from its own pulse, and the
    verifies one after the other without a gap, each within the re-lock target."""
    start = bench.exit_start
    for ch in range(NUM_CH):
        for first, second in zip(ops[ch], ops[ch][1:]):
            first_done = bench.last_event("op_done", first[1], start)
            check(second[4] == first_done + 1,
                  f"CS{second[1]} pulse valid {second[4] - first_done} cycles after the last one")
        earliest = {}
        length = {}
        started = {}
        for cs in verified:
            if cs // 2 != ch:
                continue
            pulse = bench.last_event("op_done", cs, start)
            applied = bench.last_event("apply", cs, start)
            check(applied == apply_cycle(pulse, bench.wake_time[cs]),
                  f"CS{cs}: applied {applied - pulse} cycles after its pulse")
            started[cs] = bench.last_event("verify", cs, start)
            finished = bench.last_event("verify_done", cs, start)
            earliest[cs] = bench.trackers[cs].wait_end(applied) + pm.VERIFY_AFTER_OFFSET
            length[cs] = finished - started[cs]
            relock = finished - (pulse + bench.wake_time[cs])
            check(relock <= RELOCK_MAX, f"CS{cs}: re-lock took {relock} cycles")
        expected = verify_starts(earliest, length)
        check(started == expected, f"ch{ch} verify starts {started}, expected {expected}")


async def sleep_cycle(bench, outcomes=None, dwell=50):
    ops = await enter(bench)
    check_entry(bench, ops)
    for cs, outcome in (outcomes or {}).items():
        bench.verifiers[cs].outcomes.append(outcome)
    await bench.cycles(dwell)
    bench.start_exit()
    ops = await leave(bench)
    check_exit(bench, ops, outcomes)


# TESTS

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def enable_wake_after_reset(dut):
    """Every CS starts possibly asleep; enabling it sends the pulse and waits the wake time."""
    bench = await start(dut, 1)
    bench.assert_states([PS_ASLEEP] * NUM_CS, "after reset")
    check(not bench.outs["ack"] and not bench.outs["close"], "handshake active after reset")
    for cs in (1, 2, 0, 3):
        marks = bench.op_marks()
        bench.cm_wake[cs] = 1
        await bench.until(lambda: bench.outs["state"][cs] == PS_WAKING, 10, "waking state")
        await bench.until(lambda: bench.outs["block"][cs], 10, "block during the wake")
        done = await bench.until(lambda: bench.outs["wake_done"][cs], 2000, "pm_wake_done")
        ops = bench.ops_since(marks)
        check(ops[cs // 2] and ops[cs // 2][0][1:3] == (cs, OP_WAKE), f"ops {ops}")
        pulse = [e[0] for e in bench.events if e[1] == "op_done" and e[2] == cs][-1]
        check(done - pulse >= bench.wake_time[cs], "pm_wake_done before the wake time")
        check(not any(bench.outs["vf_req"]) and bench.counts["apply"][cs] == 0,
              "enable wake ran apply or verify")
        await bench.cycles(3)
        bench.en[cs] = 1
        check(bench.counts["wake_done"][cs] == 1, "pm_wake_done not a single pulse")
    bench.assert_states([PS_AWAKE] * NUM_CS, "after the enable wakes")

    # A request for a CS that is already awake is answered at once, with no pulse
    marks = bench.op_marks()
    bench.cm_wake[2] = 1
    await bench.until(lambda: bench.outs["wake_done"][2], 4, "immediate pm_wake_done")
    await bench.cycles(10)
    check(bench.ops_since(marks) == {0: [], 1: []}, "pulse sent to an awake CS")
    check(bench.counts["wake_done"][2] == 2, "awake CS answered more than once")
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sleep_and_wake(dut):
    """Entry and exit with traffic and training around them, both modes, one CS disabled."""
    bench = await start(dut, 2)
    bench.traffic_rate = 0.05
    bench.training_rate = 0.002
    await enable_all(bench)
    bench.mode = [0, 1, 1, 0]
    await sleep_cycle(bench)
    await bench.cycles(100)
    bench.mode = [1, 0, 0, 1]
    bench.en[2] = 0
    await sleep_cycle(bench)
    check(bench.outs["state"][2] == PS_AWAKE, "disabled CS changed state")
    bench.traffic_rate = 0.0
    bench.en[2] = 1
    await sleep_cycle(bench, dwell=2000)
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def request_falls_before_ack(dut):
    """pwr_req falls during the drain and during the entry ops: entry completes, then exit."""
    bench = await start(dut, 3)
    await enable_all(bench)
    bench.mode = [1, 1, 0, 0]

    # Falls while the ports drain
    bench.traffic_len = 200
    bench.traffic_rate = 1.0
    await bench.cycles(5)
    bench.traffic_rate = 0.0
    marks = bench.op_marks()
    bench.req = 1
    await bench.until(lambda: bench.outs["close"], SYNC_CYCLES + 2, "pm_close")
    bench.req = 0
    await bench.cycles(3)
    check(not bench.outs["ack"] and bench.outs["close"], "drain cut short")
    await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack after the early fall")
    check_entry(bench, bench.ops_since(marks))
    bench.start_exit()
    marks = bench.op_marks()
    await bench.until(lambda: not bench.outs["ack"], 5000, "pwr_ack falling")
    check_exit(bench, bench.ops_since(marks))

    # Falls once the first sleep op has started
    bench.traffic_len = 20
    marks = bench.op_marks()
    bench.req = 1
    await bench.until(lambda: any(bench.outs["state"][cs] == PS_ENTER for cs in range(NUM_CS)),
                      100, "first sleep op")
    bench.req = 0
    await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack after the fall in entry")
    check_entry(bench, bench.ops_since(marks))
    bench.start_exit()
    marks = bench.op_marks()
    await bench.until(lambda: not bench.outs["ack"], 5000, "pwr_ack falling")
    check_exit(bench, bench.ops_since(marks))
    await bench.until(lambda: not bench.outs["close"], 2, "ports reopened")
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def request_rises_before_ack_falls(dut):
    """pwr_req rises again during the exit: the exit completes, pwr_ack falls, then a new entry."""
    bench = await start(dut, 4)
    await enable_all(bench)
    bench.mode = [0, 1, 0, 1]
    ops = await enter(bench)
    check_entry(bench, ops)
    await bench.cycles(20)
    bench.start_exit()
    marks = bench.op_marks()
    bench.req = 0
    await bench.until(lambda: any(bench.last_event("op_done", cs, bench.exit_start)
                                  for cs in range(NUM_CS)), 200, "first wake pulse")
    bench.req = 1
    fell = await bench.until(lambda: not bench.outs["ack"], 5000, "pwr_ack falling")
    check_exit(bench, bench.ops_since(marks))
    check(bench.outs["close"], "ports reopened between two handshakes")
    marks = bench.op_marks()
    rose = await bench.until(lambda: bench.outs["ack"], 5000, "second pwr_ack")
    check(rose > fell, "pwr_ack did not stay low for a cycle")
    check_entry(bench, bench.ops_since(marks))
    await bench.cycles(10)
    bench.start_exit()
    check_exit(bench, await leave(bench))
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def verify_failures(dut):
    """A failed wake verify sets RETRAINED and VERIFY_FAIL, a still unusable CS WAKE_ERR."""
    bench = await start(dut, 5)
    await enable_all(bench)
    await sleep_cycle(bench, outcomes={0: (1, 0), 3: (1, 1)})
    check(bench.outs["retrained"] == [1, 0, 0, 1], "RETRAINED after failures")
    await sleep_cycle(bench, outcomes={1: (1, 0)})
    check(bench.outs["retrained"] == [0, 1, 0, 0], "RETRAINED not replaced by the last verify")

    # A CS disabled while asleep is woken but not verified
    ops = await enter(bench)
    check_entry(bench, ops)
    bench.en[1] = 0
    bench.start_exit()
    check_exit(bench, await leave(bench))
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def mnt_wake(dut):
    """An MNT wake pulse on a disabled CS makes it awake once its wake time has elapsed."""
    bench = await start(dut, 6)
    bench.mnts[1].pending.append(2)
    start_cycle = await bench.until(lambda: bench.outs["state"][2] == PS_WAKING, 100,
                                    "CS2 waking after MNT")
    check(bench.outs["block"][2], "CS2 not blocked in its wake time")
    done = [e[0] for e in bench.events if e[1] == "mnt_done" and e[2] == 2][-1]
    awake = await bench.until(lambda: bench.outs["state"][2] == PS_AWAKE, 1000, "CS2 awake")
    bench.model.state[2] = PS_AWAKE
    check(awake - done > bench.wake_time[2], f"CS2 awake {awake - done} cycles after the pulse")
    check(start_cycle > done, "waking before the pulse ended")
    check(not any(bench.outs["vf_req"]) and bench.counts["apply"][2] == 0, "verify after MNT wake")

    # A register write through MNT is no wake
    now = bench.cycle
    bench.mnts[1].pending.append((2, OP_REG))
    await bench.until(lambda: bench.last_event("mnt_done", 2, now), 100, "MNT register write")
    await bench.cycles(5)
    check(bench.outs["state"][2] == PS_AWAKE and not bench.outs["block"][2],
          "MNT register write changed the power state")
    await enable(bench, 2)
    check(bench.counts["wake_done"][2] == 0, "commit asked for a wake of an awake CS")

    # An MNT wake during the drain delays the entry until its wake time has passed
    await enable(bench, 0)
    bench.traffic_len = 30
    bench.traffic_rate = 1.0
    await bench.cycles(3)
    bench.traffic_rate = 0.0
    bench.req = 1
    bench.mnts[1].pending.append(3)
    await bench.until(lambda: bench.outs["state"][3] == PS_WAKING, 100, "CS3 waking")
    await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack")
    mnt_done = [e[0] for e in bench.events if e[1] == "mnt_done" and e[2] == 3][-1]
    first_sleep = [e[0] for e in bench.events if e[1] == "op" and e[3] == OP_REG][-1]
    check(first_sleep - mnt_done > bench.wake_time[3], "entry inside a running MNT wake time")
    check(bench.outs["state"] == [PS_ASLEEP, PS_ASLEEP, PS_ASLEEP, PS_AWAKE],
          f"states {bench.outs['state']}")
    bench.model.state = [PS_AWAKE, PS_ASLEEP, PS_AWAKE, PS_AWAKE]
    bench.model.slept = [0, 2]
    bench.start_exit()
    check_exit(bench, await leave(bench))
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def enable_wake_waits_for_exit(dut):
    """A commit that enables a sleeping CS during a handshake sleep waits for the exit."""
    bench = await start(dut, 12)
    await enable(bench, 0)
    await enable(bench, 1)
    ops = await enter(bench)
    check_entry(bench, ops)
    bench.cm_wake[3] = 1
    await bench.cycles(2 * bench.wake_time[3])
    check(bench.outs["state"][3] == PS_ASLEEP and not any(bench.outs["op_valid"]),
          "enable wake started during the sleep")
    bench.start_exit()
    marks = bench.op_marks()
    bench.req = 0
    fell = await bench.until(lambda: not bench.outs["ack"], 5000, "pwr_ack falling")
    ops = bench.ops_since(marks)
    check_exit(bench, {0: ops[0], 1: []})
    check(ops[1] == [] or ops[1][0][0] > fell, "CS3 pulse inside the handshake")
    done = await bench.until(lambda: bench.outs["wake_done"][3], 2000, "pm_wake_done")
    check(done > fell + bench.wake_time[3], "pm_wake_done too early")
    check([o[1:3] for o in bench.ops_since(marks)[1]] == [(3, OP_WAKE)], "CS3 wake pulse")
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def unknown_cs_left_alone(dut):
    """An enabled CS still in its reset state gets no sleep op and no wake pulse."""
    bench = await start(dut, 13)
    await enable(bench, 0)
    bench.en[2] = 1
    await sleep_cycle(bench)
    check(bench.outs["state"][2] == PS_ASLEEP, "CS2 left its reset state")
    bench.assert_clean()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def parallel_wake_relock(dut):
    """Both CS of a channel get their wake pulses back to back and wake together, then are
    verified one after the other, each within the re-lock target."""
    bench = await start(dut, 14)
    bench.op_ready_delay = (0, 0)
    # Nine pattern reads of about 100 cycles each
    bench.verify_cycles = (880, 960)
    await enable_all(bench)

    async def exit_round(wake_time, outcomes=None):
        bench.wake_time = wake_time
        ops = await enter(bench)
        check_entry(bench, ops)
        for cs, outcome in (outcomes or {}).items():
            bench.verifiers[cs].outcomes.append(outcome)
        await bench.cycles(30)
        bench.start_exit()
        ops = await leave(bench, limit=8000)
        check_exit(bench, ops, outcomes)
        begun = bench.exit_start
        for ch in range(NUM_CH):
            low, high = 2 * ch, 2 * ch + 1
            low_done = bench.last_event("op_done", low, begun)
            high_done = bench.last_event("op_done", high, begun)
            if wake_time[low] > 2 * bench.wake_pulse:
                check(high_done < low_done + wake_time[low],
                      f"ch{ch}: second pulse ended after the first wake time")
            relock = [bench.last_event("verify_done", cs, begun) -
                      bench.last_event("op_done", cs, begun) - wake_time[cs] for cs in (low, high)]
            check(max(relock) <= pm.RELOCK_MAX, f"ch{ch}: re-lock {relock}")
        return begun

    # Equal wake times: the lower CS is verified first, the other right after it
    begun = await exit_round([600, 600, 900, 900])
    for ch in range(NUM_CH):
        first_done = bench.last_event("verify_done", 2 * ch, begun)
        second = bench.last_event("verify", 2 * ch + 1, begun)
        check(second == first_done + pm.VERIFY_AFTER_DONE,
              f"ch{ch}: second verify {second - first_done} cycles after the first")

    # The upper CS wakes sooner, so it goes first and the lower one waits for it
    begun = await exit_round([900, 200, 300, 1200], {1: (1, 0), 3: (1, 1)})
    check(bench.last_event("verify", 0, begun) ==
          bench.last_event("verify_done", 1, begun) + pm.VERIFY_AFTER_DONE,
          "CS0 verify did not follow CS1")
    check(bench.outs["retrained"] == [0, 1, 0, 1], f"RETRAINED {bench.outs['retrained']}")

    # Zero wake time and a slow op port
    bench.op_ready_delay = (0, 6)
    await exit_round([0, 1, 2, 0])
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def entry_waits_for_training(dut):
    """Sleep entry waits while a training, verify or switch is queued or running on either
    channel, and the CS stay awake so the queued work can run."""
    bench = await start(dut, 15)
    await enable_all(bench)
    bench.mode = [1, 0, 1, 0]

    async def entry_after(cs, wait, reads, during_drain=False):
        marks = bench.op_marks()
        if during_drain:
            # A long system port transfer holds the drain, and the training is queued inside it
            bench.traffic.jobs["sp"].append(200)
            bench.req = 1
            await bench.until(lambda: bench.outs["close"], SYNC_CYCLES + 2, "pm_close")
            await bench.cycles(5)
            bench.trainings[cs].queue(wait, reads)
        else:
            bench.trainings[cs].queue(wait, reads)
            await bench.cycles(2)
            bench.req = 1
            await bench.until(lambda: bench.outs["close"], SYNC_CYCLES + 2, "pm_close")
        while bench.trainings[cs].busy:
            check(not any(bench.outs["op_valid"]) and not bench.outs["ack"],
                  f"cycle {bench.cycle}: entry while CS{cs} has training queued or running")
            check(bench.outs["state"] == [PS_AWAKE] * NUM_CS,
                  f"cycle {bench.cycle}: states {bench.outs['state']} during the training")
            await bench.cycles(1)
        ended = bench.last_event("train_end", cs)
        await bench.until(lambda: bench.outs["ack"], 2000, "pwr_ack after the training")
        ops = bench.ops_since(marks)
        check_entry(bench, ops)
        first = min(o[4] for ch in range(NUM_CH) for o in ops[ch])
        check(first > ended, f"first sleep op {first}, training ended {ended}")
        bench.start_exit()
        check_exit(bench, await leave(bench))

    # Queued on channel 0, so channel 1 must wait as well
    await entry_after(1, 300, 40)
    await entry_after(2, 0, 120)
    await entry_after(3, 300, 20, during_drain=True)
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def entry_waits_for_commit_hold(dut):
    """Sleep entry waits while a commit holds a channel, and its ops follow the release."""
    bench = await start(dut, 16)
    await enable_all(bench)
    bench.mode = [1, 0, 1, 0]

    for ch, held in ((0, 300), (1, 40)):
        marks = bench.op_marks()
        bench.commit_hold[ch] = 1
        bench.req = 1
        await bench.until(lambda: bench.outs["close"], SYNC_CYCLES + 2, "pm_close")
        for _ in range(held):
            check(not any(bench.outs["op_valid"]) and not bench.outs["ack"],
                  f"cycle {bench.cycle}: entry while a commit holds channel {ch}")
            await bench.cycles(1)
        released = bench.cycle
        bench.commit_hold[ch] = 0
        await bench.until(lambda: bench.outs["ack"], 2000, "pwr_ack after the commit hold")
        ops = bench.ops_since(marks)
        check_entry(bench, ops)
        first = min(o[4] for c in range(NUM_CH) for o in ops[c])
        check(first > released, f"first sleep op {first}, hold released {released}")
        bench.start_exit()
        check_exit(bench, await leave(bench))
    bench.assert_clean()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def enable_with_verify(dut):
    """A commit that enables a CS with valid codes gets apply and a verify before its answer,
    after the pulse and wake time when the CS may be asleep, at once when it is awake."""
    bench = await start(dut, 16)
    bench.verify_cycles = (300, 900)

    # Possibly asleep after reset, codes restored by firmware
    await enable(bench, 0, verify=True)
    await enable(bench, 1, verify=True, outcome=(1, 0))
    check(bench.outs["retrained"][1] == 1, "RETRAINED of CS1 after a failed enable verify")

    # Awake after a firmware wake through MNT
    now = bench.cycle
    bench.mnts[1].pending.append(2)
    await bench.until(lambda: bench.last_event("mnt_done", 2, now), 200, "MNT pulse of CS2")
    await bench.until(lambda: bench.outs["state"][2] == PS_AWAKE, 2000, "CS2 awake")
    bench.model.state[2] = PS_AWAKE
    await enable(bench, 2, verify=True, outcome=(1, 1))
    await enable(bench, 3)

    # Disabled and enabled again while awake
    bench.en[2] = 0
    await bench.cycles(5)
    await enable(bench, 2, verify=True)
    check(bench.outs["retrained"] == [0, 1, 0, 0], f"RETRAINED {bench.outs['retrained']}")

    # A request during a handshake sleep waits until the ports open again
    bench.en[3] = 0
    ops = await enter(bench)
    check_entry(bench, ops)
    check(bench.outs["state"][3] == PS_AWAKE, "disabled CS3 put to sleep")
    bench.cm_wake[3] = 1
    bench.cm_verify[3] = 1
    before = bench.counts["apply"][3]
    await bench.cycles(200)
    check(bench.counts["apply"][3] == before and not bench.outs["vf_req"][3],
          "enable verify inside the handshake")
    bench.start_exit()
    ops = await leave(bench)
    # The waiting request starts as soon as the ports open, so CS3 is already waking
    bench.model.state[3] = PS_WAKING
    check_exit(bench, ops)
    reopened = bench.cycle
    done = await bench.until(lambda: bench.outs["wake_done"][3], 2 * bench.verify_cycles[1],
                             "pm_wake_done of CS3")
    applied = bench.last_event("apply", 3, bench.exit_start)
    check(applied is not None and applied >= reopened - 1, "CS3 applied before the exit ended")
    check(bench.last_event("verify", 3, applied) == applied + VERIFY_AFTER_APPLY,
          "CS3 verify not after its apply")
    check(done == bench.last_event("verify_done", 3, applied) + 1, "pm_wake_done of CS3 late")
    bench.model.state[3] = PS_AWAKE
    bench.en[3] = 1
    await sleep_cycle(bench)
    bench.assert_clean()


async def reset_case(bench, point):
    """Reset at a point of the handshake, with pwr_req high in the first cycle after it."""
    await enable_all(bench)
    bench.mode = [1, 0, 1, 0]
    bench.req = 1
    if point == "entry":
        await bench.until(lambda: any(s == PS_ENTER for s in bench.outs["state"]), 200,
                          "first sleep op")
        await bench.cycles(bench.rng.randint(0, 6))
    elif point == "sleep":
        await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack")
        await bench.cycles(30)
    else:
        await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack")
        bench.req = 0
        await bench.until(lambda: any(s == PS_WAKING for s in bench.outs["state"]), 100,
                          "wake started")
        await bench.cycles(bench.rng.randint(0, 100))
        bench.req = 1
    await bench.reset()
    check(bench.req == 1, "request not held across the reset")
    await bench.cycles(1)
    bench.assert_states([PS_ASLEEP] * NUM_CS, "first cycle after reset")
    check(not bench.outs["ack"], "pwr_ack high after reset")

    # Nothing is enabled after reset, so the entry sends nothing
    marks = bench.op_marks()
    await bench.until(lambda: bench.outs["ack"], 100, "pwr_ack with nothing enabled")
    ops = await leave(bench)
    check(bench.ops_since(marks) == {0: [], 1: []} and ops == {0: [], 1: []},
          "ops sent with every CS disabled")
    bench.assert_states([PS_ASLEEP] * NUM_CS, "after the empty handshake")

    # Enabling wakes each device before use, and a full cycle runs clean
    await enable_all(bench)
    await sleep_cycle(bench)
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_entry(dut):
    bench = await start(dut, 7)
    await reset_case(bench, "entry")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_sleep(dut):
    bench = await start(dut, 8)
    await reset_case(bench, "sleep")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_wake(dut):
    bench = await start(dut, 9)
    await reset_case(bench, "wake")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def enable_wake_request_after_reset(dut):
    """A commit wake request in the first cycle after reset, while a device still sleeps."""
    bench = await start(dut, 10)
    await enable_all(bench)
    bench.req = 1
    await bench.until(lambda: bench.outs["ack"], 5000, "pwr_ack")
    bench.req = 0
    await bench.reset(cm_wake=[0, 1, 0, 0])
    await bench.until(lambda: bench.outs["wake_done"][1], 2000, "pm_wake_done")
    ops = bench.ops_since([0] * NUM_CH)
    check([o[1:3] for o in ops[0]] == [(1, OP_WAKE)] and not ops[1], f"wake pulse of CS1: {ops}")
    check(bench.outs["state"] == [PS_ASLEEP, PS_AWAKE, PS_ASLEEP, PS_ASLEEP],
          f"states {bench.outs['state']}")
    await bench.cycles(2)
    bench.en[1] = 1
    bench.model.state[1] = PS_AWAKE
    await sleep_cycle(bench)
    bench.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def verify_waits_for_offset(dut):
    """Trackers whose reference request is still out at the apply pulse report the moved codes
    late, and one never does. Each verify waits for its tracker, and for at most 64 cycles
    after the apply when the tracker stays silent (DR-58)."""
    bench = await start(dut, 31)
    bench.op_ready_delay = (0, 0)
    await enable_all(bench)
    delays = {0: 20, 1: 0, 2: None, 3: 7}
    for cs, delay in delays.items():
        bench.trackers[cs].delays.append(delay)
    await sleep_cycle(bench)
    for cs, delay in delays.items():
        applied = bench.last_event("apply", cs, bench.exit_start)
        started = bench.last_event("verify", cs, bench.exit_start)
        check(applied is not None and started is not None, f"CS{cs}: no apply or verify")
        if delay is None:
            check(started == applied + pm.APPLY_WAIT_MAX + pm.VERIFY_AFTER_OFFSET,
                  f"CS{cs}: silent tracker, verify {started - applied} cycles after apply")
        else:
            moved = bench.last_event("offset_moved", cs, applied)
            check(moved == applied + pm.TRACKER_APPLY + delay, f"CS{cs}: tracker stand-in")
            check(started >= moved + pm.VERIFY_AFTER_OFFSET,
                  f"CS{cs}: verify {started - moved} cycles after the codes moved")
    bench.assert_clean()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def random_sequences(dut):
    """Random handshakes, crossings, enables, modes, MNT wakes and verify results."""
    bench = await start(dut, 11)
    rng = bench.rng
    bench.traffic_rate = 0.03
    bench.training_rate = 0.001
    for _ in range(24):
        for cs in range(NUM_CS):
            if not bench.en[cs] and rng.random() < 0.5:
                verify = rng.random() < 0.4
                outcome = (1, rng.randint(0, 1)) if rng.random() < 0.3 else None
                await enable(bench, cs, verify, outcome)
        disabled = [cs for cs in range(NUM_CS) if not bench.en[cs]]
        if disabled and rng.random() < 0.3:
            cs = rng.choice(disabled)
            now = bench.cycle
            bench.mnts[cs // 2].pending.append(cs)
            await bench.until(lambda: bench.last_event("mnt_done", cs, now), 500, "MNT pulse")
            await bench.until(lambda: bench.outs["state"][cs] == PS_AWAKE, 500, "MNT wake")
            bench.model.state[cs] = PS_AWAKE
        bench.mode = [rng.randint(0, 1) for _ in range(NUM_CS)]
        bench.wake_time = [rng.randint(0, 200) for _ in range(NUM_CS)]
        outcomes = {}
        for cs in range(NUM_CS):
            if rng.random() < 0.3:
                outcomes[cs] = (1, rng.randint(0, 1))
        style = rng.choice(("plain", "early", "again"))
        marks = bench.op_marks()
        bench.req = 1
        if style == "early":
            await bench.cycles(rng.randint(3, 12))
            bench.req = 0
        await bench.until(lambda: bench.outs["ack"], 10000, "pwr_ack")
        check_entry(bench, bench.ops_since(marks))
        for cs, outcome in outcomes.items():
            bench.verifiers[cs].outcomes.append(outcome)
        bench.start_exit()
        marks = bench.op_marks()
        await bench.cycles(rng.randint(0, 50))
        bench.req = 0
        if style == "again" and bench.model.slept:
            await bench.cycles(rng.randint(1, 60))
            bench.req = 1
        await bench.until(lambda: not bench.outs["ack"], 10000, "pwr_ack falling")
        expected_outcomes = {cs: o for cs, o in outcomes.items() if cs in bench.model.slept}
        check_exit(bench, bench.ops_since(marks), expected_outcomes)
        for cs in range(NUM_CS):
            bench.verifiers[cs].outcomes.clear()
        if bench.req:
            # The request that rose during the exit gets its own entry, then goes away
            marks = bench.op_marks()
            bench.req = 0
            await bench.until(lambda: bench.outs["ack"], 10000, "second pwr_ack")
            check_entry(bench, bench.ops_since(marks))
            bench.start_exit()
            marks = bench.op_marks()
            await bench.until(lambda: not bench.outs["ack"], 10000, "second pwr_ack falling")
            check_exit(bench, bench.ops_since(marks))
        await bench.until(lambda: not bench.outs["close"], 3, "ports reopened")
        await bench.cycles(rng.randint(0, 40))
        if rng.random() < 0.3:
            bench.en[rng.randrange(NUM_CS)] = 0
    bench.assert_clean()
