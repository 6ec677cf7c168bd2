import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from model import psram_phy as pm
from train_env import TIMEOUT, TR_OK, TrainEnv, expected_outcome, pack, step1

TAPS_CK_TOL = 4
CENTRE_TOL = 1.5


class OtherBeat:
    """Random source that sends every sample in the model's random zone to the other beat."""

    def random(self):
        return 0.75


def step1_reads(eye):
    """The reads of step 1 by the written step, on DQ0 samples that take the other beat in the
    random zone as the eye itself does with :class:`OtherBeat`."""
    def passes(code, deskew, shift):
        return eye.pick(eye.position(0, code, deskew, 0, 0), 0, 0) == shift
    return step1(passes)[1]


def stray_pass(eye):
    """A pass of the intended beat far below its window sends the next-beat sweep back to shift 0."""
    reads = step1_reads(eye)
    return any(shift == 1 and later[2] == 0 for (_, _, shift), later in zip(reads, reads[1:]))


def next_beat_gap(eye):
    """A read inside the next beat's window where DQ0 misses, between two that pass."""
    reads = step1_reads(eye)
    flags = [eye.pick(eye.position(0, code, deskew, 0, 0), 0, 0) == 1
             for code, deskew, shift in reads if shift == 1]
    return any(not flag and before and after for before, flag, after in zip(flags, flags[1:], flags[2:]))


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
    # DQ0 near the late edge of the previous beat returns the intended beat once, far below its window
    await train_adversarial(dut, 61, 52.0, [-5, -8, 7, -9, 5, -8, 2, -6], stray_pass)


@cocotb.test()
async def stray_pass_below_window_40ps(dut):
    await train_adversarial(dut, 62, 40.0, [3, -11, 0, 12, -4, 6, -7, 1], stray_pass)


@cocotb.test()
async def next_beat_missed_by_all(dut):
    # DQ0 misses at the early edge of the next beat's window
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


# WINDOWS IN THE MIDDLE OF THE TAP RANGE
# At 28 ps neither the late edge of the next beat nor the early edge of the previous one lies
# between codes 0 and 255 at deskew 16 for these windows.
def middle_eye(seed, taps, centre):
    rng = random.Random(seed)
    skew = [rng.randint(-2, 2) for _ in range(8)]
    beat = pm.CLK_PS / taps
    insertion = beat / 2 + sum(skew) / 8 + pm.DESKEW_HOME - centre
    return dict(skew=skew, insertion=insertion)


def middle_training(centre):
    async def run(dut):
        seed = 300 + centre
        env = TrainEnv(dut, seed, tap_ps=28.0, eye_kwargs=[middle_eye(seed, 28.0, centre), {}])
        eye = env.phy.devices[0].eye
        low = min(eye.window(bit, 0, 0)[0] for bit in range(8))
        high = max(eye.window(bit, 0, 0)[1] for bit in range(8))
        assert expected_outcome(eye, 0) == TR_OK, "the written step does not train this eye"
        eye.rng = OtherBeat()
        expect = [(code, pack([deskew] * 8, 5)) for code, deskew, _ in step1_reads(eye)]
        await env.start()
        end, cycles, since = await env.train(0)
        dut._log.info(f"window {low:.1f}..{high:.1f}: reason {end.reason}, taps per CK {end.taps_ck}, "
                      f"{cycles} cycles, {len(expect)} reads in step 1")
        seen = [burst["codes"] for burst in env.pattern_bursts(since)[:len(expect)]]
        assert seen == expect, f"step 1 read {seen}, the written step reads {expect}"
        assert end.ok and end.reason == TR_OK, f"training of the window {low:.1f}..{high:.1f} failed, reason {end.reason}"
        expect = 2 * eye.beat_taps(0)
        assert abs(end.taps_ck - expect) <= TAPS_CK_TOL, f"taps per CK {end.taps_ck}, the model has {expect:.1f}"
        env.check_phy()
    run.__name__ = run.__qualname__ = f"middle_window_28ps_{centre}"
    return cocotb.test()(run)


for _centre in range(100, 150, 5):
    globals()[f"middle_window_28ps_{_centre}"] = middle_training(_centre)


@cocotb.test()
async def retraining_in_middle_window(dut):
    """An eye that moves into the middle of the tap range fails its wake verify and trains again there."""
    seed = 311
    env = TrainEnv(dut, seed, tap_ps=28.7, eye_kwargs=[middle_eye(seed, 28.7, 88), {}])
    eye = env.phy.devices[0].eye
    await env.start()
    first, _, _ = await env.train(0)
    assert first.ok, f"first training failed, reason {first.reason}"
    eye.step_taps += 40
    low = min(eye.window(bit, 0, 0)[0] for bit in range(8))
    high = max(eye.window(bit, 0, 0)[1] for bit in range(8))
    assert expected_outcome(eye, 0) == TR_OK, "the written step does not train the moved eye"
    before = len(env.ends)
    await env.request_verify(1)
    end = env.ends[before]
    dut._log.info(f"moved window {low:.1f}..{high:.1f}: retrained {end.retrained}, reason {end.reason}, "
                  f"taps per CK {end.taps_ck}")
    assert end.retrained == 1, "the verify passed an eye moved by 40 taps"
    assert end.ok and end.reason == TR_OK, f"retraining of the window {low:.1f}..{high:.1f} failed, reason {end.reason}"
    assert env.live(0)["valid"] == 1, "the CS lost VALID"
    env.check_phy()
