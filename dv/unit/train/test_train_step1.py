import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from model import psram_phy as pm
from train_env import TIMEOUT, TR_OK, TrainEnv, expected_outcome

TAPS_CK_TOL = 4
CENTRE_TOL = 1.5
INTENDED_STEP = 8  # upward sweep of the intended beat
NEIGHBOUR_STEP = 4  # sweeps of the next and previous beats


class OtherBeat:
    """Random source that sends every sample in the model's random zone to the other beat."""

    def random(self):
        return 0.75


def beats(eye, code):
    return [eye.pick(eye.position(bit, code, 16, 0, 0), 0, bit) for bit in range(8)]


def runs(flags):
    """(start, length) of every run of True in ``flags``."""
    found, start = [], None
    for index, flag in enumerate(flags + [False]):
        if flag and start is None:
            start = index
        elif not flag and start is not None:
            found.append((start, index - start))
            start = None
    return found


def stray_pass(eye):
    """A coarse code well below the intended window where a DQ takes the intended beat."""
    passes = [0 in beats(eye, code) for code in range(0, 256, INTENDED_STEP)]
    found = runs(passes)
    window = max(found, key=lambda run: run[1])
    return found[0][0] + 2 < window[0]


def next_beat_gap(eye):
    """A coarse read of the next beat, inside its window, where every DQ misses."""
    late = max(code for code in range(256) if 0 in beats(eye, code))
    passes = [1 in beats(eye, code) for code in range(late + NEIGHBOUR_STEP, 256, NEIGHBOUR_STEP)]
    found = runs(passes)
    return len(found) >= 2 and found[0][0] == 0


def placement(seed, taps, skew, rule):
    """First insertion offset of the strict range that builds the case ``rule`` describes."""
    for step in range(400):
        insertion = -24.0 + 0.05 * step
        eye = pm.Eye.strict(random.Random(seed), tap_ps=taps, skew=skew, insertion=insertion)
        eye.rng = OtherBeat()
        if rule(eye) and expected_outcome(eye, 0) == TR_OK:
            return insertion
    raise AssertionError("no insertion offset from -24 to -4 taps builds this case")


async def train_adversarial(dut, seed, taps, skew, rule):
    insertion = placement(seed, taps, skew, rule)
    env = TrainEnv(dut, seed, tap_ps=taps, eye_kwargs=[dict(skew=skew, insertion=insertion), {}])
    eye = env.phy.devices[0].eye
    eye.rng = OtherBeat()
    await env.start()
    end, cycles, _ = await env.train(0)
    dut._log.info(f"insertion {insertion:.2f}: reason {end.reason}, taps per CK {end.taps_ck}, {cycles} cycles")
    assert end.ok and end.reason == TR_OK, f"training failed, reason {end.reason}"
    expect = 2 * eye.beat_taps(0)
    assert abs(end.taps_ck - expect) <= TAPS_CK_TOL, f"taps per CK {end.taps_ck}, the model has {expect:.1f}"
    live = env.live(0)
    for bit in range(8):
        position = eye.position(bit, live["strobe"], live["deskew"][bit], 0, env.phy.cycle)
        assert abs(position) <= CENTRE_TOL, f"DQ{bit}: sample {position:+.2f} taps from its eye centre"
    env.check_phy()


# STEP 1 AGAINST THE RANDOM ZONE
@cocotb.test()
async def stray_pass_below_window(dut):
    # A DQ near the late edge of the previous beat returns the intended beat once, far below its window
    await train_adversarial(dut, 61, 52.0, [-5, -8, 7, -9, 5, -8, 2, -6], stray_pass)


@cocotb.test()
async def stray_pass_below_window_40ps(dut):
    await train_adversarial(dut, 62, 40.0, [3, -11, 0, 12, -4, 6, -7, 1], stray_pass)


@cocotb.test()
async def next_beat_missed_by_all(dut):
    # With equal skews every DQ misses at once at the early edge of the next beat's window
    await train_adversarial(dut, 63, 44.0, [2] * 8, next_beat_gap)


@cocotb.test()
async def next_beat_missed_by_all_28ps(dut):
    await train_adversarial(dut, 64, 28.0, [-6] * 8, next_beat_gap)


# TIMEOUT EVENT
@cocotb.test()
async def pattern_timeout_not_traffic(dut):
    env = TrainEnv(dut, 65, tap_ps=40.0)
    env.phy.devices[0].no_rwds = True
    await env.start()
    events = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.timeout_evt.value):
                events.append(env.cycle)

    cocotb.start_soon(watch())
    end, _, _ = await env.train(0)
    assert not end.ok and end.reason == TIMEOUT, f"reason {end.reason}, expected TIMEOUT"
    assert not events, f"timeout event at cycles {events} from pattern reads"

    # A traffic read of the same silent device must still raise the event
    await FallingEdge(dut.clk)
    dut.enq_valid.value = 1
    dut.enq_write.value = 0
    dut.enq_cs.value = 0
    dut.enq_addr.value = 0x200
    dut.enq_len.value = 15
    while True:
        await Timer(1, unit="ns")
        ready = int(dut.enq_ready.value)
        await FallingEdge(dut.clk)
        if ready:
            break
    dut.enq_valid.value = 0
    await env.wait_cycles(400)
    assert len(events) == 1, f"{len(events)} timeout events from one traffic read"
